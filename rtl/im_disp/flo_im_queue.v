module flo_im_queue #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4
) (
    input  wire                                                             clk,
    input  wire                                                             rst,
    input  wire [                                            MOD_PORTS-1:0] enq_vld,
    input  wire [  MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] enq_queue,
    input  wire [                                    MOD_PORTS*MODULES-1:0] enq_omset,
    input  wire [                                            MOD_PORTS-1:0] take_vld,
    input  wire [  MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] take_queue,
    input  wire [      MOD_PORTS*((CENTERS > 1) ? $clog2(CENTERS) : 1)-1:0] take_link,
    input  wire [                                            MOD_PORTS-1:0] hold_vld,
    input  wire [  MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] hold_queue,
    input  wire [                                      CENTERS*MODULES-1:0] ret_vld,
    input  wire [                                   CENTERS*MODULES*12-1:0] ret_payload,
    input  wire [                                              CENTERS-1:0] resync,
    input  wire [                                              CENTERS-1:0] repair,
    output wire [        MOD_PORTS*(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] q_nonempty,
    output wire [        MOD_PORTS*(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] q_two,
    output wire [        MOD_PORTS*(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] q_free,
    output wire [        MOD_PORTS*(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] q_held,
    output wire [        MOD_PORTS*(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] q_avoid,
    output wire [MOD_PORTS*(MOD_PORTS*MODULES*CLASSES+CLASSES)*CENTERS-1:0] q_pin,
    output wire [                            MOD_PORTS*CLASSES*MODULES-1:0] mc_omset,
    output wire [                            MOD_PORTS*CLASSES*MODULES-1:0] mc_after,
    output wire                                                             fatal
);

  `include "flo_defs.vh"

  localparam COUNT_W = $clog2(IM_CLASS_SHARE + 3);
  localparam INFLIGHT_W = $clog2(MODULES * (CM_CLASS_SHARE + 2) + 1);
  localparam integer COUNT_MAX_INT = IM_CLASS_SHARE + 1;
  localparam [COUNT_W-1:0] COUNT_MAX = COUNT_MAX_INT[COUNT_W-1:0];
  localparam ENTRIES = CENTERS * MODULES;
  localparam UC_HOT = MOD_PORTS * MOD_PORTS * CLASSES;
  localparam MC_HOT = MOD_PORTS * CLASSES;
  localparam OMSET_DEPTH = IM_CLASS_SHARE + 1;
  localparam OMSET_PTR_W = $clog2(OMSET_DEPTH);
  localparam integer OMSET_LAST_INT = OMSET_DEPTH - 1;
  localparam [OMSET_PTR_W-1:0] OMSET_LAST = OMSET_LAST_INT[OMSET_PTR_W-1:0];
  localparam integer UC_INT = UC_QUEUES;
  localparam [QUEUE_W-1:0] UC_BASE = UC_INT[QUEUE_W-1:0];

  // return decode, one-hot per entry over (input, port in the output module, class)
  wire [ENTRIES*UC_HOT-1:0] uc_hot;
  wire [ENTRIES*MC_HOT-1:0] mc_hot;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      localparam integer OM = e % MODULES;
      wire [RET_CI_W-1:0] payload = ret_payload[e*RET_CI_W+:RET_CI_W];
      wire mc = payload[RET_CI_MC_BIT];
      wire [CLASS_W-1:0] cls = payload[RET_CI_CLASS_LSB+:CLASS_W];
      wire [IN_W-1:0] src = payload[RET_CI_SRC_IN_LSB+:IN_W];
      localparam integer BASE_INT = OM * MOD_PORTS;
      localparam [RET_CI_MC_BIT-1:0] BASE = BASE_INT[RET_CI_MC_BIT-1:0];
      wire [RET_CI_MC_BIT-1:0] port = payload[RET_CI_DEST_LSB+:RET_CI_MC_BIT] - BASE;
      wire [31:0] uc_shift = ({{(32 - IN_W) {1'b0}}, src} * MOD_PORTS
          + {{(32 - RET_CI_MC_BIT) {1'b0}}, port}) * CLASSES + {{(32 - CLASS_W) {1'b0}}, cls};
      wire [31:0] mc_shift = {{(32 - IN_W) {1'b0}}, src} * CLASSES + {{(32 - CLASS_W) {1'b0}}, cls};
      wire [UC_HOT-1:0] one_uc = {{(UC_HOT - 1) {1'b0}}, 1'b1};
      wire [MC_HOT-1:0] one_mc = {{(MC_HOT - 1) {1'b0}}, 1'b1};
      assign uc_hot[e*UC_HOT+:UC_HOT] = (ret_vld[e] && !mc) ? one_uc << uc_shift : {UC_HOT{1'b0}};
      assign mc_hot[e*MC_HOT+:MC_HOT] = (ret_vld[e] && mc) ? one_mc << mc_shift : {MC_HOT{1'b0}};
    end
  endgenerate

  // returns per queue: at most one per slot for a unicast queue, one per copy for multicast
  reg [MOD_PORTS*UC_QUEUES-1:0] uc_ret;
  reg [MOD_PORTS*CLASSES*INFLIGHT_W-1:0] mc_ret;
  integer rk;
  integer ro;
  integer ra;
  integer ri;

  always @* begin
    uc_ret = {MOD_PORTS * UC_QUEUES{1'b0}};
    mc_ret = {MOD_PORTS * CLASSES * INFLIGHT_W{1'b0}};
    for (rk = 0; rk < CENTERS; rk = rk + 1) begin
      for (ro = 0; ro < MODULES; ro = ro + 1) begin
        for (ra = 0; ra < MOD_PORTS; ra = ra + 1) begin
          uc_ret[ra*UC_QUEUES+ro*MOD_PORTS*CLASSES+:MOD_PORTS*CLASSES] =
              uc_ret[ra*UC_QUEUES+ro*MOD_PORTS*CLASSES+:MOD_PORTS*CLASSES]
              | uc_hot[(rk*MODULES+ro)*UC_HOT+ra*MOD_PORTS*CLASSES+:MOD_PORTS*CLASSES];
        end
        for (ri = 0; ri < MC_HOT; ri = ri + 1) begin
          mc_ret[ri*INFLIGHT_W+:INFLIGHT_W] = mc_ret[ri*INFLIGHT_W+:INFLIGHT_W]
              + {{(INFLIGHT_W - 1) {1'b0}}, mc_hot[(rk*MODULES+ro)*MC_HOT+ri]};
        end
      end
    end
  end

  wire [MOD_PORTS*QUEUES-1:0] fault;

  genvar a;
  genvar q;
  genvar j;
  generate
    for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_bank
      wire [QUEUE_W-1:0] eq = enq_queue[a*QUEUE_W+:QUEUE_W];
      wire [QUEUE_W-1:0] tq = take_queue[a*QUEUE_W+:QUEUE_W];
      wire [QUEUE_W-1:0] hq = hold_queue[a*QUEUE_W+:QUEUE_W];
      wire [CM_W-1:0] tl = take_link[a*CM_W+:CM_W];
      wire [INFLIGHT_W-1:0] copies;

      // member modules of the head cell and of the cell after it, per multicast queue
      genvar p;
      wire [CLASSES*MODULES-1:0] heads;
      wire [CLASSES*MODULES-1:0] take_heads;
      wire [CLASSES*MODULES-1:0] seconds;
      for (p = 0; p < CLASSES; p = p + 1) begin : g_omset
        localparam integer MC_INT = UC_QUEUES + p;
        localparam [QUEUE_W-1:0] MC_QUEUE = MC_INT[QUEUE_W-1:0];
        reg [MODULES-1:0] set_reg[0:OMSET_DEPTH-1];
        reg [OMSET_PTR_W-1:0] wr_ptr_reg;
        reg [OMSET_PTR_W-1:0] rd_ptr_reg;
        reg [OMSET_PTR_W-1:0] after_ptr_reg;
        wire push = enq_vld[a] && eq == MC_QUEUE;
        wire pop = take_vld[a] && tq == MC_QUEUE;

        always @(posedge clk) begin
          if (rst) begin
            wr_ptr_reg <= {OMSET_PTR_W{1'b0}};
            rd_ptr_reg <= {OMSET_PTR_W{1'b0}};
            after_ptr_reg <= {{(OMSET_PTR_W - 1) {1'b0}}, 1'b1};
          end else begin
            if (push) wr_ptr_reg <= omset_wrap(wr_ptr_reg);
            if (pop) begin
              rd_ptr_reg <= after_ptr_reg;
              after_ptr_reg <= omset_wrap(after_ptr_reg);
            end
          end
        end

        always @(posedge clk) begin
          if (push) set_reg[wr_ptr_reg] <= enq_omset[a*MODULES+:MODULES];
        end

        assign heads[p*MODULES+:MODULES]   = set_reg[rd_ptr_reg];
        assign seconds[p*MODULES+:MODULES] = set_reg[after_ptr_reg];
        assign take_heads[p*MODULES+:MODULES] = (tq == MC_QUEUE) ? heads[p*MODULES+:MODULES] : {MODULES{1'b0}};
      end
      assign mc_omset[a*CLASSES*MODULES+:CLASSES*MODULES] = heads;
      assign mc_after[a*CLASSES*MODULES+:CLASSES*MODULES] = seconds;

      // Match the taken queue against each multicast queue. The low bits of
      // its number give the class only when the unicast queue count is a
      // multiple of 2**CLASS_W, which three classes break.
      assign copies = (tq >= UC_BASE) ? module_count(or_classes(take_heads)) : 1;

      // status of this bank, gathered before it joins the others
      wire [QUEUES-1:0] nonempty;
      wire [QUEUES-1:0] two;
      wire [QUEUES-1:0] free;
      wire [QUEUES-1:0] held;
      wire [QUEUES-1:0] avoid;
      wire [QUEUES*CENTERS-1:0] pin;

      for (q = 0; q < QUEUES; q = q + 1) begin : g_queue
        localparam integer CLS = q % CLASSES;
        localparam MC = (q >= UC_QUEUES);
        localparam integer IDX = a * QUEUES + q;

        reg [COUNT_W-1:0] count_reg;
        reg [COUNT_W-1:0] count_next;
        reg [INFLIGHT_W-1:0] inflight_reg;
        reg [INFLIGHT_W-1:0] inflight_next;
        reg [CM_W-1:0] pin_reg;
        reg held_reg;
        reg avoid_reg;
        wire [INFLIGHT_W-1:0] returned;
        wire enq = enq_vld[a] && eq == q;
        wire take = take_vld[a] && tq == q;
        wire spared;
        wire hold = hold_vld[a] && hq == q && !spared;

        if (MC) begin : g_mc_ret
          assign returned = mc_ret[(a*CLASSES+CLS)*INFLIGHT_W+:INFLIGHT_W];
        end else begin : g_uc_ret
          assign returned = {{(INFLIGHT_W - 1) {1'b0}}, uc_ret[a*UC_QUEUES+q]};
        end

        always @* begin
          count_next = count_reg + enq - take;
          inflight_next = inflight_reg + (take ? copies : {INFLIGHT_W{1'b0}}) - returned;
        end

        assign fault[IDX] = (enq && !take && count_reg == COUNT_MAX)
            || (take && !enq && count_reg == 0)
            || (inflight_reg + (take ? copies : {INFLIGHT_W{1'b0}}) < returned)
            || (take && inflight_reg != 0 && pin_reg != tl);

        // The count toward a module under repair may stay too high, so a
        // queue pinned to it is never held and waits for no return.
        assign spared = repair[pin_reg];

        always @(posedge clk) begin
          if (rst) begin
            count_reg <= {COUNT_W{1'b0}};
            inflight_reg <= {INFLIGHT_W{1'b0}};
            pin_reg <= {CM_W{1'b0}};
            held_reg <= 1'b0;
            avoid_reg <= 1'b0;
          end else begin
            count_reg <= count_next;
            // Resynchronization of the pinned module. A free queue keeps its old
            // pin and may be granted to another module in the same cycle.
            if (resync[pin_reg] && inflight_reg != 0) inflight_reg <= {INFLIGHT_W{1'b0}};
            else inflight_reg <= inflight_next;
            if (take) pin_reg <= tl;
            held_reg <= (held_reg || hold) && inflight_next != 0 && !resync[pin_reg] && !spared;
            // a grant read ahead before the hold may still use the old
            // module, so only a move clears the mark
            if (take && tl != pin_reg) avoid_reg <= 1'b0;
            else if (hold) avoid_reg <= 1'b1;
          end
        end

        assign nonempty[q] = count_reg != 0;
        assign two[q] = count_reg > 1;
        assign free[q] = inflight_reg == 0;
        assign held[q] = held_reg;
        assign avoid[q] = avoid_reg;
        for (j = 0; j < CENTERS; j = j + 1) begin : g_pin
          assign pin[q*CENTERS+j] = pin_reg == j;
        end

      end

      assign q_nonempty[a*QUEUES+:QUEUES] = nonempty;
      assign q_two[a*QUEUES+:QUEUES] = two;
      assign q_free[a*QUEUES+:QUEUES] = free;
      assign q_held[a*QUEUES+:QUEUES] = held;
      assign q_avoid[a*QUEUES+:QUEUES] = avoid;
      assign q_pin[a*QUEUES*CENTERS+:QUEUES*CENTERS] = pin;
    end
  endgenerate

  assign fatal = |fault;

  function automatic [MODULES-1:0] or_classes;
    input [CLASSES*MODULES-1:0] sets;
    integer i;
    begin
      or_classes = {MODULES{1'b0}};
      for (i = 0; i < CLASSES; i = i + 1) or_classes = or_classes | sets[i*MODULES+:MODULES];
    end
  endfunction

  function automatic [OMSET_PTR_W-1:0] omset_wrap;
    input [OMSET_PTR_W-1:0] ptr;
    begin
      omset_wrap = (ptr == OMSET_LAST) ? {OMSET_PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  function automatic [INFLIGHT_W-1:0] module_count;
    input [MODULES-1:0] bits;
    integer i;
    begin
      module_count = {INFLIGHT_W{1'b0}};
      for (i = 0; i < MODULES; i = i + 1) module_count = module_count + bits[i];
    end
  endfunction

endmodule
