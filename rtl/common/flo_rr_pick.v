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

  wire [           WIDTH-1:0] upper_mask;
  wire [           WIDTH-1:0] req_upper;
  wire [           WIDTH-1:0] search;
  wire [(LEVELS+1)*WIDTH-1:0] below;

  // requests at or above start win, wrap to the bottom otherwise
  assign upper_mask = {WIDTH{1'b1}} << start;
  assign req_upper = req & upper_mask;
  assign search = (|req_upper) ? req_upper : req;

  // parallel prefix or of the bits below each index
  genvar level;
  genvar index;
  generate
    if (WIDTH > 1) begin : g_shift
      assign below[WIDTH-1:0] = {search[WIDTH-2:0], 1'b0};
    end else begin : g_single
      assign below[0] = 1'b0;
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      for (index = 0; index < WIDTH; index = index + 1) begin : g_index
        if (index >= (1 << level)) begin : g_or
          assign below[(level+1)*WIDTH+index] = below[level*WIDTH+index]
              | below[level*WIDTH+index-(1<<level)];
        end else begin : g_pass
          assign below[(level+1)*WIDTH+index] = below[level*WIDTH+index];
        end
      end
    end
  endgenerate

  assign gnt = search & ~below[LEVELS*WIDTH+:WIDTH];
  assign any = |req;

  // one-hot to index
  genvar idx_bit;
  generate
    for (idx_bit = 0; idx_bit < IDX_W; idx_bit = idx_bit + 1) begin : g_idx
      wire [WIDTH-1:0] has_bit;
      for (index = 0; index < WIDTH; index = index + 1) begin : g_member
        assign has_bit[index] = ((index >> idx_bit) & 1) != 0;
      end
      assign gnt_idx[idx_bit] = |(gnt & has_bit);
    end
  endgenerate

endmodule
