module flo_egress #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4
) (
    clk,
    rst,
    head_vld,
    head_len,
    deq_vld,
    deq_class,
    deq_drop,
    rd_vld,
    rd_data,
    rd_poison,
    rd_class,
    rd_stamp,
    pause,
    flush,
    quantum,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    flush_empty,
    cell_out_vld,
    cell_out_class,
    cell_out_latency,
    poison_drop_vld,
    poison_drop_class,
    flush_drop_vld,
    flush_drop_class
);

  `include "flo_defs.vh"

  localparam LEN_W = HDR_LEN_W;
  localparam QUEUES_OUT = MOD_PORTS * CLASSES;
  localparam BULK = CLASSES - 1;
  // cells dequeued and not yet sent, enough for line rate with the three
  // cycles from dequeue to read data
  localparam OUT_CELLS = 3;
  localparam ROOM_W = 2;
  localparam PEND_W = 2;
  localparam integer OUT_CELLS_INT = OUT_CELLS;
  localparam integer SLACK_INT = PAUSE_SLACK;
  localparam integer LAST_CLASS_INT = CLASSES - 1;
  localparam [ROOM_W-1:0] ROOM_LIMIT = OUT_CELLS_INT[ROOM_W-1:0];
  localparam [PEND_W-1:0] PEND_LIMIT = SLACK_INT[PEND_W-1:0];
  localparam [CLASS_W-1:0] LAST_CLASS = LAST_CLASS_INT[CLASS_W-1:0];
  // a refill adds k quanta, k a power of two from 1 to 2^(REFILL_STEPS-1)
  localparam REFILL_STEPS = 8;
  localparam SHIFT_W = $clog2(REFILL_STEPS);
  localparam RAISE_W = QUANTUM_W + REFILL_STEPS;
  localparam RANK_W = $clog2(REFILL_STEPS + 2);
  localparam integer RANK_NEVER_INT = REFILL_STEPS + 1;
  localparam [RANK_W-1:0] RANK_POSITIVE = {RANK_W{1'b0}};
  localparam [RANK_W-1:0] RANK_NEVER = RANK_NEVER_INT[RANK_W-1:0];

  input wire clk;
  input wire rst;

  input wire [QUEUES_OUT-1:0] head_vld;
  input wire [QUEUES_OUT*LEN_W-1:0] head_len;
  output wire [MOD_PORTS-1:0] deq_vld;
  output wire [MOD_PORTS*CLASS_W-1:0] deq_class;
  output wire [MOD_PORTS-1:0] deq_drop;
  input wire [MOD_PORTS-1:0] rd_vld;
  input wire [MOD_PORTS*CELL_BITS-1:0] rd_data;
  input wire [MOD_PORTS-1:0] rd_poison;
  input wire [MOD_PORTS*CLASS_W-1:0] rd_class;
  input wire [MOD_PORTS*STAMP_W-1:0] rd_stamp;

  input wire [QUEUES_OUT-1:0] pause;
  input wire [MOD_PORTS-1:0] flush;
  // class 0 has no quantum, its field is only there to index by class
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CLASSES*QUANTUM_W-1:0] quantum;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire [MOD_PORTS-1:0] m_axis_tvalid;
  input wire [MOD_PORTS-1:0] m_axis_tready;
  output wire [MOD_PORTS*BEAT_BITS-1:0] m_axis_tdata;
  output wire [MOD_PORTS-1:0] m_axis_tlast;

  output wire [MOD_PORTS-1:0] flush_empty;
  output wire [MOD_PORTS-1:0] cell_out_vld;
  output wire [MOD_PORTS*CLASS_W-1:0] cell_out_class;
  output wire [MOD_PORTS*LATENCY_W-1:0] cell_out_latency;
  output wire [MOD_PORTS-1:0] poison_drop_vld;
  output wire [MOD_PORTS*CLASS_W-1:0] poison_drop_class;
  output wire [MOD_PORTS-1:0] flush_drop_vld;
  output wire [MOD_PORTS*CLASS_W-1:0] flush_drop_class;

  reg                       phase_reg;
  reg  [       STAMP_W-1:0] cycle_reg;
  reg  [BULK*QUANTUM_W-1:0] quantum_reg;

  // observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     MOD_PORTS-1:0] cell_load;
  wire [     MOD_PORTS-1:0] cell_discard;
  wire [     MOD_PORTS-1:0] cell_poison;
  /* verilator lint_on UNUSEDSIGNAL */

  // slot phase and the cycle count that ingress stamps are taken from
  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PHASE_WRITE;
      cycle_reg <= {STAMP_W{1'b0}};
    end else begin
      phase_reg <= ~phase_reg;
      cycle_reg <= cycle_reg + 1'b1;
    end
  end

  // The quanta are sampled once per slot, at the end of its write cycle, so
  // the ranks taken in the read cycle and the refill of the next write cycle
  // use the same values.
  always @(posedge clk) begin
    if (rst || (phase_reg == PHASE_WRITE)) begin
      quantum_reg <= quantum[CLASSES*QUANTUM_W-1:QUANTUM_W];
    end
  end

  // rank of a bulk class in a write cycle: RANK_POSITIVE for a positive
  // deficit, e + 1 when 2^e quanta are the fewest that make it positive,
  // RANK_NEVER when no refill does
  function [RANK_W-1:0] rank_of;
    input signed [DEFICIT_W-1:0] deficit;
    input [QUANTUM_W-1:0] quantum_value;
    integer step;
    reg signed [RAISE_W-1:0] raised;
    begin
      rank_of = RANK_NEVER;
      for (step = REFILL_STEPS - 1; step >= 0; step = step - 1) begin
        raised = {{(RAISE_W - DEFICIT_W) {deficit[DEFICIT_W-1]}}, deficit} +
            $signed({{(RAISE_W - QUANTUM_W) {1'b0}}, quantum_value} << step);
        if (raised > 0) begin
          rank_of = step[RANK_W-1:0] + 1'b1;
        end
      end
      if (deficit > 0) begin
        rank_of = RANK_POSITIVE;
      end
    end
  endfunction

  genvar port;
  genvar class_index;
  genvar other;
  generate
    for (port = 0; port < MOD_PORTS; port = port + 1) begin : g_port
      wire [       CLASSES-1:0] queued;
      wire                      ready;
      wire                      write_cycle;

      reg  [       CLASSES-1:0] pause_reg;
      reg  [CLASSES*PEND_W-1:0] pend_reg;
      reg  [CLASSES*PEND_W-1:0] pend_next;
      reg  [        ROOM_W-1:0] room_reg;
      reg  [        ROOM_W-1:0] room_next;
      reg  [       CLASS_W-1:0] last_reg;
      reg  [BULK*DEFICIT_W-1:0] deficit_reg;
      reg  [BULK*DEFICIT_W-1:0] deficit_next;
      reg                       flush_empty_reg;

      assign queued = head_vld[port*CLASSES+:CLASSES];
      assign ready = m_axis_tready[port];
      assign write_cycle = phase_reg == PHASE_WRITE;

      // output register and its two-cell buffer
      reg                  out_vld_reg;
      reg                  out_beat_reg;
      reg  [CELL_BITS-1:0] out_data_reg;
      reg  [  CLASS_W-1:0] out_class_reg;

      reg  [          1:0] buf_count_reg;
      reg  [CELL_BITS-1:0] buf_data_reg   [0:1];
      reg  [          1:0] buf_poison_reg;
      reg  [  CLASS_W-1:0] buf_class_reg  [0:1];
      reg  [  STAMP_W-1:0] buf_stamp_reg  [0:1];

      wire                 cand_vld;
      wire [CELL_BITS-1:0] cand_data;
      wire                 cand_poison;
      wire [  CLASS_W-1:0] cand_class;
      wire [  STAMP_W-1:0] cand_stamp;
      wire                 out_free;
      wire                 discard;
      wire                 load;
      wire                 take;
      wire                 buf_pop;
      wire                 buf_push;
      wire                 buf_slot;
      wire                 first_accept;
      wire                 last_accept;

      assign cand_vld = (buf_count_reg != 2'd0) || rd_vld[port];
      assign cand_data = (buf_count_reg != 2'd0) ? buf_data_reg[0] : rd_data[port*CELL_BITS+:CELL_BITS];
      assign cand_poison = (buf_count_reg != 2'd0) ? buf_poison_reg[0] : rd_poison[port];
      assign cand_class = (buf_count_reg != 2'd0) ? buf_class_reg[0] : rd_class[port*CLASS_W+:CLASS_W];
      assign cand_stamp = (buf_count_reg != 2'd0) ? buf_stamp_reg[0] : rd_stamp[port*STAMP_W+:STAMP_W];

      assign first_accept = out_vld_reg && !out_beat_reg && ready;
      assign last_accept = out_vld_reg && out_beat_reg && ready;
      assign out_free = !out_vld_reg || last_accept;

      // flush discards wait for a read cycle, so they never meet a discard
      // made by a dequeue, which happens in write cycles
      assign discard = cand_vld && (cand_poison || (flush[port] && !write_cycle));
      assign load = cand_vld && !cand_poison && !flush[port] && out_free;
      assign take = discard || load;
      assign buf_pop = take && (buf_count_reg != 2'd0);
      assign buf_push = rd_vld[port] && !(take && (buf_count_reg == 2'd0));
      assign buf_slot = buf_count_reg[0] ^ buf_pop;
      assign cell_load[port] = load;
      assign cell_discard[port] = discard;
      assign cell_poison[port] = cand_poison;

      always @(posedge clk) begin
        if (rst) begin
          buf_count_reg <= 2'd0;
        end else begin
          buf_count_reg <= buf_count_reg - {1'b0, buf_pop} + {1'b0, buf_push};
        end
        if (buf_pop) begin
          buf_data_reg[0]   <= buf_data_reg[1];
          buf_poison_reg[0] <= buf_poison_reg[1];
          buf_class_reg[0]  <= buf_class_reg[1];
          buf_stamp_reg[0]  <= buf_stamp_reg[1];
        end
        if (buf_push) begin
          buf_data_reg[buf_slot]   <= rd_data[port*CELL_BITS+:CELL_BITS];
          buf_poison_reg[buf_slot] <= rd_poison[port];
          buf_class_reg[buf_slot]  <= rd_class[port*CLASS_W+:CLASS_W];
          buf_stamp_reg[buf_slot]  <= rd_stamp[port*STAMP_W+:STAMP_W];
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          out_vld_reg  <= 1'b0;
          out_beat_reg <= 1'b0;
        end else if (load) begin
          out_vld_reg  <= 1'b1;
          out_beat_reg <= 1'b0;
        end else if (first_accept) begin
          out_beat_reg <= 1'b1;
        end else if (last_accept) begin
          out_vld_reg  <= 1'b0;
          out_beat_reg <= 1'b0;
        end
        if (load) begin
          out_data_reg  <= cand_data;
          out_class_reg <= cand_class;
        end else if (first_accept) begin
          out_data_reg[BEAT_BITS-1:0] <= out_data_reg[CELL_BITS-1:BEAT_BITS];
        end
      end

      assign m_axis_tvalid[port] = out_vld_reg && !rst;
      assign m_axis_tdata[port*BEAT_BITS+:BEAT_BITS] = out_data_reg[BEAT_BITS-1:0];
      assign m_axis_tlast[port] = out_beat_reg;

      // scheduler
      wire [     CLASSES-1:0] eligible;
      wire [     CLASSES-1:0] pend_ok;
      wire [     CLASSES-1:0] leading;
      wire [ BULK*RANK_W-1:0] rank_next;
      wire [BULK*CLASSES-1:0] ahead_next;
      wire [     CLASS_W-1:0] start;
      // the flush pick is used by index only
      /* verilator lint_off UNUSEDSIGNAL */
      wire [     CLASSES-1:0] flush_pick;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [     CLASSES-1:0] owner_pick;
      wire [     CLASS_W-1:0] owner_pick_idx;
      wire                    owner_any;
      wire [     CLASS_W-1:0] flush_pick_idx;
      wire                    flush_any;
      reg  [      RANK_W-1:0] owner_rank;
      wire                    owner_ok;
      wire                    serve;
      wire [     CLASS_W-1:0] serve_class;
      wire                    serve_bulk;
      wire                    refill;
      wire                    raise;
      wire [     SHIFT_W-1:0] raise_shift;
      wire                    drop;
      wire [     CLASS_W-1:0] drop_class;
      wire                    room_ok;

      reg  [ BULK*RANK_W-1:0] rank_reg;
      reg  [BULK*CLASSES-1:0] ahead_reg;

      assign room_ok = room_reg < ROOM_LIMIT;

      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
        localparam integer CLASS_INT = class_index;
        localparam [CLASS_W-1:0] CLASS_ID = CLASS_INT[CLASS_W-1:0];

        wire [PEND_W-1:0] pend;

        assign pend = pend_reg[class_index*PEND_W+:PEND_W];

        // the slack limit counts a cell whose first beat is accepted in this
        // cycle as gone, or a single class could not run at line rate
        assign pend_ok[class_index] = (pend < PEND_LIMIT) ||
            ((pend == PEND_LIMIT) && first_accept && (out_class_reg == CLASS_ID));
        assign eligible[class_index] = queued[class_index] && !pause_reg[class_index];

        if (class_index == 0) begin : g_strict
          assign leading[0] = 1'b0;
        end else begin : g_bulk
          wire signed [DEFICIT_W-1:0] deficit;
          wire signed [DEFICIT_W-1:0] upcoming;
          wire        [QUANTUM_W-1:0] slot_quantum;
          wire        [   RANK_W-1:0] slot_rank;
          wire        [   RANK_W-1:0] zero_rank;
          wire        [  CLASSES-1:0] ahead;

          assign deficit = deficit_reg[(class_index-1)*DEFICIT_W+:DEFICIT_W];
          assign upcoming = queued[class_index] ? deficit : {DEFICIT_W{1'b0}};
          assign slot_quantum = quantum_reg[(class_index-1)*QUANTUM_W+:QUANTUM_W];

          // A read cycle ranks the deficit that the next write cycle will
          // see, so that cycle only compares ranks. In reset every deficit
          // is zero and the quanta are being sampled.
          assign slot_rank = rank_of(upcoming, slot_quantum);
          assign zero_rank = rank_of({DEFICIT_W{1'b0}}, quantum[class_index*QUANTUM_W+:QUANTUM_W]);
          assign rank_next[(class_index-1)*RANK_W+:RANK_W] = rst ? zero_rank : slot_rank;

          for (other = 0; other < CLASSES; other = other + 1) begin : g_ahead
            if (other == 0 || other == class_index) begin : g_none
              assign ahead_next[(class_index-1)*CLASSES+other] = 1'b0;
            end else begin : g_rank
              assign ahead_next[(class_index-1)*CLASSES+other] =
                  rank_next[(other-1)*RANK_W+:RANK_W] < rank_next[(class_index-1)*RANK_W+:RANK_W];
            end
          end

          assign ahead = ahead_reg[(class_index-1)*CLASSES+:CLASSES];
          assign leading[class_index] = eligible[class_index] && !(|(eligible & ahead));
        end
      end

      always @(posedge clk) begin
        if (rst || !write_cycle) begin
          rank_reg  <= rank_next;
          ahead_reg <= ahead_next;
        end
      end

      assign start = (last_reg == LAST_CLASS) ? {CLASS_W{1'b0}} : last_reg + 1'b1;

      flo_rr_pick #(
          .WIDTH(CLASSES)
      ) owner_pick_class (
          .req    (leading),
          .start  (start),
          .gnt    (owner_pick),
          .gnt_idx(owner_pick_idx),
          .any    (owner_any)
      );

      flo_rr_pick #(
          .WIDTH(CLASSES)
      ) flush_pick_class (
          .req    (queued),
          .start  ({CLASS_W{1'b0}}),
          .gnt    (flush_pick),
          .gnt_idx(flush_pick_idx),
          .any    (flush_any)
      );

      always @* begin : owner_rank_select
        integer bulk_index;
        owner_rank = {RANK_W{1'b0}};
        for (bulk_index = 1; bulk_index < CLASSES; bulk_index = bulk_index + 1) begin
          owner_rank = owner_rank |
              ({RANK_W{owner_pick[bulk_index]}} & rank_reg[(bulk_index-1)*RANK_W+:RANK_W]);
        end
      end

      // Eligibility alone names the owner of the slot. The pending limit and
      // the room only decide whether it goes now, and while they hold it the
      // port waits with the round-robin state untouched.
      assign owner_ok = room_ok && (eligible[0] ? pend_ok[0] : |(owner_pick & pend_ok));
      assign serve = write_cycle && !flush[port] && (eligible[0] || owner_any) && owner_ok;
      assign serve_class = eligible[0] ? {CLASS_W{1'b0}} : owner_pick_idx;
      assign serve_bulk = serve && !eligible[0];
      assign refill = serve_bulk && (owner_rank != RANK_POSITIVE);
      assign raise = refill && (owner_rank != RANK_NEVER);
      assign raise_shift = owner_rank[SHIFT_W-1:0] - 1'b1;
      assign drop = write_cycle && flush[port] && flush_any;
      assign drop_class = flush_pick_idx;

      assign deq_vld[port] = serve || drop;
      assign deq_class[port*CLASS_W+:CLASS_W] = flush[port] ? drop_class : serve_class;
      assign deq_drop[port] = flush[port];

      // deficits change only with a dequeue, apart from the clear of an
      // empty class
      always @* begin : deficit_update
        integer bulk_index;
        reg signed [DEFICIT_W-1:0] value;
        reg [QUANTUM_W-1:0] quantum_value;
        reg [DEFICIT_W-1:0] raised;
        deficit_next = deficit_reg;
        for (bulk_index = 1; bulk_index < CLASSES; bulk_index = bulk_index + 1) begin
          value = deficit_reg[(bulk_index-1)*DEFICIT_W+:DEFICIT_W];
          quantum_value = quantum_reg[(bulk_index-1)*QUANTUM_W+:QUANTUM_W];
          // no eligible class is raised past its own fewest quanta, so the
          // raise stays below 2^(DEFICIT_W-1)
          raised = {{(DEFICIT_W - QUANTUM_W) {1'b0}}, quantum_value} << raise_shift;
          if (raise && eligible[bulk_index]) begin
            value = value + $signed(raised);
          end
          if (serve_bulk && (owner_rank != RANK_NEVER) &&
              (serve_class == bulk_index[CLASS_W-1:0])) begin
            value = value - $signed({{(DEFICIT_W - LEN_W) {1'b0}},
                                     head_len[(port*CLASSES+bulk_index)*LEN_W+:LEN_W]});
          end
          if (!queued[bulk_index]) begin
            value = {DEFICIT_W{1'b0}};
          end
          deficit_next[(bulk_index-1)*DEFICIT_W+:DEFICIT_W] = value;
        end
      end

      // cells in flight to the output and, per class, cells not yet begun
      always @* begin : count_update
        integer class_count;
        room_next = room_reg + {{(ROOM_W - 1) {1'b0}}, serve} -
            {{(ROOM_W - 1) {1'b0}}, last_accept} - {{(ROOM_W - 1) {1'b0}}, discard};
        pend_next = pend_reg;
        for (class_count = 0; class_count < CLASSES; class_count = class_count + 1) begin
          pend_next[class_count*PEND_W+:PEND_W] = pend_reg[class_count*PEND_W+:PEND_W] +
              {{(PEND_W - 1) {1'b0}}, serve && (serve_class == class_count[CLASS_W-1:0])} -
              {{(PEND_W - 1) {1'b0}}, first_accept && (out_class_reg == class_count[CLASS_W-1:0])} -
              {{(PEND_W - 1) {1'b0}}, discard && (cand_class == class_count[CLASS_W-1:0])};
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          pause_reg       <= {CLASSES{1'b0}};
          pend_reg        <= {(CLASSES * PEND_W) {1'b0}};
          room_reg        <= {ROOM_W{1'b0}};
          last_reg        <= LAST_CLASS;
          deficit_reg     <= {(BULK * DEFICIT_W) {1'b0}};
          flush_empty_reg <= 1'b1;
        end else begin
          pause_reg       <= pause[port*CLASSES+:CLASSES];
          pend_reg        <= pend_next;
          room_reg        <= room_next;
          deficit_reg     <= deficit_next;
          flush_empty_reg <= !(|queued) && (room_reg == {1'b0, out_vld_reg});
          if (serve_bulk) begin
            last_reg <= serve_class;
          end
        end
      end

      assign flush_empty[port] = flush_empty_reg;

      // latency from first beat in to first beat offered, saturated
      wire [  STAMP_W-1:0] latency;
      wire [LATENCY_W-1:0] latency_sat;

      assign latency = cycle_reg + 1'b1 - cand_stamp;
      assign latency_sat = (|latency[STAMP_W-1:LATENCY_W]) ? {LATENCY_W{1'b1}} :
          latency[LATENCY_W-1:0];

      // events
      reg                 cell_out_reg;
      reg [  CLASS_W-1:0] cell_out_class_reg;
      reg [LATENCY_W-1:0] cell_out_latency_reg;
      reg                 poison_drop_reg;
      reg                 flush_drop_reg;
      reg [  CLASS_W-1:0] poison_class_reg;
      reg [  CLASS_W-1:0] flush_class_reg;

      always @(posedge clk) begin
        if (rst) begin
          cell_out_reg    <= 1'b0;
          poison_drop_reg <= 1'b0;
          flush_drop_reg  <= 1'b0;
        end else begin
          cell_out_reg    <= load;
          poison_drop_reg <= discard && cand_poison;
          flush_drop_reg  <= drop || (discard && !cand_poison);
        end
        cell_out_class_reg <= cand_class;
        cell_out_latency_reg <= latency_sat;
        poison_class_reg <= cand_class;
        flush_class_reg <= drop ? drop_class : cand_class;
      end

      assign cell_out_vld[port] = cell_out_reg;
      assign cell_out_class[port*CLASS_W+:CLASS_W] = cell_out_class_reg;
      assign cell_out_latency[port*LATENCY_W+:LATENCY_W] = cell_out_latency_reg;
      assign poison_drop_vld[port] = poison_drop_reg;
      assign poison_drop_class[port*CLASS_W+:CLASS_W] = poison_class_reg;
      assign flush_drop_vld[port] = flush_drop_reg;
      assign flush_drop_class[port*CLASS_W+:CLASS_W] = flush_class_reg;
    end
  endgenerate

endmodule
