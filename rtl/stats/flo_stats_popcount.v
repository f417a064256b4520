module flo_stats_popcount (
    bits,
    count
);

  parameter WIDTH = 8;

  localparam COUNT_W = $clog2(WIDTH + 1);
  localparam LEAVES = 1 << $clog2(WIDTH + 1);

  input [WIDTH-1:0] bits;
  output [COUNT_W-1:0] count;

  reg     [ LEAVES-1:0] padded;
  reg     [COUNT_W-1:0] node   [1:2*LEAVES-1];
  integer               index;

  // balanced adder tree, node i sums nodes 2i and 2i+1
  always @* begin
    padded = {LEAVES{1'b0}};
    padded[WIDTH-1:0] = bits;
    for (index = 0; index < LEAVES; index = index + 1) begin
      node[LEAVES+index] = {{(COUNT_W - 1) {1'b0}}, padded[index]};
    end
    for (index = LEAVES - 1; index >= 1; index = index - 1) begin
      node[index] = node[2*index] + node[2*index+1];
    end
  end

  assign count = node[1];

endmodule
