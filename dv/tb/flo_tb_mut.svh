  // no error, interrupt or ECC count may follow a reset on an idle block
  task automatic expect_quiet(input string when);
    logic [31:0] data;
    expect_reg(REG_INT_RAW, 32'hFFFF_FFFF, 32'h0, {"INT_RAW ", when});
    expect_reg(REG_ERR_LOG, 32'hFFFF_FFFF, 32'h0, {"ERR_LOG ", when});
    for (int g = 0; g < PORTS; g++) begin
      for (int p = 0; p < CLASSES; p++) begin
        logic [15:0] base = 16'h1000 + 16'((g * 4 + p) * 32);
        apb_read(base + 16'h14, data);
        check(data == 0, $sformatf("ECC_SINGLE of %0d.%0d reads %0d %s", g, p, data, when));
        apb_read(base + 16'h18, data);
        check(data == 0, $sformatf("ECC_DOUBLE of %0d.%0d reads %0d %s", g, p, data, when));
      end
    end
  endtask

  task automatic test_reset_quiet();
    wait_cycles(8);
    expect_quiet("after the first reset");
    for (int i = 0; i < 2; i++) begin
      flo_model_add_bernoulli(-1, load_or(0.5), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
      wait_cycles(cycles);
      flo_model_stop();
      flo_model_clear_traffic();
      while (owed() != 0) @(posedge clk);
      apply_reset(1 + i);
      wait_cycles(8);
      expect_quiet("after a reset that followed traffic");
    end
    $display("RESULT reset_quiet resets=3");
  endtask

  // A multicast cell must reach an empty location of a paused pair even when
  // that pair's class share of the output-module pool is used up, because
  // every location keeps one reserved cell. Another member in the same output
  // module is served from the same copy, so it sees whether the cell got in.
  task automatic test_multicast_reserve();
    int paused = 0;
    int member = 1;
    int cls = CLASSES - 1;
    int group = 3;
    int warm = 600;
    longint already;
    group_set(group, (64'h1 << paused) | (64'h1 << member));
    tm.add_pause(paused, cls, cycle, cycle + warm + cycles);
    for (int g = 0; g < PORTS; g++) flo_model_add_flow(g, paused, cls, 0.5, cycle, cycle + warm);
    wait_cycles(warm);
    already = count(COUNT_DELIVERED_MC_PAIR, member * CLASSES + cls);
    flo_model_inject_multicast(PORTS - 1, group, cls);
    wait_cycles(cycles);
    $display("RESULT multicast_reserve member=%0d copies=%0d while port %0d paused class %0d",
             member, count(COUNT_DELIVERED_MC_PAIR, member * CLASSES + cls) - already, paused, cls);
    check(count(COUNT_DELIVERED_MC_PAIR, member * CLASSES + cls) == already + 1, $sformatf(
          "port %0d got no copy of a multicast cell while port %0d paused class %0d",
          member,
          paused,
          cls
          ));
    drain_within(5000);
  endtask
