module flo_stats_popcount (
    bits,
    count
);

  parameter WIDTH = 8;

  localparam COUNT_W = $clog2(WIDTH + 1);
  localparam LEVELS = $clog2(WIDTH);
  localparam LEAVES = 1 << LEVELS;
  localparam TREE_W = level_offset(LEVELS + 1);

  input [WIDTH-1:0] bits;
  output [COUNT_W-1:0] count;

  // level l holds LEAVES >> l sums of l + 1 bits each, packed one level after another
  function integer level_offset;
    input integer level;
    integer below;
    begin
      level_offset = 0;
      for (below = 0; below < level; below = below + 1) begin
        level_offset = level_offset + (LEAVES >> below) * (below + 1);
      end
    end
  endfunction

  // the root is one bit wider than the count can reach
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TREE_W-1:0] tree;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [LEAVES-1:0] padded;

  always @* begin
    padded = {LEAVES{1'b0}};
    padded[WIDTH-1:0] = bits;
  end

  assign tree[LEAVES-1:0] = padded;

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam BASE = level_offset(level);
      localparam BELOW = level_offset(level - 1);

      for (node = 0; node < (LEAVES >> level); node = node + 1) begin : g_node
        assign tree[BASE+node*(level+1)+:level+1] =
            {1'b0, tree[BELOW+2*node*level+:level]} + {1'b0, tree[BELOW+(2*node+1)*level+:level]};
      end
    end
  endgenerate

  assign count = tree[level_offset(LEVELS)+:COUNT_W];

endmodule
