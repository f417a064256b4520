module flo_stats_sum (
    clk,
    rst,
    inc,
    clear,
    count
);

  parameter CLASSES = 4;
  parameter INC_W = 8;

  localparam COUNT_W = 32;

  input clk;
  input rst;
  input [CLASSES*INC_W-1:0] inc;
  input [CLASSES-1:0] clear;
  output [CLASSES*COUNT_W-1:0] count;

  reg [CLASSES*COUNT_W-1:0] count_reg;

  genvar class_index;
  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
      wire [COUNT_W:0] total;

      assign total = {1'b0, count_reg[class_index*COUNT_W+:COUNT_W]} +
          {{(COUNT_W + 1 - INC_W) {1'b0}}, inc[class_index*INC_W+:INC_W]};

      // a clear in the same cycle as an increment wins
      always @(posedge clk) begin
        if (rst || clear[class_index]) begin
          count_reg[class_index*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (total[COUNT_W]) begin
          count_reg[class_index*COUNT_W+:COUNT_W] <= {COUNT_W{1'b1}};
        end else begin
          count_reg[class_index*COUNT_W+:COUNT_W] <= total[COUNT_W-1:0];
        end
      end
    end
  endgenerate

  assign count = count_reg;

endmodule
