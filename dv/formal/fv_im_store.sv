module fv_im_store #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS = 2,
    parameter int MODULES = 2,
    parameter int CLASSES = 2
) (
    input logic clk,
    input logic admit_vld,
    input logic [$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] admit_queue,
    input logic cell_vld,
    input logic cell_keep,
    input logic gnt_vld,
    input logic [$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] gnt_queue,
    input logic watch_start
);

  `include "flo_defs.vh"

  localparam int COUNT_W = $clog2(IM_DEPTH + 1);
  localparam int PENDING_DEPTH = 4;

  logic rst = 1'b1;
  logic phase;
  always_ff @(posedge clk) begin
    rst <= 1'b0;
    phase <= rst ? PHASE_WRITE : !phase;
  end

  logic rel_vld;
  logic [QUEUE_W-1:0] rel_queue;
  logic enq_vld;
  logic [QUEUE_W-1:0] enq_queue;
  logic [MODULES-1:0] enq_omset;
  logic out_vld;
  logic [QUEUE_W-1:0] out_queue;
  logic [CELL_CODE_BITS-1:0] out_cell;
  logic [CTL_CODE_BITS-1:0] out_ctl;
  logic ctl_double;
  logic range_err;

  flo_im_store #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_store (
      .clk        (clk),
      .rst        (rst),
      .phase      (phase),
      .admit_vld  (admit_vld),
      .admit_queue(admit_queue),
      .cell_vld   (cell_vld),
      .cell_keep  (cell_keep),
      .cell_data  ('0),
      .cell_ctl   ('0),
      .rel_vld    (rel_vld),
      .rel_queue  (rel_queue),
      .enq_vld    (enq_vld),
      .enq_queue  (enq_queue),
      .enq_omset  (enq_omset),
      .gnt_vld    (gnt_vld),
      .gnt_queue  (gnt_queue),
      .out_vld    (out_vld),
      .out_queue  (out_queue),
      .out_cell   (out_cell),
      .out_ctl    (out_ctl),
      .ctl_double (ctl_double),
      .range_err  (range_err)
  );

  // cells stored and cells not yet granted, per queue
  logic [QUEUES-1:0][COUNT_W-1:0] stored;
  logic [QUEUES-1:0][COUNT_W-1:0] waiting;
  logic [COUNT_W-1:0] total;
  logic [2:0] pending;
  wire do_write = u_store.enq;
  wire [QUEUE_W-1:0] write_queue = u_store.pend_queue;
  wire [IM_ADDR_W-1:0] write_addr = u_store.alloc_addr;
  wire do_read = u_store.free_push;
  wire [QUEUE_W-1:0] read_queue = u_store.rd_queue_reg;
  wire [IM_ADDR_W-1:0] read_addr = u_store.rd_addr_reg;

  always_comb begin
    total = '0;
    for (int q = 0; q < QUEUES; q++) total += stored[q];
  end

  always_ff @(posedge clk) begin
    if (rst) pending <= '0;
    else pending <= pending + admit_vld - cell_vld;
    for (int q = 0; q < QUEUES; q++) begin
      if (rst) begin
        stored[q]  <= '0;
        waiting[q] <= '0;
      end else begin
        stored[q] <= stored[q] + (do_write && write_queue == q) - (do_read && read_queue == q);
        waiting[q] <= waiting[q] + (do_write && write_queue == q)
            - (gnt_vld && phase == PHASE_WRITE && gnt_queue == q);
      end
    end
  end

  // admission keeps a cell's queue ahead of it and a free address for it,
  // and the dispatcher grants only cells not yet granted
  always_comb begin
    if (rst) assume (!admit_vld && !cell_vld && !gnt_vld);
    if (admit_vld) assume (admit_queue < QUEUES && (pending < PENDING_DEPTH || cell_vld));
    if (cell_vld) assume (phase == PHASE_WRITE && pending != 0);
    if (cell_vld && cell_keep) assume (total < IM_DEPTH);
    if (gnt_vld) assume (phase == PHASE_WRITE && gnt_queue < QUEUES && waiting[gnt_queue] != 0);
  end

  // one watched cell, known by its address, with the cells ahead of it counted
  logic watching;
  logic done;
  logic [QUEUE_W-1:0] watch_queue;
  logic [IM_ADDR_W-1:0] watch_addr;
  logic [COUNT_W-1:0] ahead;
  wire watch_fire = watch_start && do_write && !watching && !done && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      watching <= 1'b0;
      done <= 1'b0;
      ahead <= '0;
    end else if (watch_fire) begin
      watching <= 1'b1;
      watch_queue <= write_queue;
      watch_addr <= write_addr;
      ahead <= stored[write_queue];
    end else if (watching && do_read && read_queue == watch_queue) begin
      if (ahead == 0) begin
        watching <= 1'b0;
        done <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end else if (done && do_write && write_addr == watch_addr) begin
      done <= 1'b0;
    end
  end

  // the watched cell leaves its queue after every earlier cell and before any
  // later one, its address is not reused while it waits, and it is read once
  always_comb begin
    if (!rst) begin
      a_no_range_err : assert (!range_err);
      a_release : assert (rel_vld == ((cell_vld && !cell_keep) || do_read));
      if (watching && do_read && read_queue == watch_queue) begin
        a_in_order : assert ((read_addr == watch_addr) == (ahead == 0));
      end
      if (watching) begin
        a_not_lost : assert (stored[watch_queue] > ahead);
        a_not_overwritten : assert (!(do_write && write_addr == watch_addr));
        a_live : assert (u_store.live_reg[watch_queue]);
      end
      if (done) a_read_once : assert (!(do_read && read_addr == watch_addr));
    end
  end

endmodule
