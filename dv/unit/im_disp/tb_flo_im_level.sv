module tb_flo_im_level;

`ifdef TB_CENTERS
  parameter CENTERS = `TB_CENTERS;
`else
  parameter CENTERS = 4;
`endif
`ifdef TB_MODULES
  parameter MODULES = `TB_MODULES;
`else
  parameter MODULES = 2;
`endif
`ifdef TB_CLASSES
  parameter CLASSES = `TB_CLASSES;
`else
  parameter CLASSES = 2;
`endif
  parameter MOD_PORTS = 2;

  `include "flo_defs.vh"

  localparam int PAIRS = MODULES * CLASSES;
  localparam int TRIALS = 4000;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  logic [CENTERS-1:0] enable;
  logic [CENTERS*LANE_DATA_LEVEL_W-1:0] data;
  logic [CENTERS*LANE_LEVEL_W-1:0] clean;
  logic [CENTERS*LANE_LEVEL_W-1:0] flip;
  logic [PAIRS*CENTERS-1:0] best;
  logic [PAIRS*CENTERS-1:0] over;

  for (genvar j = 0; j < CENTERS; j++) begin : g_enc
    flo_lane_enc #(
        .DATA_W(LANE_DATA_LEVEL_W)
    ) u_enc (
        .data(data[j*LANE_DATA_LEVEL_W+:LANE_DATA_LEVEL_W]),
        .lane(clean[j*LANE_LEVEL_W+:LANE_LEVEL_W])
    );
  end

  flo_im_level #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .enable      (enable),
      .s_level_lane(clean ^ flip),
      .best_reg    (best),
      .over_reg    (over)
  );

  int passed;
  int failed;

  // levels as the input module reads them: a lane with two flipped bits reads highest
  function automatic int seen(input int j, input int pair, input int flips[CENTERS]);
    if (flips[j] >= 2) return int'(LEVEL_MAX);
    return int'(data[(j*PAIRS+pair)*LEVEL_W+:LEVEL_W]);
  endfunction

  task automatic check(input int flips[CENTERS]);
    for (int pair = 0; pair < PAIRS; pair++) begin
      int lowest;
      int last;
      int lowest_all;
      logic [CENTERS-1:0] want_best;
      logic [CENTERS-1:0] want_over;
      last = (pair / CLASSES) * CLASSES + CLASSES - 1;
      lowest = 4;
      for (int j = 0; j < CENTERS; j++) begin
        if (enable[j] && seen(j, pair, flips) < lowest) lowest = seen(j, pair, flips);
      end
      // ties go to the lowest level of the last class, which counts every class
      lowest_all = 4;
      for (int j = 0; j < CENTERS; j++) begin
        if (enable[j] && seen(j, pair, flips) == lowest && seen(j, last, flips) < lowest_all)
          lowest_all = seen(j, last, flips);
      end
      for (int j = 0; j < CENTERS; j++) begin
        want_best[j] = enable[j] && seen(j, pair, flips) == lowest
            && (seen(j, last, flips) == lowest_all || lowest_all == int'(LEVEL_MAX));
        want_over[j] = enable[j] && seen(j, pair, flips) >= int'(LEVEL_HIGH)
            && lowest < seen(j, pair, flips);
      end
      if (best[pair*CENTERS+:CENTERS] == want_best && over[pair*CENTERS+:CENTERS] == want_over) begin
        passed++;
      end else begin
        failed++;
        $error("pair %0d: best %b over %b, expected %b and %b", pair,
               best[pair*CENTERS+:CENTERS], over[pair*CENTERS+:CENTERS], want_best, want_over);
      end
    end
  endtask

  initial begin
    int flips[CENTERS];
    passed = 0;
    failed = 0;
    enable = '0;
    data = '0;
    flip = '0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    for (int t = 0; t < TRIALS; t++) begin
      @(negedge clk);
      enable = CENTERS'($urandom);
      if (t % 5 == 0) enable = '1;
      for (int w = 0; w < CENTERS * LANE_DATA_LEVEL_W; w += 32) begin
        int unsigned word;
        word = $urandom;
        // mostly idle and low links, so that a lower link is often there
        if (t % 3 == 0) word = word & $urandom;
        for (int i = 0; i < 32 && w + i < CENTERS * LANE_DATA_LEVEL_W; i++) data[w+i] = word[i];
      end
      flip = '0;
      for (int j = 0; j < CENTERS; j++) begin
        flips[j] = ($urandom % 8 == 0) ? 1 + $urandom % 2 : 0;
        for (int f = 0; f < flips[j]; f++) begin
          flip[j*LANE_LEVEL_W+f*3+1] = 1'b1;
        end
      end

      // the decode register, then the rank register
      @(posedge clk);
      @(posedge clk);
      @(negedge clk);
      check(flips);
    end

    if (failed == 0) $display("PASS tb_flo_im_level: %0d checks", passed);
    else $display("FAIL tb_flo_im_level: %0d of %0d checks failed", failed, passed + failed);
    $finish;
  end

endmodule
