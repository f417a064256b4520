module tb_om_egress #(
    parameter int MOD_PORTS    = 4,
    parameter int CENTERS      = 8,
    parameter int MODULES      = 8,
    parameter int CLASSES      = 4,
    parameter int MODULE_INDEX = 1
);

  `include "flo_defs.vh"

  localparam int LEN_W = HDR_LEN_W;
  localparam int LOC_CAP = OM_LOC_CAP_RESET;
  localparam int CLASS_CAP = OM_CLASS_SHARE;

  class Item;
    int id;
    int center;
    int port;
    int class_id;
    int len;
    longint first_cycle;
    longint write_cycle;
    logic [CELL_BITS-1:0] data;
  endclass

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic [CENTERS-1:0] s_link_vld = '0;
  logic [CENTERS-1:0] s_link_sop = '0;
  logic [CENTERS*LINK_BITS-1:0] s_link_data = '0;
  logic [CENTERS*CTL_CODE_BITS-1:0] s_link_ctl = '0;
  wire [MOD_PORTS*CLASSES-1:0] head_vld;
  wire [MOD_PORTS*CLASSES*LEN_W-1:0] head_len;
  wire [MOD_PORTS-1:0] deq_vld;
  wire [MOD_PORTS*CLASS_W-1:0] deq_class;
  wire [MOD_PORTS-1:0] deq_drop;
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
  logic [MOD_PORTS*CLASSES-1:0] pause = '0;
  logic [MOD_PORTS-1:0] flush = '0;
  logic [CLASSES*QUANTUM_W-1:0] quantum;
  wire [MOD_PORTS-1:0] m_axis_tvalid;
  logic [MOD_PORTS-1:0] m_axis_tready = '0;
  wire [MOD_PORTS*BEAT_BITS-1:0] m_axis_tdata;
  wire [MOD_PORTS-1:0] m_axis_tlast;
  wire [MOD_PORTS-1:0] flush_empty;
  wire [MOD_PORTS-1:0] cell_out_vld;
  wire [MOD_PORTS*CLASS_W-1:0] cell_out_class;
  wire [MOD_PORTS*LATENCY_W-1:0] cell_out_latency;
  wire [MOD_PORTS-1:0] poison_drop_vld;
  wire [MOD_PORTS*CLASS_W-1:0] poison_drop_class;
  wire [MOD_PORTS-1:0] flush_drop_vld;
  wire [MOD_PORTS*CLASS_W-1:0] flush_drop_class;
  wire [511:0] matrix_rows;

  always #5 clk = ~clk;

  flo_secded_matrix matrix (.rows(matrix_rows));

  flo_om #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) om (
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
      .fatal_count_range (fatal_count_range),
      .fatal_tag_overflow(fatal_tag_overflow)
  );

  flo_egress #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) egress (
      .clk              (clk),
      .rst              (rst),
      .head_vld         (head_vld),
      .head_len         (head_len),
      .deq_vld          (deq_vld),
      .deq_class        (deq_class),
      .deq_drop         (deq_drop),
      .rd_vld           (rd_vld),
      .rd_data          (rd_data),
      .rd_poison        (rd_poison),
      .rd_class         (rd_class),
      .rd_stamp         (rd_stamp),
      .pause            (pause),
      .flush            (flush),
      .quantum          (quantum),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .flush_empty      (flush_empty),
      .cell_out_vld     (cell_out_vld),
      .cell_out_class   (cell_out_class),
      .cell_out_latency (cell_out_latency),
      .poison_drop_vld  (poison_drop_vld),
      .poison_drop_class(poison_drop_class),
      .flush_drop_vld   (flush_drop_vld),
      .flush_drop_class (flush_drop_class)
  );

  Item waiting[MOD_PORTS][CLASSES][$];
  Item by_id[int];
  Item on_link[CENTERS];
  int held[CENTERS][MOD_PORTS][CLASSES];
  logic [BEAT_BITS-1:0] first_beat[MOD_PORTS];
  bit offer_stalled[MOD_PORTS];

  longint cycle = 0;
  bit phase_write = 1'b1;
  int next_id = 1;
  int errors = 0;
  int checks = 0;
  int cells_in = 0;
  int cells_out = 0;
  int max_latency = 0;
  int last_latency = -1;

  real send_rate = 0.0;
  real ready_rate = 1.0;
  int send_budget = -1;
  bit beat0_in_write = 1'b0;

  function automatic real uniform();
    return real'($urandom() % 1000000) / 1000000.0;
  endfunction

  function automatic void error(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) error(text);
  endfunction

  function automatic logic [CODE_BITS-1:0] encode(input logic [WORD_BITS-1:0] data);
    logic [CODE_BITS-1:0] code;
    code[WORD_BITS-1:0] = data;
    for (int row = 0; row < CHECK_BITS; row++)
    code[WORD_BITS+row] = ^(data & matrix_rows[64*row+:64]);
    return code;
  endfunction

  function automatic bit has_room(input int center, input int port, input int class_id);
    int count = held[center][port][class_id];
    int class_pool = 0;
    int bank_pool = 0;
    if (count == 0) return 1'b1;
    for (int other = 0; other < CLASSES; other++) begin
      if (held[center][port][other] > 1) bank_pool += held[center][port][other] - 1;
    end
    class_pool = count - 1;
    return (count < 1 + LOC_CAP) && (class_pool < CLASS_CAP) && (bank_pool < OM_POOL);
  endfunction

  function automatic logic [LINK_BITS-1:0] beat_code(input Item item, input int beat);
    logic [LINK_BITS-1:0] code;
    for (int word = 0; word < BEAT_WORDS; word++) begin
      code[word*CODE_BITS+:CODE_BITS] =
          encode(item.data[(beat*BEAT_WORDS+word)*WORD_BITS+:WORD_BITS]);
    end
    return code;
  endfunction

  function automatic logic [CTL_CODE_BITS-1:0] control_code(input Item item);
    logic [WORD_BITS-1:0] word = '0;
    int dest = MODULE_INDEX * MOD_PORTS + item.port;
    word[CTL_DEST_LSB+:CTL_DEST_W] = dest[CTL_DEST_W-1:0];
    word[CTL_CLASS_LSB+:CTL_CLASS_W] = item.class_id[CTL_CLASS_W-1:0];
    word[CTL_LEN_LSB+:CTL_LEN_W] = item.len[CTL_LEN_W-1:0];
    word[CTL_STAMP_LSB+:CTL_STAMP_W] = '0;
    return {encode('0), encode(word)};
  endfunction

  // links, one cell per center module per slot
  task automatic drive_links();
    s_link_vld <= '0;
    s_link_sop <= '0;
    for (int center = 0; center < CENTERS; center++) begin
      if (on_link[center] != null) begin
        Item item = on_link[center];
        s_link_vld[center] <= 1'b1;
        s_link_data[center*LINK_BITS+:LINK_BITS] <= beat_code(item, 1);
        item.write_cycle = phase_write ? cycle + 2 : cycle + 1;
        waiting[item.port][item.class_id].push_back(item);
        on_link[center] = null;
      end else if (phase_write != beat0_in_write && send_budget != 0 && uniform() < send_rate) begin
        Item item = new();
        item.id = next_id;
        item.center = center;
        item.port = int'($urandom() % MOD_PORTS);
        item.class_id = int'($urandom() % CLASSES);
        item.len = 1 + int'($urandom() % MAX_PAYLOAD);
        if (has_room(center, item.port, item.class_id)) begin
          next_id++;
          if (send_budget > 0) send_budget--;
          for (int word = 0; word < 2 * BEAT_WORDS; word++)
          item.data[word*WORD_BITS+:WORD_BITS] = {$urandom(), $urandom()};
          item.data[HDR_CLASS_LSB+:HDR_CLASS_W] = item.class_id[HDR_CLASS_W-1:0];
          item.data[WORD_BITS+:32] = item.id;
          item.first_cycle = cycle + 1;
          by_id[item.id] = item;
          held[center][item.port][item.class_id]++;
          s_link_vld[center] <= 1'b1;
          s_link_sop[center] <= 1'b1;
          s_link_data[center*LINK_BITS+:LINK_BITS] <= beat_code(item, 0);
          s_link_ctl[center*CTL_CODE_BITS+:CTL_CODE_BITS] <= control_code(item);
          on_link[center] = item;
          cells_in++;
        end
      end
    end
  endtask

  task automatic observe();
    for (int port = 0; port < MOD_PORTS; port++) begin
      if (m_ret_vld[port]) begin
        int center = int'(m_ret_dst[port*CM_W+:CM_W]);
        int class_id = int'(m_ret_payload[port*RET_OC_W+RET_OC_CLASS_LSB+:2]);
        check(held[center][port][class_id] > 0, $sformatf(
              "port %0d: return without a held cell", port));
        held[center][port][class_id]--;
      end

      if (m_axis_tvalid[port] && !m_axis_tlast[port] && !offer_stalled[port]) begin
        int id = int'(m_axis_tdata[port*BEAT_BITS+WORD_BITS+:32]);
        if (by_id.exists(id)) begin
          last_latency = int'(cycle - by_id[id].first_cycle);
          if (last_latency > max_latency) max_latency = last_latency;
        end
      end
      offer_stalled[port] = m_axis_tvalid[port] && !m_axis_tlast[port] && !m_axis_tready[port];

      if (m_axis_tvalid[port] && m_axis_tready[port]) begin
        if (!m_axis_tlast[port]) begin
          first_beat[port] = m_axis_tdata[port*BEAT_BITS+:BEAT_BITS];
        end else begin
          logic [CELL_BITS-1:0] data = {m_axis_tdata[port*BEAT_BITS+:BEAT_BITS], first_beat[port]};
          int id = int'(data[WORD_BITS+:32]);
          int class_id = int'(data[HDR_CLASS_LSB+:HDR_CLASS_W]);
          int found = -1;
          foreach (waiting[port][class_id][index]) begin
            if (waiting[port][class_id][index].write_cycle != waiting[port][class_id][0].write_cycle)
              break;
            if (waiting[port][class_id][index].id == id) begin
              found = index;
              break;
            end
          end
          if (found < 0) begin
            error($sformatf(
                  "port %0d class %0d: cell %0d out of order or unknown", port, class_id, id));
          end else begin
            check(data == waiting[port][class_id][found].data, $sformatf(
                  "port %0d: cell %0d data", port, id));
            waiting[port][class_id].delete(found);
            cells_out++;
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst) observe();
    cycle <= cycle + 1;
    phase_write <= rst ? 1'b1 : !phase_write;
    if (!rst) begin
      drive_links();
      for (int port = 0; port < MOD_PORTS; port++) m_axis_tready[port] <= uniform() < ready_rate;
    end
  end

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(input string name);
    int limit = 5000;
    int left;
    send_rate  = 0.0;
    ready_rate = 1.0;
    do begin
      left = 0;
      for (int port = 0; port < MOD_PORTS; port++) begin
        for (int class_id = 0; class_id < CLASSES; class_id++)
        left += waiting[port][class_id].size();
      end
      for (int center = 0; center < CENTERS; center++) if (on_link[center] != null) left++;
      @(posedge clk);
      limit--;
    end while (left != 0 && limit > 0);
    run(10);
    check(left == 0, $sformatf("%s: %0d cells not delivered", name, left));
    $display("tb_om_egress: %s done at cycle %0d, in %0d, out %0d, errors %0d", name, cycle,
             cells_in, cells_out, errors);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      quantum[class_id*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(QUANTUM_RESET);
    end
    for (int center = 0; center < CENTERS; center++) begin
      on_link[center] = null;
      for (int port = 0; port < MOD_PORTS; port++) begin
        for (int class_id = 0; class_id < CLASSES; class_id++) held[center][port][class_id] = 0;
      end
    end
    run(4);
    rst <= 1'b0;

    // zero load, first beat in a read cycle and then in a write cycle
    send_budget = 1;
    send_rate   = 1.0;
    run(30);
    drain("zero load");
    $display("RESULT om_egress_zero_load beat0_phase=read cycles=%0d limit=7", last_latency);
    check(last_latency <= 7, "first beat in to first beat offered above 7 cycles");
    beat0_in_write = 1'b1;
    send_budget = 1;
    send_rate = 1.0;
    run(30);
    drain("zero load, other phase");
    $display("RESULT om_egress_zero_load beat0_phase=write cycles=%0d", last_latency);
    beat0_in_write = 1'b0;
    send_budget = -1;

    // full load from every link with backpressure
    send_rate = 0.9;
    ready_rate = 0.8;
    run(4000);
    drain("loaded");

    $display("tb_om_egress: in %0d, out %0d, checks %0d", cells_in, cells_out, checks);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    if (errors != 0) $fatal(1, "tb_om_egress: %0d errors", errors);
    $finish;
  end

endmodule
