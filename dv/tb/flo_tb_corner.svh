  // first two cycles after reset
  logic [PORTS-1:0] first_sample_valid;
  logic [PORTS-1:0] first_sample_ready;
  logic [PORTS-1:0] first_sample_out;
  logic first_sample_avail;
  logic [PORTS-1:0] second_sample_ready;
  logic [1:0] reset_trail;

  always @(posedge clk) begin
    reset_trail <= {reset_trail[0], rst};
    if (!rst && reset_trail[0]) begin
      first_sample_valid <= s_axis_tvalid;
      first_sample_ready <= s_axis_tready;
      first_sample_out <= m_axis_tvalid;
      first_sample_avail <= |{avail_uc, avail_mc, avail_pool};
    end
    if (!rst && !reset_trail[0] && reset_trail[1]) second_sample_ready <= s_axis_tready;
  end

  // cells of one watched unicast flow
  int watch_src = -1;
  int watch_dst;
  int watch_cls;
  longint watch_accepted;
  longint watch_released;
  longint watch_delivered;
  longint watch_in[CENTERS];
  longint watch_out[CENTERS];
  int watch_last_center = -1;
  int watch_last_release = -1;
  int watch_last_accept = -1;

  function automatic bit watch_words(logic [63:0] header, logic [63:0] word1, logic [63:0] word2);
    return watch_src >= 0 && cell_of_flow(header, word1, word2, watch_src, watch_dst, watch_cls, 1'b0);
  endfunction

  function automatic bit watch_link(logic [3*CODE_BITS-1:0] words);
    return watch_words(words[63:0], words[CODE_BITS+:64], words[2*CODE_BITS+:64]);
  endfunction

  function automatic bit watch_beat(logic [BEAT_BITS-1:0] beat);
    return watch_words(beat[63:0], beat[64+:64], beat[128+:64]);
  endfunction

  function automatic void watch_start(int src, int dst, int cls);
    watch_src = src;
    watch_dst = dst;
    watch_cls = cls;
    watch_accepted = 0;
    watch_released = 0;
    watch_delivered = 0;
    watch_last_center = -1;
    watch_last_release = -1;
    watch_last_accept = -1;
    foreach (watch_in[k]) begin
      watch_in[k]  = 0;
      watch_out[k] = 0;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst && watch_src >= 0) begin
      if (s_axis_tvalid[watch_src] && s_axis_tready[watch_src] && !s_axis_tlast[watch_src] &&
          watch_beat(s_axis_tdata[watch_src*BEAT_BITS+:BEAT_BITS])) begin
        watch_accepted++;
        watch_last_accept = cycle;
      end
      for (int k = 0; k < MODULES * CENTERS; k++)
      if (dut.im_link_vld[k] && dut.im_link_sop[k] &&
          watch_link(dut.im_link_data[k*LINK_BITS+:3*CODE_BITS])) begin
        watch_in[k%CENTERS]++;
        watch_released++;
        watch_last_center  = k % CENTERS;
        watch_last_release = cycle;
      end
      for (int k = 0; k < CENTERS * MODULES; k++)
      if (dut.cm_out_vld[k] && dut.cm_out_sop[k] &&
          watch_link(dut.cm_out_data[k*LINK_BITS+:3*CODE_BITS]))
        watch_out[k/MODULES]++;
      if (m_axis_tvalid[watch_dst] && m_axis_tready[watch_dst] && !m_axis_tlast[watch_dst] &&
          watch_beat(m_axis_tdata[watch_dst*BEAT_BITS+:BEAT_BITS]))
        watch_delivered++;
    end
  end

  // the other inputs also load the flow's port, so its cells queue in the center module it is
  // pinned to, which is then fenced
  task automatic test_fence_pinned();
    int src = rng.below(PORTS);
    int dst = rng.below(PORTS);
    int cls = rng.below(CLASSES);
    int rounds = 3;
    flo_model_add_paced(src, dst, cls, 1.0, cycle, -1);
    for (int g = 0; g < PORTS; g++)
      if (g != src) flo_model_add_bernoulli(g, 0.2, 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    watch_start(src, dst, cls);
    wait_cycles(300);
    for (int round = 0; round < rounds; round++) begin
      int center;
      int held;
      int waited;
      int start = cycle;
      int moved = -1;
      longint entered_fenced;
      longint delivered_before;
      longint other_before = 0;
      string what;

      // module holding the flow
      do @(posedge clk);
      while (!(watch_last_center >= 0 && watch_in[watch_last_center] - watch_out[watch_last_center] >= 2) &&
             cycle - start < 2000);
      center = watch_last_center;
      what = $sformatf("round %0d, flow %0d to %0d class %0d pinned to center module %0d", round,
                       src, dst, cls, center);
      check(center >= 0, $sformatf("round %0d: the flow held no cell in a center module", round));
      if (center < 0) break;
      for (int k = 0; k < CENTERS; k++) if (k != center) other_before += watch_in[k];
      clear_int(INT_FENCE_DONE);
      apb_write(REG_FENCE_REQ, 32'h1 << center);
      held = int'(watch_in[center] - watch_out[center]);
      check(held > 0, $sformatf("%s: no cell of the flow in the module at the request", what));
      expect_fence(center, 1'b0, 1'b1, {what, ", right after the request"});

      // flow moves to another module
      fork
        wait_fenced(center, waited);
        begin
          longint other;
          int from = cycle;
          do begin
            @(posedge clk);
            other = 0;
            for (int k = 0; k < CENTERS; k++) if (k != center) other += watch_in[k];
          end while (other == other_before && cycle - from < FENCE_TIMEOUT);
          if (other != other_before) moved = cycle - from;
        end
      join
      expect_int(INT_FENCE_DONE, what);
      check(watch_in[center] == watch_out[center], $sformatf(
            "%s: fenced with %0d cells of the flow still inside", what,
            watch_in[center] - watch_out[center]));
      check(moved >= 0, $sformatf("%s: no cell of the flow entered another center module", what));

      // fenced
      entered_fenced = cm_cells_in[center];
      delivered_before = watch_delivered;
      wait_cycles(300);
      check(cm_cells_in[center] == entered_fenced, $sformatf(
            "%s: %0d cells entered the module while it was fenced", what,
            cm_cells_in[center] - entered_fenced));
      check(watch_delivered > delivered_before, $sformatf(
            "%s: the flow delivered nothing in 300 cycles of the fence", what));
      $display(
          "RESULT fence_pinned round=%0d center=%0d held_at_request=%0d drain_cycles=%0d moved_after=%0d fenced_rate=%.4f (rate not gated)",
          round, center, held, waited, moved, real'(watch_delivered - delivered_before) / 150.0);

      apb_write(REG_FENCE_REQ, 32'h0);
      expect_fence(center, 1'b0, 1'b0, {what, ", returned to service"});
      wait_cycles(200 + rng.below(100));
    end
    flo_model_stop();
    wait_cycles(10);
    $display("RESULT fence_pinned flow=%0d>%0d.%0d accepted=%0d delivered=%0d", src, dst, cls,
             watch_accepted, watch_delivered);
    watch_src = -1;
    drain_within(5000);
  endtask

  // forced cells fill a parked location to 1 + IM_PARK_CAP cells and no further
  task automatic test_pause_queue_cap();
    int src = rng.below(PORTS);
    int cls = CLASSES - 1;
    int paused = (src / MOD_PORTS * MOD_PORTS + MOD_PORTS + rng.below(MOD_PORTS)) % PORTS;
    int beside = (paused + 1 + rng.below(PORTS - 1)) % PORTS;
    real beside_load = 0.5;
    int forced = 24;
    int fill = 600;
    int park = 64;
    int location = (src * PORTS + paused) * CLASSES + cls;
    int start;
    int held_before;
    int room;
    int expected_drops;
    longint released_before;
    longint admitted;
    logic [31:0] drops;
    real rate;
    watch_start(src, paused, cls);
    tm.add_pause(paused, cls, cycle, cycle + 1000000);
    flo_model_add_flow(src, paused, cls, 0.25, cycle, cycle + fill);
    flo_model_add_paced(src, beside, cls, beside_load, cycle, -1);
    for (int g = 0; g < PORTS; g++)
      if (g != src) flo_model_add_bernoulli(g, 0.2, 0.0, 0, CLASSES - 2, 1.0, cycle, -1);
    $display("pause_queue_cap: port %0d class %0d paused, fed by port %0d, beside flow to port %0d",
             paused, cls, src, beside);
    wait_cycles(fill);

    // parked
    start = cycle;
    while ((avail_uc[location] !== 1'b0 || cycle - watch_last_release < park ||
            cycle - watch_last_accept < park) && cycle - start < 2000)
      @(posedge clk);
    check(cycle - start < 2000, "pause_queue_cap: the paused location did not park");
    held_before = int'(watch_accepted - watch_released);
    released_before = watch_released;
    room = held_before < 1 + IM_PARK_CAP ? 1 + IM_PARK_CAP - held_before : 0;
    expected_drops = forced - room;

    // forced cells
    clear_errors();
    for (int i = 0; i < forced; i++) flo_model_inject_special(src, paused, cls, KIND_FORCED);
    wait_cycles(2 * forced + 60);
    check(watch_released == released_before, $sformatf(
          "pause_queue_cap: the location released %0d cells during the forced cells, so it was not parked",
          watch_released - released_before));
    apb_read(16'h1000 + 16'((src * 4 + cls) * 32) + 16'h08, drops);
    $display(
        "RESULT pause_queue_cap src=%0d pair=%0d.%0d held_before=%0d forced=%0d drops=%0d expected=%0d cap=%0d",
        src, paused, cls, held_before, forced, drops, expected_drops, 1 + IM_PARK_CAP);
    check(drops == expected_drops, $sformatf(
          "pause_queue_cap: %0d of %0d forced cells dropped with %0d held in the parked location, %0d expected at a cap of %0d cells",
          drops, forced, held_before, expected_drops, 1 + IM_PARK_CAP));
    expect_error(CODE_ROOM, src, cls, INT_ROOM_DROP, "cells forced into the parked location");
    check(avail_uc[location] === 1'b0, "pause_queue_cap: the location at its cap advertises room");
    check(avail_pool[src*CLASSES+cls] === 1'b1, $sformatf(
          "pause_queue_cap: the pool bit of input %0d class %0d closed with one location at its park cap",
          src, cls));

    // flow beside it, once caught up on the forced cells
    wait_cycles(200);
    set_window(cycle, cycle + cycles);
    wait_cycles(cycles);
    rate = real'(count(COUNT_DELIVERED_PAIR, beside * CLASSES + cls)) /
        real'(line_slots(cycles)) / beside_load;
    $display("RESULT pause_queue_cap beside=%0d.%0d rate=%.4f of offered limit=0.99 pool_bit=%0b",
             beside, cls, rate, avail_pool[src*CLASSES+cls]);
    check(rate >= 0.99, $sformatf(
          "pause_queue_cap: the flow from %0d to %0d class %0d ran at %.4f of its offered rate beside the parked location",
          src, beside, cls, rate));
    check(watch_released == released_before, "pause_queue_cap: the paused location released a cell");

    // pause ends
    flo_model_stop();
    wait_cycles(10);
    admitted = watch_accepted - expected_drops;
    tm.clear_pause();
    start = cycle;
    while (watch_delivered < admitted && cycle - start < 2000) @(posedge clk);
    $display("RESULT pause_queue_cap delivered_after_pause=%0d admitted=%0d", watch_delivered,
             admitted);
    check(watch_delivered == admitted, $sformatf(
          "pause_queue_cap: %0d cells of the pair delivered after the pause, %0d admitted",
          watch_delivered, admitted));
    watch_src = -1;
    drain_within(5000);
  endtask

  task automatic test_reset_full();
    for (int i = 0; i < 2; i++) begin
      int center = rng.below(CENTERS);
      int flushed = rng.below(PORTS);
      int paused = (flushed + 1 + rng.below(PORTS - 1)) % PORTS;
      int group = 1 + rng.below(GROUPS - 1);
      int length = 2 + 2 * i;
      int start;
      int midcell_outputs = 0;
      int ended_outputs = 0;
      int framing = 0;
      longint cells_inside;
      longint entered;
      logic [PORTS-1:0] edge_valid;
      logic [PORTS-1:0] reset_valid;
      logic [31:0] data;
      bit ready_in_reset = 1'b0;
      bit ok;
      string what = $sformatf("reset %0d of %0d cycles", i, length);

      // state to clear
      apb_write(REG_CTRL, 32'h1);
      apb_write(REG_INT_ENABLE, 32'hFF);
      if (CLASSES > 1) apb_write(REG_QUANTUM + 16'h4, 32'd512);
      apb_write(REG_IM_LOC_CAP, 32'd12);
      group_set(group, all_ports());
      flo_model_add_bernoulli(-1, 1.0, 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
      tm.add_pause(paused, CLASSES - 1, cycle, cycle + 1000000);
      wait_cycles(cycles / 4);
      flush_request(flushed, 1'b1);
      apb_write(REG_FENCE_REQ, 32'h1 << center);
      wait_cycles(cycles / 4);

      // the first reset lands while outputs are in mid-cell, the second between their cells
      start = cycle;
      do @(posedge clk);
      while (!(&s_axis_tvalid && |(m_axis_tvalid & m_axis_tready &
                                   (i == 0 ? ~m_axis_tlast : m_axis_tlast))) &&
             cycle - start < 500);
      edge_valid = s_axis_tvalid;
      cells_inside = count(COUNT_PENDING, 0);
      for (int d = 0; d < PORTS; d++) begin
        midcell_outputs += m_axis_tvalid[d] && m_axis_tready[d] && !m_axis_tlast[d];
        ended_outputs += m_axis_tvalid[d] && m_axis_tready[d] && m_axis_tlast[d];
      end
      rst_request = 1'b1;

      // apb write held through reset
      @(negedge clk);
      s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'b1;
      s_apb_paddr = REG_INT_ENABLE;
      s_apb_pwdata = 32'h3;
      s_apb_pstrb = 4'hF;
      @(posedge clk);
      reset_valid = s_axis_tvalid;
      ready_in_reset |= s_apb_pready !== 1'b0;
      @(negedge clk);
      s_apb_penable = 1'b1;
      for (int k = 1; k < length; k++) begin
        @(posedge clk);
        ready_in_reset |= s_apb_pready !== 1'b0;
        if (k < length - 1) @(negedge clk);
      end
      rst_request = 1'b0;

      // first cycle after reset
      for (int g = 0; g < PORTS; g++)
      flo_model_inject_special(g, rng.below(PORTS), rng.below(CLASSES), KIND_FORCED);
      @(negedge clk);
      apb_now(1'b0, REG_INT_ENABLE, 32'h0, data, ok);
      $display(
          "RESULT reset_full %s inputs_at_edge=%0d/%0d inputs_in_reset=%0d/%0d cells_inside=%0d outputs_first_beat=%0d outputs_last_beat=%0d",
          what, $countones(edge_valid), PORTS, $countones(reset_valid), PORTS, cells_inside,
          midcell_outputs, ended_outputs);
      check(&edge_valid, $sformatf(
            "%s: inputs 0x%0h idle in the cycle before reset, so the load was not full", what,
            ~edge_valid));
      check(i == 0 ? midcell_outputs > 0 : ended_outputs > 0, $sformatf(
            "%s: no output sent a %s beat in the cycle before reset", what, i == 0 ? "first" : "last"));
      check(!ready_in_reset, $sformatf("%s: pready rose for an access held through reset", what));
      check(ok && data == 32'h0, $sformatf(
            "%s: INT_ENABLE read in the first cycle after reset gave 0x%0h (completed %0b), and a write held through reset must not land",
            what, data, ok));
      check(&first_sample_valid, $sformatf("%s: inputs 0x%0h offered no beat in the first cycle",
                                           what, ~first_sample_valid));
      check(first_sample_ready == '0 && !first_sample_avail, $sformatf(
            "%s: tready 0x%0h or an availability bit open in the first cycle after reset", what,
            first_sample_ready));
      check(first_sample_out == '0, $sformatf(
            "%s: outputs 0x%0h valid in the first cycle after reset", what, first_sample_out));
      check(&second_sample_ready, $sformatf("%s: tready 0x%0h in the second cycle after reset",
                                            what, second_sample_ready));

      // a partial cell left upstream by the reset may log a framing error, which the model counts
      expect_reg(REG_CTRL, 32'hFFFF_FFFF, 32'h0, {what, ", CTRL"});
      if (CLASSES > 1)
        expect_reg(REG_QUANTUM + 16'h4, 32'hFFFF_FFFF, QUANTUM_RESET, {what, ", QUANTUM[1]"});
      expect_reg(REG_IM_LOC_CAP, 32'hFFFF_FFFF, IM_LOC_CAP_RESET, {what, ", IM_LOC_CAP"});
      expect_reg(REG_FENCE_REQ, 32'hFFFF_FFFF, 32'h0, {what, ", FENCE_REQ"});
      expect_reg(REG_FENCE_STATUS, 32'hFFFF_FFFF, 32'h0, {what, ", FENCE_STATUS"});
      expect_reg(REG_DRAINING, 32'hFFFF_FFFF, 32'h0, {what, ", DRAINING"});
      expect_reg(REG_FLUSH_REQ_LO, 32'hFFFF_FFFF, 32'h0, {what, ", FLUSH_REQ_LO"});
      if (PORTS > 32) expect_reg(REG_FLUSH_REQ_HI, 32'hFFFF_FFFF, 32'h0, {what, ", FLUSH_REQ_HI"});
      expect_reg(REG_GROUP_INDEX, 32'hFFFF_FFFF, 32'h0, {what, ", GROUP_INDEX"});
      for (int g = 0; g < PORTS; g++) framing += int'(count(COUNT_FRAME_ERR_PORT, g));
      expect_reg(REG_INT_RAW, 32'hFFFF_FFFF, framing > 0 ? 32'h2 : 32'h0, $sformatf(
                 "%s, INT_RAW with %0d framing errors since", what, framing));
      expect_reg(REG_ERR_LOG, framing > 0 ? 32'h800F_0000 : 32'hFFFF_FFFF,
                 framing > 0 ? 32'h8002_0000 : 32'h0, $sformatf(
                 "%s, ERR_LOG with %0d framing errors since", what, framing));
      check(irq === 1'b0, $sformatf("%s: irq high after reset", what));

      // fence and group gone
      entered = cm_cells_in[center];
      wait_cycles(cycles / 4);
      check(cm_cells_in[center] > entered, $sformatf(
            "%s: center module %0d fenced before the reset took no cell after it", what, center));
      clear_errors();
      flo_model_inject_multicast(rng.below(PORTS), group, 0);
      wait_cycles(60);
      expect_reg(REG_ERR_LOG, 32'h800F_0000, 32'h8001_0000, {
                 what, ", multicast to a group committed before the reset"});
      clear_errors();
      apb_write(REG_INT_ENABLE, 32'h0);
      wait_cycles(cycles / 4);
      flo_model_stop();
      flo_model_clear_traffic();
      tm.clear_pause();
      start = cycle;
      while (owed() != 0 && cycle - start < 5000) @(posedge clk);
      check(owed() == 0, $sformatf("%s: %0d cells owed 5000 cycles after the traffic stopped",
                                   what, owed()));
    end
    $display("RESULT reset_full resets=2 lost_in_reset=%0d framing=%0d", count(COUNT_LOST_RESET, 0),
             count(COUNT_FRAME_ERR, -1));
    drain();
  endtask

  // cells of one location of input module 0 in each center module, counted on the links
  int row_port = -1;
  int row_cls;
  int row_resident[CENTERS];
  int row_pool_peak;
  int row_together_peak;
  int row_center_of[MOD_PORTS];

  function automatic int row_source(logic [3*CODE_BITS-1:0] words);
    logic [63:0] word2 = words[2*CODE_BITS+:64];
    if (!cell_of_flow(words[63:0], words[CODE_BITS+:64], word2, int'(word2[23:16]), row_port,
                      row_cls, 1'b0) || int'(word2[23:16]) >= MOD_PORTS)
      return -1;
    return int'(word2[23:16]);
  endfunction

  always @(posedge clk) begin
    int entering;
    int pool;
    if (!rst && row_port >= 0) begin
      entering = 0;
      pool = 0;
      for (int k = 0; k < CENTERS; k++) begin
        if (dut.im_link_vld[k] && dut.im_link_sop[k]) begin
          int a;
          a = row_source(dut.im_link_data[k*LINK_BITS+:3*CODE_BITS]);
          if (a >= 0) begin
            entering++;
            row_resident[k]++;
            if (row_center_of[a] == -1) row_center_of[a] = k;
            else if (row_center_of[a] != k) row_center_of[a] = -2;
          end
        end
      end
      for (int k = 0; k < CENTERS; k++) begin
        int link;
        link = k * MODULES + row_port / MOD_PORTS;
        if (dut.cm_out_vld[link] && dut.cm_out_sop[link] &&
            row_source(dut.cm_out_data[link*LINK_BITS+:3*CODE_BITS]) >= 0)
          row_resident[k]--;
      end
      foreach (row_resident[k]) if (row_resident[k] > 1) pool += row_resident[k] - 1;
      if (pool > row_pool_peak) row_pool_peak = pool;
      if (entering > row_together_peak) row_together_peak = entering;
    end
  end

  // Every input of input module 0 feeds one paused location at line rate, so that each queue is
  // pinned on its own center module and all of them have credit as the summed count nears
  // CM_LOC_CAP. A line-rate flow of the same row to the next port then starts beside it.
  task automatic test_summed_cap_row();
    int cls = 2;
    int feed_from = 100;
    int feed_length = 200;
    int settle = 200;
    int warm = warm_or(1000);
    int beside_from;
    int low;
    logic [31:0] cap;
    string centers = "";
    bit distinct = 1'b1;
    real rate;
    void'($value$plusargs("class=%d", cls));
    if (cls >= CLASSES) cls = CLASSES - 1;
    row_port = MOD_PORTS;
    row_cls = cls;
    row_pool_peak = 0;
    row_together_peak = 0;
    foreach (row_resident[k]) row_resident[k] = 0;
    foreach (row_center_of[a]) row_center_of[a] = -1;
    apb_read(REG_CM_LOC_CAP, cap);

    tm.add_pause(row_port, cls, cycle, cycle + 1000000);
    for (int a = 0; a < MOD_PORTS; a++)
      flo_model_add_paced(a, row_port, cls, 1.0, cycle + feed_from, cycle + feed_from + feed_length);
    beside_from = cycle + feed_from + feed_length + settle;
    flo_model_add_paced(0, row_port + 1, cls, 1.0, beside_from, -1);
    low = beside_from + warm;
    set_window(low, low + cycles);
    wait_cycles(low + cycles - cycle);

    for (int a = 0; a < MOD_PORTS; a++) begin
      centers = {centers, $sformatf(" %0d", row_center_of[a])};
      if (row_center_of[a] < 0) distinct = 1'b0;
      for (int b = 0; b < a; b++) if (row_center_of[b] == row_center_of[a]) distinct = 1'b0;
    end
    rate = real'(count(COUNT_DELIVERED_PAIR, (row_port + 1) * CLASSES + cls)) /
        real'(line_slots(cycles));
    $display("summed_cap_row: center module of the queue of input 0 to %0d (-2 for several):%s",
             MOD_PORTS - 1, centers);
    $display(
        "RESULT summed_cap_row class=%0d paused=%0d beside=%0d rate=%.4f pool_peak=%0d cap=%0d most_entering_together=%0d limit=0.99",
        cls, row_port, row_port + 1, rate, row_pool_peak, cap, row_together_peak);
    report_steady("summed_cap_row");
    check(distinct, $sformatf(
          "the queues of the paused location were not each pinned on their own center module (%s ), so the case was not made",
          centers));
    check(row_pool_peak <= int'(cap), $sformatf(
          "the paused location held %0d pool cells in the center modules, CM_LOC_CAP is %0d",
          row_pool_peak, cap));
    check(rate >= 0.99, $sformatf(
          "the flow from port 0 to port %0d class %0d beside the paused location ran at %.4f of line rate",
          row_port + 1, cls, rate));
    row_port = -1;
    drain();
  endtask

  task automatic test_corner(input string name);
    case (name)
      "fence_pinned": test_fence_pinned();
      "pause_queue_cap": test_pause_queue_cap();
      "reset_full": test_reset_full();
      "summed_cap_row": test_summed_cap_row();
      default: check(0, {"unknown test ", name});
    endcase
  endtask
