module flo_rr_pick #(
    parameter WIDTH = 8
) (
    input  wire [                            WIDTH-1:0] req,
    input  wire [((WIDTH > 1) ? $clog2(WIDTH) : 1)-1:0] start,
    output wire [                            WIDTH-1:0] gnt,
    output wire [((WIDTH > 1) ? $clog2(WIDTH) : 1)-1:0] gnt_idx,
    output wire                                         any
);

  localparam IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  wire [WIDTH-1:0] upper_mask;
  wire [WIDTH-1:0] req_upper;
  wire [WIDTH-1:0] search;

  // requests at or above start win, wrap to the bottom otherwise
  assign upper_mask = {WIDTH{1'b1}} << start;
  assign req_upper = req & upper_mask;
  assign search = (|req_upper) ? req_upper : req;

  // Each level of the prefix or is its own wire. One vector holding every
  // level reads itself, which simulators and lint sort as a false loop.
  genvar level;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [WIDTH-1:0] below;
      if (level == 0) begin : g_first
        assign below = search << 1;
      end else begin : g_next
        assign below = g_level[level-1].below | (g_level[level-1].below << (1 << (level - 1)));
      end
    end
  endgenerate

  assign gnt = search & ~g_level[LEVELS].below;
  assign any = |req;

  // one-hot to index
  function [WIDTH-1:0] index_mask;
    input integer bit_index;
    integer index;
    begin
      for (index = 0; index < WIDTH; index = index + 1) begin
        index_mask[index] = ((index >> bit_index) & 1) != 0;
      end
    end
  endfunction

  genvar idx_bit;
  generate
    for (idx_bit = 0; idx_bit < IDX_W; idx_bit = idx_bit + 1) begin : g_idx
      localparam [WIDTH-1:0] HAS_BIT = index_mask(idx_bit);
      assign gnt_idx[idx_bit] = |(gnt & HAS_BIT);
    end
  endgenerate

endmodule
