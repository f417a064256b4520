module flo_im_wave #(
    parameter ROWS = 8,
    parameter COLS = 8,
    parameter PACK = 0
) (
    input  wire [ROWS*COLS-1:0] req,
    input  wire [     ROWS-1:0] row_free,
    input  wire [     COLS-1:0] col_free,
    output reg  [ROWS*COLS-1:0] gnt,
    output reg  [     ROWS-1:0] row_left,
    output reg  [     COLS-1:0] col_left
);

  localparam POS_W = $clog2(ROWS + 1);

  // packing moves the requesting rows to the top, so that with the columns
  // ordered by load a lone request meets the least loaded column first
  // the order ignores row_free, to keep the packing off the path from the pass before
  reg [ROWS*POS_W-1:0] pos;
  reg [ROWS-1:0] active;
  reg [POS_W-1:0] ones;
  reg [POS_W-1:0] zeros;
  reg [ROWS*COLS-1:0] req_packed;
  reg [ROWS-1:0] free_packed;
  reg [ROWS*COLS-1:0] gnt_packed;
  reg [ROWS-1:0] left_packed;
  integer row;
  integer src;
  integer diag;
  integer col;

  always @* begin
    for (row = 0; row < ROWS; row = row + 1) begin
      active[row] = |req[row*COLS+:COLS];
    end
    ones = {POS_W{1'b0}};
    for (row = 0; row < ROWS; row = row + 1) ones = ones + active[row];
    zeros = {POS_W{1'b0}};
    for (row = 0; row < ROWS; row = row + 1) begin
      if (PACK == 0) begin
        pos[row*POS_W+:POS_W] = row[POS_W-1:0];
      end else if (active[row]) begin
        pos[row*POS_W+:POS_W] = ones_below(active, row);
      end else begin
        pos[row*POS_W+:POS_W] = ones + zeros;
        zeros = zeros + 1'b1;
      end
    end

    req_packed  = {ROWS * COLS{1'b0}};
    free_packed = {ROWS{1'b0}};
    for (row = 0; row < ROWS; row = row + 1) begin
      for (src = 0; src < ROWS; src = src + 1) begin
        if (pos[src*POS_W+:POS_W] == row[POS_W-1:0]) begin
          req_packed[row*COLS+:COLS] = req[src*COLS+:COLS];
          free_packed[row] = row_free[src];
        end
      end
    end

    // wrapped wavefront, the cells of one diagonal share no row and no column
    gnt_packed  = {ROWS * COLS{1'b0}};
    left_packed = free_packed;
    col_left    = col_free;
    for (diag = 0; diag < COLS; diag = diag + 1) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        col = (row + diag) % COLS;
        if (req_packed[row*COLS+col] && left_packed[row] && col_left[col]) begin
          gnt_packed[row*COLS+col] = 1'b1;
          left_packed[row] = 1'b0;
          col_left[col] = 1'b0;
        end
      end
    end

    gnt = {ROWS * COLS{1'b0}};
    row_left = {ROWS{1'b0}};
    for (src = 0; src < ROWS; src = src + 1) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        if (pos[src*POS_W+:POS_W] == row[POS_W-1:0]) begin
          gnt[src*COLS+:COLS] = gnt_packed[row*COLS+:COLS];
          row_left[src] = left_packed[row];
        end
      end
    end
  end

  function automatic [POS_W-1:0] ones_below;
    input [ROWS-1:0] bits;
    input integer limit;
    integer i;
    begin
      ones_below = {POS_W{1'b0}};
      for (i = 0; i < ROWS; i = i + 1) begin
        if (i < limit) ones_below = ones_below + bits[i];
      end
    end
  endfunction

endmodule
