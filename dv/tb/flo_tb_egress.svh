  // class-0 cells one port can receive within the zero-load latency, the cells the egress can
  // have taken from its output module that have not begun yet, and the cells of an output-module
  // location at the reset value of OM_LOC_CAP
  localparam int PIPELINE_CELLS = ZERO_LOAD_LIMIT / 2;
  localparam int TAKEN_CELLS = 3;
  localparam int OM_LOCATION_CELLS = 1 + 6;
  localparam logic [15:0] REG_HIST = 16'h3400;
  localparam int HIST_BINS = 16;

  // cells that begin on one watched port, in order, each with the class-0 cells owed to that
  // port in its first cycle
  int watch_port = -1;
  int watch_cycle[$];
  int watch_class[$];
  int watch_source[$];
  longint watch_owed[$];
  bit watch_second;
  bit watch_offered;

  always @(posedge clk) begin
    logic [BEAT_BITS-1:0] beat;
    if (rst || watch_port < 0) begin
      watch_second  = 1'b0;
      watch_offered = 1'b0;
    end else if (m_axis_tvalid[watch_port]) begin
      beat = m_axis_tdata[watch_port*BEAT_BITS+:BEAT_BITS];
      if (!watch_second && !watch_offered) begin
        watch_offered = 1'b1;
        watch_cycle.push_back(cycle - 1);
        watch_class.push_back(int'(beat[HDR_CLASS_LSB+:HDR_CLASS_W]));
        watch_source.push_back(int'(beat[HDR_SRC_LSB+:HDR_SRC_W]));
        watch_owed.push_back(count(COUNT_OWED_PAIR, watch_port * CLASSES));
      end
      if (m_axis_tready[watch_port]) begin
        watch_offered = 1'b0;
        watch_second  = !watch_second;
      end
    end
  end

  // m_axis_tready of the watched port raised in about one cycle in 20
  bit sparse_ready;
  flo_random ready_rng;

  always @(posedge clk) if (sparse_ready) tm.hold[watch_port] = ready_rng.below(20) != 0;

  // class-0 cells owed to the watched port, lowest and highest over a span
  bit owed_track;
  longint owed_low;
  longint owed_high;

  always @(posedge clk) begin
    if (owed_track) begin
      automatic longint owed0 = count(COUNT_OWED_PAIR, watch_port * CLASSES);
      if (owed0 < owed_low) owed_low = owed0;
      if (owed0 > owed_high) owed_high = owed0;
    end
  end

  // Two inputs send classes 0 and 1 to one port, which holds tready low for 300 cycles and then
  // raises it about once in 20 cycles, so both classes back up into the fabric. Cells begin in
  // the order they are taken from the output module, and at most TAKEN_CELLS taken cells wait,
  // so a class-1 cell was taken no earlier than the begin of the cell TAKEN_CELLS places ahead
  // of it. It is counted when the class-0 cells owed at that begin, less the class-0 cells
  // among those places, are PIPELINE_CELLS or more, because class 0 was then still queued.
  task automatic test_strict_backpressure();
    int port = rng.below(PORTS);
    int first = rng.below(PORTS);
    int second = (first + 1 + rng.below(PORTS - 1)) % PORTS;
    int inputs[2] = '{first, second};
    int stall = 300;
    int low;
    int high;
    int behind[2];
    int bulk[2];
    int sent0 = 0;
    int shown = 0;
    int taken0;
    longint beyond;
    longint capacity = longint'(CENTERS) * OM_LOCATION_CELLS;

    watch_port = port;
    ready_rng  = new(seed ^ 32'h5EED_0001);
    foreach (behind[i]) begin
      behind[i] = 0;
      bulk[i] = 0;
    end
    foreach (inputs[i]) begin
      flo_model_add_flow(inputs[i], port, 0, 0.1, cycle, -1);
      flo_model_add_flow(inputs[i], port, 1, 0.1, cycle, -1);
    end
    $display("strict_backpressure: inputs %0d and %0d to port %0d, classes 0 and 1 at 0.1 of line rate each",
             first, second, port);
    wait_cycles(200);

    // stall, then sparse ready
    tm.hold[port] = 1'b1;
    wait_cycles(stall);
    low = cycle - 1;
    owed_low = 64'h7FFF_FFFF;
    owed_high = 0;
    owed_track = 1'b1;
    sparse_ready = 1'b1;
    wait_cycles(cycles);
    sparse_ready = 1'b0;
    owed_track = 1'b0;
    tm.hold[port] = 1'b0;
    high = cycle - 1;
    drain();

    // the backlog phase and the drain after it
    for (int k = 0; k < watch_cycle.size(); k++) begin
      int side;
      if (watch_cycle[k] < low) continue;
      side = watch_cycle[k] < high ? 0 : 1;
      if (side == 0 && watch_class[k] == 0) sent0++;
      if (watch_class[k] == 0) continue;
      bulk[side]++;
      if (k < TAKEN_CELLS || watch_cycle[k-TAKEN_CELLS] < low) continue;
      taken0 = 0;
      for (int j = k - TAKEN_CELLS; j < k; j++) taken0 += watch_class[j] == 0;
      beyond = watch_owed[k-TAKEN_CELLS] - taken0;
      if (beyond < PIPELINE_CELLS) continue;
      behind[side]++;
      if (side == 0 && shown++ < 4) begin
        string around = "";
        for (int j = k - TAKEN_CELLS; j <= k + 2 && j < watch_cycle.size(); j++)
          around = {around, $sformatf(" %0d:%0d", watch_cycle[j], watch_class[j])};
        $display(
            "strict_backpressure: seed %0d cycle %0d flow %0d to %0d class %0d began with %0d class-0 cells for port %0d owed beyond the %0d cells ahead of it, expected none at %0d or more (begin cycle:class%s)",
            seed, watch_cycle[k], watch_source[k], port, watch_class[k], beyond, port,
            TAKEN_CELLS, PIPELINE_CELLS, around);
      end
    end
    $display("strict_backpressure: class-0 cells owed to port %0d from %0d to %0d over the backlog",
             port, owed_low, owed_high);
    $display(
        "RESULT strict_backpressure port=%0d class1_behind_class0=%0d class1_begun=%0d class0_begun=%0d limit=0",
        port, behind[0], bulk[0], sent0);
    $display(
        "RESULT strict_backpressure_drain class1_behind_class0=%0d class1_begun=%0d (not gated)",
        behind[1], bulk[1]);
    check(owed_high > capacity, $sformatf(
          "not a measurement: at most %0d class-0 cells were owed to port %0d, which its output module's %0d class-0 locations can hold",
          owed_high, port, capacity));
    check(sent0 > 0, "no class-0 cell began during the backlog");
    check(behind[0] == 0, $sformatf(
          "%0d class-1 cells began on port %0d while class-0 cells were queued for it",
          behind[0], port));
  endtask

  // Bulk classes backlogged on one port with quanta below their cells' LEN. The port must send a
  // cell in every slot, and with +shares three classes share its bytes by their quanta.
  task automatic test_dwrr_small_quantum();
    int port = rng.below(PORTS);
    int own = (port / MOD_PORTS) * MOD_PORTS;
    int feed = ((port / MOD_PORTS + 1) % MODULES) * MOD_PORTS;
    int warm = warm_or(2000);
    bit shares = $test$plusargs("shares");
    bit spread = $test$plusargs("spread");
    int quanta[$];
    int lengths[$];
    int phases;
    check(!shares || CLASSES == 4, "+shares needs four classes");
    if (shares) begin
      quanta  = '{1, 3, 60};
      lengths = '{120, 40, 100};
      phases  = 1;
    end else begin
      quanta  = '{60, 1};
      lengths = '{120, 120};
      phases  = 2;
    end

    for (int phase = 0; phase < phases; phase++) begin
      int bulk = shares ? 3 : 1;
      longint bytes[4];
      longint total = 0;
      longint sent = 0;
      int quantum_total = 0;
      real rate;
      real worst = 0.0;
      string what;

      // quanta and feeds, every input at line rate
      for (int p = 1; p <= bulk; p++) begin
        int quantum = shares ? quanta[p-1] : quanta[phase];
        apb_write(REG_QUANTUM + 16'(4 * p), 32'(quantum));
        flo_model_set_len(p, shares ? lengths[p-1] : lengths[phase]);
        quantum_total += quantum;
      end
      if (shares) begin
        // Each class of the port's own input module comes from an input of
        // its own, and class 3 from both inputs of another input module, so
        // every class stays queued at the port. With +spread the feeds mix
        // classes within each input module instead.
        if (spread) begin
          flo_model_add_flow(port, port, 1, 1.0, cycle, -1);
          flo_model_add_flow((port + 1) % PORTS, port, 2, 1.0, cycle, -1);
          flo_model_add_flow((port + 2) % PORTS, port, 3, 1.0, cycle, -1);
          flo_model_add_flow((port + 3) % PORTS, port, 3, 1.0, cycle, -1);
        end else begin
          flo_model_add_flow(own, port, 1, 1.0, cycle, -1);
          flo_model_add_flow(own + 1, port, 2, 1.0, cycle, -1);
          flo_model_add_flow(feed, port, 3, 1.0, cycle, -1);
          flo_model_add_flow(feed + 1, port, 3, 1.0, cycle, -1);
        end
        what = "quanta 1, 3 and 60 with LEN 120, 40 and 100";
      end else begin
        flo_model_add_flow(port, port, 1, 1.0, cycle, -1);
        flo_model_add_flow((port + 1) % PORTS, port, 1, 1.0, cycle, -1);
        what = $sformatf("quantum %0d with LEN %0d", quanta[phase], lengths[phase]);
      end
      $display("dwrr_small_quantum: %s on port %0d, fed at line rate from %s", what, port,
               spread ? $sformatf("port %0d in class 1, %0d in class 2, %0d and %0d in class 3", port,
                                  (port + 1) % PORTS, (port + 2) % PORTS, (port + 3) % PORTS) :
               shares ? $sformatf("port %0d in class 1, %0d in class 2, %0d and %0d in class 3", own,
                                  own + 1, feed, feed + 1) :
                        $sformatf("ports %0d and %0d in class 1", port, (port + 1) % PORTS));
      set_window(cycle + warm, cycle + warm + cycles);
      wait_cycles(warm + cycles);

      for (int p = 1; p <= bulk; p++) begin
        bytes[p] = count(COUNT_BYTES_PAIR, port * CLASSES + p);
        sent += count(COUNT_DELIVERED_PAIR, port * CLASSES + p);
        total += bytes[p];
      end
      rate = real'(sent) / real'(line_slots(cycles));
      $display("RESULT dwrr_small_quantum port=%0d %s cells=%0d slots=%0d rate=%.4f limit=0.99",
               port, what, sent, line_slots(cycles), rate);
      check(rate >= 0.99, $sformatf(
            "seed %0d: port %0d with %s backlogged sent %0d cells in the %0d slots of cycles %0d to %0d, %.4f of line rate",
            seed, port, what, sent, line_slots(cycles), window_low, window_high, rate));
      if (shares) begin
        for (int p = 1; p <= bulk; p++) begin
          real share = total > 0 ? real'(bytes[p]) / real'(total) : 0.0;
          real expected = real'(quanta[p-1]) / real'(quantum_total);
          real error = (share - expected) / expected;
          if (error < 0) error = -error;
          if (error > worst) worst = error;
          $display("RESULT dwrr_small_quantum port=%0d class=%0d quantum=%0d bytes=%0d share=%.4f expected=%.4f",
                   port, p, quanta[p-1], bytes[p], share, expected);
        end
        $display("RESULT dwrr_small_quantum_shares worst_error=%.2f%% limit=5%%", worst * 100);
        check(worst <= 0.05, $sformatf(
              "a byte share of port %0d is %.1f%% off its quantum's share", port, worst * 100),
              "dwrr_small_quantum_shares.worst_error");
      end
      drain();
    end
  endtask

  // latency histogram of every class, as the registers read
  task automatic read_bins(output longint histogram[4][HIST_BINS]);
    logic [31:0] data;
    for (int p = 0; p < CLASSES; p++)
      for (int b = 0; b < HIST_BINS; b++) begin
        apb_read(REG_HIST + 16'(p * 'h40 + b * 4), data);
        histogram[p][b] = data;
      end
  endtask

  // every bin's rise against the model, which bins each cell by its first beat in and its first
  // beat offered at the ports
  task automatic compare_bins(input string phase, inout longint previous[4][HIST_BINS]);
    longint current[4][HIST_BINS];
    wait_cycles(8);
    read_bins(current);
    for (int p = 0; p < CLASSES; p++)
      for (int b = 0; b < HIST_BINS; b++) begin
        int bin = p * HIST_BINS + b;
        longint seen = current[p][b] - previous[p][b];
        longint expected = count(COUNT_LAT_BIN, bin);
        string span = "";
        if (seen == 0 && expected == 0) continue;
        if (expected != 0)
          span = $sformatf(" latency=%0d..%0d", count(COUNT_LAT_BIN_LOW, bin),
                           count(COUNT_LAT_BIN_HIGH, bin));
        $display("RESULT latency_bins phase=%s class=%0d bin=%0d seen=%0d expected=%0d%s", phase, p,
                 b, seen, expected, span);
        check(seen == expected, $sformatf(
              "%s: bin %0d of class %0d rose by %0d, %0d cells of that class fell in it (seed %0d)",
              phase, b, p, seen, expected, seed));
      end
    previous = current;
    flo_model_clear_latency();
  endtask

  // injects a class-1 cell every few thousand cycles while a pause holds the cells under test, so
  // the watchdog sees cells move
  task automatic hold_with_traffic(int length, int src, int dst);
    for (int t = 0; t < length; t += 4000) begin
      flo_model_inject(src, dst, 1);
      wait_cycles(length - t < 4000 ? length - t : 4000);
    end
  endtask

  // class-0 cells from src sent to the watched port while its class 0 is paused for hold cycles,
  // one unicast cell, or ten multicast cells 11 cycles apart when group is 0 or more
  task automatic held_cells(input string phase, input int src, input int other, input int group,
                            input int hold, inout longint histogram[4][HIST_BINS]);
    int start = cycle;
    int mark = watch_cycle.size();
    int first = -1;
    int last = -1;
    int held = 0;
    tm.clear_pause();
    tm.add_pause(watch_port, 0, start, start + hold);
    if (group < 0) begin
      flo_model_inject(src, watch_port, 0);
    end else begin
      for (int i = 0; i < 10; i++) begin
        flo_model_inject_multicast(src, group, 0);
        wait_cycles(11);
      end
    end
    hold_with_traffic(start + hold - cycle, src, other);
    while (owed() != 0) @(posedge clk);
    for (int k = mark; k < watch_cycle.size(); k++) begin
      if (watch_class[k] != 0) continue;
      if (first < 0) first = watch_cycle[k];
      last = watch_cycle[k];
      held++;
    end
    $display(
        "latency_bins: seed %0d %s, %0d class-0 cells from port %0d held on port %0d for %0d cycles, first offered at cycles %0d to %0d, latency %0d to %0d, expected in bin 15",
        seed, phase, held, src, watch_port, hold, first, last,
        count(COUNT_LAT_BIN_LOW, HIST_BINS - 1), count(COUNT_LAT_BIN_HIGH, HIST_BINS - 1));
    compare_bins(phase, histogram);
    tm.clear_pause();
  endtask

  // Class-0 cells held behind a pause for more than 65,536 cycles must land in the last bin of
  // the latency histogram: first one unicast cell held for +cycles, then multicast cells to the
  // paused port and a port of another output module, whose copies' waits span 80 cycles.
  task automatic test_latency_bins();
    int other;
    int src = rng.below(PORTS);
    int group = 5;
    longint histogram[4][HIST_BINS];
    watch_port = rng.below(PORTS);
    other = (watch_port + MOD_PORTS) % PORTS;
    read_bins(histogram);
    flo_model_clear_latency();

    // single cells at zero load
    for (int i = 0; i < 4 * CLASSES; i++) begin
      flo_model_inject(rng.below(PORTS), rng.below(PORTS), i % CLASSES);
      while (owed() != 0) @(posedge clk);
      wait_cycles(4);
    end
    compare_bins("zero_load", histogram);

    held_cells("unicast", src, other, -1, cycles, histogram);
    group_set(group, (64'h1 << watch_port) | (64'h1 << other));
    held_cells("multicast", src, other, group, cycles + 75, histogram);
    drain();
  endtask
