module tb_egress #(
    parameter int MOD_PORTS = 4,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
);

  `include "flo_defs.vh"

  localparam int LEN_W = HDR_LEN_W;
  localparam int RD_DELAY = 3;
  localparam int QUEUE_LIMIT = 24;

  class Item;
    int id;
    int class_id;
    int len;
    int stamp;
    bit poison;
    bit flushable;
    longint arrive_cycle;
    longint ready_cycle;
    logic [CELL_BITS-1:0] data;
  endclass

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic [MOD_PORTS*CLASSES-1:0] head_vld;
  logic [MOD_PORTS*CLASSES*LEN_W-1:0] head_len;
  wire [MOD_PORTS-1:0] deq_vld;
  wire [MOD_PORTS*CLASS_W-1:0] deq_class;
  wire [MOD_PORTS-1:0] deq_drop;
  logic [MOD_PORTS-1:0] rd_vld;
  logic [MOD_PORTS*CELL_BITS-1:0] rd_data;
  logic [MOD_PORTS-1:0] rd_poison;
  logic [MOD_PORTS*CLASS_W-1:0] rd_class;
  logic [MOD_PORTS*STAMP_W-1:0] rd_stamp;
  logic [MOD_PORTS*CLASSES-1:0] pause = '0;
  logic [MOD_PORTS-1:0] flush;
  logic [CLASSES*QUANTUM_W-1:0] quantum;
  wire [MOD_PORTS-1:0] m_axis_tvalid;
  logic [MOD_PORTS-1:0] m_axis_tready;
  wire [MOD_PORTS*BEAT_BITS-1:0] m_axis_tdata;
  wire [MOD_PORTS-1:0] m_axis_tlast;
  wire [MOD_PORTS-1:0] flush_empty;
  wire [MOD_PORTS-1:0] cell_out_vld;
  wire [MOD_PORTS*CLASS_W-1:0] cell_out_class;
  wire [MOD_PORTS*LATENCY_W-1:0] cell_out_latency;
  wire [MOD_PORTS-1:0] poison_drop_vld;
  wire [MOD_PORTS*CLASS_W-1:0] poison_drop_class;
  wire [MOD_PORTS-1:0] flush_drop_vld;
  wire [MOD_PORTS*CLASS_W-1:0] flush_drop_class;

  always #5 clk = ~clk;

  flo_egress #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .head_vld         (head_vld),
      .head_len         (head_len),
      .deq_vld          (deq_vld),
      .deq_class        (deq_class),
      .deq_drop         (deq_drop),
      .rd_vld           (rd_vld),
      .rd_data          (rd_data),
      .rd_poison        (rd_poison),
      .rd_class         (rd_class),
      .rd_stamp         (rd_stamp),
      .pause            (pause),
      .flush            (flush),
      .quantum          (quantum),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .flush_empty      (flush_empty),
      .cell_out_vld     (cell_out_vld),
      .cell_out_class   (cell_out_class),
      .cell_out_latency (cell_out_latency),
      .poison_drop_vld  (poison_drop_vld),
      .poison_drop_class(poison_drop_class),
      .flush_drop_vld   (flush_drop_vld),
      .flush_drop_class (flush_drop_class)
  );

  // output module model and expectations
  Item waiting[MOD_PORTS][CLASSES][$];
  Item in_flight[MOD_PORTS][$];
  Item expected[MOD_PORTS][CLASSES][$];
  Item by_id[int];
  logic [BEAT_BITS-1:0] first_beat[MOD_PORTS];
  bit first_taken[MOD_PORTS];
  bit offer_stalled[MOD_PORTS];
  logic [MOD_PORTS-1:0] flush_before = '0;
  logic [MOD_PORTS*CLASSES-1:0] pause_before = '0;

  longint cycle = 0;
  bit phase_write = 1'b1;
  logic [STAMP_W-1:0] stamp_count = '0;
  int next_id = 1;
  int errors = 0;
  int checks = 0;

  int cells_out = 0;
  int port_cells[MOD_PORTS];
  int deq_drops = 0;
  int poison_deq = 0;
  int poison_events = 0;
  int flush_events = 0;
  int flush_discards = 0;
  int cells_class[CLASSES];
  longint bytes_class[CLASSES];
  int deq_count = 0;
  int write_cycles = 0;
  int first_latency = -1;

  function automatic logic [LATENCY_W-1:0] saturated(logic [STAMP_W-1:0] latency);
    return (latency >> LATENCY_W) != 0 ? '1 : LATENCY_W'(latency);
  endfunction

  // dwrr reference of port 0, checked in the exact phases, which start with
  // the port empty and have neither poison nor flush
  bit exact = 1'b0;
  int ref_deficit[CLASSES];
  int ref_last = CLASSES - 1;
  int ref_room = 0;
  int ref_pend[CLASSES];
  logic [CLASSES*QUANTUM_W-1:0] ref_quantum;

  // strict priority on every port
  int class0_passed = 0;
  int begun_class[CLASSES];

  // stimulus knobs
  real arrival_rate = 0.0;
  real ready_rate = 1.0;
  real poison_rate = 0.0;
  real pause_rate = 0.0;
  logic [MOD_PORTS*CLASSES-1:0] pause_force = '0;
  int class_mask = (1 << CLASSES) - 1;
  int arrival_budget = -1;
  int fixed_len = 0;
  int refill_quanta[2] = '{60, 1};

  function automatic real uniform();
    return real'($urandom() % 1000000) / 1000000.0;
  endfunction

  function automatic void error(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) error(text);
  endfunction

  function automatic Item make_item(input int class_id);
    Item item = new();
    item.id = next_id++;
    item.class_id = class_id;
    item.len = (fixed_len > 0) ? fixed_len : 1 + int'($urandom() % MAX_PAYLOAD);
    item.stamp = int'($urandom());
    item.poison = uniform() < poison_rate;
    for (int word = 0; word < 2 * BEAT_WORDS; word++)
    item.data[word*WORD_BITS+:WORD_BITS] = {$urandom(), $urandom()};
    item.data[HDR_CLASS_LSB+:HDR_CLASS_W] = class_id[HDR_CLASS_W-1:0];
    item.data[HDR_LEN_LSB+:HDR_LEN_W] = item.len[HDR_LEN_W-1:0];
    item.data[WORD_BITS+:32] = item.id;
    by_id[item.id] = item;
    return item;
  endfunction

  function automatic void clear_model();
    for (int port = 0; port < MOD_PORTS; port++) begin
      for (int class_id = 0; class_id < CLASSES; class_id++) begin
        waiting[port][class_id].delete();
        expected[port][class_id].delete();
      end
      in_flight[port].delete();
      first_taken[port]   = 1'b0;
      offer_stalled[port] = 1'b0;
    end
    clear_reference();
    clear_counts();
    ref_last = CLASSES - 1;
    ref_quantum = quantum;
  endfunction

  // Owner of the slot on one port by the DWRR rules, or -1. The kind is 0 for
  // a positive deficit, the number of quanta k of a refill, or -1 when no
  // eligible class has a quantum and the deficit is kept.
  function automatic int reference_owner(input int port, output int kind);
    bit eligible[CLASSES];
    kind = 0;
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      eligible[class_id] = waiting[port][class_id].size() != 0 &&
          !pause_before[port*CLASSES+class_id];
    end
    if (eligible[0]) return 0;
    for (int step = 1; step <= CLASSES; step++) begin
      int class_id = (ref_last + step) % CLASSES;
      if (class_id != 0 && eligible[class_id] && ref_deficit[class_id] > 0) return class_id;
    end
    for (int quanta = 1; quanta <= 128; quanta *= 2) begin
      for (int step = 1; step <= CLASSES; step++) begin
        int class_id = (ref_last + step) % CLASSES;
        int raise = quanta * int'(ref_quantum[class_id*QUANTUM_W+:QUANTUM_W]);
        if (class_id != 0 && eligible[class_id] && ref_deficit[class_id] + raise > 0) begin
          kind = quanta;
          return class_id;
        end
      end
    end
    kind = -1;
    for (int step = 1; step <= CLASSES; step++) begin
      int class_id = (ref_last + step) % CLASSES;
      if (class_id != 0 && eligible[class_id]) return class_id;
    end
    return -1;
  endfunction

  // the dequeue of port 0 against the reference, and the reference's update
  task automatic check_reference();
    int kind;
    int owner = reference_owner(0, kind);
    int offered = int'(m_axis_tdata[HDR_CLASS_LSB+:HDR_CLASS_W]);
    bit first_accept = m_axis_tvalid[0] && !m_axis_tlast[0] && m_axis_tready[0];
    bit go = 1'b0;
    if (owner >= 0) begin
      go = ref_room < 3 && (ref_pend[owner] < PAUSE_SLACK ||
                            (ref_pend[owner] == PAUSE_SLACK && first_accept && offered == owner));
    end
    check(deq_vld[0] == go, $sformatf(
          "dwrr: dequeue %0b, reference owner %0d, go %0b", deq_vld[0], owner, go));
    if (deq_vld[0])
      check(int'(deq_class[CLASS_W-1:0]) == owner, $sformatf(
            "dwrr: class %0d, reference %0d", deq_class[CLASS_W-1:0], owner));
    if (go && owner > 0) begin
      if (kind > 0) begin
        for (int class_id = 1; class_id < CLASSES; class_id++) begin
          if (waiting[0][class_id].size() != 0 && !pause_before[class_id])
            ref_deficit[class_id] += kind * int'(ref_quantum[class_id*QUANTUM_W+:QUANTUM_W]);
        end
      end
      if (kind >= 0) ref_deficit[owner] -= waiting[0][owner][0].len;
    end
  endtask

  // room and per-class cells not yet begun on port 0, exact without discards
  task automatic count_port0();
    if (deq_vld[0] && !deq_drop[0]) begin
      ref_room++;
      ref_pend[int'(deq_class[CLASS_W-1:0])]++;
    end
    if (m_axis_tvalid[0] && m_axis_tready[0]) begin
      if (m_axis_tlast[0]) ref_room--;
      else ref_pend[int'(m_axis_tdata[HDR_CLASS_LSB+:HDR_CLASS_W])]--;
    end
    if (deq_vld[0] && !deq_drop[0] && deq_class[CLASS_W-1:0] != 0)
      ref_last = int'(deq_class[CLASS_W-1:0]);
  endtask

  task automatic observe();
    for (int port = 0; port < MOD_PORTS; port++) begin
      int class_id = int'(deq_class[port*CLASS_W+:CLASS_W]);
      int ref_class = -1;

      if (exact && port == 0) begin
        for (int bulk = 1; bulk < CLASSES; bulk++) begin
          if (waiting[port][bulk].size() == 0) ref_deficit[bulk] = 0;
        end
        if (phase_write) check_reference();
      end
      if (port == 0) count_port0();

      // no bulk class is dequeued while class 0 is eligible
      if (deq_vld[port] && !deq_drop[port] && class_id != 0 &&
          waiting[port][0].size() != 0 && !pause_before[port*CLASSES])
        class0_passed++;
      if (port == 0 && phase_write) write_cycles++;

      // dequeue
      if (deq_vld[port]) begin
        Item item;
        check(phase_write, $sformatf("port %0d: dequeue in a read cycle", port));
        if (waiting[port][class_id].size() == 0) begin
          error($sformatf("port %0d: dequeue of empty class %0d", port, class_id));
        end else begin
          item = waiting[port][class_id].pop_front();
          check(deq_drop[port] == flush[port], $sformatf(
                "port %0d: drop flag differs from flush", port));
          if (!flush[port])
            check(!pause_before[port*CLASSES+class_id], $sformatf(
                  "port %0d: paused class %0d dequeued", port, class_id));
          if (port == 0) deq_count++;
          if (deq_drop[port]) begin
            deq_drops++;
          end else begin
            item.ready_cycle = cycle + RD_DELAY;
            in_flight[port].push_back(item);
            expected[port][class_id].push_back(item);
            if (item.poison) poison_deq++;
          end
        end
      end

      // output beats
      if (m_axis_tvalid[port] && !m_axis_tlast[port] && !offer_stalled[port]) begin
        int id = int'(m_axis_tdata[port*BEAT_BITS+WORD_BITS+:32]);
        check(!flush_before[port], $sformatf("port %0d: cell began under flush", port));
        if (by_id.exists(id)) begin
          Item item = by_id[id];
          if (first_latency < 0) first_latency = int'(cycle - item.arrive_cycle);
          if (port == 0) begun_class[item.class_id]++;
          check(cell_out_vld[port], $sformatf("port %0d: no cell_out event", port));
          check(
              cell_out_latency[port*LATENCY_W+:LATENCY_W] == saturated(stamp_count - item.stamp[STAMP_W-1:0]),
              $sformatf("port %0d: latency event", port));
          check(int'(cell_out_class[port*CLASS_W+:CLASS_W]) == item.class_id, $sformatf(
                "port %0d: event class", port));
        end
      end else begin
        check(!cell_out_vld[port], $sformatf("port %0d: cell_out without a new cell", port));
      end
      offer_stalled[port] = m_axis_tvalid[port] && !m_axis_tlast[port] && !m_axis_tready[port];

      if (m_axis_tvalid[port] && m_axis_tready[port]) begin
        if (!m_axis_tlast[port]) begin
          first_beat[port]  = m_axis_tdata[port*BEAT_BITS+:BEAT_BITS];
          first_taken[port] = 1'b1;
        end else begin
          logic [CELL_BITS-1:0] data = {m_axis_tdata[port*BEAT_BITS+:BEAT_BITS], first_beat[port]};
          int id = int'(data[WORD_BITS+:32]);
          check(first_taken[port], $sformatf("port %0d: last beat without a first", port));
          first_taken[port] = 1'b0;
          if (!by_id.exists(id)) begin
            error($sformatf("port %0d: unknown cell %0d", port, id));
          end else begin
            Item item = by_id[id];
            int  found = -1;
            foreach (expected[port][item.class_id][index]) begin
              if (expected[port][item.class_id][index].id == id) begin
                found = index;
                break;
              end
            end
            check(!item.poison, $sformatf("port %0d: poisoned cell %0d sent", port, id));
            check(data == item.data, $sformatf("port %0d: cell %0d data", port, id));
            if (found < 0) begin
              error($sformatf("port %0d: cell %0d sent but not dequeued", port, id));
            end else begin
              // cells before it in its class were discarded
              for (int index = 0; index < found; index++) begin
                Item skipped = expected[port][item.class_id][index];
                check(skipped.poison || skipped.flushable, $sformatf(
                      "port %0d class %0d: cell %0d overtaken", port, item.class_id, skipped.id));
                if (!skipped.poison) flush_discards++;
              end
              for (int index = 0; index <= found; index++)
              void'(expected[port][item.class_id].pop_front());
              cells_out++;
              port_cells[port]++;
              cells_class[item.class_id]++;
              bytes_class[item.class_id] += item.len;
            end
          end
        end
      end

      if (poison_drop_vld[port]) poison_events++;
      if (flush_drop_vld[port]) flush_events++;

      if (flush[port]) begin
        for (int class_id = 0; class_id < CLASSES; class_id++) begin
          foreach (expected[port][class_id][index])
          expected[port][class_id][index].flushable = 1'b1;
        end
      end
    end
    flush_before = flush;
    pause_before = pause;
    if (phase_write) ref_quantum = quantum;
  endtask

  // inputs for the next cycle
  task automatic stimulate();
    for (int port = 0; port < MOD_PORTS; port++) begin
      for (int class_id = 0; class_id < CLASSES; class_id++) begin
        if (class_mask[class_id] && arrival_budget != 0 && waiting[port][class_id].size() < QUEUE_LIMIT &&
            uniform() < arrival_rate) begin
          Item item = make_item(class_id);
          item.ready_cycle  = -1;
          item.arrive_cycle = cycle + 1;
          waiting[port][class_id].push_back(item);
          if (arrival_budget > 0) arrival_budget--;
        end
        head_vld[port*CLASSES+class_id] <= waiting[port][class_id].size() != 0;
        head_len[(port*CLASSES+class_id)*LEN_W+:LEN_W] <= (waiting[port][class_id].size() != 0) ?
            waiting[port][class_id][0].len[LEN_W-1:0] : LEN_W'($urandom());
        if (pause_rate == 0.0) begin
          pause[port*CLASSES+class_id] <= pause_force[port*CLASSES+class_id];
        end else if (uniform() < pause_rate) begin
          pause[port*CLASSES+class_id] <= !pause[port*CLASSES+class_id];
        end
      end
      rd_vld[port] <= 1'b0;
      if (in_flight[port].size() != 0 && in_flight[port][0].ready_cycle == cycle + 1) begin
        Item item = in_flight[port].pop_front();
        rd_vld[port] <= 1'b1;
        rd_data[port*CELL_BITS+:CELL_BITS] <= item.data;
        rd_poison[port] <= item.poison;
        rd_class[port*CLASS_W+:CLASS_W] <= item.class_id[CLASS_W-1:0];
        rd_stamp[port*STAMP_W+:STAMP_W] <= item.stamp[STAMP_W-1:0];
      end
      m_axis_tready[port] <= uniform() < ready_rate;
    end
  endtask

  always @(posedge clk) begin
    if (!rst) observe();
    cycle <= cycle + 1;
    phase_write <= rst ? 1'b1 : !phase_write;
    stamp_count <= rst ? '0 : stamp_count + 1'b1;
    if (rst) begin
      clear_model();
      head_vld <= '0;
      rd_vld <= '0;
      m_axis_tready <= '0;
    end else begin
      stimulate();
    end
  end

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic int queued();
    int total = 0;
    for (int port = 0; port < MOD_PORTS; port++) begin
      for (int class_id = 0; class_id < CLASSES; class_id++)
      total += waiting[port][class_id].size() + expected[port][class_id].size();
    end
    return total;
  endfunction

  // every expected cell is sent or accounted as discarded
  task automatic drain(input string name);
    int limit = 20000;
    int left_poison = 0;
    int left_flush = 0;
    arrival_rate = 0.0;
    ready_rate   = 1.0;
    pause_rate   = 0.0;
    pause_force  = '0;
    while (limit > 0) begin
      int pending = 0;
      for (int port = 0; port < MOD_PORTS; port++) begin
        for (int class_id = 0; class_id < CLASSES; class_id++) begin
          pending += waiting[port][class_id].size();
          foreach (expected[port][class_id][index]) begin
            if (!expected[port][class_id][index].poison && !expected[port][class_id][index].flushable)
              pending++;
          end
        end
        pending += int'(m_axis_tvalid[port]);
      end
      if (pending == 0) break;
      @(posedge clk);
      limit--;
    end
    run(12);
    for (int port = 0; port < MOD_PORTS; port++) begin
      for (int class_id = 0; class_id < CLASSES; class_id++) begin
        check(waiting[port][class_id].size() == 0, $sformatf(
              "%s: port %0d class %0d not drained", name, port, class_id));
        foreach (expected[port][class_id][index]) begin
          Item item = expected[port][class_id][index];
          check(item.poison || item.flushable, $sformatf("%s: cell %0d never sent", name, item.id));
          if (item.poison) left_poison++;
          else left_flush++;
        end
        expected[port][class_id].delete();
      end
    end
    flush_discards += left_flush;
    clear_counts();
    check(poison_events == poison_deq, $sformatf(
          "%s: %0d poison events for %0d poisoned cells", name, poison_events, poison_deq));
    check(flush_events == deq_drops + flush_discards, $sformatf(
          "%s: %0d flush events, %0d dropped + %0d discarded",
          name,
          flush_events,
          deq_drops,
          flush_discards
          ));
    check(flush_empty == '1, $sformatf("%s: flush_empty not set when drained", name));
    $display("tb_egress: %s done at cycle %0d, out %0d, poison %0d, flush %0d, errors %0d", name,
             cycle, cells_out, poison_events, flush_events, errors);
  endtask

  task automatic reset_for(input int cycles);
    rst <= 1'b1;
    run(cycles);
    rst <= 1'b0;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    flush = '0;
    head_vld = '0;
    head_len = '0;
    rd_vld = '0;
    rd_data = '0;
    rd_poison = '0;
    rd_class = '0;
    rd_stamp = '0;
    m_axis_tready = '0;
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      quantum[class_id*QUANTUM_W+:QUANTUM_W] = QUANTUM_W'(class_id == 0 ? 0 : 200 * class_id);
      cells_class[class_id] = 0;
      bytes_class[class_id] = 0;
    end
    for (int port = 0; port < MOD_PORTS; port++) port_cells[port] = 0;
    clear_model();
    reset_for(4);

    // zero load, head valid to first beat offered
    class_mask = 1;
    arrival_budget = 1;
    arrival_rate = 1.0;
    run(20);
    drain("zero load");
    $display("RESULT egress_zero_load cycles=%0d", first_latency);
    check(first_latency >= 4 && first_latency <= 5, "head valid to first beat not 4 or 5 cycles");
    first_latency = -1;
    class_mask = 1 << (CLASSES - 1);
    arrival_budget = 1;
    arrival_rate = 1.0;
    run(1);
    run(20);
    drain("zero load, other phase");
    $display("RESULT egress_zero_load cycles=%0d", first_latency);
    check(first_latency >= 4 && first_latency <= 5, "head valid to first beat not 4 or 5 cycles");
    arrival_budget = -1;

    // line rate on one class with tready held
    class_mask = 1 << (CLASSES - 1);
    arrival_rate = 1.0;
    run(20);
    begin
      int start_out;
      start_out = port_cells[0];
      run(400);
      $display("RESULT egress_line_rate cells=%0d slots=%0d", port_cells[0] - start_out, 200);
      check(port_cells[0] - start_out >= 199, "one class not at line rate");
    end
    drain("line rate");

    // deficit round robin against the reference, all classes backlogged
    class_mask   = (1 << CLASSES) - 1;
    arrival_rate = 1.0;
    run(60);
    clear_reference();
    exact = 1'b1;
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      cells_class[class_id] = 0;
      bytes_class[class_id] = 0;
    end
    class_mask = (1 << CLASSES) - 2;
    run(2000);
    class_mask = (1 << CLASSES) - 1;
    run(1000);
    exact = 1'b0;
    for (int class_id = 1; class_id < CLASSES; class_id++) begin
      $display("RESULT egress_dwrr class=%0d quantum=%0d bytes=%0d", class_id, 200 * class_id,
               bytes_class[class_id]);
    end
    drain("dwrr");

    // class 0 beside class 1 under long output stalls, every port
    class_mask = 3;
    arrival_rate = 0.1;
    ready_rate = 0.0;
    class0_passed = 0;
    clear_reference();
    exact = 1'b1;
    run(300);
    clear_tally();
    ready_rate = 0.05;
    run(3000);
    exact = 1'b0;
    $display("RESULT egress_class0_stalls class0=%0d class1=%0d bulk_before_class0=%0d",
             begun_class[0], begun_class[1], class0_passed);
    check(class0_passed == 0, "a class-1 cell dequeued while class 0 was eligible");
    drain("class 0 under stalls");

    // one class of 120-byte cells with a quantum of 60, then of 1
    class_mask = 2;
    fixed_len  = MAX_PAYLOAD;
    foreach (refill_quanta[index]) begin
      int start_out;
      set_quantum(1, refill_quanta[index]);
      clear_reference();
      exact = 1'b1;
      arrival_rate = 1.0;
      run(40);
      start_out = port_cells[0];
      run(600);
      exact = 1'b0;
      $display("RESULT egress_refill quantum=%0d len=%0d cells=%0d slots=%0d",
               refill_quanta[index], fixed_len, port_cells[0] - start_out, 300);
      check(port_cells[0] - start_out >= 299, $sformatf(
            "quantum %0d below the length idles slots", refill_quanta[index]));
      drain("refill");
    end
    fixed_len = 0;

    // quanta below the lengths, every bulk class backlogged
    for (int class_id = 1; class_id < CLASSES; class_id++)
    set_quantum(class_id, 15 << (class_id - 1));
    class_mask = (1 << CLASSES) - 2;
    clear_reference();
    exact = 1'b1;
    arrival_rate = 1.0;
    run(40);
    clear_tally();
    begin
      int start_out;
      longint bytes_all;
      int quantum_all;
      start_out   = port_cells[0];
      bytes_all   = 0;
      quantum_all = 0;
      run(3000);
      exact = 1'b0;
      $display("RESULT egress_small_quanta cells=%0d slots=%0d", port_cells[0] - start_out, 1500);
      check(port_cells[0] - start_out >= 1499, "small quanta idle slots");
      for (int class_id = 1; class_id < CLASSES; class_id++) begin
        bytes_all += bytes_class[class_id];
        quantum_all += 15 << (class_id - 1);
      end
      for (int class_id = 1; class_id < CLASSES; class_id++) begin
        real share;
        real expected;
        share = real'(bytes_class[class_id]) / real'(bytes_all);
        expected = real'(15 << (class_id - 1)) / real'(quantum_all);
        $display("RESULT egress_small_quanta class=%0d quantum=%0d share=%.4f expected=%.4f",
                 class_id, 15 << (class_id - 1), share, expected);
        check(share > 0.95 * expected && share < 1.05 * expected, $sformatf(
              "class %0d byte share %.4f against %.4f", class_id, share, expected));
      end
    end
    drain("small quanta");

    // Quantum 0: no slot beside a class with a quantum, every slot without
    // one. Deficits earned under the earlier quanta are spent in the first
    // cycles, which are left out.
    for (int class_id = 1; class_id < CLASSES - 1; class_id++) set_quantum(class_id, 0);
    set_quantum(CLASSES - 1, 60);
    class_mask = (1 << CLASSES) - 2;
    clear_reference();
    exact = 1'b1;
    arrival_rate = 1.0;
    run(40);
    clear_tally();
    run(1000);
    begin
      int zero_cells;
      int start_out;
      zero_cells = 0;
      for (int class_id = 1; class_id < CLASSES - 1; class_id++)
      zero_cells += cells_class[class_id];
      $display("RESULT egress_zero_quantum beside=%0d", zero_cells);
      check(zero_cells == 0, "a class of quantum 0 served beside a class with a quantum");
      class_mask = (1 << (CLASSES - 1)) - 2;
      run(40);
      start_out = port_cells[0];
      run(1000);
      exact = 1'b0;
      $display("RESULT egress_zero_quantum alone cells=%0d slots=%0d", port_cells[0] - start_out,
               500);
      check(CLASSES < 3 || port_cells[0] - start_out >= 499, "classes of quantum 0 idle slots");
    end
    drain("zero quantum");
    for (int class_id = 1; class_id < CLASSES; class_id++) set_quantum(class_id, 200 * class_id);
    class_mask   = (1 << CLASSES) - 1;

    // random traffic, backpressure, poison and pause
    arrival_rate = 0.3;
    ready_rate   = 0.6;
    poison_rate  = 0.05;
    pause_rate   = 0.02;
    run(6000);
    drain("random");

    // flush with the output stalled and a class paused
    arrival_rate = 0.5;
    ready_rate   = 0.0;
    pause_rate   = 0.0;
    pause_force  = '0;
    run(200);
    pause_force[1] = 1'b1;
    run(10);
    flush[0] <= 1'b1;
    flush[MOD_PORTS-1] <= 1'b1;
    arrival_rate = 0.0;
    run(2 * QUEUE_LIMIT * CLASSES + 20);
    check(flush_empty[0] && flush_empty[MOD_PORTS-1], "flushed ports not empty");
    check(m_axis_tvalid[0] && m_axis_tvalid[MOD_PORTS-1], "offered cell not held under flush");
    ready_rate = 1.0;
    run(10);
    flush <= '0;
    drain("flush");

    // reset under traffic, then traffic in the first cycle after it
    poison_rate  = 0.0;
    arrival_rate = 0.4;
    ready_rate   = 0.7;
    run(500);
    reset_for(3);
    reset_counts();
    arrival_rate = 0.4;
    ready_rate   = 0.7;
    run(1500);
    drain("reset in traffic");

    $display("tb_egress: out %0d, poison events %0d, flush events %0d, checks %0d", cells_out,
             poison_events, flush_events, checks);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    if (errors != 0) $fatal(1, "tb_egress: %0d errors", errors);
    $finish;
  end

  function automatic void clear_reference();
    for (int class_id = 0; class_id < CLASSES; class_id++) ref_deficit[class_id] = 0;
  endfunction

  function automatic void clear_counts();
    ref_room = 0;
    for (int class_id = 0; class_id < CLASSES; class_id++) ref_pend[class_id] = 0;
  endfunction

  task automatic set_quantum(input int class_id, input int value);
    quantum[class_id*QUANTUM_W+:QUANTUM_W] <= QUANTUM_W'(value);
  endtask

  function automatic void clear_tally();
    for (int class_id = 0; class_id < CLASSES; class_id++) begin
      cells_class[class_id] = 0;
      bytes_class[class_id] = 0;
      begun_class[class_id] = 0;
    end
  endfunction

  function automatic void reset_counts();
    poison_events = 0;
    poison_deq = 0;
    flush_events = 0;
    flush_discards = 0;
    deq_drops = 0;
  endfunction

endmodule
