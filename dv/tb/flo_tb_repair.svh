  localparam logic [15:0] REG_OM_CLASS_CAP = 16'h0150;
  localparam int REPAIR_TIMEOUT = 6000;

  // two flipped bits on the OM-to-CM return lane of one (center module, output module, port),
  // taken on the next unicast return of the armed class
  int oret_arm_center = -1;
  int oret_arm_module;
  int oret_arm_port;
  int oret_arm_cls;
  int oret_hits;
  int oret_hit_cycle;
  logic [CENTERS*MODULES*MOD_PORTS*LANE_OC_W-1:0] oret_value;

  always @(negedge clk) begin
    int lane;
    int first;
    int second;
    logic [LANE_OC_W-1:0] word;
    if (oret_arm_center >= 0) begin
      lane = (oret_arm_center * MODULES + oret_arm_module) * MOD_PORTS + oret_arm_port;
      word = dut.cm_oret_lane[lane*LANE_OC_W+:LANE_OC_W];
      if (word[0] && !word[1] && int'(word[3:2]) == oret_arm_cls) begin
        first = rng.below(LANE_OC_W);
        second = (first + 1 + rng.below(LANE_OC_W - 1)) % LANE_OC_W;
        oret_value = dut.cm_oret_lane;
        oret_value[lane*LANE_OC_W+first] = ~oret_value[lane*LANE_OC_W+first];
        oret_value[lane*LANE_OC_W+second] = ~oret_value[lane*LANE_OC_W+second];
        // the network's checker compares this lane with the one that entered, so it is held off
        // for the cycle of the flip
        $assertoff(0, dut.u_credit_om_cm.u_flo_credit_chk);
        force dut.cm_oret_lane = oret_value;
        $display("repair: return of port %0d class %0d of output module %0d to center module %0d, bits %0d and %0d flipped at cycle %0d",
                 oret_arm_port, oret_arm_cls, oret_arm_module, oret_arm_center, first, second, cycle);
        oret_hits++;
        oret_hit_cycle = cycle;
        oret_arm_center = -1;
        @(negedge clk);
        release dut.cm_oret_lane;
        @(negedge clk);
        $asserton(0, dut.u_credit_om_cm.u_flo_credit_chk);
      end
    end
  end

  task automatic oret_lose(int center, int dst, int cls, input string what);
    int hits_before = oret_hits;
    int start = cycle;
    oret_arm_module = dst / MOD_PORTS;
    oret_arm_port = dst % MOD_PORTS;
    oret_arm_cls = cls;
    oret_arm_center = center;
    while (oret_hits == hits_before && cycle - start < ECC_HIT_TIMEOUT) @(posedge clk);
    oret_arm_center = -1;
    check(oret_hits > hits_before, $sformatf(
          "%s: no return of port %0d class %0d to center module %0d in %0d cycles",
          what,
          dst,
          cls,
          center,
          ECC_HIT_TIMEOUT
          ));
  endtask

  // the center module that holds cells of the watched flow
  task automatic repair_pinned_center(output int center, input string what);
    int start = cycle;
    do @(posedge clk);
    while (!(watch_last_center >= 0 && watch_in[watch_last_center] > watch_out[watch_last_center])
           && cycle - start < 2000);
    center = watch_last_center;
    check(center >= 0, $sformatf("%s: the flow held no cell in a center module", what));
    if (center < 0) center = 0;
  endtask

  // the report of a lost return blamed on the center module
  task automatic repair_expect_report(int center, bit auto_fence, input string what);
    wait_cycles(FENCE_REACH);
    expect_reg(REG_FATAL_STATUS, 32'h7, 32'h1, {what, ", FATAL_STATUS"});
    expect_reg(REG_ERR_LOG, 32'hFFFF_FFFF, 32'h8000_0000 | (32'(CODE_CTL_DOUBLE) << 16) | 32'(center),
               {what, ", ERR_LOG"});
    expect_reg(REG_FENCE_REQ, 32'hFFFF_FFFF, auto_fence ? 32'h1 << center : 32'h0,
               {what, ", FENCE_REQ"});
  endtask

  // DRAINING of the module falls within the limit
  task automatic repair_wait_end(int center, int limit, input string what, output int waited);
    int start = cycle;
    logic [31:0] draining;
    do apb_read(REG_DRAINING, draining); while (draining[center] && cycle - start < limit);
    waited = cycle - start;
    check(draining[center] === 1'b0, $sformatf(
          "%s: center module %0d still draining %0d cycles after the lost return",
          what, center, cycle - oret_hit_cycle));
  endtask

  // the class-0 bound over the repair, for the queues other than the repaired flow
  function automatic void repair_class0_bound(input string what);
    longint worst = count(COUNT_LAT_MAX, 0);
    $display("RESULT %s class0_max_during_repair=%0d cells=%0d limit=%0d", test_name, worst,
             count(COUNT_LAT_CELLS, 0), LOADED_LIMIT);
    check(worst <= LOADED_LIMIT, $sformatf(
          "%s: a class-0 cell took %0d cycles during the repair", what, worst));
  endfunction

  // delivery, order and credits after the repair, then the repaired location at line rate
  task automatic repair_finish(int src, int dst, int cls, input string what);
    int warm = warm_or(1000);
    real rate;
    watch_src = -1;
    drain_within(5000);
    ecc_expect_idle_credits({what, ", after the drain"});
    apb_write(REG_OM_LOC_CAP, 32'(OM_LOC_CAP_RESET));
    flo_model_add_paced(src, dst, cls, 1.0, cycle, -1);
    set_window(cycle + warm, cycle + warm + cycles);
    wait_cycles(warm + cycles);
    rate = real'(count(COUNT_DELIVERED_PAIR, dst * CLASSES + cls)) / real'(line_slots(cycles));
    $display("RESULT %s flow=%0d>%0d.%0d rate_after_repair=%.4f limit=0.99", test_name, src, dst,
             cls, rate);
    report_steady({test_name, " after the repair"});
    check(rate >= 0.99, $sformatf(
          "%s: the flow from %0d to %0d class %0d ran at %.4f of line rate after the repair",
          what, src, dst, cls, rate));
    drain_within(5000);
  endtask

  // With OM_LOC_CAP at 0 the flow's location in the output module holds its reserved cell only,
  // so the count that the lost return leaves one too high stops every pick of that location.
  // The location must be repaired on its own before the module can drain.
  task automatic test_repair_loc_cap0();
    int src = rng.below(MOD_PORTS);
    int dst = MOD_PORTS + rng.below(PORTS - MOD_PORTS);
    int cls = CLASSES - 1;
    int center;
    int waited;
    string what;
    apb_write(REG_OM_LOC_CAP, 0);
    contain_prepare(1'b1);
    flo_model_add_paced(src, dst, cls, 1.0, cycle, -1);
    flo_model_add_bernoulli(-1, load_or(0.1), 0.0, 0, 0, 1.0, cycle, -1);
    if (CLASSES > 2) flo_model_add_bernoulli(-1, 0.2, 0.0, 1, CLASSES - 2, 1.0, cycle, -1);
    watch_start(src, dst, cls);
    wait_cycles(300);
    repair_pinned_center(center, "OM_LOC_CAP 0");
    what = $sformatf("lost return of port %0d class %0d to center module %0d, OM_LOC_CAP 0", dst,
                     cls, center);
    oret_lose(center, dst, cls, what);
    flo_model_clear_latency();
    repair_expect_report(center, 1'b1, what);
    repair_wait_end(center, REPAIR_TIMEOUT, what, waited);
    expect_reg(REG_FENCE_STATUS, 32'h1 << center, 32'h1 << center, {what, ", FENCE_STATUS"});
    $display("RESULT repair_loc_cap0 center=%0d flow=%0d>%0d.%0d repaired_after=%0d held_at_end=%0d",
             center, src, dst, cls, cycle - oret_hit_cycle, watch_in[center] - watch_out[center]);
    repair_class0_bound(what);
    check(watch_in[center] == watch_out[center], $sformatf(
          "%s: %0d cells of the flow still in the module at the end of the repair", what,
          watch_in[center] - watch_out[center]));
    apb_write(REG_FENCE_REQ, 32'h0);
    apb_write(REG_FENCE_AUTO, 32'h1 << center);
    expect_fence_regs(32'h0, 32'h0, 32'h0, 32'h0, {what, ", back in service"});
    expect_carries(center, {what, ", back in service"});
    repair_finish(src, dst, cls, what);
  endtask

  // The flow's pair is paused right after the loss, so its own cells hold the class pool part of
  // its location in the output module, and software fences the module and returns it to service
  // during the repair. The other queues with cells in the module must leave it while the pause
  // holds, and the repair as a whole ends once the pause is over.
  task automatic test_repair_paused_pool();
    int src = rng.below(MOD_PORTS);
    int dst = MOD_PORTS + rng.below(PORTS - MOD_PORTS);
    int cls = CLASSES - 1;
    int hold = 1500;
    int pause_end;
    int center;
    int waited;
    int others_left = -1;
    longint resident;
    longint flow_resident;
    logic [31:0] draining;
    string what;
    contain_prepare(1'b0);
    flo_model_add_paced(src, dst, cls, 1.0, cycle, -1);
    flo_model_add_bernoulli(-1, load_or(0.1), 0.0, 0, 0, 1.0, cycle, -1);
    if (CLASSES > 2) flo_model_add_bernoulli(-1, 0.3, 0.0, 1, CLASSES - 2, 1.0, cycle, -1);
    watch_start(src, dst, cls);
    wait_cycles(300);
    repair_pinned_center(center, "paused pool");
    what = $sformatf("lost return of port %0d class %0d to center module %0d, then the pair paused",
                     dst, cls, center);
    oret_lose(center, dst, cls, what);
    pause_end = cycle + hold;
    tm.add_pause(dst, cls, cycle, pause_end);
    flo_model_clear_latency();
    repair_expect_report(center, 1'b0, what);
    apb_write(REG_FENCE_REQ, 32'h1 << center);
    wait_cycles(40);
    apb_write(REG_FENCE_REQ, 32'h0);
    expect_reg(REG_DRAINING, 32'h1 << center, 32'h1 << center, {what, ", DRAINING after the 0"});

    // every cell in the module but those of the paused pair leaves while the pause holds
    while (pause_end > cycle + 50) begin
      @(posedge clk);
      resident = cm_cells_in[center] - cm_cells_out[center];
      flow_resident = watch_in[center] - watch_out[center];
      if (others_left < 0 && resident == flow_resident) others_left = cycle;
    end
    apb_read(REG_DRAINING, draining);
    $display(
        "RESULT repair_paused_pool center=%0d flow=%0d>%0d.%0d others_left_after=%0d paused_cells_in_module=%0d other_cells_in_module=%0d draining_in_pause=%0b",
        center, src, dst, cls, others_left < 0 ? -1 : others_left - oret_hit_cycle, flow_resident,
        resident - flow_resident, draining[center]);
    check(others_left >= 0, $sformatf(
          "%s: %0d cells of other queues still in the module at the end of the pause", what,
          resident - flow_resident));
    if (flow_resident > 0)
      check(draining[center] === 1'b1, $sformatf(
            "%s: the repair ended while the module held %0d cells of the paused pair", what,
            flow_resident));

    repair_wait_end(center, REPAIR_TIMEOUT, what, waited);
    repair_class0_bound(what);
    $display("RESULT repair_paused_pool repaired_after=%0d after_pause=%0d", cycle - oret_hit_cycle,
             cycle - pause_end);
    expect_fence_regs(32'h0, 32'h0, 32'h0, 32'h0, {what, ", back in service"});
    expect_carries(center, {what, ", back in service"});
    repair_finish(src, dst, cls, what);
  endtask

  task automatic test_repair(input string name);
    case (name)
      "repair_loc_cap0": test_repair_loc_cap0();
      "repair_paused_pool": test_repair_paused_pool();
      default: check(0, {"unknown test ", name});
    endcase
  endtask
