  import "DPI-C" function longint flo_model_poison(
    input int id,
    input longint ports
  );
  import "DPI-C" function void flo_ecc_init(input int classes);
  import "DPI-C" function int flo_ecc_event(
    input int id,
    input int src,
    input int cls,
    input int stage,
    input longint ports,
    input int is_double
  );
  import "DPI-C" function void flo_ecc_dropped(
    input longint ports,
    input int cls
  );
  import "DPI-C" function longint flo_ecc_expected(
    input int kind,
    input int pair
  );

  localparam logic [15:0] REG_FATAL_STATUS = 16'h0040;
  localparam logic [15:0] REG_FENCE_AUTO = 16'h020C;
  localparam int INT_ECC_SINGLE = 3;
  localparam int INT_ECC_DOUBLE = 4;
  localparam int INT_FATAL = 5;
  localparam int CODE_ECC_SINGLE = 4;
  localparam int CODE_ECC_DOUBLE = 5;
  localparam int CODE_CTL_DOUBLE = 6;
  localparam int STAGE_IM = 0;
  localparam int STAGE_CM = 1;
  localparam int STAGE_OM = 2;
  localparam int ECC_HIT_TIMEOUT = 2000;
  localparam int FENCE_IDLE_LIMIT = 200;
  localparam int CTL_WORD_BITS = 72;
  string stage_names[3] = '{"IM", "CM", "OM"};

  // bank requests per stage, read by the taps bound into every cell bank
  int ecc_arm_remain[3];
  int ecc_arm_src[3];
  int ecc_arm_dst[3];
  int ecc_arm_cls[3];
  int ecc_arm_id[3];
  bit ecc_arm_mc[3];
  bit ecc_arm_double[3];
  bit ecc_arm_ctl[3];
  int ecc_arm_bits[3][$];
  int ecc_hits;
  int ecc_hit_id;
  longint ecc_hit_ports;

  // flips handed to the macro models
  string ecc_flip_path[$];
  int ecc_flip_addr[$];
  int ecc_flip_bit[$];
  bit ecc_flip_done[$];
  event ecc_flip_event;
  int ecc_flips_asked;
  int ecc_flips_done;

  // read cycles of flipped words, for the same-cycle cover point
  int ecc_read_cycles[$];
  int ecc_read_stages[$];

  function automatic bit ecc_arm_match(int stage, int id, int src, int dst, int cls, bit mc);
    return src == ecc_arm_src[stage] && cls == ecc_arm_cls[stage] && mc == ecc_arm_mc[stage] &&
        (mc || ecc_arm_dst[stage] < 0 || dst == ecc_arm_dst[stage]) &&
        (ecc_arm_id[stage] < 0 || id == ecc_arm_id[stage]);
  endfunction

  // ports whose copies a bank write carries: the indices come from the bank's place in the hierarchy
  function automatic longint copy_ports(int stage, int module_index, int first, int second, int dst,
                                        bit mc);
    if (!mc) return 64'd1 << dst;
    if (stage == STAGE_IM) return all_ports();
    if (stage == STAGE_CM) return ((64'd1 << MOD_PORTS) - 1) << (first * MOD_PORTS);
    return 64'd1 << (module_index * MOD_PORTS + second);
  endfunction

  // a tap found the armed cell: the model learns which copies it must see dropped and what to count
  function automatic void ecc_tap_hit(int stage, int module_index, int first, int second, int id,
                                      int dst);
    longint ports = copy_ports(stage, module_index, first, second, dst, ecc_arm_mc[stage]);
    longint marked = 0;
    int counted;
    counted = flo_ecc_event(id, ecc_arm_src[stage], ecc_arm_cls[stage], stage, ports,
                            ecc_arm_double[stage]);
    // a control word lost in the bank drops the cell there, so the egress never sees it
    if (ecc_arm_double[stage]) begin
      marked = flo_model_poison(id, ports);
      if (!ecc_arm_ctl[stage]) flo_ecc_dropped(marked, ecc_arm_cls[stage]);
    end
    ecc_hits++;
    ecc_hit_id = id;
    ecc_hit_ports = ports;
    $display(
        "ecc: %s error put into cell %0d (src %0d class %0d) in %s bank %0d.%0d.%0d at cycle %0d, copies 0x%0h, %s, %0d copies to drop",
        ecc_arm_double[stage] ? "double" : "single", id, ecc_arm_src[stage], ecc_arm_cls[stage],
        stage_names[stage], module_index, first, second, cycle, ports,
        counted ? "counted" : "not counted", $countones(marked));
  endfunction

  function automatic void ecc_tap_read(int stage);
    ecc_read_cycles.push_back(cycle);
    ecc_read_stages.push_back(stage);
  endfunction

  function automatic void ecc_fault(string reason);
    check(0, reason);
  endfunction

  function automatic void ecc_flip_request(string path, int address, int bit_index);
    ecc_flip_path.push_back(path);
    ecc_flip_addr.push_back(address);
    ecc_flip_bit.push_back(bit_index);
    ecc_flip_done.push_back(1'b0);
    ecc_flips_asked++;
  endfunction

  // bit positions in the cell code: word w of the cell is at 72w
  function automatic void add_bits(ref int bits[$], input int word, input int count);
    int first = rng.below(CODE_BITS);
    bits.push_back(word * CODE_BITS + first);
    if (count == 2)
      bits.push_back(word * CODE_BITS + (first + 1 + rng.below(CODE_BITS - 1)) % CODE_BITS);
  endfunction

  task automatic ecc_arm(int stage, int src, int dst, int cls, bit mc, int bits[$], bit is_double,
                         int remain = 1, int id = -1);
    ecc_arm_src[stage] = src;
    ecc_arm_dst[stage] = dst;
    ecc_arm_cls[stage] = cls;
    ecc_arm_mc[stage] = mc;
    ecc_arm_bits[stage] = bits;
    ecc_arm_double[stage] = is_double;
    ecc_arm_id[stage] = id;
    ecc_arm_remain[stage] = remain;
  endtask

  // waits for every armed copy to be taken, then disarms
  task automatic ecc_wait_hits(int stage, input string what, input int limit = ECC_HIT_TIMEOUT);
    int start = cycle;
    while (ecc_arm_remain[stage] > 0 && cycle - start < limit) @(posedge clk);
    check(ecc_arm_remain[stage] == 0, $sformatf(
          "%s: %0d armed copies not written to any %s bank in %0d cycles",
          what,
          ecc_arm_remain[stage],
          stage_names[stage],
          limit
          ));
    ecc_arm_remain[stage] = 0;
  endtask

  // a fresh unicast cell with errors at one stage
  task automatic ecc_unicast(int stage, int src, int dst, int cls, int bits[$], bit is_double,
                             input string what);
    ecc_arm(stage, src, dst, cls, 1'b0, bits, is_double);
    flo_model_inject(src, dst, cls);
    ecc_wait_hits(stage, what);
  endtask

  // the register view of the error counters against the model
  task automatic ecc_check_counters(input string what, output longint expected_total[3],
                                    output longint seen_total[3]);
    logic [15:0] offsets[3] = '{16'h14, 16'h18, 16'h0C};
    string names[3] = '{"ECC_SINGLE", "ECC_DOUBLE", "DROP_POISON"};
    for (int kind = 0; kind < 3; kind++) begin
      expected_total[kind] = 0;
      seen_total[kind] = 0;
    end
    check(ecc_flips_done == ecc_flips_asked, $sformatf(
          "%s: %0d of %0d bit flips reached a macro model", what, ecc_flips_done, ecc_flips_asked));
    for (int g = 0; g < PORTS; g++) begin
      for (int p = 0; p < CLASSES; p++) begin
        for (int kind = 0; kind < 3; kind++) begin
          logic [31:0] data;
          longint expected = flo_ecc_expected(kind, g * CLASSES + p);
          apb_read(16'h1000 + 16'((g * 4 + p) * 32) + offsets[kind], data);
          expected_total[kind] += expected;
          seen_total[kind] += data;
          check(data == expected, $sformatf(
                "%s: %s of %0d.%0d reads %0d, model %0d", what, names[kind], g, p, data, expected));
        end
      end
    end
  endtask

  task automatic ecc_report(input string name);
    longint expected[3];
    longint seen[3];
    ecc_check_counters(name, expected, seen);
    $display(
        "RESULT %s flips=%0d ecc_single=%0d/%0d ecc_double=%0d/%0d drop_poison=%0d/%0d (seen/expected)",
        name, ecc_flips_done, seen[0], expected[0], seen[1], expected[1], seen[2], expected[2]);
  endtask

  // the first error logged since the last clear and the interrupt bits it raised
  task automatic ecc_expect_log(int code, int port, int cls, input string what);
    logic [31:0] log_value;
    logic [31:0] raw;
    apb_read(REG_ERR_LOG, log_value);
    apb_read(REG_INT_RAW, raw);
    $display("%s: ERR_LOG 0x%08h INT_RAW 0x%02h", what, log_value, raw[7:0]);
    check(log_value[31] === 1'b1 && log_value[19:16] === 4'(code), $sformatf(
          "%s: ERR_LOG 0x%08h, expected code %0d", what, log_value, code));
    if (port >= 0)
      check(log_value[5:0] === 6'(port) && log_value[13:12] === 2'(cls), $sformatf(
            "%s: ERR_LOG names port %0d class %0d, expected %0d.%0d",
            what,
            log_value[5:0],
            log_value[13:12],
            port,
            cls
            ));
    check(
        raw[INT_ECC_SINGLE] === (code == CODE_ECC_SINGLE) && raw[INT_ECC_DOUBLE] === (code == CODE_ECC_DOUBLE),
        $sformatf("%s: INT_RAW 0x%02h after errors of code %0d only", what, raw[7:0], code));
  endtask

  // after a drain: every availability bit is 1 and every center module fences at once, so no
  // location was left charged and no credit count for a module was left above 0
  task automatic ecc_expect_idle_credits(input string what);
    logic [31:0] status;
    wait_cycles(50);
    check(&avail_uc && &avail_mc && &avail_pool, $sformatf(
          "%s: availability bits not all ones at idle (uc %0d, mc %0d, pool %0d zeros)",
          what,
          $countones(
              ~avail_uc
          ),
          $countones(
              ~avail_mc
          ),
          $countones(
              ~avail_pool
          )
          ));
    for (int k = 0; k < CENTERS; k++) begin
      int start;
      clear_int(INT_FENCE_DONE);
      apb_write(REG_FENCE_REQ, 32'h1 << k);
      start = cycle;
      do apb_read(REG_FENCE_STATUS, status); while (!status[k] && cycle - start < FENCE_IDLE_LIMIT);
      check(status[k] === 1'b1, $sformatf(
            "%s: idle center module %0d not fenced within %0d cycles", what, k, FENCE_IDLE_LIMIT));
      apb_write(REG_FENCE_REQ, 32'h0);
    end
  endtask

  // line-rate flows through the locations of the given (src, dst, class), keeping the first of
  // those that share a source or a destination
  task automatic ecc_line_rate(int all_sources[$], int all_destinations[$], int all_classes[$],
                               input string what);
    int warm = 300;
    real worst = 1.0;
    int worst_flow = 0;
    int sources[$];
    int destinations[$];
    int classes[$];
    foreach (all_sources[i]) begin
      bit taken = 1'b0;
      foreach (sources[j])
      taken |= sources[j] == all_sources[i] || destinations[j] == all_destinations[i];
      if (taken) continue;
      sources.push_back(all_sources[i]);
      destinations.push_back(all_destinations[i]);
      classes.push_back(all_classes[i]);
    end
    foreach (sources[i])
      flo_model_add_flow(sources[i], destinations[i], classes[i], 1.0, cycle, -1);
    set_window(cycle + warm, cycle + warm + cycles);
    wait_cycles(warm + cycles);
    foreach (sources[i]) begin
      real rate = real'(count(
          COUNT_DELIVERED_PAIR, destinations[i] * CLASSES + classes[i]
      )) / real'(line_slots(
          cycles
      ));
      $display("%s: line-rate flow %0d to %0d class %0d at %.4f", what, sources[i],
               destinations[i], classes[i], rate);
      if (rate < worst) begin
        worst = rate;
        worst_flow = i;
      end
    end
    $display("RESULT %s line_rate_flows=%0d min_rate=%.4f flow=%0d>%0d.%0d limit=0.99", what,
             sources.size(), worst, sources[worst_flow], destinations[worst_flow],
             classes[worst_flow]);
    check(worst >= 0.99, $sformatf(
          "%s: flow %0d to %0d class %0d ran at %.4f of line rate after the poisoned cells",
          what,
          sources[worst_flow],
          destinations[worst_flow],
          classes[worst_flow],
          worst
          ), {what, ".min_rate"});
    flo_model_stop();
    while (owed() != 0) @(posedge clk);
  endtask

  // distinct ports for a set of flows
  function automatic void pick_ports(int count, ref int sources[$], ref int destinations[$]);
    int order_src[$];
    int order_dst[$];
    for (int g = 0; g < PORTS; g++) begin
      order_src.insert(rng.below(order_src.size() + 1), g);
      order_dst.insert(rng.below(order_dst.size() + 1), g);
    end
    for (int i = 0; i < count; i++) begin
      sources.push_back(order_src[i%PORTS]);
      destinations.push_back(order_dst[i%PORTS]);
    end
  endfunction

  // single errors in one data word of the first or second beat at each stage, and in two words of
  // one cell, which counts once
  task automatic test_ecc_single();
    int sources[$];
    int destinations[$];
    int first_src = -1;
    int first_cls;
    int cases = 0;
    flo_ecc_init(CLASSES);
    pick_ports(8, sources, destinations);
    flo_model_add_bernoulli(-1, load_or(0.3), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(200);
    clear_errors();
    for (int stage = 0; stage < 3; stage++) begin
      for (int beat = 0; beat < 3; beat++) begin
        int bits[$];
        int cls = rng.below(CLASSES);
        int src = sources[cases%sources.size()];
        int dst = destinations[cases%destinations.size()];
        if (beat < 2) add_bits(bits, beat * BEAT_WORDS + 1 + rng.below(BEAT_WORDS - 1), 1);
        else begin
          add_bits(bits, rng.below(BEAT_WORDS), 1);
          add_bits(bits, BEAT_WORDS + rng.below(BEAT_WORDS), 1);
        end
        if (first_src < 0) begin
          first_src = src;
          first_cls = cls;
        end
        ecc_unicast(stage, src, dst, cls, bits, 1'b0, $sformatf(
                    "single error in the %s bank, %s",
                    stage_names[stage],
                    beat == 2 ? "two words" : beat == 0 ? "first beat" : "second beat"
                    ));
        wait_cycles(40);
        cases++;
      end
    end
    wait_cycles(cycles);
    drain_within(5000);
    ecc_expect_log(CODE_ECC_SINGLE, first_src, first_cls, "single errors");
    ecc_report("ecc_single");
  endtask

  // double errors at each stage in the second and the first beat, then one cell hit at the IM and
  // again at the CM, which counts once
  task automatic test_ecc_double();
    int sources[$];
    int destinations[$];
    int classes[$];
    int cases = 0;
    int first_src = -1;
    int first_cls;
    flo_ecc_init(CLASSES);
    pick_ports(7, sources, destinations);
    flo_model_add_bernoulli(-1, load_or(0.3), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(200);
    clear_errors();
    for (int stage = 0; stage < 3; stage++) begin
      for (int beat = 1; beat >= 0; beat--) begin
        int bits[$];
        int cls = rng.below(CLASSES);
        add_bits(bits, beat * BEAT_WORDS + rng.below(BEAT_WORDS), 2);
        if (first_src < 0) begin
          first_src = sources[cases];
          first_cls = cls;
        end
        classes.push_back(cls);
        ecc_unicast(stage, sources[cases], destinations[cases], cls, bits, 1'b1, $sformatf(
                    "double error in the %s bank, %s beat",
                    stage_names[stage],
                    beat == 0 ? "first" : "second"
                    ));
        wait_cycles(40);
        cases++;
      end
    end
    begin
      int bits[$];
      int cls = rng.below(CLASSES);
      add_bits(bits, BEAT_WORDS + rng.below(BEAT_WORDS), 2);
      classes.push_back(cls);
      ecc_unicast(STAGE_IM, sources[cases], destinations[cases], cls, bits, 1'b1,
                  "double error in the IM bank, first of two");
      bits.delete();
      add_bits(bits, rng.below(BEAT_WORDS), 2);
      ecc_arm(STAGE_CM, sources[cases], destinations[cases], cls, 1'b0, bits, 1'b1, 1, ecc_hit_id);
      ecc_wait_hits(STAGE_CM, "double error in the CM bank of a cell poisoned in the IM");
    end
    wait_cycles(cycles);
    drain_within(5000);
    ecc_expect_log(CODE_ECC_DOUBLE, first_src, first_cls, "double errors");
    ecc_report("ecc_double");
    ecc_expect_idle_credits("after double errors");
    ecc_line_rate(sources, destinations, classes, "ecc_double");
    drain_within(5000);
  endtask

  // multicast cells with a single error, then poisoned before replication, in one CM copy and in
  // one OM copy
  task automatic test_ecc_multicast();
    int group = 1 + rng.below(GROUPS - 1);
    int src = rng.below(PORTS);
    int cls = rng.below(CLASSES);
    longint map;
    int modules_hit;
    flo_ecc_init(CLASSES);
    // at least two members in every member module, so a lost CM copy shows as several ports
    do begin
      map = 0;
      modules_hit = 0;
      for (int o = 0; o < MODULES; o++) begin
        longint module_ports = ((64'd1 << MOD_PORTS) - 1) << (o * MOD_PORTS);
        longint members;
        if (rng.below(2)) continue;
        do members = random_members(1) & module_ports; while ($countones(members) < 2);
        map |= members;
        modules_hit++;
      end
    end while (modules_hit < 2);
    group_set(group, map);
    flo_model_add_bernoulli(-1, load_or(0.2), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(200);

    // single errors first: every copy arrives intact, one count per copy and stage
    clear_errors();
    for (int stage = 0; stage < 3; stage++) begin
      int bits[$];
      add_bits(bits, BEAT_WORDS * rng.below(2) + rng.below(BEAT_WORDS), 1);
      ecc_arm(stage, src, -1, cls, 1'b1, bits, 1'b0);
      flo_model_inject_multicast(src, group, cls);
      ecc_wait_hits(stage, $sformatf(
                    "single error in a multicast cell in the %s bank", stage_names[stage]));
      wait_cycles(60);
    end
    ecc_expect_log(CODE_ECC_SINGLE, src, cls, "multicast single errors");

    clear_errors();
    for (int stage = 0; stage < 3; stage++) begin
      int bits[$];
      add_bits(bits, BEAT_WORDS * rng.below(2) + rng.below(BEAT_WORDS), 2);
      ecc_arm(stage, src, -1, cls, 1'b1, bits, 1'b1);
      flo_model_inject_multicast(src, group, cls);
      ecc_wait_hits(stage, $sformatf(
                    "double error in a multicast cell in the %s bank", stage_names[stage]));
      $display("RESULT ecc_multicast stage=%s members=0x%0h poisoned=0x%0h", stage_names[stage],
               map, ecc_hit_ports & map);
      wait_cycles(60);
    end
    for (int i = 0; i < 4; i++) begin
      flo_model_inject_multicast(src, group, cls);
      wait_cycles(20);
    end
    wait_cycles(cycles);
    drain_within(5000);
    ecc_expect_log(CODE_ECC_DOUBLE, src, cls, "multicast double errors");
    ecc_report("ecc_multicast");
    ecc_expect_idle_credits("after multicast double errors");
  endtask

  // control words on the wires into each stage: the tap is the testbench itself, forcing the word
  // for the one cycle in which the receiver samples it
  int ctl_arm_stage = -1;
  int ctl_arm_src;
  int ctl_arm_dst;
  int ctl_arm_cls;
  int ctl_arm_center = -1;
  logic [CTL_CODE_BITS-1:0] ctl_arm_mask;
  int ctl_hits;
  int ctl_hit_id;
  int ctl_hit_center;
  logic [MODULES*CENTERS*CTL_CODE_BITS-1:0] ctl_im_link_value;
  logic [CENTERS*MODULES*CTL_CODE_BITS-1:0] ctl_cm_out_value;

  function automatic bit ctl_match(logic [3*CODE_BITS-1:0] words);
    return cell_of_flow(words[63:0], words[CODE_BITS+:64], words[2*CODE_BITS+:64], ctl_arm_src,
                        ctl_arm_dst, ctl_arm_cls, 1'b0);
  endfunction

  function automatic void ctl_hit(int stage, int center, logic [3*CODE_BITS-1:0] words);
    ctl_hits++;
    ctl_hit_id = int'(words[CODE_BITS+:32]);
    ctl_hit_center = center;
    ctl_arm_stage = -1;
    $display(
        "ecc: control word mask 0x%0h forced on cell %0d (src %0d dst %0d class %0d) into the %s, center module %0d, cycle %0d",
        ctl_arm_mask, ctl_hit_id, ctl_arm_src, ctl_arm_dst, ctl_arm_cls, stage_names[stage],
        center, cycle);
  endfunction

  // links from the input modules into the center modules, and on to the output modules
  always @(negedge clk) begin
    if (ctl_arm_stage == STAGE_CM) begin
      for (int k = 0; k < MODULES * CENTERS; k++) begin
        if (dut.im_link_vld[k] && dut.im_link_sop[k] &&
            (ctl_arm_center < 0 || k % CENTERS == ctl_arm_center) &&
            ctl_match(
                dut.im_link_data[k*LINK_BITS+:3*CODE_BITS]
            )) begin
          ctl_im_link_value = dut.im_link_ctl;
          ctl_im_link_value[k*CTL_CODE_BITS+:CTL_CODE_BITS] ^= ctl_arm_mask;
          force dut.im_link_ctl = ctl_im_link_value;
          ctl_hit(STAGE_CM, k % CENTERS, dut.im_link_data[k*LINK_BITS+:3*CODE_BITS]);
          @(negedge clk);
          release dut.im_link_ctl;
          break;
        end
      end
    end else if (ctl_arm_stage == STAGE_OM) begin
      for (int k = 0; k < CENTERS * MODULES; k++) begin
        if (dut.cm_out_vld[k] && dut.cm_out_sop[k] &&
            (ctl_arm_center < 0 || k / MODULES == ctl_arm_center) &&
            ctl_match(
                dut.cm_out_data[k*LINK_BITS+:3*CODE_BITS]
            )) begin
          ctl_cm_out_value = dut.cm_out_ctl;
          ctl_cm_out_value[k*CTL_CODE_BITS+:CTL_CODE_BITS] ^= ctl_arm_mask;
          force dut.cm_out_ctl = ctl_cm_out_value;
          ctl_hit(STAGE_OM, k / MODULES, dut.cm_out_data[k*LINK_BITS+:3*CODE_BITS]);
          @(negedge clk);
          release dut.cm_out_ctl;
          break;
        end
      end
    end
  end

  // wires from each ingress into its input-module buffer
  for (genvar b = 0; b < MODULES; b++) begin : g_ctl_in
    logic [MOD_PORTS*CTL_CODE_BITS-1:0] value;
    always @(negedge clk) begin
      if (ctl_arm_stage == STAGE_IM && ctl_arm_src / MOD_PORTS == b) begin
        int a;
        a = ctl_arm_src % MOD_PORTS;
        if (dut.g_im[b].cell_vld[a] && ctl_match(
                dut.g_im[b].cell_data[a*CELL_CODE_BITS+:3*CODE_BITS]
            )) begin
          value = dut.g_im[b].cell_ctl;
          value[a*CTL_CODE_BITS+:CTL_CODE_BITS] ^= ctl_arm_mask;
          force dut.g_im[b].cell_ctl = value;
          ctl_hit(STAGE_IM, -1, dut.g_im[b].cell_data[a*CELL_CODE_BITS+:3*CODE_BITS]);
          @(negedge clk);
          release dut.g_im[b].cell_ctl;
        end
      end
    end
  end

  // a single flip lands on a routing field, so a miss in the correction would misroute the cell
  function automatic logic [CTL_CODE_BITS-1:0] ctl_mask(int flips);
    int routing[] = '{0, 1, 2, 3, 4, 5, 8, 9, 12, 13, 16, 17};
    logic [CTL_CODE_BITS-1:0] mask = '0;
    int first = flips == 1 ? routing[rng.below(routing.size())] : rng.below(CTL_WORD_BITS);
    mask[first] = 1'b1;
    if (flips == 2) mask[(first+1+rng.below(CTL_WORD_BITS-1))%CTL_WORD_BITS] = 1'b1;
    return mask;
  endfunction

  task automatic ctl_inject(int stage, int src, int dst, int cls, int flips, int center,
                            input string what);
    int hits_before = ctl_hits;
    int start = cycle;
    ctl_arm_src = src;
    ctl_arm_dst = dst;
    ctl_arm_cls = cls;
    ctl_arm_center = center;
    ctl_arm_mask = ctl_mask(flips);
    ctl_arm_stage = stage;
    if (center >= 0) begin
      // a cell of a fresh flow may take any module, so offer cells until one passes the named one
      while (ctl_hits == hits_before && cycle - start < ECC_HIT_TIMEOUT) begin
        flo_model_inject(src, dst, cls);
        // return in the cycle of the hit, so the model learns of the drop before a later
        // cell of the flow can leave
        for (int step = 0; step < 40 && ctl_hits == hits_before; step++) @(posedge clk);
      end
    end else begin
      flo_model_inject(src, dst, cls);
      while (ctl_hits == hits_before && cycle - start < ECC_HIT_TIMEOUT) @(posedge clk);
    end
    check(ctl_hits > hits_before, $sformatf(
          "%s: no cell from %0d to %0d class %0d passed in %0d cycles",
          what,
          src,
          dst,
          cls,
          ECC_HIT_TIMEOUT
          ));
    ctl_arm_stage = -1;
  endtask

  // single errors in the control words into each stage: corrected, delivered, counted once
  task automatic test_ecc_control();
    int sources[$];
    int destinations[$];
    flo_ecc_init(CLASSES);
    pick_ports(6, sources, destinations);
    flo_model_add_bernoulli(-1, load_or(0.3), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(200);
    clear_errors();
    for (int i = 0; i < 6; i++) begin
      int stage = i % 3;
      int cls = rng.below(CLASSES);
      ctl_inject(stage, sources[i], destinations[i], cls, 1, -1, $sformatf(
                 "single error in the control word into the %s", stage_names[stage]));
      void'(flo_ecc_event(ctl_hit_id, sources[i], cls, stage, 64'd1 << destinations[i], 0));
      wait_cycles(40);
    end
    wait_cycles(cycles);
    drain_within(5000);
    ecc_report("ecc_control");
  endtask

  // pairs of flipped words read in one cycle, in one stage or in two
  function automatic void count_together(ref int together, ref int across);
    foreach (ecc_read_cycles[i])
    for (int j = i + 1; j < ecc_read_cycles.size(); j++)
    if (ecc_read_cycles[i] == ecc_read_cycles[j]) begin
      together++;
      if (ecc_read_stages[i] != ecc_read_stages[j]) across++;
    end
    ecc_read_cycles.delete();
    ecc_read_stages.delete();
  endfunction

  // several reports for one source port in one cycle: copies of a multicast cell read side by side
  // in the output modules' banks or the center module's banks, then a line-rate flow with an error
  // in every cell at every stage
  task automatic test_ecc_same_cycle();
    int src = rng.below(PORTS);
    int dst = rng.below(PORTS);
    int cls = rng.below(CLASSES);
    int together = 0;
    int across = 0;
    int stream = 40;
    longint expected[3];
    longint seen[3];
    flo_ecc_init(CLASSES);
    clear_errors();
    for (int stage = STAGE_CM; stage <= STAGE_OM; stage++) begin
      int group = 1 + stage;
      longint map = '0;
      int copies;
      int bits[$];
      if (stage == STAGE_OM) map = ((64'd1 << MOD_PORTS) - 1) << (rng.below(MODULES) * MOD_PORTS);
      else for (int o = 0; o < MODULES; o++) map[o*MOD_PORTS+rng.below(MOD_PORTS)] = 1'b1;
      map &= all_ports();
      copies = stage == STAGE_OM ? MOD_PORTS : MODULES;
      group_set(group, map);
      for (int round = 0; round < 4; round++) begin
        bits.delete();
        add_bits(bits, rng.below(2 * BEAT_WORDS), 1);
        ecc_arm(stage, src, -1, cls, 1'b1, bits, 1'b0, copies);
        flo_model_inject_multicast(src, group, cls);
        ecc_wait_hits(stage, $sformatf("single errors in every %s copy", stage_names[stage]));
        while (owed() != 0) @(posedge clk);
        wait_cycles(20);
        count_together(together, across);
      end
    end

    // every stage at once
    for (int stage = 0; stage < 3; stage++) begin
      int bits[$];
      add_bits(bits, rng.below(2 * BEAT_WORDS), 1);
      ecc_arm(stage, src, dst, cls, 1'b0, bits, 1'b0, stream);
    end
    flo_model_add_flow(src, dst, cls, 1.0, cycle, cycle + 2 * stream);
    for (int stage = 0; stage < 3; stage++)
      ecc_wait_hits(stage, $sformatf("single errors in a flow at the %s", stage_names[stage]),
                    4 * stream + 200);
    while (owed() != 0) @(posedge clk);
    wait_cycles(20);
    count_together(together, across);

    drain_within(5000);
    ecc_check_counters("same-cycle reports", expected, seen);
    $display(
        "RESULT ecc_same_cycle reads_in_one_cycle=%0d across_stages=%0d ecc_single=%0d/%0d (seen/expected)",
        together, across, seen[0], expected[0]);
    check(together > 0 && across > 0, $sformatf(
          "flipped words read in one cycle: %0d, in two stages: %0d, so the case was not made",
          together,
          across
          ));
  endtask

  task automatic fatal_prepare(bit auto_fence);
    apb_write(REG_CTRL, 32'(auto_fence));
    clear_errors();
    apb_write(REG_FATAL_STATUS, 32'h7);
    apb_write(REG_FENCE_AUTO, 32'hFFFF_FFFF);
  endtask

  // One control double error on a link into or out of center module k: the cell is dropped and
  // counted once as a double error of its source port and class, its charges are reversed, and
  // nothing is fenced, whatever CTRL.AUTO_FENCE holds. The same flow is served afterwards.
  task automatic ctl_drop_case(int stage, int center, bit auto_fence, logic [31:0] fenced_before,
                               input string what);
    int src = rng.below(PORTS);
    int dst = rng.below(PORTS);
    int cls = rng.below(CLASSES);
    fatal_prepare(auto_fence);
    ctl_inject(stage, src, dst, cls, 2, center, what);
    void'(flo_model_poison(ctl_hit_id, all_ports()));
    wait_cycles(30);
    expect_reg(REG_FATAL_STATUS, 32'h7, 32'h0, what);
    ecc_expect_log(CODE_ECC_DOUBLE, src, cls, what);
    expect_reg(REG_FENCE_REQ, 32'hFFFF_FFFF, fenced_before, what);
    expect_reg(REG_FENCE_AUTO, 32'hFFFF_FFFF, 32'h0, what);
    expect_fence(center, 1'b0, 1'b0, what);
    for (int k = 0; k < 8; k++) flo_model_inject(src, dst, cls);
    $display("RESULT ecc_auto_fence center=%0d link=%s auto_fence=%0d dropped_no_fence", center,
             stage == STAGE_OM ? "CM-OM" : "IM-CM", auto_fence);
    wait_cycles(200);
  endtask

  // a double error in the control words on a link from or to center module k, with
  // CTRL.AUTO_FENCE set and clear, and with every other module already fenced
  task automatic test_ecc_auto_fence();
    int center = rng.below(CENTERS);
    logic [31:0] others = ((32'h1 << CENTERS) - 1) & ~(32'h1 << center);
    int waited;
    flo_ecc_init(CLASSES);
    flo_model_add_bernoulli(-1, load_or(0.3), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(200);

    for (int auto_fence = 1; auto_fence >= 0; auto_fence--) begin
      ctl_drop_case(STAGE_OM, center, 1'(auto_fence), 32'h0, $sformatf(
                    "control double error on a link from center module %0d, AUTO_FENCE %0d",
                    center,
                    auto_fence
                    ));
      ctl_drop_case(STAGE_CM, center, 1'(auto_fence), 32'h0, $sformatf(
                    "control double error on a link into center module %0d, AUTO_FENCE %0d",
                    center,
                    auto_fence
                    ));
    end

    // the same with every other module fenced
    apb_write(REG_FENCE_REQ, others);
    for (int k = 0; k < CENTERS; k++) if (k != center) wait_fenced(k, waited);
    ctl_drop_case(STAGE_OM, center, 1'b1, others, $sformatf(
                  "control double error on a link from center module %0d, the last in service",
                  center));
    ctl_drop_case(STAGE_CM, center, 1'b1, others, $sformatf(
                  "control double error on a link into center module %0d, the last in service",
                  center));
    apb_write(REG_FENCE_REQ, 32'h0);

    wait_cycles(cycles);
    drain_within(5000);
    ecc_expect_idle_credits("control double errors on links");
  endtask
