module flo_cm_bank_chk #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    clk,
    rst,
    read_cycle,
    wr_vld,
    sel_vld,
    sel_loc,
    do_write,
    do_read,
    wait_reg,
    empty_reg,
    fresh_reg,
    free_count,
    overflow
);

  `include "flo_defs.vh"

  localparam int LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam int LOC_W = (LOCS > 1) ? $clog2(LOCS) : 1;
  localparam int COUNT_W = $clog2(CM_DEPTH + 1);

  input logic clk;
  input logic rst;
  input logic read_cycle;
  input logic wr_vld;
  input logic sel_vld;
  input logic [LOC_W-1:0] sel_loc;
  input logic do_write;
  input logic do_read;
  input logic [LOCS*COUNT_W-1:0] wait_reg;
  input logic [LOCS-1:0] empty_reg;
  input logic [COUNT_W-1:0] fresh_reg;
  input logic [COUNT_W-1:0] free_count;
  input logic overflow;

  // cells held, counted from the bank's own writes and reads
  int stored;
  always_ff @(posedge clk) begin
    if (rst) stored <= 0;
    else stored <= stored + int'(do_write) - int'(do_read);
  end

  int waiting;
  always_comb begin
    waiting = 0;
    for (int loc = 0; loc < LOCS; loc++) waiting += int'(wait_reg[loc*COUNT_W+:COUNT_W]);
  end

  a_occupancy_plus_free :
  assert property (@(posedge clk) disable iff (rst)
      stored + (CM_DEPTH - int'(fresh_reg)) + int'(free_count) == CM_DEPTH);

  a_waiting_stored :
  assert property (@(posedge clk) disable iff (rst) waiting <= stored);

  a_write_in_write_cycle :
  assert property (@(posedge clk) disable iff (rst) wr_vld |-> !read_cycle);

  a_pick_in_write_cycle :
  assert property (@(posedge clk) disable iff (rst) sel_vld |-> !read_cycle);

  a_read_in_read_cycle :
  assert property (@(posedge clk) disable iff (rst) do_read |-> read_cycle);

  a_no_read_of_empty :
  assert property (@(posedge clk) disable iff (rst)
      sel_vld |-> wait_reg[sel_loc*COUNT_W+:COUNT_W] != 0 && !empty_reg[sel_loc]);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) !overflow);

  for (genvar loc = 0; loc < LOCS; loc++) begin : g_loc
    a_empty_not_waiting :
    assert property (@(posedge clk) disable iff (rst)
        empty_reg[loc] |-> wait_reg[loc*COUNT_W+:COUNT_W] == 0);
  end

endmodule

bind flo_cm_bank flo_cm_bank_chk #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_cm_bank_chk (
    .clk       (clk),
    .rst       (rst),
    .read_cycle(read_cycle),
    .wr_vld    (wr_vld),
    .sel_vld   (sel_vld),
    .sel_loc   (sel_loc),
    .do_write  (do_write),
    .do_read   (do_read),
    .wait_reg  (wait_reg),
    .empty_reg (empty_reg),
    .fresh_reg (fresh_reg),
    .free_count(free_count),
    .overflow  (overflow)
);
