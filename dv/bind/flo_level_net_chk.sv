module flo_level_net_chk #(
    parameter int SOURCES = 8,
    parameter int DESTS   = 8,
    parameter int LANE_W  = 72,
    parameter int LATENCY = 2
) (
    input logic                            clk,
    input logic                            rst,
    input logic [      SOURCES*LANE_W-1:0] s_lane,
    input logic [DESTS*SOURCES*LANE_W-1:0] m_lane
);

  localparam int TOTAL_W = SOURCES * LANE_W;

  // cycles since reset, saturating at the latency
  int unsigned settled;
  always_ff @(posedge clk) begin
    if (rst) settled <= 0;
    else if (settled < LATENCY) settled <= settled + 1;
  end

  logic [TOTAL_W-1:0] lane_delay[LATENCY];
  always_ff @(posedge clk) begin
    lane_delay[0] <= s_lane;
    for (int stage = 1; stage < LATENCY; stage++) lane_delay[stage] <= lane_delay[stage-1];
  end

  logic [DESTS-1:0] dest_ok;
  for (genvar dest = 0; dest < DESTS; dest++) begin : g_dest
    wire [TOTAL_W-1:0] lane = m_lane[dest*TOTAL_W+:TOTAL_W];
    assign dest_ok[dest] = (settled < LATENCY) ? lane == '0 : lane == lane_delay[LATENCY-1];
  end

  a_lane_delay :
  assert property (@(posedge clk) disable iff (rst) &dest_ok)
  else $error("flo_level_net: lanes to destinations %b differ", ~$sampled(dest_ok));

endmodule

bind flo_level_net flo_level_net_chk #(
    .SOURCES(SOURCES),
    .DESTS  (DESTS),
    .LANE_W (LANE_W),
    .LATENCY(LATENCY)
) u_flo_level_net_chk (
    .clk   (clk),
    .rst   (rst),
    .s_lane(s_lane),
    .m_lane(m_lane)
);
