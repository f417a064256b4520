module flo_im_drop_chk #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic               clk,
    input logic               rst,
    input logic [CENTERS-1:0] notice,
    input logic [CENTERS-1:0] local_drop
);

  `include "flo_defs.vh"

  // a bank drop shows three cycles after its grant and a notice six, counted
  // from the grant register to the link, the link to the center module's
  // decoder and the return network
  localparam int LOCAL_TAP = 2;
  localparam int NOTICE_TAP = 5;
  localparam int E_OMS = CTL_DEST_W + 1 + CLASS_W + IN_W;
  localparam int E_DROP = E_OMS + MODULES;

  for (genvar link = 0; link < CENTERS; link++) begin : g_check
    wire link_notice = notice[link];
    wire link_local_drop = local_drop[link];
    wire reverse = g_link[link].reverse;
    wire due_vld = g_link[link].due_vld;
    wire due_drop = g_link[link].due[E_DROP];
    wire clash = g_link[link].clash;
    wire pend_vld = g_link[link].pend_vld_reg;
    wire [MODULES-1:0] pend_oms = g_link[link].pend_reg[E_OMS+:MODULES];
    wire [MODULES-1:0] busy = g_link[link].busy;
    wire [MODULES-1:0] local_oms = g_link[link].log_reg[LOCAL_TAP][E_OMS+:MODULES];

    // a notice or a bank drop finds its grant in the log
    a_notice_slot :
    assert property (@(posedge clk) disable iff (rst) link_notice |-> due_vld);

    a_local_slot :
    assert property (@(posedge clk) disable iff (rst) link_local_drop |-> local_oms != '0);

    // a slot dropped in the bank sends no cell, so no notice can come for it
    a_reversed_once :
    assert property (@(posedge clk) disable iff (rst) !(due_drop && link_notice));

    // a deferred reversal finds its lanes free and no other reversal due
    a_pend_lanes :
    assert property (@(posedge clk) disable iff (rst) pend_vld |-> (busy & pend_oms) == '0);

    a_pend_alone :
    assert property (@(posedge clk) disable iff (rst) pend_vld |-> !reverse);

    // every drop is reversed, a bank drop when its grant leaves the log
    a_local_reversed :
    assert property (@(posedge clk) disable iff (rst)
        link_local_drop |-> ##(NOTICE_TAP - LOCAL_TAP) reverse && due_drop);

    a_notice_reversed :
    assert property (@(posedge clk) disable iff (rst) link_notice |-> reverse);

    a_clash_deferred :
    assert property (@(posedge clk) disable iff (rst) reverse && clash |=> pend_vld);
  end

endmodule

bind flo_im_drop flo_im_drop_chk #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_im_drop_chk (
    .clk       (clk),
    .rst       (rst),
    .notice    (notice),
    .local_drop(local_drop)
);
