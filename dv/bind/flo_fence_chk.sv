module flo_fence_chk #(
    parameter int CENTERS = 8
) (
    input logic               clk,
    input logic               rst,
    input logic               auto_fence,
    input logic [CENTERS-1:0] fence_req,
    input logic [CENTERS-1:0] fence_auto,
    input logic [CENTERS-1:0] cm_enable,
    input logic [CENTERS-1:0] fence_status,
    input logic [CENTERS-1:0] draining,
    input logic [CENTERS-1:0] cm_lost,
    input logic [CENTERS-1:0] cm_repaired,
    input logic [CENTERS-1:0] resync_im,
    input logic [CENTERS-1:0] repair
);

  default clocking cb @(posedge clk);
  endclocking

  // hardware fences only modules in service, and only when enabled
  a_auto_in_service :
  assert property (disable iff (rst) (fence_auto & fence_req) == '0)
  else $error("flo_fence: automatic fence of a module already requested");

  a_auto_enabled :
  assert property (disable iff (rst) !auto_fence |-> fence_auto == '0)
  else $error("flo_fence: automatic fence while AUTO_FENCE is clear");

  // the last module in service is never fenced by hardware
  a_keep_one :
  assert property (disable iff (rst) fence_req != '1 |-> (~fence_req & ~fence_auto) != '0)
  else $error("flo_fence: automatic fence of the last module in service");

  for (genvar center = 0; center < CENTERS; center++) begin : g_center
    a_enable_in_service :
    assert property (disable iff (rst) cm_enable[center] |-> !fence_req[center]);

    a_one_state :
    assert property (disable iff (rst) !(fence_status[center] && draining[center]));

    c_auto :
    cover property (disable iff (rst) fence_auto[center]);

    // The OM locations named by the losses are all repaired, after the last
    // loss, before the IMs' counts toward the module are cleared.
    logic locations_done_reg;
    always_ff @(posedge clk) begin
      if (rst || cm_lost[center]) locations_done_reg <= 1'b0;
      else if (cm_repaired[center]) locations_done_reg <= 1'b1;
    end

    a_clear_after_locations :
    assert property (disable iff (rst) resync_im[center] |-> locations_done_reg && !cm_lost[center])
    else $error("flo_fence: IM counts toward %0d cleared before its OM locations", center);

    a_repair_ends :
    assert property (disable iff (rst) resync_im[center] |=> !repair[center] || $past(
        cm_lost[center]
    ));

    c_repair_from_fenced :
    cover property (disable iff (rst) repair[center] && fence_status[center]);
  end

endmodule

bind flo_fence flo_fence_chk #(
    .CENTERS(CENTERS)
) fence_chk (
    .clk         (clk),
    .rst         (rst),
    .auto_fence  (auto_fence),
    .fence_req   (fence_req),
    .fence_auto  (fence_auto),
    .cm_enable   (cm_enable),
    .fence_status(fence_status),
    .draining    (draining),
    .cm_lost     (cm_lost),
    .cm_repaired (cm_repaired),
    .resync_im   (resync_im),
    .repair      (repair)
);
