module flo_im_move #(
    parameter MOD_PORTS  = 8,
    parameter CENTERS    = 8,
    parameter MODULES    = 8,
    parameter CLASSES    = 4,
    parameter MOVE_BASE  = 64,
    parameter MOVE_STEP  = 72,
    parameter MOVE_BOUND = 64
) (
    input  wire                                                           clk,
    input  wire                                                           rst,
    input  wire                                                           load,
    input  wire [              ((MODULES > 1) ? $clog2(MODULES) : 1)-1:0] module_id,
    input  wire [                                  MOD_PORTS*CLASSES-1:0] cand_vld,
    input  wire [      MOD_PORTS*CLASSES*$clog2(MOD_PORTS*MODULES+1)-1:0] cand_idx,
    input  wire [      MOD_PORTS*(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] q_held,
    input  wire [                                          MOD_PORTS-1:0] adopt_vld,
    input  wire [              MOD_PORTS*$clog2(MOD_PORTS*MODULES+1)-1:0] adopt_idx,
    input  wire [    MOD_PORTS*((CLASSES > 1) ? $clog2(CLASSES) : 1)-1:0] adopt_class,
    output reg  [                                          MOD_PORTS-1:0] hold_vld,
    output reg  [MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] hold_queue,
    output reg  [                                          MOD_PORTS-1:0] release_vld,
    output reg  [MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] release_queue,
    output reg                                                            move_reg
);

  `include "flo_defs.vh"

  localparam SLICE = PORTS + 1;
  localparam SLICE_W = $clog2(SLICE);
  localparam PAIRS = MODULES * CLASSES;
  localparam WHICH_W = 2 * IN_W;
  localparam WHICH = 1 << WHICH_W;
  localparam integer WAIT_MAX_INT = MOVE_BASE + (MODULES - 1) * MOVE_STEP;
  localparam WAIT_W = $clog2(WAIT_MAX_INT + 1);
  localparam AGE_W = $clog2(MOVE_BOUND + 1);
  localparam integer CLASSES_INT = CLASSES;
  localparam [QUEUE_W-1:0] CLASSES_WIDE = CLASSES_INT[QUEUE_W-1:0];
  localparam [AGE_W-1:0] AGE_LAST = MOVE_BOUND[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_SETTLED = 2;
  localparam integer PORTS_INT = PORTS;
  localparam [SLICE_W-1:0] MC_IDX = PORTS_INT[SLICE_W-1:0];

  // slots a queue must wait in this module before it moves
  reg [WAIT_W-1:0] wait_slots;
  integer mi;
  always @* begin
    wait_slots = {WAIT_W{1'b0}};
    for (mi = 0; mi < MODULES; mi = mi + 1) begin
      if ({{(32 - MOD_W) {1'b0}}, module_id} == mi) wait_slots = wait_of(mi);
    end
  end

  // moves in progress, one per (output module, class)
  reg     [ MOD_PORTS*CLASSES*WAIT_W-1:0] count_reg;
  reg     [                    PAIRS-1:0] busy_reg;
  reg     [               PAIRS*IN_W-1:0] bank_reg;
  reg     [               PAIRS*IN_W-1:0] port_reg;
  reg     [              PAIRS*AGE_W-1:0] age_reg;
  wire    [                    PAIRS-1:0] moved_held;
  reg     [MOD_PORTS*CLASSES*QUEUE_W-1:0] hold_queue_bp;
  wire    [          PAIRS*MOD_PORTS-1:0] won_pair;
  wire    [          PAIRS*MOD_PORTS-1:0] release_vld_pair;
  integer                                 c;

  // held flag of the queue each move waits for, by bank and port
  genvar e;
  genvar w;
  generate
    for (e = 0; e < PAIRS; e = e + 1) begin : g_pair
      localparam integer OM = e / CLASSES;
      localparam integer CLS = e % CLASSES;
      wire [WHICH-1:0] held;
      for (w = 0; w < WHICH; w = w + 1) begin : g_which
        localparam integer BANK = w >> IN_W;
        localparam integer PORT = w % (1 << IN_W);
        if (BANK < MOD_PORTS && PORT < MOD_PORTS) begin : g_used
          assign held[w] = q_held[BANK*QUEUES+(OM*MOD_PORTS+PORT)*CLASSES+CLS];
        end else begin : g_unused
          assign held[w] = 1'b0;
        end
      end
      assign moved_held[e] = held[{bank_reg[e*IN_W+:IN_W], port_reg[e*IN_W+:IN_W]}];
    end
  endgenerate

  // per (bank, class): the offered queue's output module and whether it waited long enough
  wire [MOD_PORTS*CLASSES*MODULES-1:0] om_hot;
  wire [MOD_PORTS*CLASSES*IN_W-1:0] om_port;
  wire [MOD_PORTS*CLASSES-1:0] ready;
  wire [MOD_PORTS*CLASSES-1:0] won;
  wire [MOD_PORTS*CLASSES-1:0] fire;
  wire [MOD_PORTS*MODULES-1:0] adopt_hot;
  wire [MOD_PORTS*IN_W-1:0] adopt_port;

  genvar b;
  genvar p;
  genvar o;
  generate
    for (b = 0; b < MOD_PORTS; b = b + 1) begin : g_bank
      for (p = 0; p < CLASSES; p = p + 1) begin : g_class
        localparam integer BP = b * CLASSES + p;
        localparam [QUEUE_W-1:0] CLASS_QUEUE = p;
        localparam [CLASSES-1:0] LOWER = (1 << p) - 1;
        wire [SLICE_W-1:0] idx = cand_idx[BP*SLICE_W+:SLICE_W];
        wire [ WAIT_W-1:0] count = count_reg[BP*WAIT_W+:WAIT_W];
        for (o = 0; o < MODULES; o = o + 1) begin : g_om
          assign om_hot[BP*MODULES+o] = in_module(idx, o);
        end
        assign om_port[BP*IN_W+:IN_W] = port_of(idx);
        assign ready[BP] = cand_vld[BP] && idx != MC_IDX && count + 1'b1 >= wait_slots;

        // one move per bank and slot, the lowest class first
        assign fire[BP] = won[BP] && !(|(won[b*CLASSES+:CLASSES] & LOWER));

        always @(posedge clk) begin
          if (rst) count_reg[BP*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
          else if (load) begin
            if (!cand_vld[BP] || fire[BP]) count_reg[BP*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
            else if (count + 1'b1 < wait_slots) count_reg[BP*WAIT_W+:WAIT_W] <= count + 1'b1;
          end
        end

        always @* begin
          hold_queue_bp[BP*QUEUE_W+:QUEUE_W] = {{(QUEUE_W - SLICE_W) {1'b0}}, idx} * CLASSES_WIDE
              + CLASS_QUEUE;
        end
      end

      wire [SLICE_W-1:0] idx = adopt_idx[b*SLICE_W+:SLICE_W];
      for (o = 0; o < MODULES; o = o + 1) begin : g_adopt
        assign adopt_hot[b*MODULES+o] = adopt_vld[b] && idx != MC_IDX && in_module(idx, o);
      end
      assign adopt_port[b*IN_W+:IN_W] = port_of(idx);

      // the hold of the fired class, if any
      always @* begin
        hold_vld[b] = load && |fire[b*CLASSES+:CLASSES];
        hold_queue[b*QUEUE_W+:QUEUE_W] = {QUEUE_W{1'b0}};
        for (c = 0; c < CLASSES; c = c + 1) begin
          if (fire[b*CLASSES+c])
            hold_queue[b*QUEUE_W+:QUEUE_W] = hold_queue_bp[(b*CLASSES+c)*QUEUE_W+:QUEUE_W];
        end
      end
    end
  endgenerate

  // per (output module, class): the lowest bank that may start, and the end of a move
  wire [PAIRS*MOD_PORTS-1:0] give_up;
  genvar f;
  generate
    for (f = 0; f < PAIRS; f = f + 1) begin : g_move
      localparam integer OM = f / CLASSES;
      localparam integer CLS = f % CLASSES;
      wire [MOD_PORTS-1:0] start_req;
      wire [MOD_PORTS-1:0] adopt_req;
      for (b = 0; b < MOD_PORTS; b = b + 1) begin : g_req
        localparam integer BP = b * CLASSES + CLS;
        assign start_req[b] = ready[BP] && om_hot[BP*MODULES+OM] && !busy_reg[f];
        assign adopt_req[b] = adopt_hot[b*MODULES+OM]
            && adopt_class[b*CLASS_W+:CLASS_W] == CLS[CLASS_W-1:0] && !busy_reg[f];
      end
      wire [MOD_PORTS-1:0] start_gnt = start_req & ~(start_req - 1'b1);
      wire [MOD_PORTS-1:0] adopt_gnt = adopt_req & ~(adopt_req - 1'b1);
      for (b = 0; b < MOD_PORTS; b = b + 1) begin : g_won
        assign won_pair[f*MOD_PORTS+b] = start_gnt[b];
      end

      // a move starts where its bank fired
      wire [MOD_PORTS-1:0] started;
      for (b = 0; b < MOD_PORTS; b = b + 1) begin : g_started
        assign started[b] = start_gnt[b] && fire[b*CLASSES+CLS];
      end

      reg [IN_W-1:0] start_port;
      reg [IN_W-1:0] start_bank;
      reg [IN_W-1:0] taken_port;
      reg [IN_W-1:0] taken_bank;
      integer s;
      always @* begin
        start_port = {IN_W{1'b0}};
        start_bank = {IN_W{1'b0}};
        taken_port = {IN_W{1'b0}};
        taken_bank = {IN_W{1'b0}};
        for (s = 0; s < MOD_PORTS; s = s + 1) begin
          if (started[s]) begin
            start_port = om_port[(s*CLASSES+CLS)*IN_W+:IN_W];
            start_bank = s[IN_W-1:0];
          end
          if (adopt_gnt[s]) begin
            taken_port = adopt_port[s*IN_W+:IN_W];
            taken_bank = s[IN_W-1:0];
          end
        end
      end

      wire [AGE_W-1:0] age = age_reg[f*AGE_W+:AGE_W];
      wire done = busy_reg[f] && age >= AGE_SETTLED && !moved_held[f];
      for (b = 0; b < MOD_PORTS; b = b + 1) begin : g_give
        assign give_up[f*MOD_PORTS+b] = busy_reg[f] && !done && age == AGE_LAST
            && bank_reg[f*IN_W+:IN_W] == b;
      end
      wire released = |(give_up[f*MOD_PORTS+:MOD_PORTS] & release_vld_pair[f*MOD_PORTS+:MOD_PORTS]);

      always @(posedge clk) begin
        if (rst) begin
          busy_reg[f] <= 1'b0;
          bank_reg[f*IN_W+:IN_W] <= {IN_W{1'b0}};
          port_reg[f*IN_W+:IN_W] <= {IN_W{1'b0}};
          age_reg[f*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
        end else if (load) begin
          if (|started) begin
            busy_reg[f] <= 1'b1;
            bank_reg[f*IN_W+:IN_W] <= start_bank;
            port_reg[f*IN_W+:IN_W] <= start_port;
            age_reg[f*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
          end else if (done || released) begin
            busy_reg[f] <= 1'b0;
          end else if (busy_reg[f] && age != AGE_LAST) begin
            age_reg[f*AGE_W+:AGE_W] <= age + 1'b1;
          end
        end else if (|adopt_gnt) begin
          // holds of the other rules, in read cycles
          busy_reg[f] <= 1'b1;
          bank_reg[f*IN_W+:IN_W] <= taken_bank;
          port_reg[f*IN_W+:IN_W] <= taken_port;
          age_reg[f*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
        end
      end
    end
  endgenerate

  // a bank takes the pairs it won and lets go of one given-up move per slot,
  // the lowest pair first
  generate
    for (b = 0; b < MOD_PORTS; b = b + 1) begin : g_release
      wire [PAIRS-1:0] asks;
      for (f = 0; f < PAIRS; f = f + 1) begin : g_ask
        assign asks[f] = give_up[f*MOD_PORTS+b] && load;
      end
      wire [PAIRS-1:0] pick = asks & ~(asks - 1'b1);
      for (f = 0; f < PAIRS; f = f + 1) begin : g_pick
        assign release_vld_pair[f*MOD_PORTS+b] = pick[f];
      end
      for (p = 0; p < CLASSES; p = p + 1) begin : g_won
        wire [MODULES-1:0] mine;
        for (o = 0; o < MODULES; o = o + 1) begin : g_om
          assign mine[o] = om_hot[(b*CLASSES+p)*MODULES+o] && won_pair[(o*CLASSES+p)*MOD_PORTS+b];
        end
        assign won[b*CLASSES+p] = |mine;
      end
      always @* begin
        release_vld[b] = |asks;
        release_queue[b*QUEUE_W+:QUEUE_W] = {QUEUE_W{1'b0}};
        for (c = 0; c < PAIRS; c = c + 1) begin
          if (pick[c]) release_queue[b*QUEUE_W+:QUEUE_W] = queue_of(c, port_reg[c*IN_W+:IN_W]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) move_reg <= 1'b0;
    else move_reg <= |hold_vld;
  end

  function automatic [WAIT_W-1:0] wait_of;
    input integer module_index;
    /* verilator lint_off UNUSEDSIGNAL */
    // the wait fits WAIT_W by construction
    integer slots;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      slots   = MOVE_BASE + module_index * MOVE_STEP;
      wait_of = slots[WAIT_W-1:0];
    end
  endfunction

  // membership in an output module, by compares with constants
  function automatic in_module;
    input [SLICE_W-1:0] slice_idx;
    input integer module_index;
    integer low;
    begin
      low = module_index * MOD_PORTS;
      in_module = {{(32 - SLICE_W) {1'b0}}, slice_idx} >= low
          && {{(32 - SLICE_W) {1'b0}}, slice_idx} < low + MOD_PORTS;
    end
  endfunction

  function automatic [IN_W-1:0] port_of;
    input [SLICE_W-1:0] slice_idx;
    integer i;
    /* verilator lint_off UNUSEDSIGNAL */
    // only the low bits of the difference are the port
    integer diff;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      port_of = {IN_W{1'b0}};
      for (i = 0; i < MODULES; i = i + 1) begin
        diff = {{(32 - SLICE_W) {1'b0}}, slice_idx} - i * MOD_PORTS;
        if (in_module(slice_idx, i)) port_of = diff[IN_W-1:0];
      end
    end
  endfunction

  // queue of a pair's destination port
  function automatic [QUEUE_W-1:0] queue_of;
    input integer pair_index;
    input [IN_W-1:0] dest_port;
    /* verilator lint_off UNUSEDSIGNAL */
    integer number;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      number = ((pair_index / CLASSES) * MOD_PORTS + {{(32 - IN_W) {1'b0}}, dest_port}) * CLASSES
          + pair_index % CLASSES;
      queue_of = number[QUEUE_W-1:0];
    end
  endfunction

endmodule
