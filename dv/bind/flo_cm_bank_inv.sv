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

  // addresses of the stored cells of each location, oldest first
  int cells[LOCS][$];
  logic [CM_DEPTH-1:0] in_use;
  logic reuse;
  logic out_of_order;

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (cells[l]) cells[l].delete();
      in_use <= '0;
      reuse <= 1'b0;
      out_of_order <= 1'b0;
    end else begin
      automatic logic [CM_DEPTH-1:0] used = in_use;
      if (flo_cm_bank.do_read) begin
        automatic int l = flo_cm_bank.rd_loc_reg;
        automatic int addr = flo_cm_bank.rd_addr_reg;
        if (cells[l].size() == 0 || cells[l][0] != addr) out_of_order <= 1'b1;
        if (cells[l].size() != 0) void'(cells[l].pop_front());
        used[addr] = 1'b0;
      end
      if (flo_cm_bank.do_write) begin
        automatic int addr = flo_cm_bank.alloc_addr;
        if (used[addr]) reuse <= 1'b1;
        cells[flo_cm_bank.wr_loc].push_back(addr);
        used[addr] = 1'b1;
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
