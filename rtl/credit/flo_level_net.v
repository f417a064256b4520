module flo_level_net #(
    parameter SOURCES = 8,
    parameter DESTS   = 8,
    parameter LANE_W  = 72,
    parameter LATENCY = 2
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire [      SOURCES*LANE_W-1:0] s_lane,
    output wire [DESTS*SOURCES*LANE_W-1:0] m_lane
);

  localparam TOTAL_W = SOURCES * LANE_W;
  localparam SHARED = LATENCY - 1;

  // Every register resets to zero, the codeword of a lane with every level
  // idle, so a destination never sees an uncoded lane after reset.
  wire [TOTAL_W-1:0] last_lane;

  genvar stage;
  genvar dest;
  generate
    if (SHARED > 0) begin : g_shared
      reg [TOTAL_W-1:0] lane_reg[0:SHARED-1];

      for (stage = 0; stage < SHARED; stage = stage + 1) begin : g_stage
        if (stage == 0) begin : g_first
          always @(posedge clk) begin
            if (rst) begin
              lane_reg[stage] <= {TOTAL_W{1'b0}};
            end else begin
              lane_reg[stage] <= s_lane;
            end
          end
        end else begin : g_later
          always @(posedge clk) begin
            if (rst) begin
              lane_reg[stage] <= {TOTAL_W{1'b0}};
            end else begin
              lane_reg[stage] <= lane_reg[stage-1];
            end
          end
        end
      end

      assign last_lane = lane_reg[SHARED-1];
    end else begin : g_direct
      assign last_lane = s_lane;
    end

    // one copy per destination, placed at the destination
    for (dest = 0; dest < DESTS; dest = dest + 1) begin : g_dest
      reg [TOTAL_W-1:0] lane_reg;

      always @(posedge clk) begin
        if (rst) begin
          lane_reg <= {TOTAL_W{1'b0}};
        end else begin
          lane_reg <= last_lane;
        end
      end

      assign m_lane[dest*TOTAL_W+:TOTAL_W] = lane_reg;
    end
  endgenerate

endmodule
