module fv_egress #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS   = 2,
    parameter int MODULES   = 2,
    parameter int CLASSES   = 4,
    parameter int READY_GAP = 2
) (
    input logic clk,
    input logic [MOD_PORTS*CLASSES-1:0] head_vld,
    input logic [MOD_PORTS*CLASSES*7-1:0] head_len,
    input logic [MOD_PORTS-1:0] rd_poison,
    input logic [MOD_PORTS*CLASSES-1:0] pause,
    input logic [MOD_PORTS-1:0] m_axis_tready,
    input logic [MOD_PORTS*2-1:0] watch_choice
);

  `include "flo_defs.vh"

  localparam int QUEUES_OUT = MOD_PORTS * CLASSES;
  localparam int OM_LAT = 3;
  localparam int WAIT_W = 8;

  logic rst = 1'b1;
  logic write_cycle;
  always_ff @(posedge clk) begin
    rst <= 1'b0;
    write_cycle <= rst || !write_cycle;
  end

  // The quanta take any value in the first cycle and hold it, reset
  // included, because the egress samples them in reset. The bulk class
  // watched at each port is chosen in reset and held.
  logic [CLASSES*QUANTUM_W-1:0] quantum;
  logic [MOD_PORTS-1:0][CLASS_W-1:0] watch;
  always_ff @(posedge clk) begin
    quantum <= quantum;
    if (rst) begin
      for (int p = 0; p < MOD_PORTS; p++) watch[p] <= watch_choice[p*2+:CLASS_W];
    end
  end

  // The largest deficit of a class of quantum Q: the largest Q * 2^j that is
  // at most Q or MAX_PAYLOAD - 1. A raise by 2^(j+1) quanta needs a deficit
  // of -Q * 2^j or less, which a cell of LEN Q * 2^j + 1 leaves.
  function automatic int ceiling(input int quantum_value);
    int limit;
    int value;
    limit = (quantum_value > MAX_PAYLOAD - 1) ? quantum_value : MAX_PAYLOAD - 1;
    value = quantum_value;
    for (int j = 0; j < 7; j++) begin
      if (2 * value <= limit) value = 2 * value;
    end
    return value;
  endfunction

  // rank of a deficit: 0 when positive, e + 1 when 2^e quanta are the fewest
  // that make it positive, 9 when none up to 128 does
  function automatic int rank(input int deficit_value, input int quantum_value);
    if (deficit_value > 0) return 0;
    for (int e = 0; e < 8; e++) begin
      if (deficit_value + (quantum_value << e) > 0) return e + 1;
    end
    return 9;
  endfunction

  logic [MOD_PORTS-1:0] deq_vld;
  logic [MOD_PORTS*CLASS_W-1:0] deq_class;
  logic [MOD_PORTS-1:0] deq_drop;
  logic [MOD_PORTS-1:0] rd_vld;
  logic [MOD_PORTS*CLASS_W-1:0] rd_class;
  logic [MOD_PORTS-1:0] m_axis_tvalid;

  flo_egress #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_egress (
      .clk              (clk),
      .rst              (rst),
      .head_vld         (head_vld),
      .head_len         (head_len),
      .deq_vld          (deq_vld),
      .deq_class        (deq_class),
      .deq_drop         (deq_drop),
      .rd_vld           (rd_vld),
      .rd_data          ('0),
      .rd_poison        (rd_poison),
      .rd_class         (rd_class),
      .rd_stamp         ('0),
      .pause            (pause),
      .flush            ('0),
      .quantum          (quantum),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (),
      .m_axis_tlast     (),
      .flush_empty      (),
      .cell_out_vld     (),
      .cell_out_class   (),
      .cell_out_latency (),
      .poison_drop_vld  (),
      .poison_drop_class(),
      .flush_drop_vld   (),
      .flush_drop_class ()
  );

  // the output module: a queue stays non-empty until it is dequeued, its
  // head is 1 to MAX_PAYLOAD bytes, and a dequeued cell arrives three cycles
  // later
  logic [MOD_PORTS-1:0][OM_LAT-1:0] om_vld;
  logic [MOD_PORTS-1:0][OM_LAT-1:0][CLASS_W-1:0] om_class;
  logic [QUEUES_OUT-1:0] kept;
  logic [MOD_PORTS-1:0][CLASSES-1:0] taken;
  logic [MOD_PORTS-1:0] low_run_full;
  logic [MOD_PORTS-1:0][$clog2(READY_GAP+1)-1:0] low_run;

  for (genvar p = 0; p < MOD_PORTS; p++) begin : g_om
    wire [CLASS_W-1:0] cls = deq_class[p*CLASS_W+:CLASS_W];
    for (genvar c = 0; c < CLASSES; c++) begin : g_take
      assign taken[p][c] = deq_vld[p] && cls == c && head_vld[p*CLASSES+c];
    end
    assign rd_vld[p] = om_vld[p][OM_LAT-1];
    assign rd_class[p*CLASS_W+:CLASS_W] = om_class[p][OM_LAT-1];
    always_ff @(posedge clk) begin
      if (rst) begin
        om_vld[p]  <= '0;
        low_run[p] <= '0;
      end else begin
        om_vld[p]  <= {om_vld[p][OM_LAT-2:0], |taken[p]};
        low_run[p] <= m_axis_tready[p] ? '0 : low_run[p] + 1'b1;
      end
      om_class[p] <= {om_class[p][OM_LAT-2:0], cls};
      for (int c = 0; c < CLASSES; c++) kept[p*CLASSES+c] <= head_vld[p*CLASSES+c] && !taken[p][c];
    end
  end

  always_comb begin
    if (rst) assume (head_vld == '0);
    for (int p = 0; p < MOD_PORTS; p++) begin
      assume (m_axis_tready[p] || low_run[p] < READY_GAP);
`ifdef BULK_TURN
      assume (head_vld[p*CLASSES] == 1'b0);
`endif
`ifndef CLASS0_WAIT
      if (!rst) assume (watch[p] != 0);
`endif
      for (int c = 0; c < CLASSES; c++) begin
        if (!rst && kept[p*CLASSES+c]) assume (head_vld[p*CLASSES+c]);
        assume (head_len[(p*CLASSES+c)*7+:7] != 0 && head_len[(p*CLASSES+c)*7+:7] <= MAX_PAYLOAD);
      end
    end
  end

`ifdef CLASS0_WAIT
  // cycles a class-0 cell has waited unpaused at each port
  logic [MOD_PORTS-1:0][WAIT_W-1:0] wait0;

  for (genvar p = 0; p < MOD_PORTS; p++) begin : g_wait
    wire waiting = head_vld[p*CLASSES] && !u_egress.g_port[p].pause_reg[0] && !taken[p][0];
    always_ff @(posedge clk) begin
      if (rst) wait0[p] <= '0;
      else wait0[p] <= waiting ? wait0[p] + 1'b1 : '0;
    end
    wire bulk_taken = |taken[p][CLASSES-1:1];
    wire class0_eligible = head_vld[p*CLASSES] && !u_egress.g_port[p].pause_reg[0];
    always_comb begin
      if (!rst) begin
        a_class0_wait : assert (wait0[p] <= 2 * READY_GAP + OM_LAT + 4);
        a_class0_first : assert (!(bulk_taken && class0_eligible));
      end
    end
  end
`elsif BULK_TURN
  // cells of other classes dequeued while the watched bulk class waits
  // unpaused with a positive deficit
  logic [MOD_PORTS-1:0][WAIT_W-1:0] passed;

  for (genvar p = 0; p < MOD_PORTS; p++) begin : g_turn
    wire [CLASS_W-1:0] w = watch[p];
    wire signed [DEFICIT_W-1:0] deficit =
        u_egress.g_port[p].deficit_reg[(w-1)*DEFICIT_W+:DEFICIT_W];
    wire waiting = head_vld[p*CLASSES+w] && !u_egress.g_port[p].pause_reg[w] && !taken[p][w];
    wire other = |taken[p] && !taken[p][w];
    always_ff @(posedge clk) begin
      if (rst) passed[p] <= '0;
      else passed[p] <= (waiting && deficit > 0) ? passed[p] + other : '0;
    end
    always_comb begin
      if (!rst) a_bulk_turn : assert (passed[p] <= CLASSES - 2);
    end
  end
`else
  // quantum credited to the watched bulk class in the refill rounds it takes
  // part in while it waits, and cells of each bulk class since the last round
  localparam int CREDIT_W = QUANTUM_W + 9;
  localparam int SERVED_W = QUANTUM_W + 1;
  logic [MOD_PORTS-1:0][CREDIT_W-1:0] credited;
  logic [MOD_PORTS-1:0][CLASSES-1:0][SERVED_W-1:0] served;

  for (genvar p = 0; p < MOD_PORTS; p++) begin : g_round
    wire [CLASS_W-1:0] w = watch[p];
    wire [QUANTUM_W-1:0] quantum_w = quantum[w*QUANTUM_W+:QUANTUM_W];
    wire signed [DEFICIT_W-1:0] deficit_w =
        u_egress.g_port[p].deficit_reg[(w-1)*DEFICIT_W+:DEFICIT_W];
    wire round = u_egress.g_port[p].refill;
    wire [CREDIT_W-1:0] raise = CREDIT_W'(quantum_w) << u_egress.g_port[p].raise_shift;
    wire waiting = head_vld[p*CLASSES+w] && !u_egress.g_port[p].pause_reg[w] && !taken[p][w];
    wire joined = u_egress.g_port[p].raise && u_egress.g_port[p].eligible[w];
    wire [CLASSES-1:0] eligible = u_egress.g_port[p].eligible;
    wire [CLASSES-1:0] pend_ok = u_egress.g_port[p].pend_ok;

    always_ff @(posedge clk) begin
      if (rst || !waiting) credited[p] <= '0;
      else if (joined) credited[p] <= credited[p] + raise;
    end

    always_comb begin
      if (!rst) begin
        a_bulk_rounds : assert (credited[p] <= ceiling(quantum_w) + MAX_PAYLOAD - 1);
        h_credited : assert ($signed({1'b0, credited[p]}) <= deficit_w + MAX_PAYLOAD - 1);
        // a write cycle in which every eligible class could go dequeues a cell
        if (write_cycle && |eligible && u_egress.g_port[p].room_ok && &(pend_ok | ~eligible)) begin
          a_busy : assert (deq_vld[p]);
        end
      end
    end

    for (genvar c = 1; c < CLASSES; c++) begin : g_served
      wire [QUANTUM_W-1:0] quantum_c = quantum[c*QUANTUM_W+:QUANTUM_W];
      wire signed [DEFICIT_W-1:0] deficit_c =
          u_egress.g_port[p].deficit_reg[(c-1)*DEFICIT_W+:DEFICIT_W];
      wire [DEFICIT_W-1:0] left = deficit_c > 0 ? deficit_c : '0;
      always_ff @(posedge clk) begin
        if (rst || round) served[p][c] <= SERVED_W'(taken[p][c]);
        else served[p][c] <= served[p][c] + taken[p][c];
      end
      always_comb begin
        // a class of quantum 0 takes one cell in a round without a raise
        if (!rst)
          a_bulk_share : assert (served[p][c] + left <= ceiling(quantum_c) + (quantum_c == 0));
      end
    end
  end
`endif

  // induction invariants: cells dequeued and not yet sent, in the output
  // module, the two-cell buffer and the output register
  for (genvar p = 0; p < MOD_PORTS; p++) begin : g_flight
    wire [1:0] buf_count = u_egress.g_port[p].buf_count_reg;
    wire out_vld = u_egress.g_port[p].out_vld_reg;
    wire out_beat = u_egress.g_port[p].out_beat_reg;
    wire [CLASS_W-1:0] out_class = u_egress.g_port[p].out_class_reg;
    logic [2:0] in_om;
    always_comb begin
      in_om = '0;
      for (int k = 0; k < OM_LAT; k++) in_om += om_vld[p][k];
    end
    always_comb begin
      if (!rst) begin
        h_low_run :
        assert (low_run[p] <= READY_GAP && write_cycle == (u_egress.phase_reg == PHASE_WRITE));
        h_buffer : assert (buf_count <= 2 && (out_vld || !out_beat));
        h_room : assert (u_egress.g_port[p].room_reg == in_om + buf_count + out_vld);
        h_om_phase :
        assert (!(om_vld[p][0] && write_cycle) && !(om_vld[p][1] && !write_cycle)
            && !(om_vld[p][2] && write_cycle));
      end
    end
    for (genvar c = 1; c < CLASSES; c++) begin : g_deficit
      wire signed [DEFICIT_W-1:0] deficit =
          u_egress.g_port[p].deficit_reg[(c-1)*DEFICIT_W+:DEFICIT_W];
      wire [QUANTUM_W-1:0] quantum_c = quantum[c*QUANTUM_W+:QUANTUM_W];
      wire [3:0] rank_c = u_egress.g_port[p].rank_reg[(c-1)*4+:4];
      wire [CLASSES-1:0] ahead_c = u_egress.g_port[p].ahead_reg[(c-1)*CLASSES+:CLASSES];
      logic [CLASSES-1:0] ahead_rank;
      always_comb begin
        ahead_rank = '0;
        for (int other = 1; other < CLASSES; other++) begin
          ahead_rank[other] = u_egress.g_port[p].rank_reg[(other-1)*4+:4] < rank_c;
        end
      end
      always_comb begin
        if (!rst) begin
          h_deficit : assert (deficit > -MAX_PAYLOAD && deficit <= ceiling(quantum_c));
          h_quantum : assert (u_egress.quantum_reg[(c-1)*QUANTUM_W+:QUANTUM_W] == quantum_c);
          // the ranks of a write cycle are those of its deficits
          if (write_cycle) begin
            h_rank : assert (rank_c == rank(deficit, quantum_c));
            h_ahead : assert (ahead_c == ahead_rank);
          end
        end
      end
    end
    for (genvar c = 0; c < CLASSES; c++) begin : g_class
      logic [2:0] pending;
      always_comb begin
        pending = '0;
        for (int k = 0; k < OM_LAT; k++) pending += om_vld[p][k] && om_class[p][k] == c;
        for (int k = 0; k < 2; k++) begin
          pending += k < buf_count && u_egress.g_port[p].buf_class_reg[k] == c;
        end
        pending += out_vld && !out_beat && out_class == c;
      end
      always_comb begin
        if (!rst) begin
          h_pend : assert (u_egress.g_port[p].pend_reg[c*2+:2] == pending);
        end
      end
    end
  end

endmodule
