module flo_im_level #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4
) (
    input  wire                                     clk,
    input  wire                                     rst,
    input  wire [                      CENTERS-1:0] enable,
    input  wire [CENTERS*(MODULES*CLASSES*2+8)-1:0] s_level_lane,
    output reg  [      MODULES*CLASSES*CENTERS-1:0] best_reg,
    output reg  [      MODULES*CLASSES*CENTERS-1:0] over_reg
);

  `include "flo_defs.vh"

  localparam PAIRS = MODULES * CLASSES;

  reg [CENTERS*LANE_DATA_LEVEL_W-1:0] level_reg;

  // lane decode, an uncorrectable lane reads as the highest level
  genvar j;
  generate
    for (j = 0; j < CENTERS; j = j + 1) begin : g_lane
      wire [LANE_DATA_LEVEL_W-1:0] data;
      /* verilator lint_off UNUSEDSIGNAL */
      // level lanes count no corrected error
      wire single;
      /* verilator lint_on UNUSEDSIGNAL */
      wire lost;

      flo_lane_dec #(
          .DATA_W(LANE_DATA_LEVEL_W)
      ) u_dec (
          .lane  (s_level_lane[j*LANE_LEVEL_W+:LANE_LEVEL_W]),
          .data  (data),
          .single(single),
          .lost  (lost)
      );

      always @(posedge clk) begin
        if (rst) level_reg[j*LANE_DATA_LEVEL_W+:LANE_DATA_LEVEL_W] <= {LANE_DATA_LEVEL_W{1'b0}};
        else if (lost) level_reg[j*LANE_DATA_LEVEL_W+:LANE_DATA_LEVEL_W] <= {PAIRS{LEVEL_MAX}};
        else level_reg[j*LANE_DATA_LEVEL_W+:LANE_DATA_LEVEL_W] <= data;
      end
    end
  endgenerate

  // per (output module, class): the lowest links in service, and the links
  // above one loop while another link in service is lower
  genvar e;
  generate
    for (e = 0; e < PAIRS; e = e + 1) begin : g_pair
      wire [CENTERS-1:0] idle;
      wire [CENTERS-1:0] low;
      wire [CENTERS-1:0] high;
      wire [CENTERS-1:0] top;
      for (j = 0; j < CENTERS; j = j + 1) begin : g_cm
        wire [LEVEL_W-1:0] level = level_reg[(j*PAIRS+e)*LEVEL_W+:LEVEL_W];
        assign idle[j] = enable[j] && level == LEVEL_IDLE;
        assign low[j]  = enable[j] && level <= LEVEL_LOW;
        assign high[j] = enable[j] && level == LEVEL_HIGH;
        assign top[j]  = enable[j] && level == LEVEL_MAX;
      end

      wire [CENTERS-1:0] below_max = low | high;
      wire [CENTERS-1:0] best = (|idle) ? idle : (|low) ? low : (|below_max) ? below_max : enable;
      wire [CENTERS-1:0] over = (high & {CENTERS{|low}}) | (top & {CENTERS{|below_max}});

      always @(posedge clk) begin
        if (rst) begin
          best_reg[e*CENTERS+:CENTERS] <= {CENTERS{1'b0}};
          over_reg[e*CENTERS+:CENTERS] <= {CENTERS{1'b0}};
        end else begin
          best_reg[e*CENTERS+:CENTERS] <= best;
          over_reg[e*CENTERS+:CENTERS] <= over;
        end
      end
    end
  endgenerate

endmodule
