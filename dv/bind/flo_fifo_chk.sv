module flo_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst,
    input logic                       push,
    input logic                       pop,
    input logic                       empty,
    input logic                       full,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst); no_push_when_full :
  assert property (push && full |-> pop)
  else $error("flo_fifo: push while full");

  no_pop_when_empty :
  assert property (!(pop && empty))
  else $error("flo_fifo: pop while empty");

  count_in_range :
  assert property (int'(count) <= DEPTH)
  else $error("flo_fifo: count %0d above depth %0d", count, DEPTH);

  flags_match_count :
  assert property (empty == (count == 0) && full == (int'(count) == DEPTH))
  else $error("flo_fifo: flags disagree with count");

endmodule

bind flo_fifo flo_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) fifo_chk (
    .clk  (clk),
    .rst  (rst),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
