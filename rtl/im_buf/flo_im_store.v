module flo_im_store (
    clk,
    rst,
    phase,
    admit_vld,
    admit_queue,
    cell_vld,
    cell_keep,
    cell_data,
    cell_ctl,
    rel_vld,
    rel_queue,
    enq_vld,
    enq_queue,
    enq_omset,
    gnt_vld,
    gnt_queue,
    out_vld,
    out_queue,
    out_cell,
    out_ctl,
    ctl_double,
    range_err
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;

  `include "flo_defs.vh"

  localparam PENDING_DEPTH = 4;
  localparam FRESH_W = IM_ADDR_W + 1;
  localparam integer DEPTH_INT = IM_DEPTH;
  localparam integer LAST_INT = IM_DEPTH - 1;
  localparam integer UC_INT = UC_QUEUES;
  localparam [FRESH_W-1:0] FRESH_END = DEPTH_INT[FRESH_W-1:0];
  localparam [IM_ADDR_W-1:0] LAST_ADDR = LAST_INT[IM_ADDR_W-1:0];
  localparam [QUEUE_W-1:0] FIRST_MC = UC_INT[QUEUE_W-1:0];
  localparam RAM_W = CELL_CODE_BITS + CTL_CODE_BITS;

  input clk;
  input rst;
  input phase;
  input admit_vld;
  input [QUEUE_W-1:0] admit_queue;
  input cell_vld;
  input cell_keep;
  input [CELL_CODE_BITS-1:0] cell_data;
  input [CTL_CODE_BITS-1:0] cell_ctl;
  output rel_vld;
  output [QUEUE_W-1:0] rel_queue;
  output enq_vld;
  output [QUEUE_W-1:0] enq_queue;
  output [MODULES-1:0] enq_omset;
  input gnt_vld;
  input [QUEUE_W-1:0] gnt_queue;
  output out_vld;
  output [QUEUE_W-1:0] out_queue;
  output [CELL_CODE_BITS-1:0] out_cell;
  output [CTL_CODE_BITS-1:0] out_ctl;
  output ctl_double;
  output range_err;

  wire                               write_cycle;
  wire                               read_cycle;

  // pending admissions
  wire [                QUEUE_W-1:0] pend_queue;
  wire                               pend_empty;
  wire                               pend_full;
  // the count is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(PENDING_DEPTH+1)-1:0] pend_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                               cell_pop;
  wire                               enq;

  // free addresses
  reg  [                FRESH_W-1:0] fresh_reg;
  reg  [              IM_ADDR_W-1:0] free_wr_ptr_reg;
  reg  [              IM_ADDR_W-1:0] free_rd_ptr_reg;
  reg  [                FRESH_W-1:0] free_count_reg;
  wire [              IM_ADDR_W-1:0] free_rdata;
  wire                               use_fresh;
  wire [              IM_ADDR_W-1:0] alloc_addr;
  wire                               free_push;
  wire                               no_address;

  // queue lists
  reg  [              IM_ADDR_W-1:0] head_reg        [0:QUEUES-1];
  reg  [              IM_ADDR_W-1:0] tail_reg        [0:QUEUES-1];
  reg  [                 QUEUES-1:0] live_reg;
  wire [              IM_ADDR_W-1:0] next_rdata;
  wire                               enq_live;
  wire                               grant_bypass;
  wire [              IM_ADDR_W-1:0] grant_head;

  // read pipeline
  reg                                rd_vld_reg;
  reg  [                QUEUE_W-1:0] rd_queue_reg;
  reg  [              IM_ADDR_W-1:0] rd_addr_reg;
  reg                                done_vld_reg;
  reg  [                QUEUE_W-1:0] done_queue_reg;
  reg                                done_last_reg;
  reg  [                 QUEUES-1:0] done_hit_reg;

  // enqueue report
  reg                                enq_vld_reg;
  reg  [                QUEUE_W-1:0] enq_queue_reg;
  reg  [                MODULES-1:0] enq_omset_reg;
  reg                                ctl_double_reg;
  reg                                range_err_reg;
  // map bits above PORTS are zero below the full port count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              WORD_BITS-1:0] map_word;
  /* verilator lint_on UNUSEDSIGNAL */
  // a corrected error in the arriving map changes nothing here
  /* verilator lint_off UNUSEDSIGNAL */
  wire                               map_single;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                               map_double;
  wire [                MODULES-1:0] omset;

  wire [                  RAM_W-1:0] ram_rdata;

  assign write_cycle = phase == PHASE_WRITE;
  assign read_cycle  = phase == PHASE_READ;

  flo_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(PENDING_DEPTH)
  ) pending (
      .clk      (clk),
      .rst      (rst),
      .push     (admit_vld),
      .push_data(admit_queue),
      .pop      (cell_pop),
      .pop_data (pend_queue),
      .empty    (pend_empty),
      .full     (pend_full),
      .count    (pend_count)
  );

  assign cell_pop = cell_vld;
  assign enq = cell_vld && cell_keep;

  // release on dequeue or on a discarded cell
  assign rel_vld = (cell_vld && !cell_keep) || (read_cycle && rd_vld_reg);
  assign rel_queue = (read_cycle && rd_vld_reg) ? rd_queue_reg : pend_queue;

  // Never-used addresses are handed out first. The recycled list is read in
  // every read cycle without a bypass, because a push into an empty list means
  // every address held a cell and no admitted cell can be waiting for one in
  // the next cycle.
  assign use_fresh = fresh_reg != FRESH_END;
  assign alloc_addr = use_fresh ? fresh_reg[IM_ADDR_W-1:0] : free_rdata;
  assign free_push = read_cycle && rd_vld_reg;
  assign no_address = !use_fresh && (free_count_reg == {FRESH_W{1'b0}});

  flo_ram_1r1w #(
      .WIDTH(IM_ADDR_W),
      .DEPTH(IM_DEPTH)
  ) free_ram (
      .clk    (clk),
      .wr_en  (free_push),
      .wr_addr(free_wr_ptr_reg),
      .wr_data(rd_addr_reg),
      .rd_en  (read_cycle),
      .rd_addr(free_rd_ptr_reg),
      .rd_data(free_rdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg <= {FRESH_W{1'b0}};
      free_wr_ptr_reg <= {IM_ADDR_W{1'b0}};
      free_rd_ptr_reg <= {IM_ADDR_W{1'b0}};
      free_count_reg <= {FRESH_W{1'b0}};
    end else begin
      if (enq && use_fresh) begin
        fresh_reg <= fresh_reg + 1'b1;
      end
      if (enq && !use_fresh) begin
        free_rd_ptr_reg <= (free_rd_ptr_reg == LAST_ADDR) ? {IM_ADDR_W{1'b0}} : free_rd_ptr_reg + 1'b1;
      end
      if (free_push) begin
        free_wr_ptr_reg <= (free_wr_ptr_reg == LAST_ADDR) ? {IM_ADDR_W{1'b0}} : free_wr_ptr_reg + 1'b1;
      end
      if (free_push && !(enq && !use_fresh)) begin
        free_count_reg <= free_count_reg + 1'b1;
      end else if (!free_push && enq && !use_fresh) begin
        free_count_reg <= free_count_reg - 1'b1;
      end
    end
  end

  // next pointers
  flo_ram_1r1w #(
      .WIDTH(IM_ADDR_W),
      .DEPTH(IM_DEPTH)
  ) next_ram (
      .clk    (clk),
      .wr_en  (enq && enq_live),
      .wr_addr(tail_reg[pend_queue]),
      .wr_data(alloc_addr),
      .rd_en  (free_push),
      .rd_addr(rd_addr_reg),
      .rd_data(next_rdata)
  );

  // the queue still holds a cell once this cycle's dequeue completes
  assign enq_live = live_reg[pend_queue] && !(done_vld_reg && done_last_reg
      && (done_queue_reg == pend_queue));

  // A grant in the slot after a grant of the same queue takes its head from
  // the pointer just read, because the head register is written this cycle.
  assign grant_bypass = done_vld_reg && (done_queue_reg == gnt_queue);
  assign grant_head = grant_bypass ? next_rdata : head_reg[gnt_queue];

  // list update, write cycles only
  integer i;
  always @(posedge clk) begin
    if (rst) begin
      live_reg <= {QUEUES{1'b0}};
    end else begin
      for (i = 0; i < QUEUES; i = i + 1) begin
        if (enq && (pend_queue == i[QUEUE_W-1:0])) begin
          live_reg[i] <= 1'b1;
        end else if (done_hit_reg[i] && done_last_reg) begin
          live_reg[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < QUEUES; i = i + 1) begin
      if (enq && (pend_queue == i[QUEUE_W-1:0])) begin
        tail_reg[i] <= alloc_addr;
        if (!enq_live) begin
          head_reg[i] <= alloc_addr;
        end else if (done_hit_reg[i]) begin
          head_reg[i] <= next_rdata;
        end
      end else if (done_hit_reg[i] && !done_last_reg) begin
        head_reg[i] <= next_rdata;
      end
    end
  end

  // read pipeline
  always @(posedge clk) begin
    if (rst) begin
      rd_vld_reg <= 1'b0;
      rd_queue_reg <= {QUEUE_W{1'b0}};
      rd_addr_reg <= {IM_ADDR_W{1'b0}};
      done_vld_reg <= 1'b0;
      done_queue_reg <= {QUEUE_W{1'b0}};
      done_last_reg <= 1'b0;
      done_hit_reg <= {QUEUES{1'b0}};
    end else begin
      rd_vld_reg <= write_cycle && gnt_vld;
      if (write_cycle && gnt_vld) begin
        rd_queue_reg <= gnt_queue;
        rd_addr_reg  <= grant_head;
      end

      done_vld_reg <= read_cycle && rd_vld_reg;
      for (i = 0; i < QUEUES; i = i + 1) begin
        done_hit_reg[i] <= read_cycle && rd_vld_reg && (rd_queue_reg == i[QUEUE_W-1:0]);
      end
      if (read_cycle && rd_vld_reg) begin
        done_queue_reg <= rd_queue_reg;
        done_last_reg  <= tail_reg[rd_queue_reg] == rd_addr_reg;
      end
    end
  end

  // cell bank
  flo_ram_sp #(
      .WIDTH(RAM_W),
      .DEPTH(IM_DEPTH)
  ) cell_ram (
      .clk  (clk),
      .en   (enq || free_push),
      .we   (enq),
      .addr (enq ? alloc_addr : rd_addr_reg),
      .wdata({cell_ctl, cell_data}),
      .rdata(ram_rdata)
  );

  // member map of an arriving multicast cell
  flo_secded_dec map_dec (
      .code  (cell_ctl[CODE_BITS+:CODE_BITS]),
      .data  (map_word),
      .single(map_single),
      .double(map_double)
  );

  genvar o;
  generate
    for (o = 0; o < MODULES; o = o + 1) begin : g_omset
      assign omset[o] = |map_word[o*MOD_PORTS+:MOD_PORTS];
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      enq_vld_reg <= 1'b0;
      enq_queue_reg <= {QUEUE_W{1'b0}};
      enq_omset_reg <= {MODULES{1'b0}};
      ctl_double_reg <= 1'b0;
      range_err_reg <= 1'b0;
    end else begin
      enq_vld_reg <= enq;
      if (enq) begin
        enq_queue_reg <= pend_queue;
        enq_omset_reg <= (pend_queue >= FIRST_MC) ? omset : {MODULES{1'b0}};
      end
      ctl_double_reg <= enq && map_double;
      range_err_reg <= (enq && no_address) || (cell_vld && pend_empty)
          || (admit_vld && pend_full && !cell_pop)
          || (write_cycle && gnt_vld && !live_reg[gnt_queue] && !grant_bypass)
          || (write_cycle && gnt_vld && grant_bypass && done_last_reg);
    end
  end

  assign enq_vld = enq_vld_reg;
  assign enq_queue = enq_queue_reg;
  assign enq_omset = enq_omset_reg;
  assign out_vld = done_vld_reg;
  assign out_queue = done_queue_reg;
  assign out_cell = ram_rdata[CELL_CODE_BITS-1:0];
  assign out_ctl = ram_rdata[RAM_W-1:CELL_CODE_BITS];
  assign ctl_double = ctl_double_reg;
  assign range_err = range_err_reg;

endmodule
