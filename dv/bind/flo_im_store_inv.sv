module flo_im_store_inv #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic clk,
    input logic rst
);

  `include "flo_defs.vh"

  // addresses of the stored cells of each queue, oldest first
  int cells[QUEUES][$];
  logic [IM_DEPTH-1:0] in_use;
  logic reuse;
  logic out_of_order;

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (cells[q]) cells[q].delete();
      in_use <= '0;
      reuse <= 1'b0;
      out_of_order <= 1'b0;
    end else begin
      automatic logic [IM_DEPTH-1:0] used = in_use;
      if (flo_im_store.free_push) begin
        automatic int q = flo_im_store.rd_queue_reg;
        automatic int addr = flo_im_store.rd_addr_reg;
        if (cells[q].size() == 0 || cells[q][0] != addr || !used[addr]) out_of_order <= 1'b1;
        if (cells[q].size() != 0) void'(cells[q].pop_front());
        used[addr] = 1'b0;
      end
      if (flo_im_store.enq) begin
        automatic int addr = flo_im_store.alloc_addr;
        if (used[addr]) reuse <= 1'b1;
        cells[flo_im_store.pend_queue].push_back(addr);
        used[addr] = 1'b1;
      end
      in_use <= used;
    end
  end

  // every cell is read once, oldest first within its queue, and its address
  // is not handed out while it is stored
  a_queue_order :
  assert property (@(posedge clk) disable iff (rst) !out_of_order);

  a_no_reuse :
  assert property (@(posedge clk) disable iff (rst) !reuse);

  a_release :
  assert property (@(posedge clk) disable iff (rst)
      flo_im_store.rel_vld == ((flo_im_store.cell_vld && !flo_im_store.cell_keep)
      || flo_im_store.free_push));

endmodule

bind flo_im_store flo_im_store_inv #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_im_store_inv (
    .clk(clk),
    .rst(rst)
);
