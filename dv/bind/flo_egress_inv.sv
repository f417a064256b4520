module flo_egress_inv #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic clk,
    input logic rst
);

  `include "flo_defs.vh"

  localparam int OM_LAT = 3;
  localparam int LEN_W = HDR_LEN_W;
  localparam int REFILL_MAX = 128;

  wire write_cycle = flo_egress.phase_reg == PHASE_WRITE;

  // quanta of the slot, sampled where the egress samples them
  logic [CLASSES*QUANTUM_W-1:0] slot_quantum;
  always_ff @(posedge clk) begin
    if (rst || write_cycle) slot_quantum <= flo_egress.quantum;
  end

  for (genvar p = 0; p < MOD_PORTS; p++) begin : g_port
    wire [CLASSES-1:0] queued = flo_egress.head_vld[p*CLASSES+:CLASSES];
    wire [CLASSES-1:0] eligible = queued & ~flo_egress.g_port[p].pause_reg;
    wire flush = flo_egress.flush[p];
    wire [CLASS_W-1:0] deq_class = flo_egress.deq_class[p*CLASS_W+:CLASS_W];
    wire served = flo_egress.deq_vld[p] && !flo_egress.deq_drop[p];

    // a class-0 cell that waits unpaused and unflushed is dequeued within the
    // bound of the proof, taken here with the longest run of tready low seen
    int low_run;
    int low_max;
    int wait0;
    wire taken = flo_egress.deq_vld[p] && (deq_class == 0);
    wire waiting = queued[0] && !flo_egress.g_port[p].pause_reg[0] && !flush && !taken;

    always_ff @(posedge clk) begin
      if (rst) begin
        low_run <= 0;
        low_max <= 0;
        wait0   <= 0;
      end else begin
        automatic int run = flo_egress.m_axis_tready[p] ? 0 : low_run + 1;
        low_run <= run;
        if (run > low_max) low_max <= run;
        wait0 <= waiting ? wait0 + 1 : 0;
      end
    end

    a_class0_wait :
    assert property (@(posedge clk) disable iff (rst) wait0 <= 2 * low_max + OM_LAT + 4);

    a_class0_first :
    assert property (@(posedge clk) disable iff (rst) (served && deq_class != 0) |-> !eligible[0])
    else $error("egress port %0d: class %0d dequeued while class 0 is eligible", p, deq_class);

    // Owner of the slot by the DWRR rules, from the deficits of the egress.
    // The kind is 0 for a positive deficit, the quanta k of a refill, or -1
    // when no eligible class has a quantum and the deficit is kept.
    int last;
    int owner;
    int kind;
    logic go;
    int deficit[CLASSES];
    int next_deficit[CLASSES];
    int expected[CLASSES];
    logic primed;
    logic as_expected;

    always_comb begin
      for (int c = 0; c < CLASSES; c++) begin
        deficit[c] = 0;
        if (c > 0) begin
          deficit[c] = int'($signed(flo_egress.g_port[p].deficit_reg[(c-1)*DEFICIT_W+:DEFICIT_W]));
        end
      end
      owner = -1;
      kind  = 0;
      if (eligible[0]) begin
        owner = 0;
      end else begin
        for (int step = 1; step <= CLASSES && owner < 0; step++) begin
          automatic int c = (last + step) % CLASSES;
          if (c != 0 && eligible[c] && deficit[c] > 0) owner = c;
        end
        for (int quanta = 1; quanta <= REFILL_MAX && owner < 0; quanta *= 2) begin
          for (int step = 1; step <= CLASSES && owner < 0; step++) begin
            automatic int c = (last + step) % CLASSES;
            automatic int raise = quanta * int'(slot_quantum[c*QUANTUM_W+:QUANTUM_W]);
            if (c != 0 && eligible[c] && deficit[c] + raise > 0) begin
              owner = c;
              kind  = quanta;
            end
          end
        end
        for (int step = 1; step <= CLASSES && owner < 0; step++) begin
          automatic int c = (last + step) % CLASSES;
          if (c != 0 && eligible[c]) begin
            owner = c;
            kind  = -1;
          end
        end
      end
      go = 1'b0;
      if (owner >= 0) go = flo_egress.g_port[p].room_ok && flo_egress.g_port[p].pend_ok[owner];

      for (int c = 0; c < CLASSES; c++) begin
        next_deficit[c] = deficit[c];
        if (served && owner > 0 && kind > 0 && eligible[c]) begin
          next_deficit[c] += kind * int'(slot_quantum[c*QUANTUM_W+:QUANTUM_W]);
        end
        if (served && owner == c && c > 0 && kind >= 0) begin
          next_deficit[c] -= int'(flo_egress.head_len[(p*CLASSES+c)*LEN_W+:LEN_W]);
        end
        if (!queued[c]) next_deficit[c] = 0;
      end

      as_expected = 1'b1;
      for (int c = 0; c < CLASSES; c++) begin
        if (deficit[c] != expected[c]) as_expected = 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        last   <= CLASSES - 1;
        primed <= 1'b0;
      end else begin
        if (served && deq_class != 0) last <= int'(deq_class);
        primed <= 1'b1;
      end
      expected <= next_deficit;
    end

    // the owner is dequeued exactly when its pending limit and the room let
    // it go, and no other class takes its slot
    a_owner :
    assert property (@(posedge clk) disable iff (rst)
      (write_cycle && !flush) |-> (served == go) && (!served || int'(deq_class) == owner))
    else
      $error(
          "egress port %0d: dequeue %0b of class %0d, owner %0d, go %0b",
          p,
          served,
          deq_class,
          owner,
          go
      );

    a_deficit_step :
    assert property (@(posedge clk) disable iff (rst) primed |-> as_expected)
    else $error("egress port %0d: deficits differ from the DWRR rules", p);

    // with class 0 idle, a bulk class that waits unpaused with a positive
    // deficit sees at most CLASSES - 2 cells of other classes go first
    for (genvar c = 1; c < CLASSES; c++) begin : g_turn
      int passed;
      wire own = flo_egress.deq_vld[p] && (deq_class == c);
      wire turn_wait = queued[c] && !flo_egress.g_port[p].pause_reg[c] && !flush && !queued[0] &&
          !own && (deficit[c] > 0);

      always_ff @(posedge clk) begin
        if (rst) passed <= 0;
        else passed <= turn_wait ? passed + (flo_egress.deq_vld[p] && !own) : 0;
      end

      a_bulk_turn :
      assert property (@(posedge clk) disable iff (rst) passed <= CLASSES - 2);

      // Quanta can be written at run time, so the DWRR bounds below take the
      // largest quantum seen since the last reset cycle. A deficit lies
      // between 1 - MAX_PAYLOAD and that quantum or MAX_PAYLOAD - 1.
      int quantum_max;
      int ceiling;
      int credited;
      int served_c;
      wire [QUANTUM_W-1:0] quantum_c = flo_egress.quantum[c*QUANTUM_W+:QUANTUM_W];
      wire round = served && owner > 0 && kind != 0;
      wire serve_c = served && (deq_class == c);
      wire round_wait = queued[c] && !flo_egress.g_port[p].pause_reg[c] && !flush && !own;
      int left;

      assign ceiling = (quantum_max > MAX_PAYLOAD - 1) ? quantum_max : MAX_PAYLOAD - 1;
      assign left = (deficit[c] > 0) ? deficit[c] : 0;

      always_ff @(posedge clk) begin
        if (rst) begin
          quantum_max <= int'(quantum_c);
          credited <= 0;
          served_c <= 0;
        end else begin
          if (int'(quantum_c) > quantum_max) quantum_max <= int'(quantum_c);
          if (!round_wait) credited <= 0;
          else if (round && kind > 0 && eligible[c])
            credited <= credited + kind * int'(slot_quantum[c*QUANTUM_W+:QUANTUM_W]);
          served_c <= round ? int'(serve_c) : served_c + int'(serve_c);
        end
      end

      a_deficit_range :
      assert property (@(posedge clk) disable iff (rst)
        deficit[c] > -MAX_PAYLOAD && deficit[c] <= ceiling)
      else $error("egress port %0d class %0d: deficit %0d out of range", p, c, deficit[c]);

      // a waiting class takes part in refills only until its deficit is
      // positive, and no class is served past its deficit in a round
      a_bulk_rounds :
      assert property (@(posedge clk) disable iff (rst) credited <= ceiling + MAX_PAYLOAD - 1);
      a_bulk_share :
      assert property (@(posedge clk) disable iff (rst) served_c + left <= ceiling);
      a_bulk_credited :
      assert property (@(posedge clk) disable iff (rst) credited <= deficit[c] + MAX_PAYLOAD - 1);
    end
  end

endmodule

bind flo_egress flo_egress_inv #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_egress_inv (
    .clk(clk),
    .rst(rst)
);
