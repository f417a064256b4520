  // level lanes of every input module flipped in two bits, at random bits in every cycle or at
  // the same two bits throughout
  localparam int LEVEL_BITS = MODULES * CENTERS * LANE_LEVEL_W;

  bit level_flip_on;
  bit level_flip_fixed;
  longint level_flip_cycles;
  flo_random level_rng;

  if (LEVEL_LANES) begin : g_level_tap
`ifndef VERILATOR
    logic [LEVEL_BITS-1:0] level_value;

    // the lane is sampled a moment after its own value returns, so every cycle gets fresh flips
    always @(negedge clk) begin
      int first;
      int second;
      release dut.im_level_lane;
      if (level_flip_on) begin
        #1;
        level_value = dut.im_level_lane;
        for (int lane = 0; lane < MODULES * CENTERS; lane++) begin
          first = level_flip_fixed ? 0 : level_rng.below(LANE_LEVEL_W);
          second = level_flip_fixed ? 1 :
              (first + 1 + level_rng.below(LANE_LEVEL_W - 1)) % LANE_LEVEL_W;
          level_value[lane*LANE_LEVEL_W+first] = ~level_value[lane*LANE_LEVEL_W+first];
          level_value[lane*LANE_LEVEL_W+second] = ~level_value[lane*LANE_LEVEL_W+second];
        end
        force dut.im_level_lane = level_value;
        level_flip_cycles++;
      end
    end
`endif
  end

  // Uniform load twice on one seed, the second run with every level lane unreadable, over the
  // window (level_corrupt) or from reset to the end (level_max). Levels only steer placement, so
  // the cells delivered in the window may differ by the steady-state tolerance and nothing else.
  task automatic test_level(bit whole_run);
    real load = load_or(0.9);
    int warm = warm_or(3000);
    longint delivered[2];
    longint offered[2];
    longint change;
    check(LEVEL_LANES != 0, "the testbench was built without its level lane tap (LEVEL_LANES=0)");
    level_rng = new(seed);
    level_flip_fixed = whole_run;
    for (int run = 0; run < 2; run++) begin
      int start;
      string what = $sformatf("%s, run %0d", test_name, run);
      level_flip_on = run == 1 && whole_run;
      level_flip_cycles = 0;
      apply_reset(4);
      flo_model_restart(seed);
      contain_prepare(1'b0);
      start = cycle + 1;
      flo_model_add_bernoulli(-1, load, 0.0, 0, CLASSES - 1, 1.0, start, start + warm + cycles);
      set_window(start + warm, start + warm + cycles);
      wait_cycles(warm);
      if (run == 1) level_flip_on = 1'b1;
      wait_cycles(cycles + 2);
      if (!whole_run) level_flip_on = 1'b0;
      delivered[run] = count(COUNT_DELIVERED, 0);
      offered[run] = count(COUNT_OFFERED, 0);
      $display("RESULT %s run=%0d delivered=%0d offered=%0d ratio=%.4f flipped_cycles=%0d",
               test_name, run, delivered[run], offered[run],
               real'(delivered[run]) / real'(offered[run]), level_flip_cycles);
      report_steady(what);
      drain();
      expect_reg(REG_FATAL_STATUS, 32'h7, 32'h0, {what, ", FATAL_STATUS"});
      expect_reg(REG_ERR_LOG, 32'h8000_0000, 32'h0, {what, ", ERR_LOG"});
      expect_reg(REG_INT_RAW, 32'h38, 32'h0, {what, ", INT_RAW error bits"});
      expect_fence_regs(32'h0, 32'h0, 32'h0, 32'h0, what);
      ecc_expect_idle_credits(what);
      level_flip_on = 1'b0;
    end

    change = delivered[1] - delivered[0];
    $display("RESULT %s delivered_change=%0d offered=%0d change=%.3f%% limit=0.2%%", test_name,
             change, offered[0], 100.0 * real'(change) / real'(offered[0]));
    check(level_flip_cycles > 0 || LEVEL_LANES == 0, "no level lane was flipped");
    check(offered[1] == offered[0], $sformatf(
          "the runs offered %0d and %0d cells, so they are not the same arrivals", offered[0],
          offered[1]));
    check((change < 0 ? -change : change) * 500 < offered[0], $sformatf(
          "unreadable level lanes changed the delivered cells by %0d of %0d offered", change,
          offered[0]));
  endtask
