`ifndef TB_MOD_PORTS
`define TB_MOD_PORTS 8
`endif
`ifndef TB_CENTERS
`define TB_CENTERS 8
`endif
`ifndef TB_MODULES
`define TB_MODULES 8
`endif
`ifndef TB_CLASSES
`define TB_CLASSES 4
`endif
`ifndef TB_UPSTREAM_LAG
`define TB_UPSTREAM_LAG 2
`endif

module tb_flo_im_buf;

  parameter int MOD_PORTS = `TB_MOD_PORTS;
  parameter int CENTERS = `TB_CENTERS;
  parameter int MODULES = `TB_MODULES;
  parameter int CLASSES = `TB_CLASSES;
  parameter int UPSTREAM_LAG = `TB_UPSTREAM_LAG;
  parameter int MODULE_INDEX = MODULES - 1;

  `include "flo_defs.vh"

  localparam int MARGIN = (UPSTREAM_LAG + AVAIL_LAG + 1) / 2;
  localparam int HISTORY = 8;

  typedef struct {
    int unsigned bank;
    int unsigned queue;
    logic [CELL_CODE_BITS-1:0] good;
    logic [CELL_CODE_BITS-1:0] sent;
    logic [CTL_CODE_BITS-1:0] ctl;
    logic [WORD_BITS-1:0] fields;
    logic [WORD_BITS-1:0] map;
    int err_word;
    bit data_single;
    bit data_double;
    bit ctl_single;
    bit ctl_double;
    bit map_double;
    bit keep;
  } cell_t;

  typedef struct {
    int unsigned cycle;
    int unsigned id;
  } expect_t;

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic [CAP_W-1:0] loc_cap;
  logic [CLASSES*CAP_W-1:0] class_cap;
  logic [MOD_PORTS-1:0] adm_vld;
  logic [MOD_PORTS*QUEUE_W-1:0] adm_queue;
  wire [MOD_PORTS-1:0] adm_ok;
  logic [MOD_PORTS-1:0] cell_vld;
  logic [MOD_PORTS-1:0] cell_keep;
  logic [MOD_PORTS*CELL_CODE_BITS-1:0] cell_data;
  logic [MOD_PORTS*CTL_CODE_BITS-1:0] cell_ctl;
  wire [MOD_PORTS*UC_QUEUES-1:0] avail_uc;
  wire [MOD_PORTS*CLASSES-1:0] avail_mc;
  wire [MOD_PORTS*CLASSES-1:0] avail_pool;
  wire [MOD_PORTS-1:0] enq_vld;
  wire [MOD_PORTS*QUEUE_W-1:0] enq_queue;
  wire [MOD_PORTS*MODULES-1:0] enq_omset;
  logic [MOD_PORTS-1:0] gnt_vld;
  logic [MOD_PORTS*QUEUE_W-1:0] gnt_queue;
  logic [MOD_PORTS*CM_W-1:0] gnt_link;
  wire [CENTERS-1:0] link_vld;
  wire [CENTERS-1:0] link_sop;
  wire [CENTERS*LINK_BITS-1:0] link_data;
  wire [CENTERS*CTL_CODE_BITS-1:0] link_ctl;
  wire [MOD_PORTS-1:0] ecc_sbe_vld;
  wire [MOD_PORTS-1:0] ecc_dbe_vld;
  wire [MOD_PORTS*PORT_W-1:0] ecc_port;
  wire [MOD_PORTS*CLASS_W-1:0] ecc_class;
  wire [CENTERS-1:0] drop_link;
  wire fatal_ctl;
  wire fatal_range;

  flo_im_buf #(
      .MOD_PORTS   (MOD_PORTS),
      .CENTERS     (CENTERS),
      .MODULES     (MODULES),
      .CLASSES     (CLASSES),
      .UPSTREAM_LAG(UPSTREAM_LAG)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .module_id  (MOD_W'(MODULE_INDEX)),
      .loc_cap    (loc_cap),
      .class_cap  (class_cap),
      .adm_vld    (adm_vld),
      .adm_queue  (adm_queue),
      .adm_ok     (adm_ok),
      .cell_vld   (cell_vld),
      .cell_keep  (cell_keep),
      .cell_data  (cell_data),
      .cell_ctl   (cell_ctl),
      .avail_uc   (avail_uc),
      .avail_mc   (avail_mc),
      .avail_pool (avail_pool),
      .enq_vld    (enq_vld),
      .enq_queue  (enq_queue),
      .enq_omset  (enq_omset),
      .gnt_vld    (gnt_vld),
      .gnt_queue  (gnt_queue),
      .gnt_link   (gnt_link),
      .link_vld   (link_vld),
      .link_sop   (link_sop),
      .link_data  (link_data),
      .link_ctl   (link_ctl),
      .ecc_sbe_vld(ecc_sbe_vld),
      .ecc_dbe_vld(ecc_dbe_vld),
      .ecc_port   (ecc_port),
      .ecc_class  (ecc_class),
      .drop_link  (drop_link),
      .fatal_ctl  (fatal_ctl),
      .fatal_range(fatal_range)
  );

  always #1 clk = ~clk;

  // check matrix for the reference encoder
  wire [511:0] h_rows;
  flo_secded_matrix tb_matrix (.rows(h_rows));

  function automatic logic [CODE_BITS-1:0] encode(input logic [WORD_BITS-1:0] data);
    logic [CODE_BITS-1:0] code;
    code[WORD_BITS-1:0] = data;
    for (int row = 0; row < CHECK_BITS; row++) begin
      code[WORD_BITS+row] = ^(data & h_rows[64*row+:64]);
    end
    return code;
  endfunction

  // xorshift generator, identical in every simulator
  longint unsigned rng_state;

  function automatic int unsigned rnd(input int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return (range == 0) ? 0 : int'(rng_state % longint'(range));
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // test settings, changed between phases
  int unsigned cfg_loc_cap;
  int unsigned cfg_class_cap;
  int unsigned cfg_hot;
  int unsigned cfg_start_pct;
  int unsigned cfg_rogue_pct;
  int unsigned cfg_grant_pct;
  int unsigned cfg_sticky_pct;
  int unsigned cfg_drop_pct;
  int unsigned cfg_err_pct;
  int unsigned cfg_stall_pct;
  bit cfg_ctl_double;
  bit cfg_sequential;
  bit cfg_hot_only;
  bit cfg_sticky_only;
  int unsigned next_queue[MOD_PORTS];

  // scoreboard state
  cell_t cells[int unsigned];
  int unsigned next_id;
  int unsigned cycle;
  int unsigned since_reset;
  bit phase;

  int unsigned count[MOD_PORTS][QUEUES];
  int unsigned pool_used[MOD_PORTS];
  int unsigned class_used[MOD_PORTS][CLASSES];
  int unsigned list_len[MOD_PORTS][QUEUES];
  int unsigned ungranted[MOD_PORTS][QUEUES];
  int unsigned fifo[MOD_PORTS][QUEUES][$];
  int unsigned hot[MOD_PORTS][$];
  int last_start[MOD_PORTS][QUEUES];
  int unsigned written[MOD_PORTS];
  bit moved[MOD_PORTS][QUEUES];
  bit moved_last[MOD_PORTS][QUEUES];
  int unsigned epoch;
  int unsigned peak[MOD_PORTS][QUEUES];
  int unsigned starts[MOD_PORTS][QUEUES];

  logic [QUEUES-1:0] seen_loc[MOD_PORTS][HISTORY];
  logic [CLASSES-1:0] seen_pool[MOD_PORTS][HISTORY];
  logic [QUEUES-1:0] exp_loc[MOD_PORTS];
  logic [CLASSES-1:0] exp_pool[MOD_PORTS];
  bit exp_valid;

  int unsigned next_start[MOD_PORTS];
  int unsigned inflight[MOD_PORTS][$];
  int unsigned beat2_at[MOD_PORTS][$];
  int unsigned enq_order[MOD_PORTS][$];
  bit exp_adm[MOD_PORTS];
  bit exp_adm_ok[MOD_PORTS];
  int unsigned adm_id[MOD_PORTS];

  bit prev_gnt[MOD_PORTS];
  int unsigned prev_gnt_queue[MOD_PORTS];
  bit prev_last[MOD_PORTS];
  int unsigned sticky_queue[MOD_PORTS];
  int unsigned last_grant_cycle[MOD_PORTS];
  int unsigned last_taken_cycle[MOD_PORTS];
  int unsigned last_taken_queue[MOD_PORTS];

  expect_t link_exp[CENTERS][$];
  int unsigned drop_exp[CENTERS][$];
  int unsigned link_second[CENTERS];
  bit link_second_vld[CENTERS];
  expect_t event_exp[MOD_PORTS][$];
  int unsigned fatal_exp[$];

  int unsigned errors;
  int unsigned n_start;
  int unsigned n_rogue;
  int unsigned n_refused;
  int unsigned n_rule_b;
  int unsigned n_sent;
  int unsigned n_drop;
  int unsigned n_back_to_back;
  int unsigned n_last_cell;
  int unsigned n_enq_on_last;
  int unsigned n_enq_at_done;
  int unsigned n_fresh_done;
  int unsigned n_pool_full;
  int unsigned n_bank_full;
  int unsigned n_single;
  int unsigned n_double;
  int unsigned n_ctl_double;
  int unsigned n_map_double;
  int unsigned n_early_write;
  int unsigned n_preset_poison;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic int unsigned class_of(input int unsigned q);
    return q % CLASSES;
  endfunction

  function automatic int unsigned loc_cap_eff();
    return (cfg_loc_cap < IM_CLASS_SHARE) ? cfg_loc_cap : IM_CLASS_SHARE;
  endfunction

  function automatic int unsigned class_cap_eff();
    return (cfg_class_cap < IM_CLASS_SHARE) ? cfg_class_cap : IM_CLASS_SHARE;
  endfunction

  // model of the availability contract
  function automatic bit pool_bit(input int unsigned a, input int unsigned p);
    return (IM_POOL - pool_used[a] >= MARGIN) && (class_used[a][p] + MARGIN <= class_cap_eff());
  endfunction

  function automatic bit loc_bit(input int unsigned a, input int unsigned q);
    return (count[a][q] == 0) ||
        ((count[a][q] + MARGIN <= 1 + loc_cap_eff())
        && (moved[a][q] || count[a][q] + MARGIN <= 1 + IM_PARK_CAP) && pool_bit(a, class_of(q)));
  endfunction

  function automatic bit room(input int unsigned a, input int unsigned q);
    return (count[a][q] == 0) || ((count[a][q] <= loc_cap_eff())
        && (moved[a][q] || moved_last[a][q] || count[a][q] <= IM_PARK_CAP)
        && (pool_used[a] < IM_POOL) && (class_used[a][class_of(q)] < class_cap_eff()));
  endfunction

  // a new cell with optional injected errors
  function automatic int unsigned make_cell(input int unsigned a, input int unsigned q);
    cell_t c;
    int unsigned w;
    int unsigned b0;
    int unsigned b1;
    c.bank  = a;
    c.queue = q;
    for (int k = 0; k < 2 * BEAT_WORDS; k++) begin
      logic [WORD_BITS-1:0] word;
      word = {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
      c.good[k*CODE_BITS+:CODE_BITS] = encode(word);
    end
    c.fields = {rnd(32'hffff_ffff), rnd(32'hffff_ffff)};
    c.fields[CTL_POISON_BIT] = chance(cfg_err_pct / 2);
    c.map = '0;
    if (q >= UC_QUEUES) begin
      for (int g = 0; g < PORTS; g++) c.map[g] = chance(30);
      if (c.map == '0) c.map[rnd(PORTS)] = 1'b1;
    end
    c.ctl = {encode(c.map), encode(c.fields)};
    c.sent = c.good;
    c.err_word = -1;
    c.data_single = 0;
    c.data_double = 0;
    c.ctl_single = 0;
    c.ctl_double = 0;
    c.map_double = 0;
    c.keep = !chance(cfg_drop_pct);
    if (chance(cfg_err_pct)) begin
      w  = rnd(2 * BEAT_WORDS);
      b0 = rnd(CODE_BITS);
      b1 = (b0 + 1 + rnd(CODE_BITS - 1)) % CODE_BITS;
      case (rnd(
          cfg_ctl_double ? 5 : 3
      ))
        0: begin
          c.sent[w*CODE_BITS+b0] ^= 1'b1;
          c.data_single = 1;
        end
        1: begin
          c.sent[w*CODE_BITS+b0] ^= 1'b1;
          c.sent[w*CODE_BITS+b1] ^= 1'b1;
          c.data_double = 1;
          c.err_word = w;
        end
        2: begin
          c.ctl[b0] ^= 1'b1;
          c.ctl_single = 1;
        end
        3: begin
          c.ctl[b0] ^= 1'b1;
          c.ctl[b1] ^= 1'b1;
          c.ctl_double = 1;
        end
        default: begin
          c.ctl[CODE_BITS+b0] ^= 1'b1;
          c.ctl[CODE_BITS+b1] ^= 1'b1;
          c.ctl_double = 1;
          c.map_double = 1;
        end
      endcase
    end
    cells[next_id] = c;
    next_id++;
    return next_id - 1;
  endfunction

  function automatic logic [WORD_BITS-1:0] expected_fields(input cell_t c);
    logic [WORD_BITS-1:0] f;
    f = '0;
    f[CTL_DEST_LSB+:CTL_DEST_W] = (c.queue < UC_QUEUES) ? CTL_DEST_W'(c.queue / CLASSES) : '0;
    f[CTL_MC_BIT] = c.queue >= UC_QUEUES;
    f[CTL_CLASS_LSB+:CTL_CLASS_W] = CTL_CLASS_W'(class_of(c.queue));
    f[CTL_SRC_IN_LSB+:CTL_SRC_IN_W] = CTL_SRC_IN_W'(c.bank);
    f[CTL_SRC_IM_LSB+:CTL_SRC_IM_W] = CTL_SRC_IM_W'(MODULE_INDEX);
    f[CTL_POISON_BIT] = c.fields[CTL_POISON_BIT] || c.data_double;
    f[CTL_LEN_LSB+:CTL_LEN_W] = c.fields[CTL_LEN_LSB+:CTL_LEN_W];
    f[CTL_STAMP_LSB+:CTL_STAMP_W] = c.fields[CTL_STAMP_LSB+:CTL_STAMP_W];
    return f;
  endfunction

  task automatic model_reset();
    for (int a = 0; a < MOD_PORTS; a++) begin
      pool_used[a] = 0;
      for (int p = 0; p < CLASSES; p++) class_used[a][p] = 0;
      for (int q = 0; q < QUEUES; q++) begin
        count[a][q] = 0;
        moved[a][q] = 0;
        moved_last[a][q] = 0;
        peak[a][q] = 0;
        starts[a][q] = 0;
        list_len[a][q] = 0;
        ungranted[a][q] = 0;
        fifo[a][q].delete();
        last_start[a][q] = -100;
      end
      inflight[a].delete();
      beat2_at[a].delete();
      enq_order[a].delete();
      event_exp[a].delete();
      next_start[a] = 0;
      next_queue[a] = 0;
      exp_adm[a] = 0;
      prev_gnt[a] = 0;
      prev_last[a] = 0;
      written[a] = 0;
    end
    for (int j = 0; j < CENTERS; j++) begin
      link_exp[j].delete();
      drop_exp[j].delete();
      link_second_vld[j] = 0;
    end
    fatal_exp.delete();
    exp_valid   = 0;
    since_reset = 0;
    epoch       = 0;
  endtask

  task automatic pick_hot();
    for (int a = 0; a < MOD_PORTS; a++) begin
      hot[a].delete();
      for (int k = 0; k < cfg_hot; k++) hot[a].push_back(rnd(QUEUES));
      sticky_queue[a] = hot[a][0];
    end
  endtask

  // checks of the cycle that just ended
  task automatic check_outputs();
    for (int a = 0; a < MOD_PORTS; a++) begin
      logic [QUEUES-1:0] loc;
      loc = {avail_mc[a*CLASSES+:CLASSES], avail_uc[a*UC_QUEUES+:UC_QUEUES]};
      if (!exp_valid) begin
        if (loc != '0 || avail_pool[a*CLASSES+:CLASSES] != '0) fail("availability set after reset");
      end else begin
        if (loc != exp_loc[a]) fail($sformatf("bank %0d location bits differ", a));
        if (avail_pool[a*CLASSES+:CLASSES] != exp_pool[a])
          fail($sformatf("bank %0d pool bits differ", a));
      end
      for (int h = HISTORY - 1; h > 0; h--) begin
        seen_loc[a][h]  = seen_loc[a][h-1];
        seen_pool[a][h] = seen_pool[a][h-1];
      end
      seen_loc[a][0]  = loc;
      seen_pool[a][0] = avail_pool[a*CLASSES+:CLASSES];

      if (adm_ok[a] != (exp_adm_ok[a] && 1'b1)) begin
        fail($sformatf("bank %0d adm_ok %0b, model %0b", a, adm_ok[a], exp_adm_ok[a]));
      end

      if (enq_vld[a]) begin
        if (enq_order[a].size() == 0) begin
          fail($sformatf("bank %0d enq_vld with no cell written", a));
        end else begin
          int unsigned id;
          logic [MODULES-1:0] omset;
          id = enq_order[a].pop_front();
          omset = '0;
          for (int o = 0; o < MODULES; o++) omset[o] = |cells[id].map[o*MOD_PORTS+:MOD_PORTS];
          if (enq_queue[a*QUEUE_W+:QUEUE_W] != QUEUE_W'(cells[id].queue)) begin
            fail($sformatf(
                 "bank %0d enq_queue %0d, expected %0d",
                 a,
                 enq_queue[a*QUEUE_W+:QUEUE_W],
                 cells[id].queue
                 ));
          end
          if (!cells[id].map_double && enq_omset[a*MODULES+:MODULES] != omset)
            fail($sformatf("bank %0d enq_omset differs", a));
          fifo[a][cells[id].queue].push_back(id);
          ungranted[a][cells[id].queue]++;
        end
      end else if (enq_order[a].size() != 0) begin
        fail($sformatf("bank %0d missing enq_vld", a));
        void'(enq_order[a].pop_front());
      end

      // error events
      begin
        bit sbe;
        bit dbe;
        sbe = 0;
        dbe = 0;
        if (event_exp[a].size() != 0 && event_exp[a][0].cycle == cycle) begin
          cell_t c;
          c   = cells[event_exp[a].pop_front().id];
          sbe = c.data_single || c.ctl_single;
          dbe = (c.data_double && !c.fields[CTL_POISON_BIT]) || c.ctl_double;
          if ((sbe || dbe) && ecc_class[a*CLASS_W+:CLASS_W] != CLASS_W'(class_of(c.queue))) begin
            fail($sformatf("bank %0d ecc class", a));
          end
        end
        if (ecc_sbe_vld[a] != sbe) fail($sformatf("bank %0d ecc_sbe_vld %0b", a, ecc_sbe_vld[a]));
        if (ecc_dbe_vld[a] != dbe) fail($sformatf("bank %0d ecc_dbe_vld %0b", a, ecc_dbe_vld[a]));
        if (ecc_port[a*PORT_W+:PORT_W] != PORT_W'(MODULE_INDEX * MOD_PORTS + a)) fail("ecc_port");
      end
    end

    // links
    for (int j = 0; j < CENTERS; j++) begin
      bit due;
      bit dropped;
      dropped = drop_exp[j].size() != 0 && drop_exp[j][0] == cycle;
      if (dropped) void'(drop_exp[j].pop_front());
      if (drop_link[j] != dropped) fail($sformatf("link %0d drop_link %0b", j, drop_link[j]));
      due = link_exp[j].size() != 0 && link_exp[j][0].cycle == cycle;
      if (link_second_vld[j]) begin
        cell_t c;
        c = cells[link_second[j]];
        link_second_vld[j] = 0;
        if (!link_vld[j] || link_sop[j]) begin
          fail($sformatf("link %0d second beat missing", j));
        end else begin
          for (int w = 0; w < BEAT_WORDS; w++) begin
            if (c.err_word != BEAT_WORDS + w
                && link_data[j*LINK_BITS+w*CODE_BITS+:CODE_BITS]
                != c.good[(BEAT_WORDS+w)*CODE_BITS+:CODE_BITS]) begin
              fail($sformatf("link %0d second beat word %0d differs", j, w));
            end
          end
        end
      end else if (due) begin
        cell_t c;
        int unsigned id;
        id = link_exp[j].pop_front().id;
        c  = cells[id];
        if (!link_vld[j] || !link_sop[j]) begin
          fail($sformatf("link %0d first beat missing", j));
        end else begin
          for (int w = 0; w < BEAT_WORDS; w++) begin
            if (c.err_word != w && link_data[j*LINK_BITS+w*CODE_BITS+:CODE_BITS]
                != c.good[w*CODE_BITS+:CODE_BITS]) begin
              fail($sformatf("link %0d first beat word %0d differs", j, w));
            end
          end
          if (!c.ctl_double) begin
            if (link_ctl[j*CTL_CODE_BITS+:CODE_BITS] != encode(expected_fields(c))) begin
              fail($sformatf("link %0d control word 0 differs", j));
            end
            if (link_ctl[j*CTL_CODE_BITS+CODE_BITS+:CODE_BITS] != encode(c.map)) begin
              fail($sformatf("link %0d control word 1 differs", j));
            end
          end
        end
        link_second[j] = id;
        link_second_vld[j] = 1;
        n_sent++;
      end else if (link_vld[j]) begin
        fail($sformatf("link %0d beat not expected", j));
      end
    end

    begin
      bit fatal;
      fatal = 0;
      while (fatal_exp.size() != 0 && fatal_exp[0] == cycle) begin
        fatal = 1;
        void'(fatal_exp.pop_front());
      end
      if (fatal_ctl != fatal) fail($sformatf("fatal_ctl %0b", fatal_ctl));
      if (fatal_range) fail("fatal_range");
    end
  endtask

  // model updates for the cycle that just ended
  task automatic update_model();
    for (int a = 0; a < MOD_PORTS; a++) begin
      bit adm;
      bit ok;
      bit rel;
      int unsigned aq;
      int unsigned rq;
      adm = adm_vld[a];
      aq = int'(adm_queue[a*QUEUE_W+:QUEUE_W]);
      ok = adm && room(a, aq);
      exp_adm_ok[a] = ok;
      if (adm) begin
        if (!ok) begin
          n_refused++;
          void'(inflight[a].pop_back());
          void'(beat2_at[a].pop_back());
        end
        if (exp_adm[a] && !ok)
          fail($sformatf("bank %0d refused a cell started under the contract", a));
      end

      rel = 0;
      rq  = 0;
      if (phase == PHASE_READ && prev_gnt[a]) begin
        rel = 1;
        rq  = prev_gnt_queue[a];
      end
      if (cell_vld[a] && !cell_keep[a]) begin
        rel = 1;
        rq  = cells[inflight[a][0]].queue;
      end
      if (cell_vld[a]) begin
        int unsigned id;
        id = inflight[a].pop_front();
        void'(beat2_at[a].pop_front());
        if (cell_keep[a]) begin
          enq_order[a].push_back(id);
          list_len[a][cells[id].queue]++;
          written[a]++;
          if (written[a] == IM_DEPTH + 1) n_fresh_done++;
          if (prev_last[a] && prev_gnt_queue[a] == cells[id].queue) n_enq_on_last++;
          if (last_taken_cycle[a] + 2 == cycle && last_taken_queue[a] == cells[id].queue) begin
            n_enq_at_done++;
          end
        end else begin
          n_drop++;
        end
      end

      if (ok && rel && aq == rq) begin
      end else begin
        if (ok) begin
          if (count[a][aq] != 0) begin
            pool_used[a]++;
            class_used[a][class_of(aq)]++;
          end
          count[a][aq]++;
        end
        if (rel) begin
          if (count[a][rq] == 0) fail("model release of an empty location");
          if (count[a][rq] >= 2) begin
            pool_used[a]--;
            class_used[a][class_of(rq)]--;
          end
          count[a][rq]--;
        end
      end
      // epoch flags of locations that released a cell
      for (int q = 0; q < QUEUES; q++) begin
        if (epoch == IM_MOVE_EPOCH - 1) moved_last[a][q] = moved[a][q];
        moved[a][q] = (rel && rq == q) || (moved[a][q] && epoch != IM_MOVE_EPOCH - 1);
        if (count[a][q] > peak[a][q]) peak[a][q] = count[a][q];
      end

      if (pool_used[a] == IM_POOL) n_pool_full++;
      begin
        int unsigned total;
        total = 0;
        for (int q = 0; q < QUEUES; q++) total += count[a][q];
        if (total == IM_DEPTH) n_bank_full++;
      end
      if (phase == PHASE_READ) prev_last[a] = 0;
    end
    epoch = (epoch == IM_MOVE_EPOCH - 1) ? 0 : epoch + 1;
  endtask

  // inputs for the next cycle
  task automatic drive_next();
    bit next_write;
    bit [CENTERS-1:0] used_links;
    next_write = phase == PHASE_READ;

    for (int a = 0; a < MOD_PORTS; a++) begin
      exp_adm[a] = 0;
      adm_vld[a]  <= 1'b0;
      cell_vld[a] <= 1'b0;

      // cell completion
      if (next_write && inflight[a].size() != 0 && beat2_at[a][0] + 1 <= cycle + 1) begin
        cell_t c;
        c = cells[inflight[a][0]];
        cell_vld[a] <= 1'b1;
        cell_keep[a] <= c.keep;
        cell_data[a*CELL_CODE_BITS+:CELL_CODE_BITS] <= c.sent;
        cell_ctl[a*CTL_CODE_BITS+:CTL_CODE_BITS] <= c.ctl;
        if (c.map_double && c.keep) fatal_exp.push_back(cycle + 3);
        if (adm_vld[a] && inflight[a].size() == 1) n_early_write++;
      end

      // header in this cycle, so adm_vld in the next
      if (cycle >= next_start[a] && since_reset >= 2 && chance(cfg_start_pct)) begin
        int unsigned q;
        int unsigned lag;
        int unsigned s;
        bit legal;
        bit rule_b;
        if (cfg_sequential) begin
          q = next_queue[a];
        end else if (hot[a].size() != 0 && (cfg_hot_only || chance(80))) begin
          q = hot[a][rnd(hot[a].size())];
        end else begin
          q = rnd(QUEUES);
        end
        lag = rnd(UPSTREAM_LAG + 1);
        if (lag > since_reset - 1) lag = since_reset - 1;
        s = cycle - lag;
        legal = seen_loc[a][lag][q] && seen_pool[a][lag][class_of(q)] &&
            loc_cap_eff() + 1 >= MARGIN;
        rule_b = seen_loc[a][lag][q] && (last_start[a][q] < int'(s) - 2);
        if (!legal && rule_b) n_rule_b++;
        legal = legal || rule_b;
        if (legal || chance(cfg_rogue_pct)) begin
          int unsigned id;
          int unsigned gap;
          id  = make_cell(a, q);
          gap = chance(cfg_stall_pct) ? 1 + rnd(3) : 0;
          adm_vld[a] <= 1'b1;
          adm_queue[a*QUEUE_W+:QUEUE_W] <= QUEUE_W'(q);
          exp_adm[a] = legal;
          inflight[a].push_back(id);
          beat2_at[a].push_back(cycle + 1 + gap);
          next_start[a] = cycle + 2 + gap;
          last_start[a][q] = cycle;
          starts[a][q]++;
          next_queue[a] = (q + 1) % QUEUES;
          n_start++;
          if (!legal) n_rogue++;
        end
      end
    end

    // grants
    used_links = '0;
    gnt_vld <= '0;
    if (next_write) begin
      for (int a = 0; a < MOD_PORTS; a++) begin
        prev_gnt[a] = 0;
        if (chance(cfg_grant_pct) && used_links != '1) begin
          int unsigned q;
          int unsigned j;
          bit found;
          found = 0;
          if (ungranted[a][sticky_queue[a]] != 0 && chance(cfg_sticky_pct)) begin
            q = sticky_queue[a];
            found = 1;
          end else if (!cfg_sticky_only) begin
            int unsigned start;
            start = rnd(QUEUES);
            for (int k = 0; k < QUEUES && !found; k++) begin
              q = (start + k) % QUEUES;
              found = ungranted[a][q] != 0;
            end
          end
          if (found) begin
            int unsigned id;
            j = rnd(CENTERS);
            while (used_links[j]) j = (j + 1) % CENTERS;
            used_links[j] = 1'b1;
            id = fifo[a][q].pop_front();
            ungranted[a][q]--;
            if (prev_gnt_queue[a] == q && last_grant_cycle[a] + 2 == cycle + 1) n_back_to_back++;
            last_grant_cycle[a] = cycle + 1;
            prev_last[a] = list_len[a][q] == 1;
            if (prev_last[a]) begin
              n_last_cell++;
              last_taken_cycle[a] = cycle + 1;
              last_taken_queue[a] = q;
            end
            list_len[a][q]--;
            gnt_vld[a] <= 1'b1;
            gnt_queue[a*QUEUE_W+:QUEUE_W] <= QUEUE_W'(q);
            gnt_link[a*CM_W+:CM_W] <= CM_W'(j);
            prev_gnt[a] = 1;
            prev_gnt_queue[a] = q;
            // a control double error read from the bank leaves the link slot empty
            if (cells[id].ctl_double) drop_exp[j].push_back(cycle + 4);
            else link_exp[j].push_back('{cycle + 4, id});
            event_exp[a].push_back('{cycle + 4, id});
            if (cells[id].data_single || cells[id].ctl_single) n_single++;
            if (cells[id].data_double) n_double++;
            if (cells[id].map_double) n_map_double++;
            if (cells[id].fields[CTL_POISON_BIT]) n_preset_poison++;
            if (cells[id].ctl_double) n_ctl_double++;
          end
        end
      end
    end
  endtask

  // expected availability of the next cycle, from the state before this
  // cycle's updates
  task automatic predict_avail();
    for (int a = 0; a < MOD_PORTS; a++) begin
      for (int q = 0; q < QUEUES; q++) exp_loc[a][q] = loc_bit(a, q);
      for (int p = 0; p < CLASSES; p++) exp_pool[a][p] = pool_bit(a, p);
    end
  endtask

  int unsigned reset_at;
  int unsigned reset_len;
  bit in_reset;

  always @(posedge clk) begin
    if (in_reset) begin
      adm_vld   <= '0;
      adm_queue <= '0;
      cell_vld  <= '0;
      cell_keep <= '0;
      gnt_vld   <= '0;
      gnt_queue <= '0;
      gnt_link  <= '0;
      if (avail_uc != '0 || avail_mc != '0 || avail_pool != '0) fail("availability set in reset");
    end else begin
      check_outputs();
      predict_avail();
      update_model();
      drive_next();
      exp_valid = 1;
      since_reset++;
    end
    cycle++;
    phase = in_reset ? PHASE_WRITE : ~phase;
  end

  task automatic do_reset(input int unsigned cycles);
    @(negedge clk);
    in_reset = 1;
    rst <= 1'b1;
    repeat (cycles) @(negedge clk);
    model_reset();
    for (int a = 0; a < MOD_PORTS; a++) begin
      exp_adm_ok[a] = 0;
      for (int h = 0; h < HISTORY; h++) begin
        seen_loc[a][h]  = '0;
        seen_pool[a][h] = '0;
      end
    end
    loc_cap <= CAP_W'(cfg_loc_cap);
    for (int p = 0; p < CLASSES; p++) class_cap[p*CAP_W+:CAP_W] <= CAP_W'(cfg_class_cap);
    pick_hot();
    rst <= 1'b0;
    in_reset = 0;
    phase = PHASE_WRITE;
  endtask

  task automatic run(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain(input int unsigned cycles);
    cfg_start_pct = 0;
    cfg_grant_pct = 100;
    run(cycles);
  endtask

  task automatic set_defaults();
    cfg_loc_cap = IM_LOC_CAP_RESET;
    cfg_class_cap = IM_CLASS_SHARE;
    cfg_hot = 6;
    cfg_start_pct = 90;
    cfg_rogue_pct = 0;
    cfg_grant_pct = 70;
    cfg_sticky_pct = 30;
    cfg_drop_pct = 3;
    cfg_err_pct = 4;
    cfg_stall_pct = 10;
    cfg_ctl_double = 0;
    cfg_sequential = 0;
    cfg_hot_only = 0;
    cfg_sticky_only = 0;
  endtask

  task automatic expect_idle(input string name);
    int unsigned left;
    left = 0;
    for (int a = 0; a < MOD_PORTS; a++) begin
      for (int q = 0; q < QUEUES; q++) left += count[a][q];
    end
    for (int j = 0; j < CENTERS; j++) left += link_exp[j].size();
    if (left != 0) fail($sformatf("%s: %0d cells or beats left after the drain", name, left));
  endtask

  int unsigned seed;
  int unsigned scale;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scale=%d", scale)) scale = 1;
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    errors = 0;
    next_id = 0;
    cycle = 0;
    in_reset = 1;
    for (int a = 0; a < MOD_PORTS; a++) begin
      last_grant_cycle[a] = 0;
      last_taken_cycle[a] = 0;
      last_taken_queue[a] = 0;
      prev_gnt_queue[a]   = 0;
    end
    set_defaults();

    // random traffic at the reset caps
    do_reset(4);
    run(1500 * scale);

    // reset in mid-traffic, then framing drops and errors
    cfg_drop_pct = 10;
    cfg_err_pct  = 10;
    do_reset(3);
    run(1000 * scale);
    drain(200);
    expect_idle("random traffic");

    // caps at their limits with rogue starts
    set_defaults();
    cfg_loc_cap   = 2;
    cfg_class_cap = 5;
    cfg_rogue_pct = 30;
    cfg_grant_pct = 25;
    do_reset(2);
    run(1500 * scale);
    drain(300);
    expect_idle("small caps");

    // pool filled with no grants, then drained
    set_defaults();
    cfg_hot = 0;
    cfg_grant_pct = 0;
    cfg_rogue_pct = 5;
    cfg_stall_pct = 0;
    do_reset(2);
    run(1400);
    cfg_grant_pct = 100;
    run(800);
    drain(1400);
    expect_idle("pool fill");

    // reserved cells only, since a location cap below K - 1 disables rule a
    set_defaults();
    cfg_loc_cap   = 0;
    cfg_rogue_pct = 10;
    do_reset(2);
    run(1000 * scale);
    drain(300);
    expect_idle("reserved only");

    // one queue per bank granted every slot, fresh addresses used up
    set_defaults();
    cfg_hot = 1;
    cfg_grant_pct = 100;
    cfg_sticky_pct = 100;
    cfg_stall_pct = 0;
    cfg_err_pct = 0;
    cfg_drop_pct = 0;
    do_reset(2);
    run(2400);
    drain(200);
    expect_idle("one queue per bank");

    // every address in use after the fresh ones ran out, then line rate
    set_defaults();
    cfg_hot = 0;
    cfg_grant_pct = 100;
    cfg_err_pct = 0;
    cfg_drop_pct = 0;
    cfg_stall_pct = 0;
    do_reset(2);
    run(1200);
    cfg_start_pct = 0;
    run(100);
    cfg_start_pct  = 100;
    cfg_grant_pct  = 0;
    cfg_rogue_pct  = 100;
    cfg_sequential = 1;
    run(1400);
    cfg_grant_pct = 100;
    run(600);
    drain(1400);
    expect_idle("full bank");

    // control-word double errors read from the bank drop the cell
    set_defaults();
    cfg_ctl_double = 1;
    cfg_err_pct = 20;
    do_reset(2);
    run(400);
    drain(200);
    expect_idle("control errors");

    // parked locations of one class held to the park cap, a ninth still at line rate
    begin
      int unsigned parked;
      int unsigned cls;
      int unsigned ninth;
      parked = (PORTS < PAUSE_PAIRS) ? PORTS : PAUSE_PAIRS;
      cls = CLASSES - 1;
      ninth = parked * CLASSES + cls;
      int unsigned alone[MOD_PORTS];
      set_defaults();
      cfg_hot_only = 1;
      cfg_sticky_only = 1;
      cfg_sticky_pct = 100;
      cfg_err_pct = 0;
      cfg_drop_pct = 0;
      cfg_stall_pct = 0;

      // the ninth location alone, for reference
      cfg_start_pct = 100;
      cfg_grant_pct = 100;
      do_reset(2);
      for (int a = 0; a < MOD_PORTS; a++) begin
        hot[a].delete();
        hot[a].push_back(ninth);
        sticky_queue[a] = ninth;
      end
      run(100);
      for (int a = 0; a < MOD_PORTS; a++) starts[a][ninth] = 0;
      run(1000);
      for (int a = 0; a < MOD_PORTS; a++) alone[a] = starts[a][ninth];
      drain(200);
      expect_idle("one location");

      cfg_start_pct = 90;
      cfg_grant_pct = 0;
      do_reset(2);
      for (int a = 0; a < MOD_PORTS; a++) begin
        hot[a].delete();
        for (int k = 0; k < parked; k++) hot[a].push_back(k * CLASSES + cls);
        sticky_queue[a] = ninth;
      end
      run(1000);
      for (int a = 0; a < MOD_PORTS; a++) begin
        for (int k = 0; k < parked; k++) begin
          int unsigned q;
          q = k * CLASSES + cls;
          if (peak[a][q] > 1 + IM_PARK_CAP || peak[a][q] + MARGIN < 1 + IM_PARK_CAP)
            fail($sformatf("bank %0d parked location %0d peaked at %0d cells", a, q, peak[a][q]));
        end
        hot[a].delete();
        hot[a].push_back(ninth);
      end
      cfg_start_pct = 100;
      cfg_grant_pct = 100;
      run(100);
      for (int a = 0; a < MOD_PORTS; a++) starts[a][ninth] = 0;
      run(1000);
      for (int a = 0; a < MOD_PORTS; a++) begin
        if (100 * starts[a][ninth] < 99 * alone[a])
          fail($sformatf("bank %0d beside %0d parked locations started %0d cells, %0d alone", a,
                         parked, starts[a][ninth], alone[a]));
      end
      cfg_sticky_only = 0;
      drain(1400);
      expect_idle("parked locations");

      // a location that releases cells may pass the park cap
      do_reset(2);
      cfg_start_pct = 100;
      cfg_grant_pct = 40;
      cfg_sticky_only = 1;
      for (int a = 0; a < MOD_PORTS; a++) begin
        hot[a].delete();
        hot[a].push_back(ninth);
        sticky_queue[a] = ninth;
      end
      run(600);
      for (int a = 0; a < MOD_PORTS; a++) begin
        if (peak[a][ninth] <= 1 + IM_PARK_CAP)
          fail($sformatf("bank %0d moving location peaked at %0d cells", a, peak[a][ninth]));
      end
      cfg_sticky_only = 0;
      drain(1400);
      expect_idle("moving location");
    end

    $display("starts %0d rogue %0d refused %0d rule_b %0d dropped %0d sent %0d", n_start, n_rogue,
             n_refused, n_rule_b, n_drop, n_sent);
    $display("back_to_back %0d last_cell %0d enq_on_last %0d enq_at_done %0d", n_back_to_back,
             n_last_cell, n_enq_on_last, n_enq_at_done);
    $display("fresh_done %0d pool_full %0d bank_full %0d", n_fresh_done, n_pool_full, n_bank_full);
    $display("single %0d double %0d ctl_double %0d map_double %0d preset_poison %0d", n_single,
             n_double, n_ctl_double, n_map_double, n_preset_poison);
    $display("early_write %0d", n_early_write);
    // Without releases every location stops at the park cap, so a small bank with
    // fewer locations than that takes to fill its pool is never full here.
    if (QUEUES * IM_PARK_CAP >= IM_POOL && (n_pool_full == 0 || n_bank_full == 0))
      fail("the pool or the bank was never full");
    if (n_refused == 0 || n_rule_b == 0 || n_back_to_back == 0 || n_last_cell == 0
        || n_enq_on_last == 0 || n_enq_at_done == 0 || n_fresh_done == 0 || n_single == 0
        || n_double == 0 || n_ctl_double == 0 || n_drop == 0
        || n_map_double == 0 || n_preset_poison == 0 || n_early_write == 0) begin
      fail("a directed case was not reached");
    end
    if (errors == 0) begin
      $display("PASS tb_flo_im_buf seed %0d", seed);
    end else begin
      $error("FAIL tb_flo_im_buf seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
