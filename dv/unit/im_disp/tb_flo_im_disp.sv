module tb_flo_im_disp;

  parameter MOD_PORTS = 4;
  parameter CENTERS = 4;
  parameter MODULES = 2;
  parameter CLASSES = 4;
  parameter MODULE_ID = 1;

  `include "flo_defs.vh"

  localparam ENTRIES = CENTERS * MODULES;
  localparam LINK_LAT = 3;
  localparam QUEUE_LIMIT = 12;
  localparam ZERO_LOAD = 5;
  localparam CREDIT_USE = 6;

  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  reg [MOD_PORTS-1:0] enq_vld;
  reg [MOD_PORTS*QUEUE_W-1:0] enq_queue;
  reg [MOD_PORTS*MODULES-1:0] enq_omset;
  wire [MOD_PORTS-1:0] gnt_vld;
  wire [MOD_PORTS*QUEUE_W-1:0] gnt_queue;
  wire [MOD_PORTS*CM_W-1:0] gnt_link;
  reg [ENTRIES-1:0] ret_vld;
  reg [ENTRIES*RET_CI_W-1:0] ret_payload;
  reg [CAP_W-1:0] cm_loc_cap;
  reg [CLASSES*CAP_W-1:0] cm_class_cap;
  reg [CENTERS-1:0] cm_enable;
  wire [CENTERS-1:0] cm_idle;
  wire move;
  wire fatal;

  flo_im_disp #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .module_id   (MOD_W'(MODULE_ID)),
      .enq_vld     (enq_vld),
      .enq_queue   (enq_queue),
      .enq_omset   (enq_omset),
      .gnt_vld     (gnt_vld),
      .gnt_queue   (gnt_queue),
      .gnt_link    (gnt_link),
      .ret_vld     (ret_vld),
      .ret_payload (ret_payload),
      .cm_loc_cap  (cm_loc_cap),
      .cm_class_cap(cm_class_cap),
      .cm_enable   (cm_enable),
      .resync      ({CENTERS{1'b0}}),
      .repair      ({CENTERS{1'b0}}),
      .cm_idle     (cm_idle),
      .s_level_lane({CENTERS * LANE_LEVEL_W{1'b0}}),
      .m_move      (move),
      .fatal       (fatal)
  );

  // cells and the model of the input-module queues
  typedef struct {
    int id;
    int bank;
    int queue;
    int seq;
    bit [MODULES-1:0] omset;
    int enq_cycle;
    int grant_cycle;
    int link;
  } cell_t;

  typedef struct {
    int id;
    int due;
    int bank;
    int queue;
    int om;
  } copy_t;

  cell_t cells[int];
  int im_queue[MOD_PORTS][QUEUES][$];
  int next_seq[MOD_PORTS][QUEUES];
  int next_id;
  int cycle;
  bit phase_read;

  // center-module model: one fifo per location, copies per output module
  copy_t cm_loc[CENTERS][MODULES][MOD_PORTS*(MOD_PORTS+1)*CLASSES][$];
  int last_slot[CENTERS][MODULES];
  int ret_due[ENTRIES][$];
  int ret_word[ENTRIES][$];

  // reference accounting
  int occ[CENTERS][MODULES][(MOD_PORTS+1)*CLASSES];
  int inflight[MOD_PORTS][QUEUES];
  int pinned[MOD_PORTS][QUEUES];
  int cm_load[CENTERS];
  int delivered_seq[MOD_PORTS][QUEUES][MODULES];
  int delivered;
  int granted;
  int errors;
  int enable_hist[$];

  // traffic knobs
  int enq_percent;
  int svc_percent[CENTERS];
  bit om_stop[CENTERS][MODULES];
  int class_mask;
  int mc_percent;
  int bank_mask;
  int dest_limit;
  int toggle_percent;
  bit fence_test;
  int fence_cm;
  bit fence_seen;
  bit [CENTERS-1:0] enable_req;
  int last_ret;
  int pace_gap;
  int pace_om;
  int pace_loc;
  int pace_last;

  // per-test observations
  int last_link[MOD_PORTS][QUEUES];
  int grant_count[MOD_PORTS][QUEUES];
  int max_wait[MOD_PORTS][QUEUES];
  int wait_start[MOD_PORTS][QUEUES];
  int lat_min;
  int lat_max;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic int loc_index(int port, bit mc, int cls);
    return mc ? MOD_PORTS * CLASSES + cls : port * CLASSES + cls;
  endfunction

  function automatic int cap_of(int value);
    return value > CM_CLASS_SHARE ? CM_CLASS_SHARE : value;
  endfunction

  // room for one more cell by the crosspoint rules
  function automatic bit has_room(int j, int o, int loc, int cls);
    int pool;
    int cls_use;
    pool = 0;
    cls_use = 0;
    for (int l = 0; l < (MOD_PORTS + 1) * CLASSES; l++) begin
      if (occ[j][o][l] > 1) begin
        pool += occ[j][o][l] - 1;
        if (l % CLASSES == cls) cls_use += occ[j][o][l] - 1;
      end
    end
    if (occ[j][o][loc] == 0) return 1;
    return occ[j][o][loc] <= cap_of(
        cm_loc_cap
    ) && pool < CM_POOL && cls_use < cap_of(
        cm_class_cap[cls*CAP_W+:CAP_W]
    );
  endfunction

  function automatic bit is_mc(int queue);
    return queue >= UC_QUEUES;
  endfunction

  // queue helpers
  task automatic push_cell(int bank, int queue, bit [MODULES-1:0] omset);
    cell_t c;
    c.id = next_id++;
    c.bank = bank;
    c.queue = queue;
    c.seq = next_seq[bank][queue]++;
    c.omset = is_mc(queue) ? omset : (1 << ((queue / CLASSES) / MOD_PORTS));
    c.enq_cycle = cycle;
    c.grant_cycle = -1;
    c.link = -1;
    cells[c.id] = c;
    im_queue[bank][queue].push_back(c.id);
    if (im_queue[bank][queue].size() == 1) wait_start[bank][queue] = cycle;
  endtask

  // pending arrivals, one per bank per read cycle
  int pend_queue[MOD_PORTS][$];
  int pend_omset[MOD_PORTS][$];

  task automatic offer(int bank, int queue, bit [MODULES-1:0] omset = 0);
    pend_queue[bank].push_back(queue);
    pend_omset[bank].push_back(omset);
  endtask

  // environment, one call per cycle
  always @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
      phase_read <= 1'b0;
      enq_vld <= '0;
      ret_vld <= '0;
    end else begin
      step();
    end
  end

  // one location of all CMs together sends at most one cell every pace_gap cycles
  function automatic bit paced(int o, int l);
    return pace_gap != 0 && o == pace_om && l % ((MOD_PORTS + 1) * CLASSES) == pace_loc
        && pace_last >= 0 && cycle - pace_last < pace_gap;
  endfunction

  task automatic step();
    bit [MOD_PORTS-1:0] ev;
    bit [MOD_PORTS*QUEUE_W-1:0] eq;
    bit [MOD_PORTS*MODULES-1:0] eo;
    bit [ENTRIES-1:0] rv;
    bit [ENTRIES*RET_CI_W-1:0] rp;
    bit [CENTERS-1:0] links_used;

    // grants seen in the cycle that just ended
    links_used = '0;
    for (int a = 0; a < MOD_PORTS; a++) begin
      if (gnt_vld[a]) begin
        int q;
        int j;
        int id;
        int ago;
        q = gnt_queue[a*QUEUE_W+:QUEUE_W];
        j = gnt_link[a*CM_W+:CM_W];
        if (phase_read) fail("grant outside a write cycle");
        if (links_used[j]) fail($sformatf("second grant on link %0d", j));
        links_used[j] = 1'b1;
        // the input register and stage a sampled the enables five cycles before the grant
        ago = enable_hist.size() - 5;
        if (ago >= 0 && !enable_hist[ago][j]) fail($sformatf("grant to disabled CM %0d", j));
        if (fence_seen && j == fence_cm) fail("grant to a fenced CM");
        if (q >= QUEUES || im_queue[a][q].size() == 0) begin
          fail($sformatf("grant of empty queue %0d bank %0d", q, a));
        end else begin
          id = im_queue[a][q].pop_front();
          if (im_queue[a][q].size() != 0) wait_start[a][q] = cycle;
          cells[id].grant_cycle = cycle - 1;
          cells[id].link = j;
          if (cycle - 1 - cells[id].enq_cycle < lat_min) lat_min = cycle - 1 - cells[id].enq_cycle;
          if (cycle - 1 - cells[id].enq_cycle > lat_max) lat_max = cycle - 1 - cells[id].enq_cycle;
          if (inflight[a][q] > 0 && pinned[a][q] != j) begin
            fail($sformatf("queue %0d bank %0d on CM %0d and %0d", q, a, pinned[a][q], j));
          end
          pinned[a][q] = j;
          last_link[a][q] = j;
          grant_count[a][q]++;
          granted++;
          for (int o = 0; o < MODULES; o++) begin
            if (cells[id].omset[o]) begin
              int loc;
              copy_t cp;
              loc = loc_index((q / CLASSES) % MOD_PORTS, is_mc(q), q % CLASSES);
              if (!has_room(j, o, loc, q % CLASSES)) begin
                fail($sformatf("grant without credit CM %0d OM %0d loc %0d", j, o, loc));
              end
              occ[j][o][loc]++;
              inflight[a][q]++;
              cm_load[j]++;
              cp.id = id;
              cp.due = cycle + LINK_LAT;
              cp.bank = a;
              cp.queue = q;
              cp.om = o;
              cm_loc[j][o][a*(MOD_PORTS+1)*CLASSES+loc].push_back(cp);
            end
          end
        end
      end
    end
    if (fatal) fail("fatal event");

    // fence: idle only with nothing of this module at the CM
    for (int j = 0; j < CENTERS; j++) begin
      if (cm_idle[j]) begin
        if (cm_enable[j]) fail($sformatf("CM %0d idle while enabled", j));
        if (cm_load[j] != 0) fail($sformatf("CM %0d idle with %0d cells charged", j, cm_load[j]));
        if (fence_test && j == fence_cm) fence_seen = 1'b1;
      end
    end

    // returns delivered in the cycle that just ended
    for (int e = 0; e < ENTRIES; e++) begin
      if (ret_vld[e]) begin
        int w;
        int j;
        int o;
        int a;
        int q;
        int cls;
        bit mc;
        int port;
        w = ret_word[e].pop_front();
        void'(ret_due[e].pop_front());
        j = e / MODULES;
        o = e % MODULES;
        port = w[RET_CI_DEST_LSB+:6];
        mc = w[RET_CI_MC_BIT];
        cls = w[RET_CI_CLASS_LSB+:2];
        a = w[RET_CI_SRC_IN_LSB+:3];
        q = mc ? UC_QUEUES + cls : port * CLASSES + cls;
        occ[j][o][loc_index(port%MOD_PORTS, mc, cls)]--;
        inflight[a][q]--;
        cm_load[j]--;
      end
    end

    // center-module outputs, one cell per output and slot, after a random delay
    rv = '0;
    rp = '0;
    for (int j = 0; j < CENTERS; j++) begin
      for (int o = 0; o < MODULES; o++) begin
        int slot;
        slot = cycle / 2;
        if (last_slot[j][o] != slot && !om_stop[j][o] && $urandom_range(99) < svc_percent[j]) begin
          int start;
          int n;
          n = MOD_PORTS * (MOD_PORTS + 1) * CLASSES;
          start = $urandom_range(n - 1);
          for (int t = 0; t < n; t++) begin
            int l;
            l = (start + t) % n;
            if (cm_loc[j][o][l].size() != 0 && cm_loc[j][o][l][0].due <= cycle
                && last_slot[j][o] != slot && !paced(o, l)) begin
              copy_t cp;
              int w;
              cp = cm_loc[j][o][l].pop_front();
              last_slot[j][o] = slot;
              if (pace_gap != 0 && o == pace_om && l % ((MOD_PORTS + 1) * CLASSES) == pace_loc)
                pace_last = cycle;
              // multicast cells skip the output modules outside their set
              if (is_mc(
                      cp.queue
                  ) ? cells[cp.id].seq < delivered_seq[cp.bank][cp.queue][o] :
                      cells[cp.id].seq != delivered_seq[cp.bank][cp.queue][o]) begin
                fail($sformatf(
                     "order: bank %0d queue %0d om %0d got %0d expected %0d",
                     cp.bank,
                     cp.queue,
                     o,
                     cells[cp.id].seq,
                     delivered_seq[cp.bank][cp.queue][o]
                     ));
              end
              delivered_seq[cp.bank][cp.queue][o] = cells[cp.id].seq + 1;
              delivered++;
              w = 0;
              w[RET_CI_DEST_LSB+:6] = is_mc(cp.queue) ? 0 : cp.queue / CLASSES;
              w[RET_CI_MC_BIT] = is_mc(cp.queue);
              w[RET_CI_CLASS_LSB+:2] = cp.queue % CLASSES;
              w[RET_CI_SRC_IN_LSB+:3] = cp.bank;
              ret_due[j*MODULES+o].push_back(cycle + RET_LAT);
              ret_word[j*MODULES+o].push_back(w);
            end
          end
        end
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (ret_due[e].size() != 0 && ret_due[e][0] == cycle + 1) begin
        rv[e] = 1'b1;
        rp[e*RET_CI_W+:RET_CI_W] = ret_word[e][0];
        if (last_ret < 0) last_ret = cycle;
      end
    end
    ret_vld <= rv;
    ret_payload <= rp;

    // arrivals for the next cycle, which is a read cycle when this one writes
    ev = '0;
    eq = '0;
    eo = '0;
    if (!phase_read) begin
      for (int a = 0; a < MOD_PORTS; a++) begin
        int q;
        bit [MODULES-1:0] om;
        q = -1;
        if (pend_queue[a].size() != 0) begin
          q  = pend_queue[a].pop_front();
          om = pend_omset[a].pop_front();
        end else if (bank_mask[a] && $urandom_range(99) < enq_percent) begin
          int cls;
          do cls = $urandom_range(CLASSES - 1); while (!class_mask[cls]);
          if ($urandom_range(99) < mc_percent) begin
            q = UC_QUEUES + cls;
            do om = $urandom(); while (om == 0);
          end else begin
            q = $urandom_range(dest_limit - 1) * CLASSES + cls;
          end
        end
        if (q >= 0 && im_queue[a][q].size() < QUEUE_LIMIT) begin
          ev[a] = 1'b1;
          eq[a*QUEUE_W+:QUEUE_W] = q;
          eo[a*MODULES+:MODULES] = om;
          push_cell(a, q, om);
          cells[next_id-1].enq_cycle = cycle;
        end
      end
    end
    enq_vld   <= ev;
    enq_queue <= eq;
    enq_omset <= eo;

    // queue waits
    for (int a = 0; a < MOD_PORTS; a++) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (im_queue[a][q].size() != 0 && cycle - wait_start[a][q] > max_wait[a][q]) begin
          max_wait[a][q] = cycle - wait_start[a][q];
        end
      end
    end

    // fence toggles, one center module stays in service
    if (toggle_percent != 0 && $urandom_range(999) < toggle_percent) begin
      int j;
      bit [CENTERS-1:0] en;
      j  = $urandom_range(CENTERS - 1);
      en = enable_req ^ (1 << j);
      if (en != 0) enable_req = en;
    end
    enable_hist.push_back(cm_enable);
    cm_enable <= enable_req;

    phase_read <= !phase_read;
    cycle <= cycle + 1;
  endtask

  task automatic clear_model();
    cells.delete();
    next_id = 0;
    for (int a = 0; a < MOD_PORTS; a++) begin
      pend_queue[a].delete();
      pend_omset[a].delete();
      for (int q = 0; q < QUEUES; q++) begin
        im_queue[a][q].delete();
        next_seq[a][q] = 0;
        inflight[a][q] = 0;
        pinned[a][q] = -1;
        last_link[a][q] = -1;
        grant_count[a][q] = 0;
        max_wait[a][q] = 0;
        wait_start[a][q] = 0;
        for (int o = 0; o < MODULES; o++) delivered_seq[a][q][o] = 0;
      end
    end
    for (int j = 0; j < CENTERS; j++) begin
      cm_load[j] = 0;
      svc_percent[j] = 100;
      for (int o = 0; o < MODULES; o++) begin
        last_slot[j][o] = -1;
        om_stop[j][o]   = 0;
        for (int l = 0; l < MOD_PORTS * (MOD_PORTS + 1) * CLASSES; l++) cm_loc[j][o][l].delete();
        for (int l = 0; l < (MOD_PORTS + 1) * CLASSES; l++) occ[j][o][l] = 0;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      ret_due[e].delete();
      ret_word[e].delete();
    end
    enable_hist.delete();
    enq_percent = 0;
    class_mask = (1 << CLASSES) - 1;
    mc_percent = 0;
    bank_mask = (1 << MOD_PORTS) - 1;
    dest_limit = PORTS;
    toggle_percent = 0;
    fence_test = 0;
    fence_seen = 0;
    last_ret = -1;
    pace_gap = 0;
    pace_om = 0;
    pace_loc = 0;
    pace_last = -1;
    delivered = 0;
    granted = 0;
    lat_min = 1000000;
    lat_max = 0;
  endtask

  task automatic reset_dut();
    rst = 1'b1;
    clear_model();
    cm_loc_cap = CM_LOC_CAP_RESET;
    for (int p = 0; p < CLASSES; p++) cm_class_cap[p*CAP_W+:CAP_W] = CM_CLASS_SHARE;
    cm_enable  = '1;
    enable_req = '1;
    repeat (3) @(posedge clk);
    @(negedge clk) rst = 1'b0;
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // wait until every cell has left the model, returns included
  task automatic drain(int limit);
    int left;
    enq_percent = 0;
    for (int t = 0; t < limit; t++) begin
      @(posedge clk);
      left = 0;
      for (int a = 0; a < MOD_PORTS; a++) begin
        for (int q = 0; q < QUEUES; q++) left += im_queue[a][q].size() + inflight[a][q];
      end
      if (left == 0) return;
    end
    fail($sformatf("not drained after %0d cycles, %0d left", limit, left));
    for (int a = 0; a < MOD_PORTS; a++) begin
      for (int q = 0; q < QUEUES; q++) begin
        if (im_queue[a][q].size() + inflight[a][q] != 0) begin
          $display("  bank %0d queue %0d: %0d waiting, %0d in flight on CM %0d", a, q,
                   im_queue[a][q].size(), inflight[a][q], pinned[a][q]);
        end
      end
    end
  endtask

  function automatic int uc(int port, int cls);
    return port * CLASSES + cls;
  endfunction

  // tests
  int results[string];

  task automatic check(string name, bit ok, string detail);
    if (!ok) fail({name, ": ", detail});
    results[name] = ok;
    $display("%s %s: %s", ok ? "pass" : "FAIL", name, detail);
  endtask

  task automatic test_zero_load();
    int snapshot;
    reset_dut();
    run(4);
    for (int i = 0; i < 6; i++) begin
      offer(i % MOD_PORTS, uc(i % PORTS, i % CLASSES));
      run(40);
    end
    drain(200);
    check("zero_load_latency", lat_max == ZERO_LOAD && lat_min == ZERO_LOAD, $sformatf(
          "enq to grant %0d..%0d cycles", lat_min, lat_max));
  endtask

  task automatic test_return_latency();
    int gap;
    reset_dut();
    cm_loc_cap = 0;
    svc_percent[0] = 0;
    for (int j = 1; j < CENTERS; j++) enable_req[j] = 1'b0;
    run(4);
    offer(0, uc(1, 1));
    offer(0, uc(1, 1));
    run(30);
    svc_percent[0] = 100;
    run(40);
    gap = cells[1].grant_cycle - last_ret;
    drain(200);
    check("return_to_credit", cells[1].grant_cycle >= 0 && gap <= CREDIT_USE, $sformatf(
          "return to the grant it allows %0d cycles", gap));
  endtask

  task automatic test_line_rate();
    int first;
    int count;
    reset_dut();
    run(4);
    for (int i = 0; i < 200; i++) offer(0, uc(2, 1));
    run(420);
    count = grant_count[0][uc(2, 1)];
    drain(400);
    check("single_flow_line_rate", count >= 190, $sformatf("%0d grants in 200 slots", count));
  endtask

  task automatic test_class0_vs_bulk();
    int worst;
    reset_dut();
    run(4);
    for (int a = 0; a < MOD_PORTS; a++) begin
      for (int i = 0; i < QUEUE_LIMIT; i++) offer(a, uc((a + i) % PORTS, CLASSES - 1));
    end
    run(60);
    lat_max = 0;
    worst   = 0;
    for (int i = 0; i < 10; i++) begin
      for (int a = 0; a < MOD_PORTS; a++) begin
        for (int k = 0; k < 2; k++) offer(a, uc((a + i) % PORTS, CLASSES - 1));
      end
      offer(0, uc(i % PORTS, 0));
      run(16);
      if (cells[next_id-1].grant_cycle < 0) worst = 1000;
      else if (cells[next_id-1].grant_cycle - cells[next_id-1].enq_cycle > worst)
        worst = cells[next_id-1].grant_cycle - cells[next_id-1].enq_cycle;
    end
    drain(2000);
    check("class0_beside_bulk", worst == ZERO_LOAD, $sformatf(
          "class-0 enq to grant at most %0d", worst));
  endtask

  // With class0_flow set, bank 1 also keeps a class-0 backlog on CM 2, the
  // least loaded link, because CMs 0 and 1 hold parked cells. The urgent free
  // queue then claims CM 2 in vain and must take CM 0 or 1 in the free sub-pass.
  task automatic test_pinned_free(bit class0_flow);
    int f;
    int q0;
    int q1;
    int flow;
    int bound;
    int parked;
    string name;
    reset_dut();
    f = uc(5, 1);
    q0 = uc(0, 1);
    q1 = uc(1, 1);
    flow = uc(2, 0);
    parked = (MODULES - 1) * MOD_PORTS + 2;
    bound = 2 * dut.URGENT_SLOTS + 20;
    name = class0_flow ? "free_beside_pinned_class0" : "free_beside_pinned";
    if (class0_flow) begin
      for (int k = 0; k < 2; k++) begin
        for (int j = 0; j < CENTERS; j++) enable_req[j] = j == k;
        om_stop[k][MODULES-1] = 1'b1;
        run(12);
        for (int i = 0; i <= cap_of(cm_loc_cap); i++) offer(2, uc(parked + k, 3));
        run(4 * CM_CLASS_SHARE + 30);
      end
      for (int j = 0; j < CENTERS; j++) enable_req[j] = j == 2;
      svc_percent[2] = 0;
      run(12);
      for (int i = 0; i <= cap_of(cm_loc_cap) + QUEUE_LIMIT; i++) offer(1, flow);
      run(4 * (CM_CLASS_SHARE + QUEUE_LIMIT) + 30);
      for (int j = 0; j < CENTERS; j++) enable_req[j] = j < 2;
    end
    for (int j = 2; j < CENTERS; j++) enable_req[j] = 1'b0;
    svc_percent[0] = 0;
    svc_percent[1] = 0;
    run(4);

    // pin the two queues of bank 0 to the two links and let both back up
    offer(0, q0);
    run(12);
    offer(0, q1);
    for (int i = 0; i < 2 * QUEUE_LIMIT; i++) begin
      offer(0, q0);
      offer(0, q1);
    end
    run(6 * QUEUE_LIMIT + 40);
    svc_percent[0] = 100;
    svc_percent[1] = 100;
    if (class0_flow) begin
      enable_req[2]  = 1'b1;
      svc_percent[2] = 100;
    end

    // refill both every slot, so bank 0 always has a pinned cell to give
    for (int i = 0; i < 200; i++) begin
      if (i == 10) offer(0, f);
      offer(0, q0);
      offer(0, q1);
      if (class0_flow) offer(1, flow);
    end
    run(bound + 140);
    check(name,
          pinned[0][q0] != pinned[0][q1] && grant_count[0][f] == 1
          && max_wait[0][f] > dut.URGENT_SLOTS && max_wait[0][f] <= bound,
          $sformatf(
          "free queue waited %0d cycles beside queues on CM %0d and CM %0d, bound %0d",
          max_wait[0][f],
          pinned[0][q0],
          pinned[0][q1],
          bound
          ));
    for (int j = 0; j < CENTERS; j++) begin
      for (int o = 0; o < MODULES; o++) om_stop[j][o] = 0;
    end
    drain(3000);
  endtask

  task automatic test_placement();
    int got;
    int snapshot[CENTERS];
    int least;
    reset_dut();
    for (int j = 0; j < CENTERS; j++) svc_percent[j] = 0;
    run(4);
    // park cells on the center modules, a different number on each
    for (int j = 0; j < CENTERS - 1; j++) begin
      for (int k = 0; k <= j; k++) offer(0, uc(j, 2));
      run(2 * (j + 1) + 12);
    end
    run(20);
    least = cm_load[0];
    for (int j = 0; j < CENTERS; j++) begin
      snapshot[j] = cm_load[j];
      if (cm_load[j] < least) least = cm_load[j];
    end
    offer(1, uc(7 % PORTS, 2));
    run(20);
    got = last_link[1][uc(7%PORTS, 2)];
    for (int j = 0; j < CENTERS; j++) svc_percent[j] = 100;
    drain(2000);
    check("placement_by_load", got >= 0 && snapshot[got] == least, $sformatf(
          "free queue placed on CM %0d holding %0d cells, least %0d",
          got,
          got >= 0 ? snapshot[got] : -1,
          least
          ));
  endtask

  // one location fed from two banks holds one crosspoint share in all CMs together
  task automatic test_location_sum();
    int q;
    int loc;
    int pool;
    int spread;
    reset_dut();
    for (int j = 0; j < CENTERS; j++) svc_percent[j] = 0;
    run(4);
    q = uc(2, 1);
    loc = loc_index(2, 0, 1);
    for (int i = 0; i < 2 * CM_CLASS_SHARE; i++) offer(0, q);
    run(80);
    for (int i = 0; i < 2 * CM_CLASS_SHARE; i++) offer(1, q);
    run(80);
    pool = 0;
    spread = 0;
    for (int j = 0; j < CENTERS; j++) begin
      if (occ[j][0][loc] > 1) begin
        pool += occ[j][0][loc] - 1;
        spread++;
      end
    end
    check("location_sum", pool == cap_of(cm_loc_cap) && spread == 1
          && pinned[0][q] != pinned[1][q], $sformatf(
          "%0d pool cells in %0d CMs, queues on CM %0d and CM %0d",
          pool,
          spread,
          pinned[0][q],
          pinned[1][q]
          ));
    for (int j = 0; j < CENTERS; j++) svc_percent[j] = 100;
    drain(3000);
  endtask

  // The queues of one location in every bank, pinned to different CMs and
  // backlogged, are offered in the same slots while the CMs keep their cells.
  // The summed pool of the location must stop at the cap.
  task automatic test_location_slot();
    int q;
    int loc;
    int pool;
    int spread;
    int most;
    bit [CENTERS-1:0] used;
    reset_dut();
    for (int j = 0; j < CENTERS; j++) svc_percent[j] = 0;
    run(4);
    q = uc(2, 1);
    loc = loc_index(2, 0, 1);
    for (int a = 0; a < MOD_PORTS; a++) offer(a, q);
    run(20);
    for (int i = 0; i < QUEUE_LIMIT; i++) begin
      for (int a = 0; a < MOD_PORTS; a++) offer(a, q);
    end
    most = 0;
    for (int t = 0; t < 200; t++) begin
      run(1);
      pool = 0;
      for (int j = 0; j < CENTERS; j++) if (occ[j][0][loc] > 1) pool += occ[j][0][loc] - 1;
      if (pool > most) most = pool;
    end
    used = '0;
    for (int a = 0; a < MOD_PORTS; a++) if (pinned[a][q] >= 0) used[pinned[a][q]] = 1'b1;
    spread = $countones(used);
    check("location_slot", most == cap_of(cm_loc_cap) && spread > 1, $sformatf(
          "at most %0d pool cells summed over %0d CMs, cap %0d", most, spread, cap_of(cm_loc_cap)));
    for (int j = 0; j < CENTERS; j++) svc_percent[j] = 100;
    drain(3000);
  endtask

  // Banks 0 and 1 keep backlogs of one location whose cells come back from
  // the CMs one every 6 cycles, so its sum sits at or just below the cap.
  // Both banks must be granted it within 32 slots of the sum reaching the cap
  // and in every 32 slots after, and the sum must never pass the cap. With
  // second_flow set, bank 0 also sends to another port.
  task automatic test_location_turns(bit second_flow);
    int q;
    int f;
    int loc;
    int cap;
    int pool;
    int reached;
    int bound;
    int most;
    int worst[2];
    int last[2];
    int seen[2];
    int errors_seen;
    string name;
    reset_dut();
    q = uc(2, 1);
    f = uc(3, 1);
    loc = loc_index(2, 0, 1);
    cap = cap_of(cm_loc_cap);
    bound = 2 * 32;
    name = second_flow ? "location_turns_second_flow" : "location_turns";
    pace_gap = 6;
    pace_om = 0;
    pace_loc = loc;
    errors_seen = errors;
    run(4);

    reached = -1;
    most = 0;
    for (int b = 0; b < 2; b++) begin
      worst[b] = 0;
      last[b]  = -1;
      seen[b]  = 0;
    end
    for (int t = 0; t < 1000 && (reached < 0 ? t < 200 : cycle - reached < 400); t++) begin
      if (t % 2 == 0) begin
        offer(0, (second_flow && t % 4 == 2) ? f : q);
        offer(1, q);
      end
      run(1);

      // summed pool of the location over the CMs
      pool = 0;
      for (int j = 0; j < CENTERS; j++) if (occ[j][0][loc] > 1) pool += occ[j][0][loc] - 1;
      if (pool > most) most = pool;
      if (pool > cap) fail($sformatf("%s: %0d pool cells summed, cap %0d", name, pool, cap));
      if (reached < 0 && pool == cap) reached = cycle;

      // slots since each bank's last grant of the location once the sum reached the cap
      for (int b = 0; b < 2; b++) begin
        if (grant_count[b][q] != seen[b]) begin
          seen[b] = grant_count[b][q];
          last[b] = cycle;
        end
        if (reached >= 0) begin
          int gap;
          gap = cycle - (last[b] > reached ? last[b] : reached);
          if (gap > worst[b]) worst[b] = gap;
        end
      end
    end
    pace_gap = 0;
    drain(3000);
    check(name, reached >= 0 && worst[0] <= bound && worst[1] <= bound && most <= cap
          && errors == errors_seen, $sformatf(
          "sum reached cap %0d at cycle %0d, at most %0d, longest waits of banks 0 and 1 %0d and %0d cycles, bound %0d",
          cap,
          reached,
          most,
          worst[0],
          worst[1],
          bound
          ));
  endtask

  // A class-0 queue of bank 0 gets one cell every two slots, so each of its
  // grants is repeated in the next slot from stale tables and dropped, while
  // a class-3 backlog of the bank takes the slots the drops give back. A
  // class-0 cell in a free queue of the bank must not wait for the urgent rule.
  task automatic test_class0_retry();
    int pinned_q;
    int free_q;
    int bulk;
    reset_dut();
    pinned_q = uc(1, 0);
    free_q = uc(3, 0);
    bulk = uc(2, CLASSES - 1);
    run(4);
    for (int i = 0; i < QUEUE_LIMIT; i++) offer(0, bulk);
    for (int i = 0; i < 200; i++) begin
      if (i == 60) offer(0, free_q);
      offer(0, pinned_q);
      offer(0, bulk);
    end
    run(800);
    check("class0_retry", grant_count[0][free_q] == 1 && max_wait[0][free_q] < dut.URGENT_SLOTS,
          $sformatf("free class-0 cell waited %0d cycles beside a repeated class-0 queue",
                    max_wait[0][free_q]));
    drain(3000);
  endtask

  task automatic test_hold();
    int q0;
    int q1;
    bit split;
    reset_dut();
    q0 = uc(0, 1);
    q1 = uc(1, 1);
    for (int j = 1; j < CENTERS; j++) enable_req[j] = 1'b0;
    run(4);
    for (int i = 0; i < 300; i++) begin
      offer(0, q0);
      offer(1, q1);
    end
    run(40);
    enable_req = '1;
    split = 0;
    for (int t = 0; t < 600; t++) begin
      run(1);
      if (last_link[0][q0] != last_link[1][q1] && grant_count[0][q0] > 0) split = 1;
    end
    check("hold_rule", split, $sformatf(
          "queues on CM %0d and CM %0d", last_link[0][q0], last_link[1][q1]));
    drain(4000);
  endtask

  task automatic test_stalled_link();
    int q;
    int moved;
    reset_dut();
    q = uc(3, 2);
    for (int j = 1; j < CENTERS; j++) enable_req[j] = 1'b0;
    run(4);
    for (int i = 0; i < 400; i++) offer(0, q);
    run(30);
    // the shared output of CM 0 now runs at a quarter of line rate
    svc_percent[0] = 25;
    enable_req = '1;
    moved = 0;
    for (int t = 0; t < 800; t++) begin
      run(1);
      if (last_link[0][q] != 0) moved++;
    end
    svc_percent[0] = 100;
    check("stalled_link_moves", moved > 400, $sformatf(
          "queue off the slow module for %0d of 800 cycles", moved));
    drain(4000);
  endtask

  task automatic test_fence();
    int seen_idle;
    reset_dut();
    enq_percent = 60;
    mc_percent  = 10;
    run(200);
    fence_cm = 1;
    fence_test = 1;
    enable_req[fence_cm] = 1'b0;
    run(400);
    seen_idle = fence_seen;
    enable_req[fence_cm] = 1'b1;
    fence_test = 0;
    fence_seen = 0;
    run(100);
    drain(4000);
    check("fence_with_grants_in_flight", seen_idle, "center module reported idle once drained");
  endtask

  task automatic test_repeat_queue();
    int q;
    reset_dut();
    q = uc(4, 0);
    run(4);
    // one cell: no second grant from the stale read-ahead
    offer(2, q);
    run(30);
    // two cells on a free queue: both on one link
    offer(2, uc(6, 0));
    offer(2, uc(6, 0));
    run(30);
    // a location with one credit and two cells, the cap changed away from
    // the clock edge
    @(negedge clk);
    cm_loc_cap = 0;
    svc_percent[0] = 30;
    svc_percent[1] = 30;
    svc_percent[2] = 30;
    svc_percent[3] = 30;
    for (int i = 0; i < 8; i++) offer(3, uc(3, 3));
    run(200);
    drain(1000);
    check("stale_read_ahead", grant_count[2][q] == 1 && grant_count[3][uc(3, 3)] == 8,
          "repeat grants, second link and over-charge caught by the checker");
  endtask

  // A grant in stage D takes the last class pool cell of a crosspoint bank,
  // and the next slot's candidate on the same CM, read before that charge,
  // needs the same bank. Multicast first and unicast second, then swapped.
  task automatic test_correction_banks();
    int om;
    int mc;
    int q;
    int errors_seen;
    int first[2];
    int second[2];
    bit [MODULES-1:0] members;
    bit ok;
    om = (MODULES > 2) ? 2 : 1;
    members = (MODULES > 2) ? 'b110 : 'b11;
    mc = UC_QUEUES + 1;
    q = uc(om * MOD_PORTS + 1, 1);
    errors_seen = errors;
    for (int order = 0; order < 2; order++) begin
      reset_dut();
      cm_class_cap[1*CAP_W+:CAP_W] = 1;
      for (int j = 0; j < CENTERS; j++) enable_req[j] = j == 1;
      svc_percent[1] = 0;
      run(4);

      // reserved cells of both locations, then the second cells one slot apart
      offer(0, mc, members);
      offer(1, q);
      run(30);
      if (order == 0) offer(0, mc, members);
      else offer(1, q);
      run(2);
      if (order == 0) offer(1, q);
      else offer(0, mc, members);
      run(40);
      first[order]   = (order == 0) ? grant_count[0][mc] : grant_count[1][q];
      second[order]  = (order == 0) ? grant_count[1][q] : grant_count[0][mc];
      svc_percent[1] = 100;
      drain(1000);
    end
    ok = errors == errors_seen && first[0] == 2 && second[0] == 1 && first[1] == 2 && second[1] == 1;
    check("correction_banks", ok, $sformatf(
          "grants with one class pool cell left: %0d and %0d, then %0d and %0d (2 and 1 each)",
          first[0],
          second[0],
          first[1],
          second[1]
          ));
  endtask

  task automatic test_random(int seed_offset, int cycles, int toggles);
    reset_dut();
    enq_percent = 70;
    mc_percent = 15;
    toggle_percent = toggles;
    dest_limit = PORTS;
    for (int j = 0; j < CENTERS; j++) svc_percent[j] = 40 + $urandom_range(60);
    cm_loc_cap = $urandom_range(CM_CLASS_SHARE);
    run(cycles);
    toggle_percent = 0;
    enable_req = '1;
    for (int j = 0; j < CENTERS; j++) svc_percent[j] = 100;
    drain(20000);
    check($sformatf("random_%0d", seed_offset), 1, $sformatf(
          "%0d cells granted, %0d copies delivered", granted, delivered));
  endtask

  `include "tb_flo_im_disp_model.svh"

  initial begin
    int failed;
    enq_vld = '0;
    ret_vld = '0;
    enq_queue = '0;
    enq_omset = '0;
    ret_payload = '0;
    errors = 0;
    if ($test$plusargs("model")) begin
      test_model_hits();
      test_model_count();
      test_model_pair();
      test_model_fenced();
    end else if (!$test$plusargs("random")) begin
      // the directed tests name ports and classes that odd sizes lack
      test_zero_load();
      test_return_latency();
      test_line_rate();
      test_class0_vs_bulk();
      test_pinned_free(0);
      test_pinned_free(1);
      test_placement();
      test_hold();
      test_location_sum();
      if ($test$plusargs("location")) begin
        test_location_slot();
        test_location_turns(0);
        test_location_turns(1);
      end
      test_class0_retry();
      test_stalled_link();
      test_repeat_queue();
      test_correction_banks();
      test_fence();
    end
    // the larger builds run the directed tests only, to keep the run short
    if (!$test$plusargs("directed") && !$test$plusargs("model")) begin
      test_random(0, 3000, 0);
      test_random(1, 3000, 20);
    end
    failed = 0;
    foreach (results[name]) if (!results[name]) failed++;
    $display("%0d passed, %0d failed", results.size() - failed, failed);
    if (errors != 0) $error("%0d checker errors", errors);
    $finish;
  end

endmodule
