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

  localparam int COUNT_W = $clog2(IM_DEPTH + 1);

  // addresses of the stored cells of each queue, oldest first, and the
  // recycled addresses in the order they were freed
  int cells[QUEUES][$];
  int freed[$];
  logic [IM_DEPTH-1:0] in_use;
  logic reuse;
  logic out_of_order;
  logic lists_bad;
  logic free_bad;
  logic links_bad;

  // list and free-list registers against the stored cells, the twins of the
  // induction invariants of the proof, checked before this cycle's update
  // only queues whose registers changed at the last edge, or that finish a
  // dequeue now, are compared, to keep full-size runs fast
  int changed[$];

  function automatic logic lists_ok();
    automatic logic finishing;
    automatic int todo[$] = changed;
    lists_ok = 1'b1;
    if (flo_im_store.done_vld_reg) todo.push_back(flo_im_store.done_queue_reg);
    foreach (todo[i]) begin
      automatic int q = todo[i];
      automatic int size = cells[q].size();
      finishing = flo_im_store.done_vld_reg && (flo_im_store.done_queue_reg == q);
      if (flo_im_store.live_reg[q] != (size != 0 || (finishing && flo_im_store.done_last_reg)))
        lists_ok = 1'b0;
      if (size != 0 && !finishing && flo_im_store.head_reg[q] != cells[q][0]) lists_ok = 1'b0;
      if (size != 0 && flo_im_store.tail_reg[q] != cells[q][size-1]) lists_ok = 1'b0;
    end
    if (flo_im_store.rd_vld_reg) begin
      automatic int q = flo_im_store.rd_queue_reg;
      if (cells[q].size() == 0 || flo_im_store.rd_addr_reg != cells[q][0]) lists_ok = 1'b0;
    end
    if (flo_im_store.done_vld_reg) begin
      automatic int q = flo_im_store.done_queue_reg;
      if (flo_im_store.done_last_reg != (cells[q].size() == 0)) lists_ok = 1'b0;
      if (cells[q].size() != 0 && flo_im_store.next_rdata != cells[q][0]) lists_ok = 1'b0;
    end
  endfunction

  function automatic logic free_ok();
    automatic int free_count = flo_im_store.free_count_reg;
    free_ok = (free_count == freed.size()) &&
        ($countones(in_use) + free_count + IM_DEPTH - flo_im_store.fresh_reg == IM_DEPTH);
    if (flo_im_store.write_cycle && free_count != 0
        && !(flo_im_store.done_vld_reg && free_count == 1)
        && flo_im_store.free_rdata != freed[0]) begin
      free_ok = 1'b0;
    end
    if ((in_use >> flo_im_store.fresh_reg) != '0) free_ok = 1'b0;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (cells[q]) cells[q].delete();
      freed.delete();
      changed.delete();
      in_use <= '0;
      reuse <= 1'b0;
      out_of_order <= 1'b0;
      lists_bad <= 1'b0;
      free_bad <= 1'b0;
      links_bad <= 1'b0;
    end else begin
      automatic logic [IM_DEPTH-1:0] used = in_use;
      if (!lists_ok()) lists_bad <= 1'b1;
      if (!free_ok()) free_bad <= 1'b1;
      changed.delete();
      if (flo_im_store.enq) changed.push_back(flo_im_store.pend_queue);
      if (flo_im_store.done_vld_reg) changed.push_back(flo_im_store.done_queue_reg);
      if (flo_im_store.free_push) begin
        automatic int q = flo_im_store.rd_queue_reg;
        automatic int addr = flo_im_store.rd_addr_reg;
        if (cells[q].size() == 0 || cells[q][0] != addr || !used[addr]) out_of_order <= 1'b1;
        if (cells[q].size() != 0) void'(cells[q].pop_front());
        used[addr] = 1'b0;
        freed.push_back(addr);
      end
      // a link is written only at an enqueue behind a stored cell, from the
      // newest cell to the new one
      if (flo_im_store.next_ram.wr_en) begin
        automatic int q = flo_im_store.pend_queue;
        automatic int size = cells[q].size();
        if (!flo_im_store.enq || size == 0 || flo_im_store.next_ram.wr_addr != cells[q][size-1]
            || flo_im_store.next_ram.wr_data != flo_im_store.alloc_addr)
          links_bad <= 1'b1;
      end else if (flo_im_store.enq && cells[flo_im_store.pend_queue].size() != 0) begin
        links_bad <= 1'b1;
      end
      if (flo_im_store.enq) begin
        automatic int addr = flo_im_store.alloc_addr;
        if (used[addr]) reuse <= 1'b1;
        cells[flo_im_store.pend_queue].push_back(addr);
        used[addr] = 1'b1;
        if (!flo_im_store.use_fresh && freed.size() != 0) void'(freed.pop_front());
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

  a_lists :
  assert property (@(posedge clk) disable iff (rst) !lists_bad);

  a_free_list :
  assert property (@(posedge clk) disable iff (rst) !free_bad);

  a_links :
  assert property (@(posedge clk) disable iff (rst) !links_bad);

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
