module flo_stats_popcount (
    bits,
    count
);

  parameter WIDTH = 8;

  localparam COUNT_W = $clog2(WIDTH + 1);
  localparam LEVELS = $clog2(WIDTH);
  localparam LEAVES = 1 << LEVELS;

  input [WIDTH-1:0] bits;
  output [COUNT_W-1:0] count;

  reg [LEAVES-1:0] padded;

  always @* begin
    padded = {LEAVES{1'b0}};
    padded[WIDTH-1:0] = bits;
  end

  // Level l holds LEAVES >> l sums of l + 1 bits each. Every level is a wire
  // of its own, read by name from the next one, because one vector holding
  // the whole tree is taken by lint for a combinational loop.
  genvar level;
  genvar node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [(LEAVES>>level)*(level+1)-1:0] sums;

      if (level == 0) begin : g_leaf
        assign sums = padded;
      end else begin : g_add
        for (node = 0; node < (LEAVES >> level); node = node + 1) begin : g_node
          assign sums[node*(level+1)+:level+1] =
              {1'b0, g_level[level-1].sums[2*node*level+:level]} +
              {1'b0, g_level[level-1].sums[(2*node+1)*level+:level]};
        end
      end
    end
  endgenerate

  // the root is one bit wider than the count can reach
  assign count = g_level[LEVELS].sums[COUNT_W-1:0];

  wire [LEVELS:0] unused_root = g_level[LEVELS].sums;

endmodule
