module tb_flo_cm #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS = 2,
    parameter int MODULES = 3,
    parameter int CLASSES = 2,
    parameter int CELLS = 3000,
    parameter int LOAD_PCT = 60,
    parameter int MC_PCT = 10,
    parameter int ERR_PCT = 10,
    parameter int HOLD_PCT = 20
);

  `include "flo_defs.vh"

  localparam int BANK_W = CELL_CODE_BITS + CODE_BITS;
  localparam int TIMEOUT = 400000;
  localparam int TRACK_LIMIT = 16;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [MODULES-1:0] s_link_vld;
  logic [MODULES-1:0] s_link_sop;
  logic [MODULES*LINK_BITS-1:0] s_link_data;
  logic [MODULES*CTL_CODE_BITS-1:0] s_link_ctl;
  logic [MODULES-1:0] m_link_vld;
  logic [MODULES-1:0] m_link_sop;
  logic [MODULES*LINK_BITS-1:0] m_link_data;
  logic [MODULES*CTL_CODE_BITS-1:0] m_link_ctl;
  logic [MODULES-1:0] m_ret_vld;
  logic [MODULES*MOD_W-1:0] m_ret_dst;
  logic [MODULES*RET_CI_W-1:0] m_ret_payload;
  logic [MODULES*MOD_PORTS-1:0] s_ret_vld;
  logic [MODULES*MOD_PORTS*RET_OC_W-1:0] s_ret_payload;
  logic [CAP_W-1:0] om_loc_cap;
  logic [CLASSES*CAP_W-1:0] om_class_cap;
  logic [MODULES-1:0] ecc_sbe_vld;
  logic [MODULES-1:0] ecc_dbe_vld;
  logic [MODULES*PORT_W-1:0] ecc_port;
  logic [MODULES*CLASS_W-1:0] ecc_class;
  logic [MODULES-1:0] ctl_sbe_vld;
  logic [MODULES*PORT_W-1:0] ctl_sbe_port;
  logic [MODULES*CLASS_W-1:0] ctl_sbe_class;
  logic [MODULES-1:0] drop_link;
  logic [MODULES-1:0] drop_vld;
  logic [MODULES*PORT_W-1:0] drop_port;
  logic [MODULES*CLASS_W-1:0] drop_class;
  logic idle;
  logic fatal_range;
  logic [MODULES*MOD_PORTS*CLASSES-1:0] om_loc_empty;
  logic [MODULES*MOD_PORTS-1:0] lost_ports;
  logic repaired;

  flo_cm #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .s_link_vld   (s_link_vld),
      .s_link_sop   (s_link_sop),
      .s_link_data  (s_link_data),
      .s_link_ctl   (s_link_ctl),
      .m_link_vld   (m_link_vld),
      .m_link_sop   (m_link_sop),
      .m_link_data  (m_link_data),
      .m_link_ctl   (m_link_ctl),
      .m_ret_vld    (m_ret_vld),
      .m_ret_dst    (m_ret_dst),
      .m_ret_payload(m_ret_payload),
      .s_ret_vld    (s_ret_vld),
      .s_ret_payload(s_ret_payload),
      .om_loc_cap   (om_loc_cap),
      .om_class_cap (om_class_cap),
      .ecc_sbe_vld  (ecc_sbe_vld),
      .ecc_dbe_vld  (ecc_dbe_vld),
      .ecc_port     (ecc_port),
      .ecc_class    (ecc_class),
      .ctl_sbe_vld  (ctl_sbe_vld),
      .ctl_sbe_port (ctl_sbe_port),
      .ctl_sbe_class(ctl_sbe_class),
      .s_drop       ('0),
      .om_loc_empty (om_loc_empty),
      .lost_ports   (lost_ports),
      .repaired     (repaired),
      .drop_link    (drop_link),
      .drop_vld     (drop_vld),
      .drop_port    (drop_port),
      .drop_class   (drop_class),
      .idle         (idle),
      .fatal_range  (fatal_range)
  );

  // reference Hsiao code, rows of the check matrix
  logic [511:0] rows;
  flo_secded_matrix matrix (.rows(rows));

  function automatic logic [CODE_BITS-1:0] encode(input logic [WORD_BITS-1:0] data);
    logic [CODE_BITS-1:0] code;
    code[WORD_BITS-1:0] = data;
    for (int row = 0; row < CHECK_BITS; row++) code[WORD_BITS+row] = ^(data & rows[64*row+:64]);
    return code;
  endfunction

  typedef struct {
    int id;
    int src_im;
    int src_in;
    int dest;
    bit mc;
    logic [PORTS-1:0] map;
    int cls;
    int len;
    int stamp;
    bit poison_in;
    logic [WORD_BITS-1:0] words[2*BEAT_WORDS];
    int flip_word;
    int flip_count;
    bit ctl_flip;
    bit map_flip;
    bit ctl_double;
    bit tracked;
    int start;
  } cell_t;

  // expected copies per (output o, source b, slot, class)
  cell_t expected[int][$];
  function automatic int key(int om, int src_im, int slot, int cls);
    return ((om * MODULES + src_im) * (MOD_PORTS + 1) + slot) * CLASSES + cls;
  endfunction

  int errors = 0;
  bit in_repair = 1'b0;
  int repair_latency = 0;
  int sent = 0;
  int delivered = 0;
  int copies_due = 0;
  int want_sbe = 0;
  int want_dbe = 0;
  int want_ctl_sbe = 0;
  int seen_sbe = 0;
  int seen_dbe = 0;
  int seen_ctl_sbe = 0;
  int seen_fatal = 0;
  int cycle = 0;
  int first_in = -1;
  int first_out = -1;

  task automatic fail(input string text);
    errors++;
    if (errors <= 10) $display("%0d: %s", cycle, text);
  endtask

  // upstream occupancy per bank (b, o), as the input module would count it
  int bank_used[MODULES][MODULES];

  // returns issued to each input module, waiting for their cell on the output link
  typedef struct {
    int cycle;
    int dst;
    logic [RET_CI_W-1:0] payload;
  } ret_t;
  ret_t returns[MODULES][$];

  // credit model of the output module banks, per (o, port, class, mc)
  int om_count[MODULES][MOD_PORTS][CLASSES][2];
  typedef struct {
    int due;
    int cls;
    bit mc;
  } om_ret_t;
  om_ret_t om_pending[MODULES][MOD_PORTS][$];
  bit hold[MODULES][MOD_PORTS][CLASSES];

  // the next return of a location marked here is lost on its way, and the
  // next cell into an output module marked here is dropped there with its
  // drop notice lost
  bit lose[MODULES][MOD_PORTS][CLASSES];
  bit lose_notice[MODULES];
  logic [MODULES*MOD_PORTS-1:0] lane_error = '0;
  bit notice_lost_due[MODULES];
  int lost = 0;

  wire read_cycle = dut.phase_reg == PHASE_READ;

  // cell generation
  int next_id = 0;
  function automatic cell_t make_cell(int src_im, bit allow_errors);
    cell_t fabric_cell;
    fabric_cell.id = next_id++;
    fabric_cell.src_im = src_im;
    fabric_cell.src_in = $urandom_range(0, MOD_PORTS - 1);
    fabric_cell.cls = $urandom_range(0, CLASSES - 1);
    fabric_cell.len = $urandom_range(1, MAX_PAYLOAD);
    fabric_cell.stamp = int'($urandom());
    fabric_cell.mc = ($urandom_range(0, 99) < MC_PCT);
    fabric_cell.dest = $urandom_range(0, PORTS - 1);
    fabric_cell.map = '0;
    if (fabric_cell.mc) begin
      while (fabric_cell.map == '0) begin
        for (int port = 0; port < PORTS; port++)
        fabric_cell.map[port] = ($urandom_range(0, 3) == 0);
      end
    end
    for (int index = 0; index < 2 * BEAT_WORDS; index++)
    fabric_cell.words[index] = {$urandom, $urandom};
    fabric_cell.words[1] = 64'(fabric_cell.id);
    fabric_cell.poison_in = allow_errors && ($urandom_range(0, 99) < ERR_PCT / 2);
    fabric_cell.flip_word = $urandom_range(0, 2 * BEAT_WORDS - 1);
    fabric_cell.flip_count = 0;
    fabric_cell.ctl_flip = 1'b0;
    fabric_cell.map_flip = 1'b0;
    fabric_cell.ctl_double = 1'b0;
    fabric_cell.tracked = 1'b0;
    if (allow_errors && $urandom_range(0, 99) < ERR_PCT)
      fabric_cell.flip_count = $urandom_range(1, 2);
    if (allow_errors && $urandom_range(0, 99) < ERR_PCT / 2) fabric_cell.ctl_flip = 1'b1;
    if (allow_errors && $urandom_range(0, 99) < ERR_PCT / 2) fabric_cell.map_flip = 1'b1;
    return fabric_cell;
  endfunction

  function automatic logic [WORD_BITS-1:0] ctl_word(cell_t fabric_cell, int om, bit out);
    logic [WORD_BITS-1:0] word = '0;
    word[CTL_DEST_LSB+:CTL_DEST_W] = (out && fabric_cell.mc) ? '0 : CTL_DEST_W'(fabric_cell.dest);
    word[CTL_MC_BIT] = fabric_cell.mc;
    word[CTL_CLASS_LSB+:CTL_CLASS_W] = CTL_CLASS_W'(fabric_cell.cls);
    word[CTL_SRC_IN_LSB+:CTL_SRC_IN_W] = CTL_SRC_IN_W'(fabric_cell.src_in);
    word[CTL_SRC_IM_LSB+:CTL_SRC_IM_W] = CTL_SRC_IM_W'(fabric_cell.src_im);
    word[CTL_POISON_BIT] = fabric_cell.poison_in || (out && fabric_cell.flip_count == 2);
    word[CTL_LEN_LSB+:CTL_LEN_W] = CTL_LEN_W'(fabric_cell.len);
    word[CTL_STAMP_LSB+:CTL_STAMP_W] = CTL_STAMP_W'(fabric_cell.stamp);
    return word;
  endfunction

  function automatic logic [WORD_BITS-1:0] map_slice(cell_t fabric_cell, int om);
    logic [WORD_BITS-1:0] word = '0;
    for (int port = 0; port < MOD_PORTS; port++) word[port] = fabric_cell.map[om*MOD_PORTS+port];
    return word;
  endfunction

  function automatic bit om_in_set(cell_t fabric_cell, int om);
    if (!fabric_cell.mc) return (fabric_cell.dest / MOD_PORTS) == om;
    return map_slice(fabric_cell, om) != '0;
  endfunction

  // input module models
  cell_t pending[MODULES][$];
  cell_t on_link[MODULES];
  bit second_due[MODULES];
  int generated = 0;
  bit traffic_on = 1'b0;

  task automatic drive_inputs();
    for (int src_im = 0; src_im < MODULES; src_im++) begin
      s_link_vld[src_im] = 1'b0;
      s_link_sop[src_im] = 1'b0;
      if (second_due[src_im]) begin
        cell_t fabric_cell = on_link[src_im];
        for (int index = 0; index < BEAT_WORDS; index++) begin
          logic [CODE_BITS-1:0] code = encode(fabric_cell.words[BEAT_WORDS+index]);
          if (fabric_cell.flip_word == BEAT_WORDS + index && fabric_cell.flip_count > 0)
            code[3] ^= 1'b1;
          if (fabric_cell.flip_word == BEAT_WORDS + index && fabric_cell.flip_count > 1)
            code[70] ^= 1'b1;
          s_link_data[src_im*LINK_BITS+index*CODE_BITS+:CODE_BITS] = code;
        end
        s_link_vld[src_im] = 1'b1;
        second_due[src_im] = 1'b0;
      end else if (read_cycle && pending[src_im].size() != 0) begin
        cell_t fabric_cell = pending[src_im][0];
        bit room = 1'b1;
        for (int om = 0; om < MODULES; om++) begin
          if (om_in_set(fabric_cell, om) && bank_used[src_im][om] >= CM_DEPTH) room = 1'b0;
        end
        if (room) begin
          logic [CODE_BITS-1:0] ctl_code;
          logic [CODE_BITS-1:0] map_code;
          void'(pending[src_im].pop_front());
          for (int index = 0; index < BEAT_WORDS; index++) begin
            logic [CODE_BITS-1:0] code = encode(fabric_cell.words[index]);
            if (fabric_cell.flip_word == index && fabric_cell.flip_count > 0) code[3] ^= 1'b1;
            if (fabric_cell.flip_word == index && fabric_cell.flip_count > 1) code[70] ^= 1'b1;
            s_link_data[src_im*LINK_BITS+index*CODE_BITS+:CODE_BITS] = code;
          end
          ctl_code = encode(ctl_word(fabric_cell, 0, 1'b0));
          if (fabric_cell.ctl_flip) ctl_code[CTL_STAMP_LSB+5] ^= 1'b1;
          if (fabric_cell.ctl_double) ctl_code[CTL_DEST_LSB+:2] ^= 2'b11;
          map_code = encode({{(WORD_BITS - PORTS) {1'b0}}, fabric_cell.map});
          if (fabric_cell.map_flip) map_code[WORD_BITS-1] ^= 1'b1;
          s_link_ctl[src_im*CTL_CODE_BITS+:CTL_CODE_BITS] = {map_code, ctl_code};
          s_link_vld[src_im] = 1'b1;
          s_link_sop[src_im] = 1'b1;
          on_link[src_im] = fabric_cell;
          second_due[src_im] = 1'b1;
          sent++;
          on_link[src_im].start = cycle;
          fabric_cell.start = cycle;
          if (first_in < 0) first_in = cycle;
          if (fabric_cell.map_flip) want_ctl_sbe++;
          for (int om = 0; om < MODULES && !fabric_cell.ctl_double; om++) begin
            if (om_in_set(fabric_cell, om)) begin
              int slot = fabric_cell.mc ? MOD_PORTS : fabric_cell.dest % MOD_PORTS;
              expected[key(om, src_im, slot, fabric_cell.cls)].push_back(fabric_cell);
              bank_used[src_im][om]++;
              copies_due++;
              if (fabric_cell.flip_count == 1 || fabric_cell.ctl_flip) want_sbe++;
              if (fabric_cell.flip_count == 2 && !fabric_cell.poison_in) want_dbe++;
            end
          end
        end
      end
    end
  endtask

  // output module models
  bit has_first[MODULES];
  logic [LINK_BITS-1:0] first_data[MODULES];
  logic [CTL_CODE_BITS-1:0] first_ctl[MODULES];
  int first_cycle[MODULES];

  task automatic check_cell(int om, logic [LINK_BITS-1:0] beat0, logic [LINK_BITS-1:0] beat1,
                            logic [CTL_CODE_BITS-1:0] ctl, int when);
    logic [WORD_BITS-1:0] word0 = ctl[WORD_BITS-1:0];
    int src_im = int'(word0[CTL_SRC_IM_LSB+:CTL_SRC_IM_W]);
    int cls = int'(word0[CTL_CLASS_LSB+:CTL_CLASS_W]);
    bit mc = word0[CTL_MC_BIT];
    int dest = int'(word0[CTL_DEST_LSB+:CTL_DEST_W]);
    int slot = mc ? MOD_PORTS : dest - om * MOD_PORTS;
    int index = key(om, src_im, slot, cls);
    cell_t fabric_cell;
    ret_t ret;
    if (!mc && (dest / MOD_PORTS) != om) begin
      fail($sformatf("output %0d got a fabric_cell for port %0d", om, dest));
      return;
    end
    if (!expected.exists(index) || expected[index].size() == 0) begin
      fail($sformatf(
           "output %0d: unexpected fabric_cell from %0d slot %0d class %0d", om, src_im, slot, cls
           ));
      return;
    end
    fabric_cell = expected[index].pop_front();
    delivered++;
    copies_due--;
    if (first_out < 0) first_out = when;
    if (fabric_cell.tracked && in_repair && when - fabric_cell.start > repair_latency)
      repair_latency = when - fabric_cell.start;
    if (fabric_cell.tracked && when - fabric_cell.start > TRACK_LIMIT) begin
      fail($sformatf(
           "cell %0d for port %0d class %0d took %0d cycles",
           fabric_cell.id,
           fabric_cell.dest,
           fabric_cell.cls,
           when - fabric_cell.start
           ));
    end
    if (ctl[CODE_BITS-1:0] !== encode(ctl_word(fabric_cell, om, 1'b1))) begin
      fail($sformatf("fabric_cell %0d: control word %h", fabric_cell.id, ctl[CODE_BITS-1:0]));
    end
    if (ctl[CODE_BITS+:CODE_BITS] !== encode(
            fabric_cell.mc ? map_slice(fabric_cell, om) : '0
        )) begin
      fail($sformatf("fabric_cell %0d: map word", fabric_cell.id));
    end
    for (int word = 0; word < 2 * BEAT_WORDS; word++) begin
      logic [CODE_BITS-1:0] got = word < BEAT_WORDS ? beat0[word*CODE_BITS+:CODE_BITS] :
          beat1[(word-BEAT_WORDS)*CODE_BITS+:CODE_BITS];
      bit double_here = fabric_cell.flip_count == 2 && fabric_cell.flip_word == word;
      if (!double_here && got !== encode(fabric_cell.words[word])) begin
        fail($sformatf("fabric_cell %0d: word %0d", fabric_cell.id, word));
      end
    end

    // the return for this copy left two cycles before the first beat
    if (returns[om].size() == 0) begin
      fail($sformatf("fabric_cell %0d: no return", fabric_cell.id));
    end else begin
      ret = returns[om].pop_front();
      if (ret.dst != src_im || ret.cycle + 2 != when ||
          ret.payload[RET_CI_MC_BIT] != fabric_cell.mc ||
          int'(ret.payload[RET_CI_CLASS_LSB+:CLASS_W]) != fabric_cell.cls ||
          int'(ret.payload[RET_CI_SRC_IN_LSB+:IN_W]) != fabric_cell.src_in ||
          (!fabric_cell.mc && int'(ret.payload[RET_CI_DEST_LSB+:6]) != fabric_cell.dest)) begin
        fail($sformatf(
             "fabric_cell %0d: return %h to %0d at %0d",
             fabric_cell.id,
             ret.payload,
             ret.dst,
             ret.cycle
             ));
      end
      bank_used[src_im][om]--;
    end

    // charge the output module's locations and schedule their returns
    if (lose_notice[om]) begin
      lose_notice[om] = 1'b0;
      notice_lost_due[om] = 1'b1;
      lost++;
      return;
    end
    for (int port = 0; port < MOD_PORTS; port++) begin
      bit member = fabric_cell.mc ? fabric_cell.map[om*MOD_PORTS+port] : (port == slot);
      if (member) begin
        om_ret_t item;
        om_count[om][port][cls][mc]++;
        item.due = when + $urandom_range(4, 24);
        item.cls = cls;
        item.mc  = mc;
        om_pending[om][port].push_back(item);
      end
    end
    check_om_credit(om);
  endtask

  task automatic check_om_credit(int om);
    for (int port = 0; port < MOD_PORTS; port++) begin
      int pool = 0;
      for (int cls = 0; cls < CLASSES; cls++) begin
        int class_pool = 0;
        for (int mc = 0; mc < 2; mc++) begin
          int count = om_count[om][port][cls][mc];
          if (count > 1 + OM_LOC_CAP_RESET)
            fail($sformatf("om %0d port %0d: location over cap", om, port));
          if (count > 1) class_pool += count - 1;
        end
        if (class_pool > OM_CLASS_SHARE)
          fail($sformatf("om %0d port %0d: class %0d over cap", om, port, cls));
        pool += class_pool;
      end
      if (pool > OM_POOL) fail($sformatf("om %0d port %0d: pool over", om, port));
    end
  endtask

  // one return per port and slot, the oldest due one of a class not held
  task automatic drive_returns();
    s_ret_vld  = '0;
    lost_ports = lane_error;
    lane_error = '0;
    for (int om = 0; om < MODULES; om++) begin
      if (notice_lost_due[om]) lost_ports[om*MOD_PORTS+:MOD_PORTS] = '1;
      notice_lost_due[om] = 1'b0;
    end
    if (!read_cycle) return;
    for (int om = 0; om < MODULES; om++) begin
      for (int port = 0; port < MOD_PORTS; port++) begin
        for (int index = 0; index < om_pending[om][port].size(); index++) begin
          om_ret_t item = om_pending[om][port][index];
          if (item.due <= cycle && !hold[om][port][item.cls]) begin
            om_pending[om][port].delete(index);
            if (lose[om][port][item.cls]) begin
              lose[om][port][item.cls] = 1'b0;
              om_count[om][port][item.cls][item.mc]--;
              lost_ports[om*MOD_PORTS+port] = 1'b1;
              lost++;
              break;
            end
            s_ret_vld[om*MOD_PORTS+port] = 1'b1;
            s_ret_payload[(om*MOD_PORTS+port)*RET_OC_W+:RET_OC_W] = '0;
            s_ret_payload[(om*MOD_PORTS+port)*RET_OC_W+RET_OC_MC_BIT] = item.mc;
            s_ret_payload[(om*MOD_PORTS+port)*RET_OC_W+RET_OC_CLASS_LSB+:2] = 2'(item.cls);
            om_count[om][port][item.cls][item.mc]--;
            break;
          end
        end
      end
    end
  endtask

  // the output module holds a location's cells from arrival to return
  task automatic drive_loc_empty();
    for (int om = 0; om < MODULES; om++)
      for (int port = 0; port < MOD_PORTS; port++)
        for (int cls = 0; cls < CLASSES; cls++)
          om_loc_empty[(om*MOD_PORTS+port)*CLASSES+cls] =
        om_count[om][port][cls][0] == 0 && om_count[om][port][cls][1] == 0;
  endtask

  function automatic cell_t unicast_cell(int src_im, int dest, int cls, bit tracked);
    cell_t fabric_cell = make_cell(src_im, 1'b0);
    fabric_cell.mc = 1'b0;
    fabric_cell.dest = dest;
    fabric_cell.cls = cls;
    fabric_cell.tracked = tracked;
    return fabric_cell;
  endfunction

  // one tracked class-0 cell into each output module, from a source of its
  // own, to a port other than the one under test
  int probe_turn = 0;
  task automatic class0_probe(int skip_port, int skip_om = -1);
    for (int om = 0; om < MODULES; om++) begin
      int dest = om * MOD_PORTS + (om + probe_turn) % MOD_PORTS;
      if (dest == skip_port) dest = om * MOD_PORTS + (om + probe_turn + 1) % MOD_PORTS;
      if (om != skip_om && dest != skip_port)
        pending[om].push_back(unicast_cell(om, dest, 0, 1'b1));
    end
    probe_turn++;
  endtask


  // outputs are sampled at the falling edge, before the inputs are driven
  task automatic sample_outputs();
    begin
      cycle++;
      for (int om = 0; om < MODULES; om++) begin
        if (m_ret_vld[om]) begin
          ret_t ret;
          ret.cycle = cycle;
          ret.dst = int'(m_ret_dst[om*MOD_W+:MOD_W]);
          ret.payload = m_ret_payload[om*RET_CI_W+:RET_CI_W];
          returns[om].push_back(ret);
        end
        if (ecc_sbe_vld[om]) seen_sbe++;
        if (ecc_dbe_vld[om]) seen_dbe++;
        if (m_link_vld[om] && m_link_sop[om]) begin
          if (has_first[om]) fail($sformatf("output %0d: first beat twice", om));
          has_first[om]   = 1'b1;
          first_data[om]  = m_link_data[om*LINK_BITS+:LINK_BITS];
          first_ctl[om]   = m_link_ctl[om*CTL_CODE_BITS+:CTL_CODE_BITS];
          first_cycle[om] = cycle;
        end else if (m_link_vld[om]) begin
          if (!has_first[om] || first_cycle[om] + 1 != cycle) begin
            fail($sformatf("output %0d: second beat alone", om));
          end else begin
            check_cell(om, first_data[om], m_link_data[om*LINK_BITS+:LINK_BITS], first_ctl[om],
                       first_cycle[om]);
          end
          has_first[om] = 1'b0;
        end else if (has_first[om]) begin
          fail($sformatf("output %0d: missing second beat", om));
          has_first[om] = 1'b0;
        end
      end
      for (int src_im = 0; src_im < MODULES; src_im++) if (ctl_sbe_vld[src_im]) seen_ctl_sbe++;
      if (|drop_link) seen_fatal++;
      if (fatal_range) fail("credit counter out of range");
    end
  endtask

  task automatic offer_traffic(bit allow_errors);
    for (int src_im = 0; src_im < MODULES; src_im++) begin
      if ($urandom_range(0, 99) < LOAD_PCT && pending[src_im].size() < 4) begin
        pending[src_im].push_back(make_cell(src_im, allow_errors));
        generated++;
      end
    end
  endtask

  // forget everything in flight, as a reset of the whole fabric would
  task automatic clear_models();
    expected.delete();
    copies_due = 0;
    for (int src_im = 0; src_im < MODULES; src_im++) begin
      pending[src_im].delete();
      second_due[src_im] = 1'b0;
      for (int om = 0; om < MODULES; om++) bank_used[src_im][om] = 0;
    end
    for (int om = 0; om < MODULES; om++) begin
      returns[om].delete();
      has_first[om] = 1'b0;
      for (int port = 0; port < MOD_PORTS; port++) begin
        om_pending[om][port].delete();
        for (int cls = 0; cls < CLASSES; cls++) begin
          om_count[om][port][cls][0] = 0;
          om_count[om][port][cls][1] = 0;
        end
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    sample_outputs();
    drive_inputs();
    drive_returns();
    drive_loc_empty();
  endtask

  // pending OM locations of output 0 seen since the last call
  logic [MOD_PORTS*CLASSES-1:0] pending_seen;
  logic [MODULES-1:0] om_repairing;
  for (genvar om = 0; om < MODULES; om++) begin : g_repairing
    assign om_repairing[om] = dut.g_out[om].u_sched.pending_reg != '0;
  end
  task automatic watch_repair();
    step();
    pending_seen |= dut.g_out[0].u_sched.pending_reg;
    if (om_repairing[MODULES-1:1] != '0) fail("repair of an output not named by a loss");
  endtask

  // An idle return lane with an uncorrectable error names its port right
  // after a cell of that port was picked, at each offset from the pick. The
  // cell is still on the link, and the settling window must wait for it and
  // for its return, or the count would be cleared under it and then go below
  // zero.
  task automatic repair_in_flight();
    int cls = CLASSES - 1;
    int waited;
    for (int offset = 0; offset < 8; offset++) begin
      repeat (40) step();
      pending[0].push_back(unicast_cell(0, 0, cls, 1'b0));
      waited = 0;
      while (!(dut.g_out[0].u_sched.pick_vld && dut.g_out[0].u_sched.pick_slot == 0) && waited < 200)
      begin
        step();
        waited++;
      end
      repeat (offset) step();
      lane_error[0] = 1'b1;
      repeat (200) step();
      if (copies_due != 0) fail($sformatf("loss %0d cycles after a pick: copies held", offset));
      if (dut.g_out[0].u_sched.pending_reg != '0)
        fail($sformatf("loss %0d cycles after a pick: location not repaired", offset));
    end
    repeat (100) step();
    if (dut.g_out[0].u_sched.uc_count_reg != '0 || dut.g_out[0].u_sched.pool_used_reg != '0)
      fail("loss after a pick: output 0 counts not zero");
  endtask

  // At OM_LOC_CAP 0 a lost return leaves a location at its reserved cell for
  // good. The CM repairs the port that the lost lane names, at once and in
  // service, and class 0 elsewhere keeps its latency meanwhile.
  task automatic repair_cap_zero();
    int cls = CLASSES - 1;
    int begun;
    om_loc_cap = '0;
    repeat (20) step();
    lose[0][0][cls] = 1'b1;
    in_repair = 1'b1;
    repair_latency = 0;
    pending_seen = '0;
    for (int index = 0; index < 4; index++) pending[0].push_back(unicast_cell(0, 0, cls, 1'b0));
    begun = cycle;
    // probes far enough apart for a location that holds one cell in its OM
    while ((copies_due != 0 || lost != 1 || !repaired) && cycle < begun + 600) begin
      watch_repair();
      if (cycle - begun < 160 && (cycle - begun) % 32 == 0) class0_probe(0);
    end
    in_repair = 1'b0;
    $display("RESULT cm_repair cap0 delivered=%0d class0_latency_max=%0d limit=%0d", cycle - begun,
             repair_latency, TRACK_LIMIT);
    if (lost != 1) fail($sformatf("cap 0: %0d returns lost, want 1", lost));
    if (copies_due != 0) fail($sformatf("cap 0: %0d copies held after the repair", copies_due));
    if (pending_seen != {{(MOD_PORTS - 1) * CLASSES{1'b0}}, {CLASSES{1'b1}}}) begin
      fail($sformatf("cap 0: locations %h repaired, want the classes of port 0", pending_seen));
    end
    repeat (100) step();
    if (dut.g_out[0].u_sched.uc_count_reg != '0 || dut.g_out[0].u_sched.pool_used_reg != '0)
      fail("cap 0: output 0 counts not zero after the repair");
    om_loc_cap = CAP_W'(OM_LOC_CAP_RESET);
    repeat (20) step();
  endtask

  // A paused pair fills its class share of the OM bank. A lost return of
  // another port is repaired while the pause lasts. A lost drop notice names
  // every port of the output, and then only the paused location waits for
  // the end of the pause.
  task automatic repair_paused_pair();
    int cls = CLASSES - 1;
    int begun;
    int held;
    hold[0][1][cls] = 1'b1;
    for (int index = 0; index < OM_LOC_CAP_RESET + 4; index++)
      pending[0].push_back(unicast_cell(0, 1, cls, 1'b0));
    repeat (200) step();
    held = copies_due;
    in_repair = 1'b1;
    repair_latency = 0;

    // lost return of port 0
    lose[0][0][cls] = 1'b1;
    for (int index = 0; index < 4; index++) pending[1].push_back(unicast_cell(1, 0, cls, 1'b0));
    begun = cycle;
    repeat (300) begin
      watch_repair();
      if ((cycle - begun) % 16 == 0) class0_probe(0);
    end
    if (lost != 2) fail($sformatf("paused pair: %0d returns lost, want 2", lost));
    if (!repaired || copies_due != held) begin
      fail($sformatf(
           "paused pair: lost return not repaired, %0d copies held, want %0d", copies_due, held));
    end

    // lost drop notice of a cell to port 0
    lose_notice[0] = 1'b1;
    pending[1].push_back(unicast_cell(1, 0, cls, 1'b0));
    repeat (100) begin
      watch_repair();
      if ((cycle - begun) % 16 == 0) class0_probe(-1, 0);
    end
    for (int index = 0; index < 3; index++) pending[1].push_back(unicast_cell(1, 0, cls, 1'b0));
    repeat (200) begin
      watch_repair();
      if ((cycle - begun) % 16 == 0) class0_probe(-1, 0);
    end
    if (lost != 3) fail($sformatf("paused pair: %0d losses, want 3", lost));
    if (repaired) fail("paused pair: repair done while the pause lasts");
    if (dut.g_out[0].u_sched.pending_reg != 1 << (1 * CLASSES + cls)) begin
      fail($sformatf(
           "paused pair: locations %h under repair, want only the paused one",
           dut.g_out[0].u_sched.pending_reg
           ));
    end
    if (copies_due != held) begin
      fail($sformatf("paused pair: %0d copies held, want %0d", copies_due, held));
    end
    in_repair = 1'b0;
    $display("RESULT cm_repair paused_pair class0_latency_max=%0d limit=%0d", repair_latency,
             TRACK_LIMIT);
    hold[0][1][cls] = 1'b0;
    begun = cycle;
    while (!repaired && cycle < begun + 400) step();
    $display("RESULT cm_repair paused_pair repaired_after_pause=%0d", cycle - begun);
    if (!repaired) fail("paused pair: repair not done after the pause");
    while (copies_due != 0 && cycle < begun + 2000) step();
    if (copies_due != 0) fail($sformatf("paused pair: %0d copies left", copies_due));
    repeat (100) step();
    if (dut.g_out[0].u_sched.uc_count_reg != '0 || dut.g_out[0].u_sched.pool_used_reg != '0)
      fail("paused pair: output 0 counts not zero after the repair");
  endtask

  initial begin
    int seed;
    s_link_vld = '0;
    s_link_sop = '0;
    s_link_data = '0;
    s_link_ctl = '0;
    s_ret_vld = '0;
    s_ret_payload = '0;
    om_loc_empty = '1;
    lost_ports = '0;
    om_loc_cap = CAP_W'(OM_LOC_CAP_RESET);
    for (int cls = 0; cls < CLASSES; cls++) om_class_cap[cls*CAP_W+:CAP_W] = CAP_W'(OM_CLASS_SHARE);
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // zero-load latency of one unicast cell
    @(negedge clk);
    pending[0].push_back(make_cell(0, 1'b0));
    pending[0][0].mc = 1'b0;
    while (copies_due != 0 || sent == 0) begin
      step();
    end
    $display("zero-load latency: first beat in at %0d, out at %0d, %0d cycles", first_in,
             first_out, first_out - first_in);
    if (first_out - first_in > 7) fail("zero-load latency above 7 cycles");

    // random traffic with errors and withheld output credits
    while (generated < CELLS || copies_due != 0 || sent < generated + 1) begin
      @(negedge clk);
      sample_outputs();
      if (read_cycle && generated < CELLS) offer_traffic(1'b1);
      if (cycle % 500 == 0) begin
        for (int om = 0; om < MODULES; om++)
        for (int port = 0; port < MOD_PORTS; port++)
        for (int cls = 0; cls < CLASSES; cls++)
        hold[om][port][cls] = generated < CELLS && ($urandom_range(0, 99) < HOLD_PCT);
      end
      drive_inputs();
      drive_returns();
      drive_loc_empty();
      if (cycle > TIMEOUT) begin
        fail($sformatf("timeout with %0d copies outstanding", copies_due));
        break;
      end
    end

    // let the last returns reach the scheduler
    for (int om = 0; om < MODULES; om++)
    for (int port = 0; port < MOD_PORTS; port++)
    for (int cls = 0; cls < CLASSES; cls++) hold[om][port][cls] = 1'b0;
    repeat (200) begin
      step();
    end
    if (dut.g_out[0].u_sched.uc_count_reg != '0 || dut.g_out[0].u_sched.pool_used_reg != '0) begin
      fail("output 0 credit counts not back to zero");
    end

    if (seen_fatal != 0) fail($sformatf("%0d drop notices", seen_fatal));

    // a location without output credit holds back no other location
    hold[0][0][CLASSES-1] = 1'b1;
    for (int index = 0; index < 3 * OM_LOC_CAP_RESET; index++) begin
      automatic cell_t blocked = make_cell(0, 1'b0);
      blocked.mc   = 1'b0;
      blocked.dest = 0;
      blocked.cls  = CLASSES - 1;
      pending[0].push_back(blocked);
    end
    repeat (200) step();
    for (int index = 0; index < 40; index++) begin
      automatic int src_im = index % MODULES;
      automatic cell_t other = make_cell(src_im, 1'b0);
      other.mc = 1'b0;
      other.dest = (index % 3 == 0) ? 0 : 1;
      other.cls = (other.dest == 0) ? 0 : CLASSES - 1;
      other.tracked = 1'b1;
      pending[src_im].push_back(other);
      repeat (8) step();
    end
    repeat (100) step();
    if (copies_due != 3 * OM_LOC_CAP_RESET - 1 - OM_LOC_CAP_RESET) begin
      fail($sformatf(
           "%0d copies held behind the blocked location, want %0d",
           copies_due,
           2 * OM_LOC_CAP_RESET - 1
           ));
    end
    hold[0][0][CLASSES-1] = 1'b0;
    while (copies_due != 0 && cycle < TIMEOUT) step();

    // a double error in the control word drops the cell with one drop notice
    pending[0].push_back(make_cell(0, 1'b0));
    pending[0][0].ctl_double = 1'b1;
    repeat (40) begin
      step();
    end
    if (seen_fatal != 1) fail($sformatf("drop notices %0d, want 1", seen_fatal));

    repair_in_flight();
    repair_cap_zero();
    repair_paused_pair();

    if (seen_sbe != want_sbe) fail($sformatf("single errors %0d, want %0d", seen_sbe, want_sbe));
    if (seen_dbe != want_dbe) fail($sformatf("double errors %0d, want %0d", seen_dbe, want_dbe));
    if (seen_ctl_sbe != want_ctl_sbe) begin
      fail($sformatf("bitmap single errors %0d, want %0d", seen_ctl_sbe, want_ctl_sbe));
    end

    // reset in mid-traffic, then traffic again from a clean start
    repeat (300) begin
      @(negedge clk);
      sample_outputs();
      if (read_cycle) offer_traffic(1'b0);
      drive_inputs();
      drive_returns();
      drive_loc_empty();
    end
    rst = 1'b1;
    s_link_vld = '0;
    s_ret_vld = '0;
    clear_models();
    repeat (3) @(negedge clk);
    rst = 1'b0;
    for (int index = 0; index < CELLS / 4 || copies_due != 0; index++) begin
      @(negedge clk);
      sample_outputs();
      if (read_cycle && index < CELLS / 4) offer_traffic(1'b0);
      drive_inputs();
      drive_returns();
      drive_loc_empty();
      if (index > TIMEOUT) begin
        fail($sformatf("timeout after reset with %0d copies outstanding", copies_due));
        break;
      end
    end
    repeat (100) step();
    for (int om = 0; om < MODULES; om++) begin
      for (int port = 0; port < MOD_PORTS; port++) begin
        if (om_pending[om][port].size() != 0) fail("output returns left after reset");
      end
    end
    if (dut.g_out[0].u_sched.uc_count_reg != '0 || dut.g_out[0].u_sched.mc_count_reg != '0) begin
      fail("output 0 credit counts not back to zero after reset");
    end

    $display(
        "flo_cm: %0d cells sent, %0d copies delivered, %0d single and %0d double errors, %0d errors",
        sent, delivered, seen_sbe, seen_dbe, errors);
    if (errors != 0) $error("flo_cm smoke test failed");
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    $finish;
  end

endmodule
