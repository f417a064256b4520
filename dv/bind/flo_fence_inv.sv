module flo_fence_inv #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic clk,
    input logic rst
);

  `include "flo_defs.vh"

  // the latencies that fv_fence assumes
  localparam int CHARGE_LAG = 8;
  localparam int ENTER_LAG = 15;
  localparam int LAG_MAX = 31;

  default clocking cb @(posedge clk);
  endclocking

  // cycles since each module was last enabled, counting the current one
  logic [CENTERS-1:0][4:0] lag_reg;
  logic [CENTERS-1:0][4:0] lag;
  for (genvar j = 0; j < CENTERS; j++) begin : g_lag
    assign lag[j] = flo_top.cm_enable[j] ? 5'd0 : lag_reg[j];
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < CENTERS; j++) begin
      if (rst) lag_reg[j] <= 5'(LAG_MAX);
      else lag_reg[j] <= lag[j] == LAG_MAX ? lag[j] : lag[j] + 5'd1;
    end
  end

  // charges and link cells toward each module, returns from it
  logic [CENTERS-1:0][MODULES-1:0] charge;
  logic [CENTERS-1:0][MODULES-1:0] entering;
  logic [CENTERS-1:0][MODULES-1:0] returns;
  for (genvar j = 0; j < CENTERS; j++) begin : g_cm
    for (genvar i = 0; i < MODULES; i++) begin : g_im
      assign charge[j][i] = flo_top.g_im[i].u_im_disp.charge_vld[j];
      assign entering[j][i] = flo_top.cm_in_vld[j*MODULES+i];
      assign returns[j][i] = flo_top.g_im[i].u_im_disp.ret_vld[j*MODULES+:MODULES] != '0;
    end

    a_charge_lag :
    assert property (disable iff (rst) charge[j] != '0 |-> lag[j] <= CHARGE_LAG)
    else $error("flo_fence_inv: charge toward center module %0d %0d cycles after its enable", j, lag[j]);

    a_enter_lag :
    assert property (disable iff (rst) entering[j] != '0 |-> lag[j] <= ENTER_LAG)
    else $error("flo_fence_inv: cell on a link into center module %0d %0d cycles after its enable", j, lag[j]);

    // a resynchronization finds the module drained, still drained in the next
    // cycle, when the credit block clears every count toward it
    a_resync_drained :
    assert property (disable iff (rst) flo_top.resync_im[j] |->
        flo_top.cm_empty[j] && entering[j] == '0 && charge[j] == '0 && returns[j] == '0)
    else $error("flo_fence_inv: resynchronization of center module %0d before it drained", j);

    a_resync_drained_late :
    assert property (disable iff (rst) flo_top.resync_im[j] |=>
        entering[j] == '0 && charge[j] == '0 && returns[j] == '0)
    else $error("flo_fence_inv: charge or return toward center module %0d as its counts clear", j);

    for (genvar i = 0; i < MODULES; i++) begin : g_cleared
      a_resync_cleared :
      assert property (disable iff (rst) flo_top.resync_im[j] |-> ##2
          flo_top.g_im[i].u_im_disp.u_credit.load_zero[j])
      else $error("flo_fence_inv: load of input module %0d toward center module %0d kept", i, j);
    end

    c_resync :
    cover property (disable iff (rst) flo_top.resync_im[j]);
  end

endmodule

bind flo_top flo_fence_inv #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_fence_inv (
    .clk(clk),
    .rst(rst)
);
