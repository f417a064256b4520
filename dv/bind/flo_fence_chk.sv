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
    input logic [CENTERS-1:0] draining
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
    .draining    (draining)
);
