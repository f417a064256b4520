module flo_cm_bank_inv #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic clk,
    input logic rst
);

  `include "flo_defs.vh"

  localparam int LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam int COUNT_W = $clog2(CM_DEPTH + 1);

  // addresses of the stored cells of each location, oldest first, and the
  // recycled addresses in the order they were freed
  int cells[LOCS][$];
  int freed[$];
  logic [CM_DEPTH-1:0] in_use;
  logic reuse;
  logic out_of_order;
  logic lists_bad;
  logic free_bad;
  logic links_bad;

  // list and free-list registers against the stored cells, the twins of the
  // induction invariants of the proof, checked before this cycle's update
  function automatic logic lists_ok();
    lists_ok = 1'b1;
    for (int l = 0; l < LOCS; l++) begin
      automatic int size = cells[l].size();
      automatic int picked = flo_cm_bank.rd_vld_reg && (flo_cm_bank.rd_loc_reg == l);
      if (flo_cm_bank.empty_reg[l] != (size == 0)) lists_ok = 1'b0;
      if (flo_cm_bank.wait_reg[l*COUNT_W+:COUNT_W] != size - picked) lists_ok = 1'b0;
      if (size != 0) begin
        if (flo_cm_bank.head_reg[l*CM_ADDR_W+:CM_ADDR_W] != cells[l][0]) lists_ok = 1'b0;
        if (flo_cm_bank.tail_reg[l*CM_ADDR_W+:CM_ADDR_W] != cells[l][size-1]) lists_ok = 1'b0;
      end
    end
    if (flo_cm_bank.rd_vld_reg) begin
      automatic int l = flo_cm_bank.rd_loc_reg;
      if (cells[l].size() == 0 || flo_cm_bank.rd_addr_reg != cells[l][0]) lists_ok = 1'b0;
      else if (cells[l].size() > 1 && flo_cm_bank.successor[CM_ADDR_W-1:0] != cells[l][1])
        lists_ok = 1'b0;
    end
  endfunction

  function automatic logic free_ok();
    free_ok = (flo_cm_bank.free_fifo.count_reg == freed.size()) &&
        ($countones(in_use) + freed.size() + CM_DEPTH - flo_cm_bank.fresh_reg == CM_DEPTH);
    if (freed.size() != 0 && flo_cm_bank.free_head != freed[0]) free_ok = 1'b0;
    if ((in_use >> flo_cm_bank.fresh_reg) != '0) free_ok = 1'b0;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (cells[l]) cells[l].delete();
      freed.delete();
      in_use <= '0;
      reuse <= 1'b0;
      out_of_order <= 1'b0;
      lists_bad <= 1'b0;
      free_bad <= 1'b0;
      links_bad <= 1'b0;
    end else begin
      automatic logic [CM_DEPTH-1:0] used = in_use;
      if (!lists_ok()) lists_bad <= 1'b1;
      if (!free_ok()) free_bad <= 1'b1;
      if (flo_cm_bank.do_read) begin
        automatic int l = flo_cm_bank.rd_loc_reg;
        automatic int addr = flo_cm_bank.rd_addr_reg;
        if (cells[l].size() == 0 || cells[l][0] != addr) out_of_order <= 1'b1;
        if (cells[l].size() != 0) void'(cells[l].pop_front());
        used[addr] = 1'b0;
        freed.push_back(addr);
      end
      // a link is written only at an enqueue behind a stored cell, from the
      // newest cell to the new one
      if (flo_cm_bank.next_ram.wr_en) begin
        automatic int l = flo_cm_bank.wr_loc;
        automatic int size = cells[l].size();
        if (!flo_cm_bank.do_write || size == 0 || flo_cm_bank.next_ram.wr_addr != cells[l][size-1]
            || flo_cm_bank.next_ram.wr_data[CM_ADDR_W-1:0] != flo_cm_bank.alloc_addr)
          links_bad <= 1'b1;
      end else if (flo_cm_bank.do_write && cells[flo_cm_bank.wr_loc].size() != 0) begin
        links_bad <= 1'b1;
      end
      if (flo_cm_bank.do_write) begin
        automatic int addr = flo_cm_bank.alloc_addr;
        if (used[addr]) reuse <= 1'b1;
        cells[flo_cm_bank.wr_loc].push_back(addr);
        used[addr] = 1'b1;
        if (!flo_cm_bank.fresh_left && freed.size() != 0) void'(freed.pop_front());
      end
      in_use <= used;
    end
  end

  // every cell leaves its location once, oldest first, and its address is
  // not handed out while it is stored
  a_location_order :
  assert property (@(posedge clk) disable iff (rst) !out_of_order);

  a_no_reuse :
  assert property (@(posedge clk) disable iff (rst) !reuse);

  a_lists :
  assert property (@(posedge clk) disable iff (rst) !lists_bad);

  a_free_list :
  assert property (@(posedge clk) disable iff (rst) !free_bad);

  a_links :
  assert property (@(posedge clk) disable iff (rst) !links_bad);

endmodule

bind flo_cm_bank flo_cm_bank_inv #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_cm_bank_inv (
    .clk(clk),
    .rst(rst)
);
