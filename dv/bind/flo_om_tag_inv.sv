module flo_om_tag_inv #(
    parameter int LANES      = 8,
    parameter int LANE_DEPTH = 8,
    parameter int TAG_W      = 16
) (
    input logic clk,
    input logic rst
);

  localparam int DEPTH = LANES * LANE_DEPTH;

  // tags in arrival order, lower lanes first within a cycle
  logic [TAG_W-1:0] arrivals[$];
  logic [TAG_W-1:0] oldest;
  int held;

  always_comb begin
    oldest = arrivals.size() != 0 ? arrivals[0] : '0;
    held = arrivals.size();
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      arrivals.delete();
    end else begin
      if (flo_om_tag.do_pop && arrivals.size() != 0) void'(arrivals.pop_front());
      if (flo_om_tag.accept) begin
        for (int l = 0; l < LANES; l++) begin
          if (flo_om_tag.push[l]) arrivals.push_back(flo_om_tag.push_tag[l*TAG_W+:TAG_W]);
        end
      end
    end
  end

  // every tag leaves once, in arrival order, and nothing is dropped
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) !flo_om_tag.overflow);

  a_in_order :
  assert property (@(posedge clk) disable iff (rst)
      flo_om_tag.do_pop |-> held != 0 && flo_om_tag.head_tag == oldest);

  a_count :
  assert property (@(posedge clk) disable iff (rst) flo_om_tag.count == held && held <= DEPTH);

endmodule

bind flo_om_tag flo_om_tag_inv #(
    .LANES     (LANES),
    .LANE_DEPTH(LANE_DEPTH),
    .TAG_W     (TAG_W)
) u_flo_om_tag_inv (
    .clk(clk),
    .rst(rst)
);
