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

  // a class-0 cell that waits unpaused and unflushed is dequeued within the
  // bound of the proof, taken here with the longest run of tready low seen
  for (genvar p = 0; p < MOD_PORTS; p++) begin : g_port
    int low_run;
    int low_max;
    int wait0;
    wire taken = flo_egress.deq_vld[p] && (flo_egress.deq_class[p*CLASS_W+:CLASS_W] == 0);
    wire waiting = flo_egress.head_vld[p*CLASSES] && !flo_egress.g_port[p].pause_reg[0]
        && !flo_egress.flush[p] && !taken;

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

    // with class 0 idle, a bulk class that waits unpaused with a positive
    // deficit sees at most CLASSES - 2 cells of other classes go first
    for (genvar c = 1; c < CLASSES; c++) begin : g_turn
      int passed;
      wire signed [DEFICIT_W-1:0] deficit =
          flo_egress.g_port[p].deficit_reg[(c-1)*DEFICIT_W+:DEFICIT_W];
      wire own = flo_egress.deq_vld[p] && (flo_egress.deq_class[p*CLASS_W+:CLASS_W] == c);
      wire turn_wait = flo_egress.head_vld[p*CLASSES+c] && !flo_egress.g_port[p].pause_reg[c]
          && !flo_egress.flush[p] && !flo_egress.head_vld[p*CLASSES] && !own && (deficit > 0);

      always_ff @(posedge clk) begin
        if (rst) passed <= 0;
        else passed <= turn_wait ? passed + (flo_egress.deq_vld[p] && !own) : 0;
      end

      a_bulk_turn :
      assert property (@(posedge clk) disable iff (rst) passed <= CLASSES - 2);

      // Quanta can be written at run time, so both DWRR bounds below take the
      // largest quantum seen since reset.
      int quantum_max;
      int credited;
      int served;
      wire [QUANTUM_W-1:0] quantum_c = flo_egress.quantum[c*QUANTUM_W+:QUANTUM_W];
      wire refill = flo_egress.g_port[p].refill;
      wire serve_c = flo_egress.g_port[p].serve && flo_egress.g_port[p].serve_bulk
          && (flo_egress.g_port[p].serve_class == c);
      wire round_wait = flo_egress.head_vld[p*CLASSES+c] && !flo_egress.g_port[p].pause_reg[c]
          && !flo_egress.flush[p] && !own;
      wire [DEFICIT_W-1:0] left = (deficit > 0) ? deficit : '0;

      always_ff @(posedge clk) begin
        if (rst) begin
          quantum_max <= 0;
          credited <= 0;
          served <= 0;
        end else begin
          if (int'(quantum_c) > quantum_max) quantum_max <= int'(quantum_c);
          if (!round_wait) credited <= 0;
          else if (refill && flo_egress.g_port[p].eligible[c]) credited <= credited + int'(quantum_c);
          served <= refill ? int'(serve_c) : served + int'(serve_c);
        end
      end

      // the quantum credited to a waiting class covers at most one round past
      // a full-length deficit, and no class is served past its quantum in a
      // round
      a_bulk_rounds :
      assert property (@(posedge clk) disable iff (rst) credited <= quantum_max + MAX_PAYLOAD - 1);
      a_bulk_share :
      assert property (@(posedge clk) disable iff (rst) served + int'(left) <= quantum_max);
      a_bulk_credited :
      assert property (@(posedge clk) disable iff (rst) credited <= int'(deficit) + MAX_PAYLOAD - 1);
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
