  localparam int INT_ALL = 8'hFF;
  localparam int NET_CM_IM = 0;
  localparam int NET_OM_CM = 1;
  localparam int RESYNC_TIMEOUT = 4000;
  localparam int CARRY_WINDOW = 600;
  localparam int FENCE_REACH = 40;
  string net_names[2] = '{"CM-to-IM", "OM-to-CM"};

  // cells entering and leaving each center module, counted on its links
  longint cm_cells_in[CENTERS];
  longint cm_cells_out[CENTERS];

  always @(posedge clk) begin
    if (!rst) begin
      for (int k = 0; k < MODULES * CENTERS; k++) begin
        if (dut.im_link_vld[k] && dut.im_link_sop[k]) cm_cells_in[k%CENTERS]++;
      end
      for (int k = 0; k < CENTERS * MODULES; k++)
      if (dut.cm_out_vld[k] && dut.cm_out_sop[k]) cm_cells_out[k/MODULES]++;
    end
  end

  // return taps, one per credit network, told apart by their payload width
  int ret_tap_width[$];
  int ret_arm_tap = -1;
  int ret_arm_center;
  bit ret_arm_by_dst;
  int ret_arm_first;
  int ret_arm_second;
  int ret_hits;
  int ret_hit_cycle;

  function automatic int ret_tap_register(int width);
    ret_tap_width.push_back(width);
    return ret_tap_width.size() - 1;
  endfunction

  function automatic void ret_tap_hit(int tap, int source, int entry, int to, longint old_value,
                                      longint new_value);
    ret_hits++;
    ret_hit_cycle = cycle;
    ret_arm_tap = -1;
    $display("ret: return lane of source %0d entry %0d to %0d changed 0x%0h to 0x%0h at cycle %0d",
             source, entry, to, old_value, new_value, cycle);
  endfunction

  // the CM-to-IM returns carry the widest lanes and the OM-to-CM returns the next, and drop
  // notices, where a network carries them, are narrower still
  function automatic int ret_tap_of(int network);
    int widest = 0;
    int next = -1;
    foreach (ret_tap_width[i]) if (ret_tap_width[i] > ret_tap_width[widest]) widest = i;
    foreach (ret_tap_width[i])
    if (i != widest && (next < 0 || ret_tap_width[i] > ret_tap_width[next])) next = i;
    return network == NET_CM_IM ? widest : next;
  endfunction

  // loses the next return from center module k (CM-to-IM) or to it (OM-to-CM)
  task automatic ret_lose(int network, int center, input string what);
    int hits_before = ret_hits;
    int start = cycle;
    int tap;
    int width;
    check(ret_tap_width.size() >= 2, $sformatf(
          "%s: %0d return networks found, two or more expected", what, ret_tap_width.size()));
    tap = ret_tap_of(network);
    width = ret_tap_width[tap];
    ret_arm_center = center;
    ret_arm_by_dst = network == NET_OM_CM;
    ret_arm_first = rng.below(width);
    ret_arm_second = (ret_arm_first + 1 + rng.below(width - 1)) % width;
    ret_arm_tap = tap;
    while (ret_hits == hits_before && cycle - start < ECC_HIT_TIMEOUT) @(posedge clk);
    check(ret_hits > hits_before, $sformatf(
          "%s: no %s return of center module %0d in %0d cycles",
          what,
          net_names[network],
          center,
          ECC_HIT_TIMEOUT
          ));
    ret_arm_tap = -1;
    $display("%s: %s return of center module %0d lost at cycle %0d", what, net_names[network],
             center, ret_hit_cycle);
  endtask

  task automatic contain_prepare(bit auto_fence);
    apb_write(REG_CTRL, 32'(auto_fence));
    clear_errors();
    apb_write(REG_FATAL_STATUS, 32'h7);
    apb_write(REG_FENCE_AUTO, 32'hFFFF_FFFF);
    apb_write(REG_INT_RAW, 32'hFF);
  endtask

  task automatic expect_fence_regs(logic [31:0] request, logic [31:0] fenced,
                                   logic [31:0] draining, logic [31:0] automatic_bits,
                                   input string what);
    expect_reg(REG_FENCE_REQ, 32'hFFFF_FFFF, request, {what, ", FENCE_REQ"});
    expect_reg(REG_FENCE_STATUS, 32'hFFFF_FFFF, fenced, {what, ", FENCE_STATUS"});
    expect_reg(REG_DRAINING, 32'hFFFF_FFFF, draining, {what, ", DRAINING"});
    expect_reg(REG_FENCE_AUTO, 32'hFFFF_FFFF, automatic_bits, {what, ", FENCE_AUTO"});
  endtask

  // center module k takes and sends cells again under traffic
  task automatic expect_carries(int center, input string what);
    longint in_before = cm_cells_in[center];
    longint out_before = cm_cells_out[center];
    wait_cycles(CARRY_WINDOW);
    $display("%s: center module %0d took %0d cells and sent %0d in %0d cycles", what, center,
             cm_cells_in[center] - in_before, cm_cells_out[center] - out_before, CARRY_WINDOW);
    check(cm_cells_in[center] > in_before && cm_cells_out[center] > out_before, $sformatf(
          "%s: center module %0d carried no cell in %0d cycles", what, center, CARRY_WINDOW));
  endtask

  // the repair of a lost return ends in FENCE_STATUS while the request is still 1
  task automatic wait_resync(int center, input string what, output int waited);
    int start = cycle;
    logic [31:0] status;
    do apb_read(REG_FENCE_STATUS, status);
    while (!status[center] && cycle - start < RESYNC_TIMEOUT);
    waited = cycle - start;
    check(status[center] === 1'b1, $sformatf(
          "%s: center module %0d not fenced %0d cycles after the lost return",
          what,
          center,
          RESYNC_TIMEOUT
          ));
  endtask

  // the end checks of every run: delivery and order, counters, credits back to capacity, line rate
  task automatic contain_finish(int sources[$], int destinations[$], int classes[$],
                                input string name, input bit counters);
    drain_within(5000);
    if (counters) ecc_report(name);
    ecc_expect_idle_credits({name, ", after the drain"});
    ecc_line_rate(sources, destinations, classes, name);
    drain_within(5000);
  endtask

  // control double errors: the cell is dropped and counted once, no module is fenced

  int mc_arm_stage = -1;
  int mc_arm_src;
  int mc_arm_cls;
  logic [CTL_CODE_BITS-1:0] mc_arm_mask;
  int mc_hits;
  int mc_hit_id;
  int mc_hit_link;

  function automatic bit mc_match(logic [3*CODE_BITS-1:0] words);
    return cell_of_flow(words[63:0], words[CODE_BITS+:64], words[2*CODE_BITS+:64], mc_arm_src, -1,
                        mc_arm_cls, 1'b1);
  endfunction

  always @(negedge clk) begin
    if (mc_arm_stage == STAGE_CM) begin
      for (int k = 0; k < MODULES * CENTERS; k++) begin
        if (dut.im_link_vld[k] && dut.im_link_sop[k] && mc_match(
                dut.im_link_data[k*LINK_BITS+:3*CODE_BITS]
            )) begin
          ctl_im_link_value = dut.im_link_ctl;
          ctl_im_link_value[k*CTL_CODE_BITS+:CTL_CODE_BITS] ^= mc_arm_mask;
          force dut.im_link_ctl = ctl_im_link_value;
          mc_hits++;
          mc_hit_id = int'(dut.im_link_data[k*LINK_BITS+CODE_BITS+:32]);
          mc_hit_link = k;
          mc_arm_stage = -1;
          @(negedge clk);
          release dut.im_link_ctl;
          break;
        end
      end
    end else if (mc_arm_stage == STAGE_OM) begin
      for (int k = 0; k < CENTERS * MODULES; k++) begin
        if (dut.cm_out_vld[k] && dut.cm_out_sop[k] && mc_match(
                dut.cm_out_data[k*LINK_BITS+:3*CODE_BITS]
            )) begin
          ctl_cm_out_value = dut.cm_out_ctl;
          ctl_cm_out_value[k*CTL_CODE_BITS+:CTL_CODE_BITS] ^= mc_arm_mask;
          force dut.cm_out_ctl = ctl_cm_out_value;
          mc_hits++;
          mc_hit_id = int'(dut.cm_out_data[k*LINK_BITS+CODE_BITS+:32]);
          mc_hit_link = k;
          mc_arm_stage = -1;
          @(negedge clk);
          release dut.cm_out_ctl;
          break;
        end
      end
    end
  end

  // two flips in the routing word or in the member bitmap
  function automatic logic [CTL_CODE_BITS-1:0] double_mask(int word);
    logic [CTL_CODE_BITS-1:0] mask = '0;
    int first = rng.below(CTL_WORD_BITS);
    mask[word*CTL_WORD_BITS+first] = 1'b1;
    mask[word*CTL_WORD_BITS+(first+1+rng.below(CTL_WORD_BITS-1))%CTL_WORD_BITS] = 1'b1;
    return mask;
  endfunction

  // a multicast cell whose control words are hit on a link into a CM or into an OM; returns the
  // ports whose copies are lost
  task automatic mc_inject(int stage, int src, int group, longint map, int cls,
                           input string what, output longint lost);
    int hits_before = mc_hits;
    int start = cycle;
    mc_arm_src = src;
    mc_arm_cls = cls;
    mc_arm_mask = double_mask(rng.below(2));
    mc_arm_stage = stage;
    flo_model_inject_multicast(src, group, cls);
    while (mc_hits == hits_before && cycle - start < ECC_HIT_TIMEOUT) @(posedge clk);
    check(mc_hits > hits_before, $sformatf(
          "%s: no multicast cell of %0d class %0d passed in %0d cycles",
          what,
          src,
          cls,
          ECC_HIT_TIMEOUT
          ));
    mc_arm_stage = -1;
    if (stage == STAGE_CM) lost = map;
    else lost = map & (((64'd1 << MOD_PORTS) - 1) << ((mc_hit_link % MODULES) * MOD_PORTS));
    $display("%s: mask 0x%0h on cell %0d, link %0d, cycle %0d, copies 0x%0h lost", what,
             mc_arm_mask, mc_hit_id, mc_hit_link, cycle, lost);
  endtask

  // a cell that a stage drops for its control words: the model loses it and expects one count
  function automatic void contain_drop(int id, int src, int cls, int stage, longint ports);
    void'(flo_ecc_event(id, src, cls, stage, ports, 1));
    void'(flo_model_poison(id, ports));
  endfunction

  // each AUTO_FENCE setting in turn (and for multicast each link): the error, then the lost cell's
  // flow goes on
  task automatic test_contain(input string where);
    int sources[$];
    int destinations[$];
    int classes[$];
    int group = 1 + rng.below(GROUPS - 1);
    longint map = random_members(2);
    int rounds = where == "mc" ? 4 : 2;
    flo_ecc_init(CLASSES);
    pick_ports(rounds, sources, destinations);
    if (where == "mc") group_set(group, map);
    flo_model_add_bernoulli(-1, load_or(0.4), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(300);
    for (int round = 0; round < rounds; round++) begin
      bit auto_fence = round[0];
      int stage = round < 2 ? STAGE_CM : STAGE_OM;
      int src = sources[round];
      int dst = destinations[round];
      int cls = rng.below(CLASSES);
      string what = $sformatf("control double error %s, AUTO_FENCE %0d", where, auto_fence);
      classes.push_back(cls);
      contain_prepare(auto_fence);
      case (where)
        "im_cm": begin
          ctl_inject(STAGE_CM, src, dst, cls, 2, -1, what);
          contain_drop(ctl_hit_id, src, cls, STAGE_CM, 64'd1 << dst);
        end
        "cm_om": begin
          ctl_inject(STAGE_OM, src, dst, cls, 2, -1, what);
          contain_drop(ctl_hit_id, src, cls, STAGE_OM, 64'd1 << dst);
        end
        "mc": begin
          longint lost;
          what = $sformatf("%s, link into the %s", what, stage_names[stage]);
          mc_inject(stage, src, group, map, cls, what, lost);
          contain_drop(mc_hit_id, src, cls, stage, lost);
          // the next cells of the same location
          for (int i = 0; i < 6; i++) begin
            flo_model_inject_multicast(src, group, cls);
            wait_cycles(10);
          end
        end
        "im_bank": begin
          int bits[$];
          add_bits(bits, 2 * BEAT_WORDS + rng.below(2), 2);
          ecc_arm_ctl[STAGE_IM] = 1'b1;
          ecc_unicast(STAGE_IM, src, dst, cls, bits, 1'b1, what);
          ecc_arm_ctl[STAGE_IM] = 1'b0;
        end
        default: check(0, {"unknown place ", where});
      endcase
      $display("RESULT contain_%s auto_fence=%0d src=%0d dst=%0d class=%0d", where, auto_fence,
               src, dst, cls);
      wait_cycles(30);
      expect_reg(REG_FATAL_STATUS, 32'h7, 32'h0, what);
      ecc_expect_log(CODE_ECC_DOUBLE, src, cls, what);

      // the lost cell's queue goes on
      for (int i = 0; i < 8; i++) begin
        flo_model_inject(src, dst, cls);
        wait_cycles(8);
      end
      wait_cycles(60);
      expect_fence_regs(32'h0, 32'h0, 32'h0, 32'h0, what);
      wait_cycles(cycles / 2);
    end
    contain_finish(sources, destinations, classes, {"contain_", where}, 1'b1);
  endtask

  // lost returns: the blamed module is fenced, repaired and returned to service

  task automatic lost_return_cycle(int network, int center, bit auto_fence, input string what);
    int waited;
    contain_prepare(auto_fence);
    ret_lose(network, center, what);
    wait_cycles(FENCE_REACH);
    expect_reg(REG_FATAL_STATUS, 32'h7, 32'h1, {what, ", FATAL_STATUS"});
    expect_reg(REG_ERR_LOG, 32'hFFFF_FFFF, 32'h8000_0000 | (32'(CODE_CTL_DOUBLE) << 16) | 32'(center),
               {what, ", ERR_LOG"});
    expect_int(INT_FATAL, what);
    if (auto_fence) begin
      expect_reg(REG_FENCE_REQ, 32'hFFFF_FFFF, 32'h1 << center, {what, ", FENCE_REQ"});
      expect_reg(REG_FENCE_AUTO, 32'hFFFF_FFFF, 32'h1 << center, {what, ", FENCE_AUTO"});
    end else begin
      expect_fence_regs(32'h0, 32'h0, 32'h0, 32'h0, {what, ", before software fences"});
      apb_write(REG_FENCE_REQ, 32'h1 << center);
    end
    wait_resync(center, what, waited);
    expect_int(INT_FENCE_DONE, what);
    $display("RESULT lost_return network=%s center=%0d auto_fence=%0d fenced_after=%0d",
             net_names[network], center, auto_fence, waited);
    apb_write(REG_FENCE_REQ, 32'h0);
    apb_write(REG_FENCE_AUTO, 32'h1 << center);
    expect_fence_regs(32'h0, 32'h0, 32'h0, 32'h0, {what, ", back in service"});
    expect_carries(center, {what, ", back in service"});
  endtask

  task automatic test_lost_return();
    int sources[$];
    int destinations[$];
    int classes[$] = '{rng.below(CLASSES), rng.below(CLASSES)};
    int center = rng.below(CENTERS);
    int second = rng.below(CENTERS);
    pick_ports(2, sources, destinations);
    flo_model_add_bernoulli(-1, load_or(0.5), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(300);
    lost_return_cycle(NET_CM_IM, center, 1'b1, "lost CM-to-IM return, AUTO_FENCE 1");
    wait_cycles(cycles / 2);
    lost_return_cycle(NET_OM_CM, second, 1'b0, "lost OM-to-CM return, AUTO_FENCE 0");
    wait_cycles(cycles / 2);
    contain_finish(sources, destinations, classes, "lost_return", 1'b0);
  endtask

  // FENCE_REQ written 0 at several points of the repair: the module takes no new cell
  // before it has been empty, and then carries traffic again
  task automatic test_lost_return_unfence();
    int sources[$];
    int destinations[$];
    int classes[$] = '{rng.below(CLASSES), rng.below(CLASSES)};
    int offsets[4] = '{0, 6, 20, 60};
    pick_ports(2, sources, destinations);
    flo_model_add_bernoulli(-1, load_or(0.6), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(300);
    foreach (offsets[i]) begin
      int center = rng.below(CENTERS);
      int network = rng.below(2);
      string what = $sformatf(
          "lost %s return, FENCE_REQ 0 written %0d cycles after the hardware fence",
          net_names[network],
          offsets[i]
      );
      logic [31:0] request;
      longint resident;
      int start;
      int written;
      int emptied = -1;
      int entered = -1;
      contain_prepare(1'b1);
      ret_lose(network, center, what);
      fork
        begin
          longint seen = cm_cells_in[center];
          start = cycle;
          while (cycle - start < RESYNC_TIMEOUT && entered < 0) begin
            @(posedge clk);
            resident = cm_cells_in[center] - cm_cells_out[center];
            if (cycle > ret_hit_cycle + FENCE_REACH) begin
              if (emptied < 0 && resident == 0) emptied = cycle;
              if (cm_cells_in[center] != seen) entered = cycle;
            end
            seen = cm_cells_in[center];
          end
        end
        begin
          int asked = cycle;
          do apb_read(REG_FENCE_REQ, request);
          while (!request[center] && cycle - asked < FENCE_REACH);
          check(request[center] === 1'b1, $sformatf("%s: no hardware fence", what));
          wait_cycles(offsets[i]);
          apb_write(REG_FENCE_REQ, 32'h0);
          written = cycle;
        end
      join
      $display(
          "RESULT lost_return_unfence center=%0d network=%s offset=%0d written=%0d emptied=%0d entered=%0d",
          center, net_names[network], offsets[i], written - ret_hit_cycle,
          emptied < 0 ? -1 : emptied - ret_hit_cycle, entered < 0 ? -1 : entered - ret_hit_cycle);
      check(entered >= 0, $sformatf(
            "%s: center module %0d took no cell in %0d cycles", what, center, RESYNC_TIMEOUT));
      check(emptied >= 0 && emptied <= entered, $sformatf(
            "%s: center module %0d took a cell %0d cycles after the loss without having been empty",
            what,
            center,
            entered - ret_hit_cycle
            ));
      apb_write(REG_FENCE_AUTO, 32'h1 << center);
      expect_carries(center, what);
      wait_cycles(cycles / 4);
    end
    contain_finish(sources, destinations, classes, "lost_return_unfence", 1'b0);
  endtask

  // a return lost while software drains the module: no register changes, the drain completes
  task automatic test_lost_return_draining();
    int sources[$];
    int destinations[$];
    int classes[$] = '{rng.below(CLASSES), rng.below(CLASSES)};
    pick_ports(2, sources, destinations);
    flo_model_add_bernoulli(-1, load_or(0.6), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(300);
    for (int network = 0; network < 2; network++) begin
      int center = rng.below(CENTERS);
      int waited;
      logic [31:0] raw;
      string what = $sformatf("lost %s return while center module %0d drains",
                              net_names[network], center);
      contain_prepare(1'b1);
      apb_write(REG_FENCE_REQ, 32'h1 << center);
      ret_lose(network, center, what);
      apb_read(REG_INT_RAW, raw);
      check(raw[INT_FENCE_DONE] === 1'b0, $sformatf(
            "%s: the module was fenced before the return was lost, so the case was not made", what
            ));
      wait_cycles(FENCE_REACH);
      expect_reg(REG_FENCE_REQ, 32'hFFFF_FFFF, 32'h1 << center, {what, ", FENCE_REQ"});
      expect_reg(REG_FENCE_AUTO, 32'hFFFF_FFFF, 32'h0, {what, ", FENCE_AUTO"});
      wait_resync(center, what, waited);
      $display("RESULT lost_return_draining network=%s center=%0d fenced_after=%0d",
               net_names[network], center, waited);
      apb_write(REG_FENCE_REQ, 32'h0);
      expect_fence_regs(32'h0, 32'h0, 32'h0, 32'h0, {what, ", back in service"});
      expect_carries(center, what);
    end
    contain_finish(sources, destinations, classes, "lost_return_draining", 1'b0);
  endtask

  // a paused pair keeps cells in the blamed module, which stays draining until the pause ends
  task automatic test_lost_return_pause();
    int sources[$];
    int destinations[$];
    int classes[$] = '{rng.below(CLASSES)};
    int port = rng.below(PORTS);
    int cls = CLASSES - 1;
    int center = 0;
    int waited;
    string what;
    for (int g = 0; g < PORTS; g += 2)
      if (g != port) flo_model_add_flow(g, port, cls, 0.5, cycle, cycle + 400);
    flo_model_add_bernoulli(-1, load_or(0.2), 0.0, 0, CLASSES - 2, 1.0, cycle, -1);
    tm.add_pause(port, cls, cycle, cycle + 100000);
    wait_cycles(500);
    for (int k = 1; k < CENTERS; k++)
      if (cm_cells_in[k] - cm_cells_out[k] > cm_cells_in[center] - cm_cells_out[center]) center = k;
    $display("lost_return_pause: center module %0d holds %0d cells, %0d owed to port %0d class %0d",
             center, cm_cells_in[center] - cm_cells_out[center], count(
             COUNT_OWED_PAIR, port * CLASSES + cls), port, cls);
    check(cm_cells_in[center] - cm_cells_out[center] > 0, $sformatf(
          "no center module holds a cell while port %0d class %0d is paused", port, cls));
    what = $sformatf("lost CM-to-IM return of center module %0d holding paused cells", center);
    contain_prepare(1'b1);
    ret_lose(NET_CM_IM, center, what);
    wait_cycles(FENCE_REACH);
    expect_reg(REG_FENCE_REQ, 32'hFFFF_FFFF, 32'h1 << center, {what, ", FENCE_REQ"});
    for (int t = 0; t < 6; t++) begin
      wait_cycles(80);
      expect_fence(center, 1'b0, 1'b1, $sformatf("%s, %0d cycles into the pause", what, 80 * t + 80
                   ));
    end
    tm.clear_pause();
    wait_resync(center, {what, ", after the pause"}, waited);
    $display("RESULT lost_return_pause center=%0d port=%0d class=%0d fenced_after_pause=%0d",
             center, port, cls, waited);
    apb_write(REG_FENCE_REQ, 32'h0);
    apb_write(REG_FENCE_AUTO, 32'h1 << center);
    flo_model_add_bernoulli(-1, load_or(0.4), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    expect_fence_regs(32'h0, 32'h0, 32'h0, 32'h0, {what, ", back in service"});
    expect_carries(center, what);
    sources.push_back((port + 1) % PORTS);
    destinations.push_back(port);
    contain_finish(sources, destinations, classes, "lost_return_pause", 1'b0);
  endtask

  // the last module in service keeps carrying traffic after a lost return, and its repair waits
  // for a software fence once the others are back
  task automatic test_lost_return_last();
    int sources[$];
    int destinations[$];
    int classes[$] = '{rng.below(CLASSES), rng.below(CLASSES)};
    int center = rng.below(CENTERS);
    int network = rng.below(2);
    logic [31:0] others = ((32'h1 << CENTERS) - 1) & ~(32'h1 << center);
    int waited;
    string what = $sformatf("lost %s return of center module %0d, the last in service",
                            net_names[network], center);
    pick_ports(2, sources, destinations);
    flo_model_add_bernoulli(-1, load_or(0.3), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(300);
    apb_write(REG_FENCE_REQ, others);
    for (int k = 0; k < CENTERS; k++) if (k != center) wait_fenced(k, waited);
    contain_prepare(1'b1);
    ret_lose(network, center, what);
    wait_cycles(FENCE_REACH);
    // the spared module may show DRAINING while it waits for its repair, so that bit is only printed
    expect_reg(REG_FENCE_REQ, 32'hFFFF_FFFF, others, {what, ", FENCE_REQ"});
    expect_reg(REG_FENCE_STATUS, 32'hFFFF_FFFF, others, {what, ", FENCE_STATUS"});
    expect_reg(REG_DRAINING, others, 32'h0, {what, ", DRAINING"});
    expect_reg(REG_FENCE_AUTO, 32'hFFFF_FFFF, 32'h0, {what, ", FENCE_AUTO"});
    expect_carries(center, what);
    apb_write(REG_FENCE_REQ, 32'h0);
    wait_cycles(200);
    apb_write(REG_FENCE_REQ, 32'h1 << center);
    wait_resync(center, {what, ", fenced by software later"}, waited);
    $display("RESULT lost_return_last network=%s center=%0d fenced_after=%0d",
             net_names[network], center, waited);
    apb_write(REG_FENCE_REQ, 32'h0);
    expect_carries(center, {what, ", back in service"});
    contain_finish(sources, destinations, classes, "lost_return_last", 1'b0);
  endtask

  // an access whose setup phase is the cycle the caller is in, just after its falling edge
  task automatic apb_now(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit setup_ok);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = wdata;
    s_apb_pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    @(posedge clk);
    setup_ok = s_apb_pready === 1'b1 && s_apb_pslverr === 1'b0;
    rdata = s_apb_prdata;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
  endtask

  // a write whose change takes effect in the cycle after its access, then a read set up in that cycle
  task automatic apb_write_read(input logic [15:0] write_addr, input logic [31:0] data,
                                input logic [15:0] read_addr, output logic [31:0] rdata,
                                output int inputs);
    bit ok;
    logic [31:0] ignored;
    @(negedge clk);
    apb_now(1'b1, write_addr, data, ignored, ok);
    check(ok, $sformatf("write of 0x%04h not completed at once", write_addr));
    // the change took effect at the edge before the deassert above, so this setup is its first cycle
    inputs = $countones(s_axis_tvalid);
    apb_now(1'b0, read_addr, 32'h0, rdata, ok);
    check(ok, $sformatf("read of 0x%04h in the first cycle after a fence change failed", read_addr));
  endtask

  // the cycle after a hardware change, found from irq, which follows INT_RAW one cycle later
  task automatic apb_after_irq(input bit write, input logic [15:0] addr, input logic [31:0] data,
                               input int limit, input int later, output logic [31:0] rdata,
                               output int inputs, input string what);
    int start = cycle;
    bit ok;
    @(negedge clk);
    while (irq !== 1'b1 && cycle - start < limit) @(negedge clk);
    check(irq === 1'b1, $sformatf("%s: no interrupt in %0d cycles", what, limit));
    repeat (later) @(negedge clk);
    inputs = $countones(s_axis_tvalid);
    apb_now(write, addr, data, rdata, ok);
    check(ok, $sformatf("%s: access in the first cycle after the change failed", what));
  endtask

  task automatic test_fence_first_cycle();
    int sources[$];
    int destinations[$];
    int classes[$] = '{rng.below(CLASSES), rng.below(CLASSES)};
    int center = rng.below(CENTERS);
    logic [31:0] data;
    int inputs;
    int waited;
    pick_ports(2, sources, destinations);
    flo_model_add_bernoulli(-1, 1.0, 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(300);
    contain_prepare(1'b1);

    // software request read at once, then the fence found from irq and returned to service by a
    // write in its first cycle
    apb_write(REG_INT_ENABLE, 32'h1 << INT_FENCE_DONE);
    apb_write_read(REG_FENCE_REQ, 32'h1 << center, REG_DRAINING, data, inputs);
    $display("RESULT fence_first_cycle change=request center=%0d inputs=%0d draining=%0b", center,
             inputs, data[center]);
    apb_after_irq(1'b1, REG_FENCE_REQ, 32'h0, FENCE_TIMEOUT, 0, data, inputs, "fence done");
    $display("RESULT fence_first_cycle change=fenced inputs=%0d", inputs);
    apb_write(REG_INT_ENABLE, 32'h0);
    apb_write(REG_INT_RAW, 32'hFF);
    expect_fence_regs(32'h0, 32'h0, 32'h0, 32'h0, "returned in the first cycle after the fence");
    wait_cycles(100);

    // request again, and the return to service read at once
    apb_write(REG_FENCE_REQ, 32'h1 << center);
    expect_reg(REG_DRAINING, 32'h1 << center, 32'h1 << center, "a later read after the request");
    wait_fenced(center, waited);
    apb_write_read(REG_FENCE_REQ, 32'h0, REG_FENCE_STATUS, data, inputs);
    $display("RESULT fence_first_cycle change=return inputs=%0d fenced=%0b", inputs, data[center]);
    expect_reg(REG_FENCE_STATUS, 32'h1 << center, 32'h0, "a later read after the return");
    wait_cycles(100);

    // a lost return: the hardware fence, a cycle after the report that irq follows, read at once,
    // then the end of the repair
    apb_write(REG_INT_RAW, 32'hFF);
    apb_write(REG_INT_ENABLE, INT_ALL & ~(32'h1 << INT_FENCE_DONE));
    fork
      ret_lose(rng.below(2), center, "lost return under a fence in its first cycle");
      apb_after_irq(1'b0, REG_FENCE_REQ, 32'h0, ECC_HIT_TIMEOUT + 200, 1, data, inputs,
                    "hardware fence");
    join
    $display("RESULT fence_first_cycle change=hardware_fence inputs=%0d fence_req=0x%0h", inputs,
             data);
    // irq follows the new enable a cycle late
    apb_write(REG_INT_ENABLE, 32'h1 << INT_FENCE_DONE);
    wait_cycles(2);
    check(irq === 1'b0, "the repair ended before its interrupt was watched, so the case was not made");
    apb_after_irq(1'b0, REG_FENCE_STATUS, 32'h0, RESYNC_TIMEOUT, 0, data, inputs,
                  "resynchronized");
    $display("RESULT fence_first_cycle change=resynchronized inputs=%0d", inputs);
    check(data[center] === 1'b1, $sformatf(
          "FENCE_STATUS 0x%0h in the first cycle after the repair of %0d ended", data, center));
    expect_reg(REG_FENCE_REQ, 32'hFFFF_FFFF, 32'h1 << center, "hardware fence");
    apb_write(REG_INT_ENABLE, 32'h0);
    apb_write(REG_INT_RAW, 32'hFF);
    apb_write(REG_FENCE_AUTO, 32'h1 << center);
    apb_write_read(REG_FENCE_REQ, 32'h0, REG_DRAINING, data, inputs);
    $display("RESULT fence_first_cycle change=return_after_repair inputs=%0d draining=%0b", inputs,
             data[center]);
    expect_fence_regs(32'h0, 32'h0, 32'h0, 32'h0, "a later read after the return");
    expect_carries(center, "after the repair");
    flo_model_clear_traffic();
    flo_model_add_bernoulli(-1, load_or(0.4), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    contain_finish(sources, destinations, classes, "fence_first_cycle", 1'b0);
  endtask

  task automatic test_contain_run(input string name);
    case (name)
      "contain_im_cm": test_contain("im_cm");
      "contain_cm_om": test_contain("cm_om");
      "contain_mc": test_contain("mc");
      "contain_im_bank": test_contain("im_bank");
      "lost_return": test_lost_return();
      "lost_return_unfence": test_lost_return_unfence();
      "lost_return_draining": test_lost_return_draining();
      "lost_return_pause": test_lost_return_pause();
      "lost_return_last": test_lost_return_last();
      "fence_first_cycle": test_fence_first_cycle();
      default: check(0, {"unknown test ", name});
    endcase
  endtask
