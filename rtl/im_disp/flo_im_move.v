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
  reg  [MOD_PORTS*CLASSES*WAIT_W-1:0] count_reg;
  reg  [MOD_PORTS*CLASSES*WAIT_W-1:0] count_next;
  reg  [                   PAIRS-1:0] busy_reg;
  reg  [                   PAIRS-1:0] busy_next;
  reg  [              PAIRS*IN_W-1:0] bank_reg;
  reg  [              PAIRS*IN_W-1:0] bank_next;
  reg  [              PAIRS*IN_W-1:0] port_reg;
  reg  [              PAIRS*IN_W-1:0] port_next;
  reg  [             PAIRS*AGE_W-1:0] age_reg;
  reg  [             PAIRS*AGE_W-1:0] age_next;
  wire [                   PAIRS-1:0] moved_held;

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

  integer b;
  integer p;
  integer f;
  reg bank_used;
  reg [SLICE_W-1:0] idx;
  reg [MOD_W-1:0] om;
  reg [IN_W-1:0] port;
  reg [WAIT_W-1:0] count;
  reg [AGE_W-1:0] age;
  reg [IN_W-1:0] bank;
  reg fire;
  integer pair;

  always @* begin
    count_next = count_reg;
    busy_next = busy_reg;
    bank_next = bank_reg;
    port_next = port_reg;
    release_vld = {MOD_PORTS{1'b0}};
    release_queue = {MOD_PORTS * QUEUE_W{1'b0}};
    bank = {IN_W{1'b0}};
    age_next = age_reg;
    hold_vld = {MOD_PORTS{1'b0}};
    hold_queue = {MOD_PORTS * QUEUE_W{1'b0}};
    fire = 1'b0;
    bank_used = 1'b0;
    idx = {SLICE_W{1'b0}};
    om = {MOD_W{1'b0}};
    port = {IN_W{1'b0}};
    count = {WAIT_W{1'b0}};
    age = {AGE_W{1'b0}};
    pair = 0;

    if (load) begin
      // end a move once its queue is placed again, or give it up
      for (f = 0; f < PAIRS; f = f + 1) begin
        age  = age_reg[f*AGE_W+:AGE_W];
        bank = bank_reg[f*IN_W+:IN_W];
        if (busy_reg[f]) begin
          if (age >= AGE_SETTLED && !moved_held[f]) begin
            busy_next[f] = 1'b0;
          end else if (age != AGE_LAST) begin
            age_next[f*AGE_W+:AGE_W] = age + 1'b1;
          end else if (!release_vld[bank]) begin
            // a queue that could not drain is let go, and keeps its module
            busy_next[f] = 1'b0;
            release_vld[bank] = 1'b1;
            release_queue[bank*QUEUE_W+:QUEUE_W] = queue_of(f, port_reg[f*IN_W+:IN_W]);
          end
        end
      end

      // start at most one move per bank and per (output module, class)
      for (b = 0; b < MOD_PORTS; b = b + 1) begin
        bank_used = 1'b0;
        for (p = 0; p < CLASSES; p = p + 1) begin
          idx = cand_idx[(b*CLASSES+p)*SLICE_W+:SLICE_W];
          count = count_reg[(b*CLASSES+p)*WAIT_W+:WAIT_W];
          om = om_of(idx);
          port = port_of(idx, om);
          pair = om * CLASSES + p;
          fire = 1'b0;
          if (!cand_vld[b*CLASSES+p]) begin
            count_next[(b*CLASSES+p)*WAIT_W+:WAIT_W] = {WAIT_W{1'b0}};
          end else if (count + 1'b1 < wait_slots) begin
            count_next[(b*CLASSES+p)*WAIT_W+:WAIT_W] = count + 1'b1;
          end else if (!bank_used && idx != MC_IDX && !busy_next[pair] && !busy_reg[pair]) begin
            fire = 1'b1;
          end
          if (fire) begin
            bank_used = 1'b1;
            count_next[(b*CLASSES+p)*WAIT_W+:WAIT_W] = {WAIT_W{1'b0}};
            busy_next[pair] = 1'b1;
            bank_next[pair*IN_W+:IN_W] = b[IN_W-1:0];
            port_next[pair*IN_W+:IN_W] = port;
            age_next[pair*AGE_W+:AGE_W] = {AGE_W{1'b0}};
            hold_vld[b] = 1'b1;
            hold_queue[b*QUEUE_W+:QUEUE_W] = {{(QUEUE_W - SLICE_W) {1'b0}}, idx} * CLASSES_WIDE
                + p[QUEUE_W-1:0];
          end
        end
      end
    end else begin
      // holds of the other rules, in read cycles
      for (b = 0; b < MOD_PORTS; b = b + 1) begin
        idx  = adopt_idx[b*SLICE_W+:SLICE_W];
        om   = om_of(idx);
        port = port_of(idx, om);
        pair = om * CLASSES + {{(32 - CLASS_W) {1'b0}}, adopt_class[b*CLASS_W+:CLASS_W]};
        if (adopt_vld[b] && idx != MC_IDX && !busy_next[pair]) begin
          busy_next[pair] = 1'b1;
          bank_next[pair*IN_W+:IN_W] = b[IN_W-1:0];
          port_next[pair*IN_W+:IN_W] = port;
          age_next[pair*AGE_W+:AGE_W] = {AGE_W{1'b0}};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {MOD_PORTS * CLASSES * WAIT_W{1'b0}};
      busy_reg  <= {PAIRS{1'b0}};
      bank_reg  <= {PAIRS * IN_W{1'b0}};
      port_reg  <= {PAIRS * IN_W{1'b0}};
      age_reg   <= {PAIRS * AGE_W{1'b0}};
      move_reg  <= 1'b0;
    end else begin
      count_reg <= count_next;
      busy_reg  <= busy_next;
      bank_reg  <= bank_next;
      port_reg  <= port_next;
      age_reg   <= age_next;
      move_reg  <= |hold_vld;
    end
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

  // output module of a unicast destination, by compares with constants
  function automatic [MOD_W-1:0] om_of;
    input [SLICE_W-1:0] slice_idx;
    integer i;
    begin
      om_of = {MOD_W{1'b0}};
      for (i = 1; i < MODULES; i = i + 1) begin
        if ({{(32 - SLICE_W) {1'b0}}, slice_idx} >= i * MOD_PORTS) om_of = i[MOD_W-1:0];
      end
    end
  endfunction

  function automatic [IN_W-1:0] port_of;
    input [SLICE_W-1:0] slice_idx;
    input [MOD_W-1:0] module_index;
    integer i;
    /* verilator lint_off UNUSEDSIGNAL */
    // only the low bits of the difference are the port
    integer diff;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      port_of = {IN_W{1'b0}};
      for (i = 0; i < MODULES; i = i + 1) begin
        diff = {{(32 - SLICE_W) {1'b0}}, slice_idx} - i * MOD_PORTS;
        if ({{(32 - MOD_W) {1'b0}}, module_index} == i) port_of = diff[IN_W-1:0];
      end
    end
  endfunction

  // queue of a pair's destination port
  function automatic [QUEUE_W-1:0] queue_of;
    input integer pair_index;
    input [IN_W-1:0] om_port;
    /* verilator lint_off UNUSEDSIGNAL */
    integer number;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      number = ((pair_index / CLASSES) * MOD_PORTS + {{(32 - IN_W) {1'b0}}, om_port}) * CLASSES
          + pair_index % CLASSES;
      queue_of = number[QUEUE_W-1:0];
    end
  endfunction

endmodule
