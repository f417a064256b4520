module flo_stats_lane (
    clk,
    rst,
    evt_vld,
    evt_class,
    clear,
    count
);

  parameter CLASSES = 4;

  localparam CLASS_W = (CLASSES > 1) ? $clog2(CLASSES) : 1;
  localparam COUNT_W = 32;

  input clk;
  input rst;
  input evt_vld;
  input [CLASS_W-1:0] evt_class;
  input [CLASSES-1:0] clear;
  output [CLASSES*COUNT_W-1:0] count;

  reg     [CLASSES*COUNT_W-1:0] count_reg;
  reg     [        COUNT_W-1:0] selected;
  wire    [        COUNT_W-1:0] incremented;
  integer                       class_index;

  // one incrementer serves every class of the lane
  always @* begin
    selected = {COUNT_W{1'b0}};
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      if (evt_class == class_index[CLASS_W-1:0]) begin
        selected = count_reg[class_index*COUNT_W+:COUNT_W];
      end
    end
  end

  assign incremented = (&selected) ? selected : selected + 1'b1;

  // a clear in the same cycle as an event wins
  always @(posedge clk) begin
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
      if (rst || clear[class_index]) begin
        count_reg[class_index*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
      end else if (evt_vld && evt_class == class_index[CLASS_W-1:0]) begin
        count_reg[class_index*COUNT_W+:COUNT_W] <= incremented;
      end
    end
  end

  assign count = count_reg;

endmodule
