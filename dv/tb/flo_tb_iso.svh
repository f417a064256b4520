  // traffic of a pause comparison, times relative to the start of each run
  typedef enum int {
    FEED_FLOW,
    FEED_PACED,
    FEED_MULTICAST
  } feed_e;

  typedef struct {
    feed_e kind;
    int src;
    int dst;
    int cls;
    real load;
    int from;
    int to;
  } feed_t;

  typedef struct {
    int port;
    int cls;
    int from;
  } pause_t;

  feed_t iso_feeds[$];
  pause_t iso_pauses[$];
  int iso_groups[$];
  longint iso_maps[$];
  longint watched_cells[2];

  function automatic void iso_clear();
    iso_feeds.delete();
    iso_pauses.delete();
    iso_groups.delete();
    iso_maps.delete();
  endfunction

  // a stop time below 0 runs the feed to the end of the window
  function automatic void iso_feed(feed_e kind, int src, int dst, int cls, real load, int from,
                                   int to);
    feed_t feed;
    feed.kind = kind;
    feed.src  = src;
    feed.dst  = dst;
    feed.cls  = cls;
    feed.load = load;
    feed.from = from;
    feed.to   = to;
    iso_feeds.push_back(feed);
  endfunction

  function automatic void iso_pause(int port, int cls, int from);
    pause_t entry;
    entry.port = port;
    entry.cls  = cls;
    entry.from = from;
    iso_pauses.push_back(entry);
  endfunction

  function automatic void iso_group(int index, longint map);
    iso_groups.push_back(index);
    iso_maps.push_back(map);
  endfunction

  // one run of the comparison: reset, groups, the same arrivals, pauses in the second run only,
  // each pause held to the end of the window
  task automatic iso_run(int run, int warm, int watch_port, int watch_class);
    int start;
    int stop;
    apply_reset(4);
    flo_model_restart(seed);
    foreach (iso_groups[i]) group_set(iso_groups[i], iso_maps[i]);
    start = cycle + 1;
    stop  = start + warm + cycles;
    foreach (iso_feeds[i]) begin
      feed_t feed = iso_feeds[i];
      int to = feed.to < 0 ? stop : start + feed.to;
      case (feed.kind)
        FEED_PACED:
        flo_model_add_paced(feed.src, feed.dst, feed.cls, feed.load, start + feed.from, to);
        FEED_MULTICAST:
        flo_model_add_multicast(feed.src, feed.dst, feed.cls, feed.load, start + feed.from, to);
        default: flo_model_add_flow(feed.src, feed.dst, feed.cls, feed.load, start + feed.from, to);
      endcase
    end
    set_window(start + warm, stop);
    if (run == 1)
      foreach (iso_pauses[i])
        tm.add_pause(iso_pauses[i].port, iso_pauses[i].cls, start + iso_pauses[i].from, stop);
    wait_cycles(warm + cycles + 2);
    watched_cells[run] = count(COUNT_DELIVERED_PAIR, watch_port * CLASSES + watch_class);
    $display(
        "%s: run %0d delivered %0d cells of port %0d class %0d, %0d cells owed at the window end",
        test_name, run, watched_cells[run], watch_port, watch_class, owed());
    print_shares();
    if (run == 1) begin
      string closed = "";
      for (int i = 0; i < PAIRS; i++)
      if (avail_pool[i] === 1'b0)
        closed = {closed, $sformatf(" %0d.%0d", i / CLASSES, i % CLASSES)};
      $display("%s: pool shares closed at the end of the pause (input.class):%s", test_name,
               closed);
    end
    if (run == 0) flo_model_save_flow_baseline();
    drain();
  endtask

  // both runs, then every flow that reached no paused pair against the run without pause; the
  // watched flow's rate counts the window from watch_from cycles on, where it runs
  task automatic iso_compare(int warm, int watch_from, int watch_port, int watch_class,
                             real watch_load, input string what);
    for (int run = 0; run < 2; run++) iso_run(run, warm, watch_port, watch_class);
    iso_report(watch_from, watch_port, watch_class, watch_load, what);
  endtask

  task automatic iso_report(int watch_from, int watch_port, int watch_class, real watch_load,
                            input string what);
    int  change;
    real rates  [2];
    change = flo_model_flow_change(100);
    foreach (rates[run])
      rates[run] = real'(watched_cells[run]) / real'(line_slots(cycles - watch_from));
    $display(
        "RESULT %s %s beside_flow=%0d.%0d load=%.2f rate_without_pause=%.4f rate_with_pause=%.4f max_change=%.3f%% limit=1%%",
        test_name, what, watch_port, watch_class, watch_load, rates[0], rates[1],
        real'(change) / 1e4);
    check(change >= 0, "the flows of the two runs were not compared");
    check(change >= 0 && change < 10000, $sformatf(
          "%s: a flow beside the paused pairs changed throughput by %.3f%% (port %0d class %0d delivered %0d cells against %0d)",
          what,
          real'(change) / 1e4,
          watch_port,
          watch_class,
          watched_cells[1],
          watched_cells[0]
          ), {test_name, ".max_change"});
  endtask

  // pairs of one output module parked from every input of input module 0, optionally with a
  // multicast location parked beside them, and a flow of the same class to the next port of
  // that output module that starts once the pairs are parked
  task automatic test_pause_parked();
    int warm = 1000;
    int beside_from = 600;
    int pairs = 1;
    int cls = 2;
    real rate = 1.0;
    bit multicast = $test$plusargs("multicast");
    bit unicast = !$test$plusargs("no_unicast");
    bit together = $test$plusargs("together");
    int first = MOD_PORTS;
    int beside;
    int group = 5;
    longint map = (64'h1 << first) | (64'h1 << (PORTS - MOD_PORTS));
    real unicast_load = together ? 1.0 : (multicast ? 0.8 : 0.96) / real'(MOD_PORTS);
    real multicast_load = (unicast ? 0.16 : 0.96) / real'(MOD_PORTS);
    string what;
    void'($value$plusargs("pairs=%d", pairs));
    void'($value$plusargs("class=%d", cls));
    void'($value$plusargs("rate=%f", rate));
    if (cls >= CLASSES) cls = CLASSES - 1;
    if (pairs > MOD_PORTS - 1) pairs = MOD_PORTS - 1;
    beside = first + pairs;
    iso_clear();
    if (multicast) iso_group(group, map);

    // feeds of every input of input module 0 that run on into the pause, at
    // line rate only briefly, so that the run without pause drains them
    // before the flow beside starts
    for (int a = 0; a < MOD_PORTS; a++) begin
      if (unicast)
        for (int i = 0; i < pairs; i++)
        iso_feed(FEED_PACED, a, first + i, cls, unicast_load, together ? warm - 100 : warm - 400,
                 together ? warm + 20 : warm + 400);
      if (multicast)
        iso_feed(FEED_MULTICAST, a, group, cls, multicast_load, warm - 400, warm + 400);
    end
    for (int i = 0; i < pairs; i++) iso_pause(first + i, cls, warm);
    iso_feed(FEED_PACED, 0, beside, cls, rate, warm + beside_from, -1);
    for (int i = 0; i < pairs; i++)
      $display(
          "%s: paused pair %0d.%0d fed by ports 0 to %0d%s",
          test_name,
          first + i,
          cls,
          MOD_PORTS - 1,
          unicast ? "" : " through multicast only"
      );
    if (multicast)
      $display(
          "%s: multicast of class %0d to group %0d (ports 0x%0h) from ports 0 to %0d",
          test_name,
          cls,
          group,
          map,
          MOD_PORTS - 1
      );
    what = $sformatf("pairs=%0d%s%s%s", pairs, unicast ? " unicast" : "",
                     multicast ? " multicast" : "", together ? " line_rate_feeds" : "");
    iso_compare(warm, beside_from, beside, cls, rate, what);
  endtask

  // one input bursts into eight pairs in turn and each pair is paused while its burst runs, beside
  // a half-rate flow of that class from the same input; a multicast burst to a paused member may
  // follow. The bursts take only the rest of the line rate, because an input offered more than it
  // can send shares it by the upstream scheduler, which would then set the flow's rate.
  task automatic test_pause_in_turn();
    int warm = 1000;
    int burst = 240;
    int pause_delay = 40;
    int pairs = 8;
    int cls = 2;
    real rate = 0.5;
    bit multicast = $test$plusargs("multicast");
    int first = MOD_PORTS;
    int beside;
    int group = 6;
    longint map;
    void'($value$plusargs("class=%d", cls));
    if (cls >= CLASSES) cls = CLASSES - 1;
    if (pairs > PORTS - MOD_PORTS - 3) pairs = PORTS - MOD_PORTS - 3;
    beside = first + pairs + 1;
    map = (64'h1 << first) | (64'h1 << (first + pairs + 2));
    iso_clear();
    if (multicast) iso_group(group, map);
    iso_feed(FEED_PACED, 0, beside, cls, rate, 0, -1);
    for (int i = 0; i < pairs; i++) begin
      iso_feed(FEED_PACED, 0, first + i, cls, 1.0 - rate, warm + i * burst, warm + (i + 1) * burst);
      iso_pause(first + i, cls, warm + i * burst + pause_delay);
    end
    if (multicast)
      iso_feed(FEED_MULTICAST, 0, group, cls, 1.0 - rate, warm + pairs * burst,
               warm + (pairs + 1) * burst);
    $display("%s: port 0 bursts into ports %0d to %0d class %0d for %0d cycles each%s", test_name,
             first, first + pairs - 1, cls, burst, multicast ? $sformatf
             (", then into group %0d (ports 0x%0h)", group, map) : "");
    $display("%s: port 0 offered %.2f of line rate during a burst (flow %.2f, burst %.2f)",
             test_name, rate + (1.0 - rate), rate, 1.0 - rate);
    iso_compare(warm, 0, beside, cls, rate, $sformatf(
                "pairs=%0d%s", pairs, multicast ? " multicast" : ""));
  endtask

  // one input fills eight paused pairs and a multicast location with a paused member, one burst
  // at line rate each, so all nine park at their cap in its bank, then a line-rate flow of that
  // input and class starts to an unpaused port
  task automatic test_im_cap_pause();
    int warm = 1000;
    int burst = 120;
    int settle = 200;
    int pairs = 8;
    int cls = 2;
    int first = MOD_PORTS;
    int member;
    int beside;
    int beside_from;
    int group = 6;
    longint map;
    void'($value$plusargs("class=%d", cls));
    if (cls >= CLASSES) cls = CLASSES - 1;
    if (pairs > PORTS - MOD_PORTS - 3) pairs = PORTS - MOD_PORTS - 3;
    member = first + pairs;
    beside = member + 2;
    map = (64'h1 << member) | (64'h1 << (member + 1));
    beside_from = (pairs + 1) * burst + settle;
    iso_clear();
    iso_group(group, map);
    for (int i = 0; i < pairs; i++) begin
      iso_pause(first + i, cls, 0);
      iso_feed(FEED_PACED, 0, first + i, cls, 1.0, warm + i * burst, warm + (i + 1) * burst);
    end
    iso_pause(member, cls, 0);
    iso_feed(FEED_MULTICAST, 0, group, cls, 1.0, warm + pairs * burst, warm + (pairs + 1) * burst);
    iso_feed(FEED_PACED, 0, beside, cls, 1.0, warm + beside_from, -1);
    $display(
        "%s: port 0 bursts into paused ports %0d to %0d class %0d for %0d cycles each, then into group %0d (ports 0x%0h), then a line-rate flow to port %0d",
        test_name, first, first + pairs - 1, cls, burst, group, map, beside);
    iso_compare(warm, beside_from, beside, cls, 1.0, $sformatf("pairs=%0d multicast", pairs));
  endtask

  // multicast and unicast cells of input module 0 into each center module, by run
  longint spread_cells[2][2][CENTERS];
  int spread_run = -1;

`ifndef FLO_NETLIST
  always @(posedge clk) begin
    if (!rst && spread_run >= 0)
      for (int k = 0; k < CENTERS; k++)
      if (dut.im_link_vld[k] && dut.im_link_sop[k])
        spread_cells[spread_run][dut.im_link_data[k*LINK_BITS+10]][k]++;
  end
`endif

  // every input of input module 0 sends a multicast burst of one class in turn to a group with a
  // paused member, so each burst finds the queues before it parked and is placed on another
  // center module, then a line-rate unicast flow of that class runs from input 0 to the next port
  // of the paused member's output module
  task automatic test_pause_spread();
    int warm = 1000;
    int burst = 300;
    int settle = 200;
    int cls = 2;
    real load = 0.45;
    int member = MOD_PORTS;
    int beside = MOD_PORTS + 1;
    int group = 7;
    longint map = (64'h1 << member) | (64'h1 << (PORTS - MOD_PORTS));
    int beside_from;
    string counts;
    void'($value$plusargs("class=%d", cls));
    if (cls >= CLASSES) cls = CLASSES - 1;
    beside_from = 40 + MOD_PORTS * burst + settle;
    iso_clear();
    iso_group(group, map);
    for (int a = 0; a < MOD_PORTS; a++)
      iso_feed(FEED_MULTICAST, a, group, cls, load, warm + 40 + a * burst,
               warm + 40 + (a + 1) * burst);
    iso_pause(member, cls, warm);
    iso_feed(FEED_PACED, 0, beside, cls, 1.0, warm + beside_from, -1);
    $display(
        "%s: ports 0 to %0d send multicast of class %0d at %.2f in turn, %0d cycles each, to group %0d (ports 0x%0h), port %0d paused",
        test_name, MOD_PORTS - 1, cls, load, burst, group, map, member);
    foreach (spread_cells[run, kind, k]) spread_cells[run][kind][k] = 0;
    for (int run = 0; run < 2; run++) begin
      spread_run = run;
      iso_run(run, warm, beside, cls);
    end
    spread_run = -1;
`ifndef FLO_NETLIST
    for (int run = 0; run < 2; run++)
    for (int kind = 1; kind >= 0; kind--) begin
      counts = "";
      for (int k = 0; k < CENTERS; k++)
      counts = {counts, $sformatf(" %0d", spread_cells[run][kind][k])};
      $display("%s: run %0d %s cells of input module 0 into center modules 0 to %0d:%s",
               test_name, run, kind ? "multicast" : "unicast", CENTERS - 1, counts);
    end
`endif
    iso_report(beside_from, beside, cls, 1.0, "multicast spread");
  endtask

  // n - 1 inputs of one input module share one port, the last input of that module sends to
  // another port of the same output module, all in one class
  task automatic test_hot_spot();
    int warm = warm_or(1000);
    int cls = CLASSES - 1;
    int hot = MOD_PORTS;
    int second = MOD_PORTS + 1;
    real rates[2];
    int ports[2] = '{hot, second};
    for (int a = 0; a < MOD_PORTS - 1; a++)
      flo_model_add_paced(a, hot, cls, 1.0 / real'(MOD_PORTS - 1), cycle, -1);
    flo_model_add_paced(MOD_PORTS - 1, second, cls, 1.0, cycle, -1);
    set_window(cycle + warm, cycle + warm + cycles);
    wait_cycles(warm + cycles);
    foreach (ports[i])
      rates[i] = real'(count(COUNT_DELIVERED_DST, ports[i])) / real'(line_slots(cycles));
    $display(
        "RESULT hot_spot class=%0d shared_port=%0d rate=%.4f single_port=%0d rate=%.4f limit=0.99",
        cls, hot, rates[0], second, rates[1]);
    print_shares();
    report_steady("hot_spot");
    foreach (ports[i])
      check(rates[i] >= 0.99, $sformatf("port %0d received %.4f of line rate", ports[i], rates[i]),
            "hot_spot.rate");
    drain();
  endtask

  // class-0 latency cell by cell at the ports, to name the slowest cell of a run
  bit class0_watch;
  int class0_accepted[longint];
  int class0_worst = -1;
  int class0_worst_src;
  int class0_worst_dst;
  int class0_worst_cycle;

  always @(posedge clk) begin
    if (class0_watch && !rst) begin
      for (int g = 0; g < PORTS; g++) begin
        logic [63:0] header;
        header = s_axis_tdata[g*BEAT_BITS+:64];
        if (s_axis_tvalid[g] && s_axis_tready[g] && !s_axis_tlast[g] && !header[10] &&
            header[13:12] == 2'd0)
          class0_accepted[s_axis_tdata[g*BEAT_BITS+64+:64]] = cycle;
      end
      for (int d = 0; d < PORTS; d++) begin
        longint key;
        key = m_axis_tdata[d*BEAT_BITS+64+:64];
        if (m_axis_tvalid[d] && !m_axis_tlast[d] && class0_accepted.exists(key)) begin
          if (cycle - class0_accepted[key] > class0_worst) begin
            class0_worst = cycle - class0_accepted[key];
            class0_worst_src = int'(m_axis_tdata[d*BEAT_BITS+24+:6]);
            class0_worst_dst = d;
            class0_worst_cycle = class0_accepted[key];
          end
          class0_accepted.delete(key);
        end
      end
    end
  end

  // a class-0 flow at one cell every two slots and sparse class-0 cells to other ports, all from
  // one input, beside full class-3 load from every input
  task automatic test_class0_free_queue();
    int src = 0;
    int pinned = MOD_PORTS + 1;
    int others[3] = '{2, 2 * MOD_PORTS + 2, PORTS - 1};
    longint worst;
    class0_watch = 1'b1;
    flo_model_add_bernoulli(-1, 1.0, 0.0, CLASSES - 1, CLASSES - 1, 1.0, cycle, -1);
    flo_model_add_paced(src, pinned, 0, 0.5, cycle, -1);
    foreach (others[i]) flo_model_add_flow(src, others[i], 0, 0.02, cycle, -1);
    wait_cycles(cycles);
    worst = count(COUNT_LAT_MAX, 0);
    $display(
        "class0_free_queue: slowest class-0 cell from port %0d to port %0d, accepted in cycle %0d, first beat offered %0d cycles later",
        class0_worst_src, class0_worst_dst, class0_worst_cycle, class0_worst);
    $display("RESULT class0_free_queue max=%0d cells=%0d limit=%0d", worst, count(
             COUNT_LAT_CELLS, 0), LOADED_LIMIT);
    check(
        worst <= LOADED_LIMIT, $sformatf(
        "class-0 latency %0d above %0d beside a class-%0d backlog", worst, LOADED_LIMIT, CLASSES - 1
        ));
    drain();
  endtask

  // multicast at line rate from one port to every port, then from every port of input module 0
  // to disjoint groups
  task automatic test_multicast_rate();
    int  warm = warm_or(500);
    int  cls = CLASSES > 1 ? 1 : 0;
    int  src = 0;
    int  group = 1;
    real worst = 2.0;
    int  worst_port = 0;
    real total = 0.0;
    int  members = 0;
    group_set(group, all_ports());
    flo_model_add_multicast(src, group, cls, 1.0, cycle, -1);
    set_window(cycle + warm, cycle + warm + cycles);
    wait_cycles(warm + cycles);
    for (int d = 0; d < PORTS; d++) begin
      real rate = real'(count(
          COUNT_DELIVERED_MC_PAIR, d * CLASSES + cls
      )) / real'(line_slots(
          cycles
      ));
      if (rate < worst) begin
        worst = rate;
        worst_port = d;
      end
    end
    $display(
        "RESULT multicast_rate source=%0d class=%0d members=%0d min_rate=%.4f port=%0d limit=0.99",
        src, cls, PORTS, worst, worst_port);
    report_steady("multicast_rate");
    check(worst >= 0.99, $sformatf(
          "multicast of port %0d class %0d at line rate reached port %0d at %.4f of line rate",
          src,
          cls,
          worst_port,
          worst
          ));
    drain();

    // every port of input module 0 to its own column of ports, one per output module
    for (int a = 0; a < MOD_PORTS; a++) begin
      longint map = 0;
      for (int o = 0; o < MODULES; o++) map |= 64'h1 << (o * MOD_PORTS + a);
      group_set(group + 1 + a, map);
      flo_model_add_multicast(a, group + 1 + a, cls, 1.0, cycle, -1);
    end
    set_window(cycle + warm, cycle + warm + cycles);
    wait_cycles(warm + cycles);
    for (int a = 0; a < MOD_PORTS; a++) begin
      real least = 2.0;
      for (int o = 0; o < MODULES; o++) begin
        int d = o * MOD_PORTS + a;
        real rate = real'(count(
            COUNT_DELIVERED_MC_PAIR, d * CLASSES + cls
        )) / real'(line_slots(
            cycles
        ));
        total += rate;
        members++;
        if (rate < least) least = rate;
      end
      $display("multicast_rate: port %0d of input module 0, least member at %.4f of line rate", a,
               least);
    end
    $display(
        "RESULT multicast_rate input_module=0 class=%0d sources=%0d mean_member_rate=%.4f (not gated)",
        cls, MOD_PORTS, total / real'(members));
    drain();
  endtask

  // cells from each input module into each center module
  longint fan_in_cells[MODULES][CENTERS];
  bit fan_in_count;

`ifndef FLO_NETLIST
  always @(posedge clk) begin
    if (!rst && fan_in_count)
      for (int k = 0; k < MODULES * CENTERS; k++)
      if (dut.im_link_vld[k] && dut.im_link_sop[k]) fan_in_cells[k/CENTERS][k%CENTERS]++;
  end
`endif

  // the first port of every input module sends a line-rate flow to its own port of output
  // module 0, so the flows meet only on the links from the center modules to that module
  task automatic test_om_fan_in();
    int warm = warm_or(1000);
    int stagger = 24;
    int cls = CLASSES - 1;
    bit mixed = $test$plusargs("mixed");
    int flows = MODULES < MOD_PORTS ? MODULES : MOD_PORTS;
    int classes[$];
    real worst = 2.0;
    int worst_flow = 0;
    void'($value$plusargs("class=%d", cls));
    if (cls >= CLASSES) cls = CLASSES - 1;
    for (int b = 0; b < flows; b++) begin
      classes.push_back(mixed ? b % CLASSES : cls);
      flo_model_add_paced(b * MOD_PORTS, b, classes[b], 1.0, cycle + b * stagger, -1);
    end
    set_window(cycle + warm, cycle + warm + cycles);
    wait_cycles(warm);
    fan_in_count = 1'b1;
    wait_cycles(cycles);
    fan_in_count = 1'b0;
    for (int b = 0; b < flows; b++) begin
      string counts = "";
      for (int k = 0; k < CENTERS; k++) counts = {counts, $sformatf(" %0d", fan_in_cells[b][k])};
      $display("om_fan_in: cells of input module %0d into center modules 0 to %0d in the window:%s",
               b, CENTERS - 1, counts);
    end
    for (int b = 0; b < flows; b++) begin
      real rate = real'(count(COUNT_DELIVERED_PAIR, b * CLASSES + classes[b])) /
          real'(line_slots(cycles));
      $display("om_fan_in: flow %0d to %0d class %0d at %.4f of line rate", b * MOD_PORTS, b,
               classes[b], rate);
      if (rate < worst) begin
        worst = rate;
        worst_flow = b;
      end
    end
    $display("RESULT om_fan_in flows=%0d min_rate=%.4f flow=%0d>%0d.%0d limit=0.99", flows, worst,
             worst_flow * MOD_PORTS, worst_flow, classes[worst_flow]);
    report_steady("om_fan_in");
    check(worst >= 0.99, $sformatf(
          "the flow from port %0d to port %0d class %0d ran at %.4f of line rate",
          worst_flow * MOD_PORTS,
          worst_flow,
          classes[worst_flow],
          worst
          ), "om_fan_in.min_rate");
    drain();
  endtask

  // every input sends one flow to its own output, at load 0.95 and spread over the classes
  task automatic read_move_count(output logic [31:0] value, output bit ok, input string what);
    logic slverr;
    apb_access(1'b0, REG_MOVE_COUNT, 32'h0, 4'h0, value, slverr);
    ok = slverr === 1'b0 && !$isunknown(value);
    check(ok, $sformatf("MOVE_COUNT answered pslverr or an unknown value at the %s of the window", what));
  endtask

  // a shift sends input a of input module b to port a of output module (a + b + 1) mod r, so
  // every output module takes one flow from each of n input modules
  task automatic test_permutation(input string kind);
    real load = load_or(0.95);
    int warm = warm_or(2000);
    int low;
    int destinations[PORTS];
    int classes[PORTS];
    logic [31:0] moves[2];
    bit moves_read[2];
    string moves_text = "unread";
    real worst = 2.0;
    int worst_src = 0;
    real ratio;

    for (int g = 0; g < PORTS; g++) begin
      destinations[g] = ((g / MOD_PORTS + g % MOD_PORTS + 1) % MODULES) * MOD_PORTS + g % MOD_PORTS;
      classes[g] = g % CLASSES;
    end
    if (kind == "random")
      for (int g = PORTS - 1; g > 0; g--) begin
        int other = rng.below(g + 1);
        int swap = destinations[g];
        destinations[g] = destinations[other];
        destinations[other] = swap;
      end
    for (int g = 0; g < PORTS; g++) begin
      flo_model_add_flow(g, destinations[g], classes[g], load, cycle, -1);
      $display("permutation: flow %0d to %0d class %0d", g, destinations[g], classes[g]);
    end

    low = cycle + warm;
    set_window(low, low + cycles);
    wait_cycles(low - cycle);
    read_move_count(moves[0], moves_read[0], "start");
    wait_cycles(low + cycles - cycle);
    read_move_count(moves[1], moves_read[1], "end");

    for (int g = 0; g < PORTS; g++) begin
      longint offered = count(COUNT_OFFERED_PAIR, destinations[g] * CLASSES + classes[g]);
      longint sent = count(COUNT_FLOW_DELIVERED, (g * PORTS + destinations[g]) * CLASSES + classes[g]);
      real rate = offered > 0 ? real'(sent) / real'(offered) : 0.0;
      if (rate < worst) begin
        worst = rate;
        worst_src = g;
      end
    end
    ratio = real'(count(COUNT_DELIVERED, 0)) / real'(count(COUNT_OFFERED, 0));
    if (moves_read[0] && moves_read[1])
      moves_text = $sformatf("%.2f", 1000.0 * real'(moves[1] - moves[0]) / real'(line_slots(cycles)));
    $display(
        "RESULT permutation kind=%s load=%.2f size=C(%0d,%0d,%0d) worst_flow=%0d>%0d.%0d ratio=%.4f throughput=%.4f moves_per_1000_slots=%s limit=0.99",
        kind, load, MOD_PORTS, CENTERS, MODULES, worst_src, destinations[worst_src],
        classes[worst_src], worst, ratio, moves_text);
    print_shares();
    report_steady($sformatf("permutation %s", kind));
    check(worst >= 0.99, $sformatf(
          "the flow from port %0d to port %0d class %0d delivered %.4f of its offered load",
          worst_src,
          destinations[worst_src],
          classes[worst_src],
          worst
          ), "permutation.ratio");
    drain();
  endtask

  task automatic test_iso(input string name);
    case (name)
      "pause_parked": test_pause_parked();
      "pause_in_turn": test_pause_in_turn();
      "pause_spread": test_pause_spread();
      "im_cap_pause": test_im_cap_pause();
      "hot_spot": test_hot_spot();
      "om_fan_in": test_om_fan_in();
      "class0_free_queue": test_class0_free_queue();
      "multicast_rate": test_multicast_rate();
      "permutation": test_permutation($test$plusargs("random") ? "random" : "shift");
      default: check(0, {"unknown test ", name});
    endcase
  endtask
