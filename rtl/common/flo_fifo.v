module flo_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       push,
    input  wire [          WIDTH-1:0] push_data,
    input  wire                       pop,
    output wire [          WIDTH-1:0] pop_data,
    output wire                       empty,
    output wire                       full,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INT = DEPTH - 1;
  localparam integer DEPTH_INT = DEPTH;
  localparam [PTR_W-1:0] LAST = LAST_INT[PTR_W-1:0];
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_INT[COUNT_W-1:0];

  reg  [  WIDTH-1:0] data_reg    [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] wr_ptr_next;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_next;
  reg  [COUNT_W-1:0] count_reg;
  reg  [COUNT_W-1:0] count_next;

  wire               do_push;
  wire               do_pop;

  // a push into a full fifo is dropped unless a pop frees the entry
  assign do_push = push && (!full || pop);
  assign do_pop  = pop && !empty;

  always @* begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next  = count_reg;
    if (do_push) begin
      wr_ptr_next = (wr_ptr_reg == LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end
    if (do_pop) begin
      rd_ptr_next = (rd_ptr_reg == LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
    end
    if (do_push && !do_pop) begin
      count_next = count_reg + 1'b1;
    end else if (do_pop && !do_push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg  <= count_next;
    end
  end

  always @(posedge clk) begin
    if (do_push) begin
      data_reg[wr_ptr_reg] <= push_data;
    end
  end

  assign pop_data = data_reg[rd_ptr_reg];
  assign empty    = count_reg == {COUNT_W{1'b0}};
  assign full     = count_reg == FULL_COUNT;
  assign count    = count_reg;

endmodule
