module flo_cm_drop_chk #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic clk,
    input logic rst
);

  `include "flo_defs.vh"

  wire notice = flo_cm_drop.notice;
  wire reverse = flo_cm_drop.reverse;
  wire clash = flo_cm_drop.clash;
  wire pend_vld = flo_cm_drop.pend_vld_reg;
  wire [MOD_PORTS-1:0] due_ports = flo_cm_drop.due[0+:MOD_PORTS];
  wire [MOD_PORTS-1:0] pend_ports = flo_cm_drop.pend_reg[0+:MOD_PORTS];
  wire [MOD_PORTS-1:0] busy = flo_cm_drop.s_ret_vld;

  // a notice finds its pick in the log and reverses it
  a_notice_slot :
  assert property (@(posedge clk) disable iff (rst) notice |-> due_ports != '0);

  a_notice_reversed :
  assert property (@(posedge clk) disable iff (rst) notice |-> reverse);

  // picks of one output are a slot apart, so one reversal is due at a time
  // and a deferred one finds its lanes free
  a_clash_deferred :
  assert property (@(posedge clk) disable iff (rst) reverse && clash |=> pend_vld);

  a_pend_alone :
  assert property (@(posedge clk) disable iff (rst) pend_vld |-> !reverse);

  a_pend_lanes :
  assert property (@(posedge clk) disable iff (rst) pend_vld |-> (busy & pend_ports) == '0);

endmodule

bind flo_cm_drop flo_cm_drop_chk #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_cm_drop_chk (
    .clk(clk),
    .rst(rst)
);
