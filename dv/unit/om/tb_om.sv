module tb_om #(
    parameter int MOD_PORTS    = 8,
    parameter int CENTERS      = 8,
    parameter int MODULES      = 8,
    parameter int CLASSES      = 4,
    parameter int MODULE_INDEX = 2
);

  `include "flo_defs.vh"

  localparam int LEN_W = HDR_LEN_W;
  localparam int LOC_CAP = OM_LOC_CAP_RESET;
  localparam int CLASS_CAP = OM_CLASS_SHARE;
  localparam int RET_DELAY = 1;
  localparam int RD_DELAY = 3;

  class Cell;
    int id;
    int center;
    int port_map;
    int class_id;
    bit mc;
    int len;
    int stamp;
    int src;
    bit poison_in;
    bit data_double;
    bit data_single;
    bit ctl_single;
    bit ctl_double;
    longint write_cycle;
    logic [CELL_BITS-1:0] data;
  endclass

  class Deq;
    longint cycle;
    int class_id;
    bit drop;
    int head_len;
    Cell item;
  endclass

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic [CENTERS-1:0] s_link_vld;
  logic [CENTERS-1:0] s_link_sop;
  logic [CENTERS*LINK_BITS-1:0] s_link_data;
  logic [CENTERS*CTL_CODE_BITS-1:0] s_link_ctl;
  wire [MOD_PORTS*CLASSES-1:0] head_vld;
  wire [MOD_PORTS*CLASSES*LEN_W-1:0] head_len;
  logic [MOD_PORTS-1:0] deq_vld;
  logic [MOD_PORTS*CLASS_W-1:0] deq_class;
  logic [MOD_PORTS-1:0] deq_drop;
  wire [MOD_PORTS-1:0] rd_vld;
  wire [MOD_PORTS*CELL_BITS-1:0] rd_data;
  wire [MOD_PORTS-1:0] rd_poison;
  wire [MOD_PORTS*CLASS_W-1:0] rd_class;
  wire [MOD_PORTS*STAMP_W-1:0] rd_stamp;
  wire [MOD_PORTS*PORT_W-1:0] rd_src;
  wire [MOD_PORTS*LEN_W-1:0] rd_len;
  wire [MOD_PORTS-1:0] m_ret_vld;
  wire [MOD_PORTS*CM_W-1:0] m_ret_dst;
  wire [MOD_PORTS*RET_OC_W-1:0] m_ret_payload;
  wire [CENTERS-1:0] link_sbe_vld;
  wire [CENTERS*PORT_W-1:0] link_sbe_src;
  wire [CENTERS*CLASS_W-1:0] link_sbe_class;
  wire [MOD_PORTS-1:0] ecc_sbe_vld;
  wire [MOD_PORTS-1:0] ecc_dbe_vld;
  wire fatal_ctl_double;
  wire fatal_count_range;
  wire fatal_tag_overflow;
  wire [CENTERS*MOD_PORTS*CLASSES-1:0] loc_empty;

  wire [511:0] matrix_rows;

  always #5 clk = ~clk;

  flo_secded_matrix matrix (.rows(matrix_rows));

  flo_om #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .module_id         (MOD_W'(MODULE_INDEX)),
      .s_link_vld        (s_link_vld),
      .s_link_sop        (s_link_sop),
      .s_link_data       (s_link_data),
      .s_link_ctl        (s_link_ctl),
      .head_vld          (head_vld),
      .head_len          (head_len),
      .deq_vld           (deq_vld),
      .deq_class         (deq_class),
      .deq_drop          (deq_drop),
      .rd_vld            (rd_vld),
      .rd_data           (rd_data),
      .rd_poison         (rd_poison),
      .rd_class          (rd_class),
      .rd_stamp          (rd_stamp),
      .rd_src            (rd_src),
      .rd_len            (rd_len),
      .m_ret_vld         (m_ret_vld),
      .m_ret_dst         (m_ret_dst),
      .m_ret_payload     (m_ret_payload),
      .link_sbe_vld      (link_sbe_vld),
      .link_sbe_src      (link_sbe_src),
      .link_sbe_class    (link_sbe_class),
      .ecc_sbe_vld       (ecc_sbe_vld),
      .ecc_dbe_vld       (ecc_dbe_vld),
      .fatal_ctl_double  (fatal_ctl_double),
      .loc_empty         (loc_empty),
      .fatal_count_range (fatal_count_range),
      .fatal_tag_overflow(fatal_tag_overflow)
  );

  // model state
  Cell waiting[MOD_PORTS][CLASSES][$];
  Deq pending_ret[MOD_PORTS][$];
  Deq pending_rd[MOD_PORTS][$];
  int held[CENTERS][MOD_PORTS][CLASSES][2];
  bit none_held_reg[CENTERS][MOD_PORTS][CLASSES];
  int loc_checks = 0;
  int sent_beat1[CENTERS];
  Cell on_link[CENTERS];
  longint link_beat1_cycle[CENTERS];

  longint cycle = 0;
  bit phase_write = 1'b1;
  int next_id = 1;
  int errors = 0;
  int checks = 0;
  int cells_sent = 0;
  int cells_read = 0;
  int cells_dropped = 0;
  int sbe_seen = 0;
  int dbe_seen = 0;
  int link_sbe_seen = 0;
  int fatal_ctl_seen = 0;
  int expect_link_sbe[CENTERS];
  int expect_fatal_ctl = 0;
  int max_tag_fill = 0;

  // traffic knobs, changed by the test sequence
  real send_rate = 0.0;
  real deq_rate = 0.0;
  real drop_rate = 0.0;
  real mc_rate = 0.0;
  real single_rate = 0.0;
  real double_rate = 0.0;
  real poison_rate = 0.0;
  real ctl_single_rate = 0.0;
  real ctl_double_rate = 0.0;
  int hot_port = -1;
  int hot_class = -1;
  bit beat0_in_write = 1'b0;
  bit [MOD_PORTS-1:0] port_stall = '0;
  int send_budget = -1;
  longint probe_send = -1;
  int latency_head = -1;
  int latency_rd = -1;

  function automatic real uniform();
    return real'($urandom() % 1000000) / 1000000.0;
  endfunction

  function automatic logic [CODE_BITS-1:0] encode(input logic [WORD_BITS-1:0] data);
    logic [CODE_BITS-1:0] code;
    code[WORD_BITS-1:0] = data;
    for (int row = 0; row < CHECK_BITS; row++) begin
      code[WORD_BITS+row] = ^(data & matrix_rows[64*row+:64]);
    end
    return code;
  endfunction

  function automatic void error(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) error(text);
  endfunction

  function automatic int pool_use(input int center, input int port, input int class_id);
    int used = 0;
    for (int kind = 0; kind < 2; kind++) begin
      if (held[center][port][class_id][kind] > 1) used += held[center][port][class_id][kind] - 1;
    end
    return used;
  endfunction

  function automatic int bank_pool_use(input int center, input int port);
    int used = 0;
    for (int class_id = 0; class_id < CLASSES; class_id++) used += pool_use(center, port, class_id);
    return used;
  endfunction

  // the credit rule of the center module for one location
  function automatic bit has_room(input int center, input int port, input int class_id,
                                  input int kind);
    int count = held[center][port][class_id][kind];
    if (count == 0) return 1'b1;
    return (count < 1 + LOC_CAP) && (pool_use(
        center, port, class_id
    ) < CLASS_CAP) && (bank_pool_use(
        center, port
    ) < OM_POOL);
  endfunction

  function automatic Cell make_cell(input int center);
    Cell item = new();
    int  port;
    item.id = next_id++;
    item.center = center;
    item.class_id = (hot_class >= 0) ? hot_class : int'($urandom() % CLASSES);
    item.mc = uniform() < mc_rate;
    if (item.mc && hot_port >= 0) begin
      item.port_map = 1 << hot_port;
    end else if (item.mc) begin
      item.port_map = int'($urandom() % (1 << MOD_PORTS));
      if (item.port_map == 0) item.port_map = 1;
    end else begin
      port = (hot_port >= 0) ? hot_port : int'($urandom() % MOD_PORTS);
      item.port_map = 1 << port;
    end
    item.len = 1 + int'($urandom() % MAX_PAYLOAD);
    item.stamp = int'($urandom());
    item.src = int'($urandom() % PORTS);
    item.poison_in = uniform() < poison_rate;
    item.data_single = uniform() < single_rate;
    item.data_double = !item.data_single && (uniform() < double_rate);
    item.ctl_single = uniform() < ctl_single_rate;
    item.ctl_double = !item.ctl_single && (uniform() < ctl_double_rate);
    for (int word = 0; word < 2 * BEAT_WORDS; word++) begin
      item.data[word*WORD_BITS+:WORD_BITS] = {$urandom(), $urandom()};
    end
    item.data[WORD_BITS+:32] = item.id;
    return item;
  endfunction

  function automatic bit cell_fits(input Cell item);
    for (int port = 0; port < MOD_PORTS; port++) begin
      if (item.port_map[port] && !has_room(item.center, port, item.class_id, int'(item.mc)))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [WORD_BITS-1:0] control_word(input Cell item);
    logic [WORD_BITS-1:0] word = '0;
    int dest = MODULE_INDEX * MOD_PORTS;
    for (int port = 0; port < MOD_PORTS; port++) begin
      if (item.port_map[port]) begin
        dest = MODULE_INDEX * MOD_PORTS + port;
        break;
      end
    end
    word[CTL_DEST_LSB+:CTL_DEST_W] = item.mc ? '0 : dest[CTL_DEST_W-1:0];
    word[CTL_MC_BIT] = item.mc;
    word[CTL_CLASS_LSB+:CTL_CLASS_W] = item.class_id[CTL_CLASS_W-1:0];
    word[CTL_SRC_IN_LSB+:CTL_SRC_IN_W] = 3'(item.src % MOD_PORTS);
    word[CTL_SRC_IM_LSB+:CTL_SRC_IM_W] = 3'(item.src / MOD_PORTS);
    word[CTL_POISON_BIT] = item.poison_in;
    word[CTL_LEN_LSB+:CTL_LEN_W] = item.len[CTL_LEN_W-1:0];
    word[CTL_STAMP_LSB+:CTL_STAMP_W] = item.stamp[CTL_STAMP_W-1:0];
    return word;
  endfunction

  // one beat of a cell with its injected errors
  function automatic logic [LINK_BITS-1:0] beat_code(input Cell item, input int beat);
    logic [LINK_BITS-1:0] code;
    for (int word = 0; word < BEAT_WORDS; word++) begin
      code[word*CODE_BITS+:CODE_BITS] =
          encode(item.data[(beat*BEAT_WORDS+word)*WORD_BITS+:WORD_BITS]);
    end
    if (beat == 1 && item.data_single) code[(item.id%(BEAT_WORDS*CODE_BITS))] ^= 1'b1;
    if (beat == 1 && item.data_double) begin
      code[3*CODE_BITS+5] ^= 1'b1;
      code[3*CODE_BITS+40] ^= 1'b1;
    end
    return code;
  endfunction

  function automatic logic [CTL_CODE_BITS-1:0] control_code(input Cell item);
    logic [CTL_CODE_BITS-1:0] code;
    logic [WORD_BITS-1:0] map_word = '0;
    map_word[MOD_PORTS-1:0] = item.mc ? item.port_map[MOD_PORTS-1:0] : '0;
    code = {encode(map_word), encode(control_word(item))};
    if (item.ctl_single) code[item.id%CTL_CODE_BITS] ^= 1'b1;
    if (item.ctl_double) begin
      code[CTL_CLASS_LSB] ^= 1'b1;
      code[CTL_LEN_LSB+2] ^= 1'b1;
    end
    return code;
  endfunction

  function automatic void charge(input Cell item, input int delta);
    for (int port = 0; port < MOD_PORTS; port++) begin
      if (item.port_map[port]) held[item.center][port][item.class_id][int'(item.mc)] += delta;
    end
  endfunction

  function automatic void clear_model();
    for (int port = 0; port < MOD_PORTS; port++) begin
      for (int class_id = 0; class_id < CLASSES; class_id++) waiting[port][class_id].delete();
      pending_ret[port].delete();
      pending_rd[port].delete();
    end
    for (int center = 0; center < CENTERS; center++) begin
      on_link[center] = null;
      sent_beat1[center] = 0;
      expect_link_sbe[center] = 0;
      for (int port = 0; port < MOD_PORTS; port++) begin
        for (int class_id = 0; class_id < CLASSES; class_id++) begin
          held[center][port][class_id][0] = 0;
          held[center][port][class_id][1] = 0;
        end
      end
    end
    expect_fatal_ctl = 0;
  endfunction

  function automatic int queued_cells();
    int total = 0;
    for (int port = 0; port < MOD_PORTS; port++) begin
      for (int class_id = 0; class_id < CLASSES; class_id++)
      total += waiting[port][class_id].size();
      total += pending_ret[port].size() + pending_rd[port].size();
    end
    for (int center = 0; center < CENTERS; center++) if (on_link[center] != null) total++;
    return total;
  endfunction

  // outputs of this cycle against the model
  task automatic check_outputs();
    for (int port = 0; port < MOD_PORTS; port++) begin
      if (m_ret_vld[port]) begin
        Deq deq;
        int center = int'(m_ret_dst[port*CM_W+:CM_W]);
        int class_id = int'(m_ret_payload[port*RET_OC_W+RET_OC_CLASS_LSB+:2]);
        bit mc = m_ret_payload[port*RET_OC_W+RET_OC_MC_BIT];
        int found = -1;
        if (pending_ret[port].size() == 0) begin
          error($sformatf("port %0d: return without a dequeue", port));
          continue;
        end
        deq = pending_ret[port].pop_front();
        check(deq.cycle + RET_DELAY == cycle, $sformatf("port %0d: return at the wrong cycle", port
              ));
        check(class_id == deq.class_id, $sformatf(
              "port %0d: return class %0d, dequeued %0d", port, class_id, deq.class_id));
        // the oldest arrival slot of the queue may hold cells from several links
        foreach (waiting[port][deq.class_id][index]) begin
          if (waiting[port][deq.class_id][index].write_cycle != waiting[port][deq.class_id][0].write_cycle)
            break;
          if (waiting[port][deq.class_id][index].center == center) begin
            found = index;
            break;
          end
        end
        if (found < 0) begin
          error($sformatf(
                "port %0d class %0d: return to center %0d is not an oldest cell",
                port,
                deq.class_id,
                center
                ));
          continue;
        end
        deq.item = waiting[port][deq.class_id][found];
        waiting[port][deq.class_id].delete(found);
        check(mc == deq.item.mc, $sformatf("port %0d: return multicast flag", port));
        check(deq.head_len == deq.item.len, $sformatf(
              "port %0d: head_len %0d, cell length %0d", port, deq.head_len, deq.item.len));
        held[center][port][deq.class_id][int'(mc)]--;
        if (deq.drop) cells_dropped++;
        else pending_rd[port].push_back(deq);
      end else if (pending_ret[port].size() != 0 && pending_ret[port][0].cycle + RET_DELAY <= cycle) begin
        error($sformatf("port %0d: missing return", port));
        void'(pending_ret[port].pop_front());
      end

      if (rd_vld[port]) begin
        Deq  deq;
        Cell item;
        bit  poisoned;
        if (pending_rd[port].size() == 0) begin
          error($sformatf("port %0d: read data without a dequeue", port));
          continue;
        end
        deq  = pending_rd[port].pop_front();
        item = deq.item;
        if (latency_rd < 0) latency_rd = int'(cycle - deq.cycle);
        check(deq.cycle + RD_DELAY == cycle, $sformatf(
              "port %0d: read data at the wrong cycle", port));
        poisoned = item.poison_in || item.data_double;
        check(
            rd_poison[port] == poisoned, $sformatf(
            "port %0d cell %0d: poison %0b, expected %0b", port, item.id, rd_poison[port], poisoned
            ));
        if (!poisoned) begin
          check(rd_data[port*CELL_BITS+:CELL_BITS] == item.data, $sformatf(
                "port %0d cell %0d: data", port, item.id));
        end
        check(int'(rd_class[port*CLASS_W+:CLASS_W]) == item.class_id, $sformatf(
              "port %0d: class", port));
        check(int'(rd_stamp[port*STAMP_W+:STAMP_W]) == item.stamp, $sformatf("port %0d: stamp", port
              ));
        check(int'(rd_src[port*PORT_W+:PORT_W]) == item.src, $sformatf("port %0d: source", port));
        check(int'(rd_len[port*LEN_W+:LEN_W]) == item.len, $sformatf("port %0d: length", port));
        check(ecc_sbe_vld[port] == item.data_single, $sformatf(
              "port %0d cell %0d: single error event", port, item.id));
        check(ecc_dbe_vld[port] == (item.data_double && !item.poison_in), $sformatf(
              "port %0d cell %0d: double error event", port, item.id));
        if (ecc_sbe_vld[port]) sbe_seen++;
        if (ecc_dbe_vld[port]) dbe_seen++;
        cells_read++;
      end else begin
        check(!ecc_sbe_vld[port] && !ecc_dbe_vld[port], $sformatf(
              "port %0d: error event without data", port));
        if (pending_rd[port].size() != 0 && pending_rd[port][0].cycle + RD_DELAY <= cycle) begin
          error($sformatf("port %0d: missing read data", port));
          void'(pending_rd[port].pop_front());
        end
      end

      // a cell written two cycles ago is visible at the head
      for (int class_id = 0; class_id < CLASSES; class_id++) begin
        if (waiting[port][class_id].size() != 0 && waiting[port][class_id][0].write_cycle + 2 <= cycle) begin
          check(head_vld[port*CLASSES+class_id], $sformatf(
                "port %0d class %0d: head not valid", port, class_id));
        end
        if (head_vld[port*CLASSES+class_id]) begin
          check(waiting[port][class_id].size() != 0, $sformatf(
                "port %0d class %0d: head valid but empty", port, class_id));
          if (waiting[port][class_id].size() > max_tag_fill)
            max_tag_fill = waiting[port][class_id].size();
        end
      end
    end

    for (int center = 0; center < CENTERS; center++) begin
      if (link_sbe_vld[center]) begin
        link_sbe_seen++;
        check(expect_link_sbe[center] > 0, $sformatf(
              "link %0d: unexpected control single error", center));
        expect_link_sbe[center]--;
      end
    end
    if (fatal_ctl_double) begin
      fatal_ctl_seen++;
      check(expect_fatal_ctl > 0, "unexpected control double error");
      expect_fatal_ctl--;
    end
    if (probe_send >= 0 && latency_head < 0 && (|head_vld)) latency_head = int'(cycle - probe_send);

    // a location reads empty from the cycle after its last cell left until
    // its next cell is stored
    for (int center = 0; center < CENTERS; center++) begin
      for (int port = 0; port < MOD_PORTS; port++) begin
        for (int class_id = 0; class_id < CLASSES; class_id++) begin
          automatic int index = (center * MOD_PORTS + port) * CLASSES + class_id;
          automatic bit stored = 1'b0;
          automatic
          bit
          none_held = held[center][port][class_id][0] == 0 && held[center][port][class_id][1] == 0;
          foreach (waiting[port][class_id][entry]) begin
            if (waiting[port][class_id][entry].center == center &&
                waiting[port][class_id][entry].write_cycle + 2 <= cycle)
              stored = 1'b1;
          end
          if (stored) begin
            check(!loc_empty[index], $sformatf(
                  "center %0d port %0d class %0d: empty with a cell stored", center, port, class_id
                  ));
            loc_checks++;
          end
          if (none_held && none_held_reg[center][port][class_id]) begin
            check(
                loc_empty[index], $sformatf(
                "center %0d port %0d class %0d: not empty with no cell held", center, port, class_id
                ));
            loc_checks++;
          end
          none_held_reg[center][port][class_id] = none_held;
        end
      end
    end
    check(!fatal_count_range, "bank overflow reported");
    check(!fatal_tag_overflow, "tag fifo overflow reported");
  endtask

  // center module side, one cell per link per slot
  task automatic drive_links();
    s_link_vld = '0;
    s_link_sop = '0;
    for (int center = 0; center < CENTERS; center++) begin
      if (on_link[center] != null) begin
        Cell item = on_link[center];
        s_link_vld[center] = 1'b1;
        s_link_data[center*LINK_BITS+:LINK_BITS] = beat_code(item, 1);
        s_link_ctl[center*CTL_CODE_BITS+:CTL_CODE_BITS] = $urandom();
        // the write follows in this cycle or the next write cycle
        item.write_cycle = phase_write ? cycle : cycle + 1;
        if (!item.ctl_double) begin
          for (int port = 0; port < MOD_PORTS; port++) begin
            if (item.port_map[port]) begin
              Cell copy = new item;
              waiting[port][item.class_id].push_back(copy);
            end
          end
        end
        on_link[center] = null;
      end else if ((phase_write == beat0_in_write) && (send_budget != 0) && (uniform() < send_rate)) begin
        Cell item = make_cell(center);
        if (cell_fits(item)) begin
          if (send_budget > 0) send_budget--;
          if (probe_send < 0) probe_send = cycle;
          s_link_vld[center] = 1'b1;
          s_link_sop[center] = 1'b1;
          s_link_data[center*LINK_BITS+:LINK_BITS] = beat_code(item, 0);
          s_link_ctl[center*CTL_CODE_BITS+:CTL_CODE_BITS] = control_code(item);
          if (item.ctl_single) expect_link_sbe[center]++;
          if (item.ctl_double) expect_fatal_ctl++;
          else charge(item, 1);
          on_link[center] = item;
          cells_sent++;
        end else begin
          next_id--;
        end
      end
    end
  endtask

  // egress side: dequeue in write cycles from queues the head says are ready
  task automatic drive_dequeue();
    deq_vld  = '0;
    deq_drop = '0;
    if (!phase_write) return;
    for (int port = 0; port < MOD_PORTS; port++) begin
      int choices[$];
      if (port_stall[port] || uniform() >= deq_rate) continue;
      for (int class_id = 0; class_id < CLASSES; class_id++) begin
        if (head_vld[port*CLASSES+class_id]) choices.push_back(class_id);
      end
      if (choices.size() != 0) begin
        Deq deq = new();
        deq.class_id = choices[$urandom()%choices.size()];
        deq.drop = uniform() < drop_rate;
        deq.cycle = cycle;
        deq.head_len = int'(head_len[(port*CLASSES+deq.class_id)*LEN_W+:LEN_W]);
        deq_vld[port] = 1'b1;
        deq_drop[port] = deq.drop;
        deq_class[port*CLASS_W+:CLASS_W] = deq.class_id[CLASS_W-1:0];
        pending_ret[port].push_back(deq);
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst) check_outputs();
    if (!rst) begin
      drive_links();
      drive_dequeue();
    end else begin
      s_link_vld = '0;
      s_link_sop = '0;
      deq_vld = '0;
      deq_drop = '0;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    phase_write <= rst ? 1'b1 : !phase_write;
  end

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(input string name);
    int limit = 4000;
    send_rate  = 0.0;
    deq_rate   = 1.0;
    port_stall = '0;
    while (queued_cells() != 0 && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    run(8);
    check(queued_cells() == 0, $sformatf("%s: cells left after drain", name));
    check(head_vld == '0, $sformatf("%s: head valid after drain", name));
    $display("tb_om: %s done at cycle %0d, sent %0d read %0d dropped %0d, errors %0d", name, cycle,
             cells_sent, cells_read, cells_dropped, errors);
  endtask

  task automatic reset_for(input int cycles);
    @(negedge clk);
    rst = 1'b1;
    clear_model();
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  task automatic set_rates(input real send, input real deq, input real drop);
    send_rate = send;
    deq_rate  = deq;
    drop_rate = drop;
  endtask

  task automatic set_errors(input real single, input real double_error, input real poison,
                            input real ctl_single, input real ctl_double);
    single_rate = single;
    double_rate = double_error;
    poison_rate = poison;
    ctl_single_rate = ctl_single;
    ctl_double_rate = ctl_double;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    s_link_data = '0;
    s_link_ctl  = '0;
    deq_class   = '0;
    clear_model();
    reset_for(4);

    // zero-load timing of one cell
    hot_port = 1;
    hot_class = 0;
    send_budget = 1;
    set_rates(1.0, 1.0, 0.0);
    run(30);
    drain("zero load");
    send_budget = -1;
    probe_send  = 0;
    check(latency_head == 3, $sformatf("first beat to head valid took %0d cycles", latency_head));
    check(latency_rd == RD_DELAY, $sformatf("dequeue to read data took %0d cycles", latency_rd));
    $display("RESULT om_head_latency cycles=%0d", latency_head);
    $display("RESULT om_read_latency cycles=%0d", latency_rd);

    // every link into one (port, class) in the same slot
    hot_port  = 3 % MOD_PORTS;
    hot_class = CLASSES - 1;
    set_rates(1.0, 1.0, 0.0);
    run(400);
    drain("same slot");

    // the same with the first beat in a write cycle
    beat0_in_write = 1'b1;
    set_rates(1.0, 1.0, 0.0);
    run(300);
    drain("write-cycle alignment");
    beat0_in_write = 1'b0;

    // fill every bank of one (port, class), then every bank of one port
    port_stall[hot_port] = 1'b1;
    mc_rate = 0.3;
    set_rates(1.0, 1.0, 0.0);
    run(200);
    check(max_tag_fill == CENTERS * (2 + OM_CLASS_SHARE), "tag fifo not filled");
    $display("RESULT om_tag_fill cells=%0d depth=%0d", max_tag_fill,
             CENTERS * (2 + OM_CLASS_SHARE));
    drain("one class full");
    mc_rate = 0.5;
    hot_class = -1;
    port_stall = '1;
    set_rates(1.0, 1.0, 0.0);
    run(600);
    begin
      int full_banks;
      full_banks = 0;
      for (int center = 0; center < CENTERS; center++) begin
        int total;
        total = 0;
        for (int class_id = 0; class_id < CLASSES; class_id++)
        total += held[center][hot_port][class_id][0] + held[center][hot_port][class_id][1];
        if (total == OM_DEPTH) full_banks++;
      end
      $display("RESULT om_full_banks port=%0d banks=%0d of %0d", hot_port, full_banks, CENTERS);
      check(full_banks == CENTERS, "not every bank of the port reached its depth");
    end
    drain("banks full");

    // random traffic with drops and multicast
    hot_port = -1;
    mc_rate  = 0.2;
    set_rates(0.8, 0.7, 0.1);
    run(3000);
    drain("random");

    // error injection
    set_errors(0.05, 0.05, 0.05, 0.03, 0.0);
    set_rates(0.8, 0.8, 0.05);
    run(3000);
    drain("ecc");
    check(sbe_seen > 0 && dbe_seen > 0 && link_sbe_seen > 0, "error events not exercised");
    set_errors(0.0, 0.0, 0.0, 0.0, 0.02);
    set_rates(0.8, 0.8, 0.05);
    run(1000);
    drain("control double error");
    check(fatal_ctl_seen > 0, "control double error not exercised");
    set_errors(0.0, 0.0, 0.0, 0.0, 0.0);

    // reset in mid-traffic, then traffic at once
    set_rates(0.9, 0.6, 0.1);
    run(700);
    reset_for(3);
    set_rates(0.9, 0.6, 0.1);
    run(2000);
    drain("reset in traffic");

    $display(
        "tb_om: sent %0d, read %0d, dropped %0d, single %0d, double %0d, link single %0d, checks %0d, location checks %0d",
        cells_sent, cells_read, cells_dropped, sbe_seen, dbe_seen, link_sbe_seen, checks,
        loc_checks);
    check(loc_checks > 0, "location empty reports not checked");
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    if (errors != 0) $fatal(1, "tb_om: %0d errors", errors);
    $finish;
  end

endmodule
