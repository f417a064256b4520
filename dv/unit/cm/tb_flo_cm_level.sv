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

module tb_flo_cm_level;

  localparam int MOD_PORTS = `TB_MOD_PORTS;
  localparam int CENTERS = `TB_CENTERS;
  localparam int MODULES = `TB_MODULES;
  localparam int CLASSES = `TB_CLASSES;

  `include "flo_defs.vh"

  localparam int LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam int MC_LOC = MOD_PORTS * CLASSES;
  localparam int OM_LOCS = MOD_PORTS * CLASSES;
  localparam int BANKS = MODULES * MODULES;
  localparam int COUNT_W = $clog2(CM_DEPTH + 1);
  localparam int COUNT_MAX = (1 << COUNT_W) - 1;

  // the rule of the interface specification
  localparam int LOOP_CELLS = CM_CLASS_SHARE + 1;
  localparam int HALF_LOOP_CELLS = LOOP_CELLS / 2;
  localparam int AGE = 5;
  localparam int CYCLES = 40000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [BANKS*LOCS*COUNT_W-1:0] wait_count = '0;
  logic [BANKS*CLASSES*MOD_PORTS-1:0] mc_head_map = '0;
  logic [MODULES*OM_LOCS-1:0] uc_room = '1;
  logic [MODULES*OM_LOCS-1:0] mc_room = '1;
  wire [LANE_LEVEL_W-1:0] m_level_lane;

  flo_cm_level #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .wait_count  (wait_count),
      .mc_head_map (mc_head_map),
      .uc_room     (uc_room),
      .mc_room     (mc_room),
      .m_level_lane(m_level_lane)
  );

  wire [LANE_DATA_LEVEL_W-1:0] lane_data;
  wire lane_single;
  wire lane_lost;

  flo_lane_dec #(
      .DATA_W(LANE_DATA_LEVEL_W)
  ) lane_dec (
      .lane  (m_level_lane),
      .data  (lane_data),
      .single(lane_single),
      .lost  (lane_lost)
  );

  always #1 clk = ~clk;

  // waiting cells of bank (OM o, IM b), location l
  function automatic int cells(int o, int b, int l);
    return int'(wait_count[((o*MODULES+b)*LOCS+l)*COUNT_W+:COUNT_W]);
  endfunction

  function automatic void set_cells(int o, int b, int l, int value);
    wait_count[((o*MODULES+b)*LOCS+l)*COUNT_W+:COUNT_W] = COUNT_W'(value);
  endfunction

  function automatic int om_cells(int o);
    int total = 0;
    for (int b = 0; b < MODULES; b++) for (int l = 0; l < LOCS; l++) total += cells(o, b, l);
    return total;
  endfunction

  // a multicast location counts when every member port of its head cell has OM room
  function automatic bit mc_eligible(int o, int b, int q);
    logic [MOD_PORTS-1:0] members = mc_head_map[((o*MODULES+b)*CLASSES+q)*MOD_PORTS+:MOD_PORTS];
    for (int k = 0; k < MOD_PORTS; k++) begin
      if (members[k] && !mc_room[o*OM_LOCS+k*CLASSES+q]) return 0;
    end
    return 1;
  endfunction

  int excluded_uc = 0;
  int excluded_mc = 0;
  int counted_mc = 0;

  // exact backlog of (o, p), the classes 0 to p
  function automatic int backlog(int o, int p);
    int total = 0;
    for (int q = 0; q <= p; q++) begin
      for (int b = 0; b < MODULES; b++) begin
        for (int k = 0; k < MOD_PORTS; k++) begin
          if (uc_room[o*OM_LOCS+k*CLASSES+q]) total += cells(o, b, k * CLASSES + q);
          else if (cells(o, b, k * CLASSES + q) > 0) excluded_uc++;
        end
        if (mc_eligible(o, b, q)) begin
          total += cells(o, b, MC_LOC + q);
          if (cells(o, b, MC_LOC + q) > 0) counted_mc++;
        end else if (cells(o, b, MC_LOC + q) > 0) begin
          excluded_mc++;
        end
      end
    end
    return total;
  endfunction

  // level model, and the transitions it went through
  logic [LEVEL_W-1:0] model_level[MODULES][CLASSES];
  logic [LANE_DATA_LEVEL_W-1:0] expected[$];
  int samples = 0;
  int errors = 0;
  int to_high = 0;
  int held_high = 0;
  int high_to_low = 0;
  int below_loop_low = 0;
  int to_idle = 0;
  int high_by_classes_above = 0;

  function automatic logic [LANE_DATA_LEVEL_W-1:0] model_word();
    logic [LANE_DATA_LEVEL_W-1:0] word = '0;
    for (int o = 0; o < MODULES; o++)
    for (int p = 0; p < CLASSES; p++) word[(o*CLASSES+p)*LEVEL_W+:LEVEL_W] = model_level[o][p];
    return word;
  endfunction

  task automatic model_reset();
    for (int o = 0; o < MODULES; o++) for (int p = 0; p < CLASSES; p++) model_level[o][p] = 0;
    expected.delete();
    samples = 0;
  endtask

  // OM (samples mod MODULES) is taken from the inputs of the cycle that ends at this edge
  task automatic model_step();
    int o = samples % MODULES;
    int own = 0;
    for (int p = 0; p < CLASSES; p++) begin
      int total = backlog(o, p);
      logic [LEVEL_W-1:0] old = model_level[o][p];
      logic [LEVEL_W-1:0] level;
      if (total == 0) level = LEVEL_IDLE;
      else if (total >= LOOP_CELLS) level = LEVEL_HIGH;
      else if (old == LEVEL_HIGH && total >= HALF_LOOP_CELLS) level = LEVEL_HIGH;
      else level = LEVEL_LOW;
      if (level == LEVEL_HIGH && old != LEVEL_HIGH) to_high++;
      if (level == LEVEL_HIGH && total < LOOP_CELLS) held_high++;
      if (level == LEVEL_LOW && old == LEVEL_HIGH) high_to_low++;
      if (level == LEVEL_LOW && old != LEVEL_HIGH && total >= HALF_LOOP_CELLS) below_loop_low++;
      if (level == LEVEL_IDLE && old != LEVEL_IDLE) to_idle++;
      if (p > 0 && total >= LOOP_CELLS && total - backlog(o, p - 1) < LOOP_CELLS) begin
        high_by_classes_above++;
      end
      model_level[o][p] = level;
    end
    expected.push_back(model_word());
    samples++;
  endtask

  task automatic fail(string what);
    errors++;
    if (errors < 20) $error("%s at %0t", what, $time);
  endtask

  // the lane of the ending cycle against the model AGE cycles back
  logic [LANE_DATA_LEVEL_W-1:0] want;
  always @(posedge clk) begin
    if (rst) begin
      model_reset();
    end else begin
      if (lane_single || lane_lost) fail("lane is not a codeword");
      if (expected.size() > AGE - 1) begin
        want = expected.pop_front();
        if (lane_data !== want) fail($sformatf("levels %h, model %h", lane_data, want));
      end else if (m_level_lane !== '0) begin
        fail($sformatf("lane %h before the first levels", m_level_lane));
      end
      model_step();
    end
  end

  // Every OM fills to a random peak and drains again, one location at a time,
  // so its backlog sweeps across both thresholds. Credit and multicast heads
  // change under it.
  bit filling[MODULES];
  int peak[MODULES];

  task automatic walk(int o);
    int b = $urandom_range(0, MODULES - 1);
    int l = $urandom_range(0, LOCS - 1);
    int drop;
    if ($urandom_range(0, 3) != 0) return;
    if (filling[o]) begin
      if ($urandom_range(0, 49) == 0) set_cells(o, b, l, $urandom_range(LOOP_CELLS, COUNT_MAX));
      else if (cells(o, b, l) < COUNT_MAX) set_cells(o, b, l, cells(o, b, l) + 1);
      if (om_cells(o) >= peak[o]) filling[o] = 0;
    end else begin
      for (int tries = 0; tries < 4 * LOCS && cells(o, b, l) == 0; tries++) begin
        b = $urandom_range(0, MODULES - 1);
        l = $urandom_range(0, LOCS - 1);
      end
      drop = $urandom_range(1, 2);
      if (cells(o, b, l) > 0) set_cells(o, b, l, (cells(o, b, l) > drop) ? cells(o, b, l) - drop : 0);
      if (cells(o, b, l) > 0 && $urandom_range(0, 49) == 0) set_cells(o, b, l, 0);
      if (om_cells(o) == 0) begin
        filling[o] = 1;
        peak[o] = $urandom_range(1, 3 * LOOP_CELLS);
      end
    end
  endtask

  task automatic stir();
    int o = $urandom_range(0, MODULES - 1);
    int b = $urandom_range(0, MODULES - 1);
    int q = $urandom_range(0, CLASSES - 1);
    if ($urandom_range(0, 7) == 0) begin
      uc_room[$urandom_range(0, MODULES * OM_LOCS - 1)] = $urandom_range(0, 2) != 0;
    end
    if ($urandom_range(0, 7) == 0) begin
      mc_room[$urandom_range(0, MODULES * OM_LOCS - 1)] = $urandom_range(0, 2) != 0;
    end
    if ($urandom_range(0, 3) == 0) begin
      mc_head_map[((o*MODULES+b)*CLASSES+q)*MOD_PORTS+:MOD_PORTS] =
          ($urandom_range(0, 1) == 0) ? MOD_PORTS'(1 << $urandom_range(0, MOD_PORTS - 1)) :
          MOD_PORTS'($urandom);
    end
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    for (int o = 0; o < MODULES; o++) begin
      filling[o] = 1;
      peak[o] = $urandom_range(1, 3 * LOOP_CELLS);
    end

    repeat (3) @(negedge clk);
    rst = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      for (int o = 0; o < MODULES; o++) walk(o);
      stir();

      // reset under traffic, the banks keep their cells
      if (cycle == CYCLES / 2) begin
        rst = 1'b1;
        repeat (2) @(negedge clk);
        rst = 1'b0;
      end
    end
    repeat (AGE + MODULES) @(negedge clk);

    $display("cm_level: %0d checks, to high %0d, held high %0d, high to low %0d, low at half a loop %0d, to idle %0d, high by classes above %0d",
             samples, to_high, held_high, high_to_low, below_loop_low, to_idle,
             high_by_classes_above);
    $display("cm_level: cells held by OM credit seen %0d unicast %0d multicast, multicast counted %0d",
             excluded_uc, excluded_mc, counted_mc);
    if (to_high == 0 || held_high == 0 || high_to_low == 0 || below_loop_low == 0 ||
        to_idle == 0 || excluded_uc == 0 || excluded_mc == 0 || counted_mc == 0 ||
        (CLASSES > 1 && high_by_classes_above == 0)) begin
      fail("a case of the level rule did not occur");
    end
    if (errors != 0) $fatal(1, "FAIL tb_flo_cm_level");
    $display("PASS tb_flo_cm_level");
    $finish;
  end

endmodule
