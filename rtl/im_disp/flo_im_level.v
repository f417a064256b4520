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

  // links in service by level, per (output module, class)
  wire [PAIRS*CENTERS-1:0] idle;
  wire [PAIRS*CENTERS-1:0] low;
  wire [PAIRS*CENTERS-1:0] high;
  wire [PAIRS*CENTERS-1:0] top;

  genvar e;
  generate
    for (e = 0; e < PAIRS; e = e + 1) begin : g_mask
      for (j = 0; j < CENTERS; j = j + 1) begin : g_cm
        wire [LEVEL_W-1:0] level = level_reg[(j*PAIRS+e)*LEVEL_W+:LEVEL_W];
        assign idle[e*CENTERS+j] = enable[j] && level == LEVEL_IDLE;
        assign low[e*CENTERS+j]  = enable[j] && level <= LEVEL_LOW;
        assign high[e*CENTERS+j] = enable[j] && level == LEVEL_HIGH;
        assign top[e*CENTERS+j]  = enable[j] && level == LEVEL_MAX;
      end
    end
  endgenerate

  // The lowest links for the class, and among them the lowest for the last
  // class, whose level counts the cells of every class. A link above one loop
  // is over while another link in service is lower.
  generate
    for (e = 0; e < PAIRS; e = e + 1) begin : g_pair
      localparam integer LAST = (e / CLASSES) * CLASSES + CLASSES - 1;
      wire [CENTERS-1:0] own_idle = idle[e*CENTERS+:CENTERS];
      wire [CENTERS-1:0] own_low = low[e*CENTERS+:CENTERS];
      wire [CENTERS-1:0] own_below = low[e*CENTERS+:CENTERS] | high[e*CENTERS+:CENTERS];
      wire [CENTERS-1:0] own_best = (|own_idle) ? own_idle : (|own_low) ? own_low :
          (|own_below) ? own_below : enable;
      wire [CENTERS-1:0] all_idle = own_best & idle[LAST*CENTERS+:CENTERS];
      wire [CENTERS-1:0] all_low = own_best & low[LAST*CENTERS+:CENTERS];
      wire [CENTERS-1:0] all_below = own_best
          & (low[LAST*CENTERS+:CENTERS] | high[LAST*CENTERS+:CENTERS]);
      wire [CENTERS-1:0] best = (|all_idle) ? all_idle : (|all_low) ? all_low :
          (|all_below) ? all_below : own_best;
      wire [CENTERS-1:0] over = (high[e*CENTERS+:CENTERS] & {CENTERS{|own_low}})
          | (top[e*CENTERS+:CENTERS] & {CENTERS{|own_below}});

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
