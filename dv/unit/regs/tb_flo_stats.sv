module tb_flo_stats #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS = 8,
    parameter int MODULES = 8,
    parameter int CLASSES = 4,
    parameter int CYCLES = 6000,
    parameter string NAME = "tb_flo_stats"
);

  `include "flo_defs.vh"

  localparam int KINDS = 7;
  localparam int BINS = 16;
  localparam int KIND_CELLS_OUT = 1;
  localparam int KIND_ECC_SINGLE = 5;
  localparam int KIND_ECC_DOUBLE = 6;
  localparam int DOUBLE_SOURCES = 2 * CENTERS * MODULES + PORTS;
  localparam int SINGLE_FIRST = CENTERS * MODULES;
  localparam int SOURCES = DOUBLE_SOURCES + CENTERS * MODULES;
  localparam int SINGLE_SOURCES = SOURCES - SINGLE_FIRST;
  localparam int LOCAL_SOURCES = 2 * CENTERS;
  localparam int LOCAL_DOUBLE_SOURCES = CENTERS;
  localparam int LOCAL_SINGLE_FIRST = CENTERS;
  localparam int LOCAL_SINGLE_SOURCES = LOCAL_SOURCES - LOCAL_SINGLE_FIRST;
  localparam int ALL_LOCAL = MODULES * LOCAL_SOURCES;
  localparam logic [31:0] MAX = 32'hFFFFFFFF;

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic [KINDS-1:0][PORTS-1:0] evt_vld;
  logic [KINDS-1:0][PORTS*CLASS_W-1:0] evt_class;
  logic [PORTS*LATENCY_W-1:0] cell_out_latency;
  logic [PORTS-1:0] hdr_err_vld;
  logic [PORTS-1:0] frame_err_vld;
  logic [SINGLE_SOURCES-1:0] src_single;
  logic [DOUBLE_SOURCES-1:0] src_double;
  logic [SOURCES*PORT_W-1:0] src_port;
  logic [SOURCES*CLASS_W-1:0] src_class;
  logic [MODULES*LOCAL_SINGLE_SOURCES-1:0] local_single;
  logic [MODULES*LOCAL_DOUBLE_SOURCES-1:0] local_double;
  logic [ALL_LOCAL*PORT_W-1:0] local_port;
  logic [ALL_LOCAL*CLASS_W-1:0] local_class;
  logic stats_rd_en;
  logic stats_wr_en;
  logic [11:0] stats_addr;
  wire [31:0] stats_rd_data;

  flo_stats #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .cell_in_vld      (evt_vld[0]),
      .cell_in_class    (evt_class[0]),
      .cell_out_vld     (evt_vld[1]),
      .cell_out_class   (evt_class[1]),
      .cell_out_latency (cell_out_latency),
      .drop_room_vld    (evt_vld[2]),
      .drop_room_class  (evt_class[2]),
      .drop_poison_vld  (evt_vld[3]),
      .drop_poison_class(evt_class[3]),
      .drop_flush_vld   (evt_vld[4]),
      .drop_flush_class (evt_class[4]),
      .ecc_bank_single  (evt_vld[KIND_ECC_SINGLE]),
      .ecc_bank_double  (evt_vld[KIND_ECC_DOUBLE]),
      .ecc_bank_class   (evt_class[KIND_ECC_SINGLE]),
      .ecc_single       (src_single),
      .ecc_double       (src_double),
      .ecc_port         (src_port),
      .ecc_class        (src_class),
      .ecc_local_single (local_single),
      .ecc_local_double (local_double),
      .ecc_local_port   (local_port),
      .ecc_local_class  (local_class),
      .hdr_err_vld      (hdr_err_vld),
      .frame_err_vld    (frame_err_vld),
      .stats_rd_en      (stats_rd_en),
      .stats_wr_en      (stats_wr_en),
      .stats_addr       (stats_addr),
      .stats_rd_data    (stats_rd_data)
  );

  always #5 clk = ~clk;

  // counter model, keyed by word address; events reach it one cycle late,
  // ecc reports two cycles late
  logic [31:0] model[int];
  int pending[int];
  int arriving[int];
  int pending_ecc[int];
  int summed_ecc[int];
  int arriving_ecc[int];
  int largest_step = 0;

  int errors = 0;
  int reads = 0;
  int clears = 0;
  int saturated = 0;
  int seed;
  bit expect_valid = 0;
  logic [31:0] expect_data;
  logic [11:0] expect_addr;

  function automatic int cell_word(int g, int p, int kind);
    return 12'h400 + (g * 4 + p) * 8 + kind;
  endfunction

  function automatic int port_word(int g, int kind);
    return 12'hC00 + g * 2 + kind;
  endfunction

  function automatic int hist_word(int p, int b);
    return 12'hD00 + p * 16 + b;
  endfunction

  function automatic int latency_bin(int latency);
    return (latency / 8 > 15) ? 15 : latency / 8;
  endfunction

  function automatic logic [31:0] read_model(int word);
    return model.exists(word) ? model[word] : 32'd0;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("%s at %0t", what, $time);
  endtask

  // events of the ending cycle, counted at the next edge
  task automatic collect();
    pending.delete();
    pending_ecc.delete();
    for (int source = 0; source < SOURCES; source++) begin
      automatic int g = src_port[source*PORT_W+:PORT_W];
      automatic int p = src_class[source*CLASS_W+:CLASS_W];
      if (source >= SINGLE_FIRST && src_single[source-SINGLE_FIRST]) begin
        pending_ecc[cell_word(g, p, KIND_ECC_SINGLE)] += 1;
      end
      if (source < DOUBLE_SOURCES && src_double[source]) begin
        pending_ecc[cell_word(g, p, KIND_ECC_DOUBLE)] += 1;
      end
    end
    for (int b = 0; b < MODULES; b++) begin
      for (int source = 0; source < LOCAL_SOURCES; source++) begin
        automatic int index = b * LOCAL_SOURCES + source;
        automatic int g = local_port[index*PORT_W+:PORT_W];
        automatic int p = local_class[index*CLASS_W+:CLASS_W];
        if (source >= LOCAL_SINGLE_FIRST &&
            local_single[b*LOCAL_SINGLE_SOURCES+source-LOCAL_SINGLE_FIRST]) begin
          pending_ecc[cell_word(g, p, KIND_ECC_SINGLE)] += 1;
        end
        if (source < LOCAL_DOUBLE_SOURCES && local_double[b*LOCAL_DOUBLE_SOURCES+source]) begin
          pending_ecc[cell_word(g, p, KIND_ECC_DOUBLE)] += 1;
        end
      end
    end
    for (int g = 0; g < PORTS; g++) begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (evt_vld[kind][g]) begin
          // both bank reports share the class of the single one
          automatic
          int
          p = evt_class[(kind==KIND_ECC_DOUBLE)?KIND_ECC_SINGLE : kind][g*CLASS_W+:CLASS_W];
          if (kind >= KIND_ECC_SINGLE) pending_ecc[cell_word(g, p, kind)] += 1;
          else pending[cell_word(g, p, kind)] += 1;
          if (kind == KIND_CELLS_OUT) begin
            pending[hist_word(p, latency_bin(cell_out_latency[g*LATENCY_W+:LATENCY_W]))] += 1;
          end
        end
      end
      if (hdr_err_vld[g]) pending[port_word(g, 0)] += 1;
      if (frame_err_vld[g]) pending[port_word(g, 1)] += 1;
    end
  endtask

  always @(posedge clk) begin
    if (rst) begin
      model.delete();
      arriving.delete();
      summed_ecc.delete();
      arriving_ecc.delete();
      expect_valid <= 0;
    end else begin
      if (expect_valid) begin
        if (stats_rd_data !== expect_data) begin
          fail($sformatf(
               "word 0x%03h read 0x%08h, model 0x%08h", expect_addr, stats_rd_data, expect_data));
        end
      end
      expect_valid <= stats_rd_en;
      if (stats_rd_en) begin
        expect_data <= read_model(stats_addr);
        expect_addr <= stats_addr;
        reads++;
      end
      foreach (arriving[word]) begin
        automatic longint sum = longint'(read_model(word)) + arriving[word];
        model[word] = (sum > MAX) ? MAX : 32'(sum);
      end
      foreach (arriving_ecc[word]) begin
        automatic longint sum = longint'(read_model(word)) + arriving_ecc[word];
        model[word] = (sum > MAX) ? MAX : 32'(sum);
        if (arriving_ecc[word] > largest_step) largest_step = arriving_ecc[word];
      end
      if (stats_wr_en) begin
        model[stats_addr] = 0;
        clears++;
      end
      collect();
      arriving = pending;
      arriving_ecc = summed_ecc;
      summed_ecc = pending_ecc;
    end
  end

  function automatic logic [11:0] random_word();
    case ($urandom_range(
        0, 5
    ))
      0, 1, 2:
      return 12'(cell_word(
          $urandom_range(0, PORTS - 1), $urandom_range(0, CLASSES - 1), $urandom_range(0, KINDS - 1)
      ));
      3: return 12'(port_word($urandom_range(0, PORTS - 1), $urandom_range(0, 1)));
      default: return 12'(hist_word($urandom_range(0, CLASSES - 1), $urandom_range(0, BINS - 1)));
    endcase
  endfunction

  task automatic drive_events(int percent);
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int g = 0; g < PORTS; g++) begin
        evt_vld[kind][g] = $urandom_range(0, 99) < percent;
        evt_class[kind][g*CLASS_W+:CLASS_W] = CLASS_W'($urandom_range(0, CLASSES - 1));
      end
    end
    evt_class[KIND_ECC_DOUBLE] = evt_class[KIND_ECC_SINGLE];

    // reports crowd onto a few ports, so that many meet on one counter
    for (int source = 0; source < SOURCES; source++) begin
      if (source >= SINGLE_FIRST) begin
        src_single[source-SINGLE_FIRST] = $urandom_range(0, 99) < percent / 3;
      end
      if (source < DOUBLE_SOURCES) src_double[source] = $urandom_range(0, 99) < percent / 3;
      src_port[source*PORT_W+:PORT_W] = PORT_W
          '(($urandom_range(0, 1) == 0) ? $urandom_range(0, 1) : $urandom_range(0, PORTS - 1));
      src_class[source*CLASS_W+:CLASS_W] = CLASS_W'($urandom_range(0, CLASSES - 1));
    end

    // a module's own reports name only its own ports
    for (int b = 0; b < MODULES; b++) begin
      for (int source = 0; source < LOCAL_SOURCES; source++) begin
        automatic int index = b * LOCAL_SOURCES + source;
        if (source >= LOCAL_SINGLE_FIRST) begin
          local_single[b*LOCAL_SINGLE_SOURCES+source-LOCAL_SINGLE_FIRST] =
              $urandom_range(0, 99) < percent / 3;
        end
        if (source < LOCAL_DOUBLE_SOURCES) begin
          local_double[b*LOCAL_DOUBLE_SOURCES+source] = $urandom_range(0, 99) < percent / 3;
        end
        local_port[index*PORT_W+:PORT_W] = PORT_W'(b * MOD_PORTS + (($urandom_range(0, 1) == 0) ?
            0 : $urandom_range(0, MOD_PORTS - 1)));
        local_class[index*CLASS_W+:CLASS_W] = CLASS_W'($urandom_range(0, CLASSES - 1));
      end
    end
    for (int g = 0; g < PORTS; g++) begin
      cell_out_latency[g*LATENCY_W+:LATENCY_W] = LATENCY_W'($urandom_range(0, 127));
      hdr_err_vld[g] = $urandom_range(0, 99) < percent / 4;
      frame_err_vld[g] = $urandom_range(0, 99) < percent / 4;
    end
  endtask

  task automatic quiet();
    evt_vld = '0;
    evt_class = '0;
    hdr_err_vld = '0;
    frame_err_vld = '0;
    src_single = '0;
    src_double = '0;
    src_port = '0;
    src_class = '0;
    local_single = '0;
    local_double = '0;
    local_port = '0;
    local_class = '0;
    cell_out_latency = '0;
    stats_rd_en = 0;
    stats_wr_en = 0;
    stats_addr = '0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic read_all();
    for (int g = 0; g < PORTS; g++) begin
      for (int p = 0; p < CLASSES; p++) begin
        for (int kind = 0; kind < KINDS; kind++) begin
          stats_rd_en = 1;
          stats_addr  = 12'(cell_word(g, p, kind));
          step();
        end
      end
      for (int kind = 0; kind < 2; kind++) begin
        stats_rd_en = 1;
        stats_addr  = 12'(port_word(g, kind));
        step();
      end
    end
    for (int p = 0; p < CLASSES; p++) begin
      for (int b = 0; b < BINS; b++) begin
        stats_rd_en = 1;
        stats_addr  = 12'(hist_word(p, b));
        step();
      end
    end
    stats_rd_en = 0;
  endtask

  task automatic write_word(int word);
    stats_wr_en = 1;
    stats_addr  = 12'(word);
    step();
    stats_wr_en = 0;
  endtask

  task automatic expect_word(int word, logic [31:0] value);
    stats_rd_en = 1;
    stats_addr  = 12'(word);
    step();
    stats_rd_en = 0;
    if (read_model(word) !== value) begin
      fail($sformatf("word 0x%03h: model 0x%08h, expected 0x%08h", word, read_model(word), value));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    quiet();
    repeat (3) step();
    rst = 0;

    // read in the first cycle after reset, then every counter at zero
    stats_rd_en = 1;
    stats_addr = 12'(cell_word(0, 0, 0));
    step();
    read_all();

    // random events with reads and clears, one apb phase per cycle
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      drive_events((cycle % 1000 < 500) ? 30 : 90);
      stats_rd_en = 0;
      stats_wr_en = 0;
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3: begin
          stats_rd_en = 1;
          stats_addr  = random_word();
        end
        4: begin
          stats_wr_en = 1;
          stats_addr  = random_word();
        end
        default: ;
      endcase
      if (cycle == CYCLES / 2) begin
        rst = 1;
        step();
        rst = 0;
        stats_rd_en = 1;
        stats_wr_en = 0;
        stats_addr = random_word();
      end
      step();
    end

    // saturation, from a value placed just below the top
    quiet();
    step();
    // the step checks would flag the placed values
    $assertoff;
    dut.g_port[0].g_kind[0].g_event.lane.count_reg[31:0] = MAX - 2;
    dut.g_port[0].hdr_count_reg = MAX - 1;
    step();
    $asserton;
    model[cell_word(0, 0, 0)] = MAX - 2;
    model[port_word(0, 0)] = MAX - 1;
    for (int cycle = 0; cycle < 6; cycle++) begin
      evt_vld[0][0] = 1;
      evt_class[0][CLASS_W-1:0] = '0;
      hdr_err_vld[0] = 1;
      stats_rd_en = 1;
      stats_addr = (cycle % 2 == 0) ? 12'(cell_word(0, 0, 0)) : 12'(port_word(0, 0));
      step();
    end
    quiet();
    step();
    step();
    if (dut.g_port[0].g_kind[0].g_event.lane.count_reg[31:0] == MAX) saturated++;
    read_all();
    step();

    // every source reports one (port, class) in one cycle, counted in full
    write_word(cell_word(PORTS - 1, CLASSES - 1, KIND_ECC_SINGLE));
    write_word(cell_word(PORTS - 1, CLASSES - 1, KIND_ECC_DOUBLE));
    for (int cycle = 0; cycle < 3; cycle++) begin
      src_single = '1;
      src_double = '1;
      for (int source = 0; source < SOURCES; source++) begin
        src_port[source*PORT_W+:PORT_W]    = PORT_W'(PORTS - 1);
        src_class[source*CLASS_W+:CLASS_W] = CLASS_W'(CLASSES - 1);
      end
      local_single = '1;
      local_double = '1;
      for (int index = 0; index < ALL_LOCAL; index++) begin
        local_port[index*PORT_W+:PORT_W] = PORT_W'((index / LOCAL_SOURCES + 1) * MOD_PORTS - 1);
        local_class[index*CLASS_W+:CLASS_W] = CLASS_W'(CLASSES - 1);
      end
      evt_vld[KIND_ECC_SINGLE][PORTS-1] = 1;
      evt_vld[KIND_ECC_DOUBLE][PORTS-1] = 1;
      evt_class[KIND_ECC_SINGLE][(PORTS-1)*CLASS_W+:CLASS_W] = CLASS_W'(CLASSES - 1);
      step();
    end
    quiet();
    repeat (3) step();
    expect_word(cell_word(PORTS - 1, CLASSES - 1, KIND_ECC_SINGLE),
                3 * (SINGLE_SOURCES + LOCAL_SINGLE_SOURCES + 1));
    expect_word(cell_word(PORTS - 1, CLASSES - 1, KIND_ECC_DOUBLE),
                3 * (DOUBLE_SOURCES + LOCAL_DOUBLE_SOURCES + 1));

    // an ecc counter saturates under a many-report step
    $assertoff;
    dut.g_port[0].g_kind[KIND_ECC_SINGLE].g_single.lane.count_reg[31:0] = MAX - 3;
    step();
    $asserton;
    model[cell_word(0, 0, KIND_ECC_SINGLE)] = MAX - 3;
    src_single = '1;
    src_port = '0;
    src_class = '0;
    step();
    quiet();
    repeat (3) step();
    if (dut.g_port[0].g_kind[KIND_ECC_SINGLE].g_single.lane.count_reg[31:0] != MAX) begin
      fail("ecc counter did not saturate");
    end
    expect_word(cell_word(0, 0, KIND_ECC_SINGLE), MAX);

    $display("stats: %0d reads, %0d clears, largest ecc step %0d, %0d errors", reads, clears,
             largest_step, errors);
    if (saturated == 0) fail("counter did not saturate");
    if (errors != 0) $fatal(1, "FAIL %s", NAME);
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
