module fv_om_tag #(
    parameter int LANES = 2,
    parameter int LANE_DEPTH = 8
) (
    input logic clk,
    input logic [LANES-1:0] push,
    input logic pop,
    input logic watch_start,
    input logic [$clog2(LANES)-1:0] watch_lane
);

  localparam int DEPTH = LANES * LANE_DEPTH;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic rst = 1'b1;
  always_ff @(posedge clk) rst <= 1'b0;

  // one watched tag, every other tag is zero
  logic watch_fire;
  logic watching;
  logic done;
  logic [COUNT_W-1:0] ahead;
  logic [COUNT_W-1:0] lower;
  logic [LANES-1:0] push_tag;
  logic head_tag;
  logic head_vld;
  logic [COUNT_W-1:0] count;
  logic overflow;
  logic do_pop;
  logic [COUNT_W:0] pushes;

  assign watch_fire = watch_start && !watching && !done && push[watch_lane] && !rst;
  assign do_pop = pop && head_vld;

  always_comb begin
    push_tag = '0;
    push_tag[watch_lane] = watch_fire;
    pushes = '0;
    lower = '0;
    for (int l = 0; l < LANES; l++) begin
      pushes += push[l];
      if (l < watch_lane) lower += push[l];
    end
  end

  flo_om_tag #(
      .LANES     (LANES),
      .LANE_DEPTH(LANE_DEPTH),
      .TAG_W     (1)
  ) u_tag (
      .clk     (clk),
      .rst     (rst),
      .push    (push),
      .push_tag(push_tag),
      .pop     (pop),
      .head_tag(head_tag),
      .head_vld(head_vld),
      .count   (count),
      .overflow(overflow)
  );

  // credits upstream keep every group of pushes within the depth
  always_comb begin
    if (!rst) assume (count - do_pop + pushes <= DEPTH);
    if (rst) assume (push == '0 && !pop);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      watching <= 1'b0;
      done <= 1'b0;
      ahead <= '0;
    end else if (watch_fire) begin
      watching <= 1'b1;
      ahead <= count - do_pop + lower;
    end else if (watching && do_pop) begin
      if (ahead == 0) begin
        watching <= 1'b0;
        done <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  // the watched tag is at the head exactly when every earlier push has left
  always_comb begin
    if (!rst) begin
      a_no_overflow : assert (!overflow);
      a_in_order : assert (!head_vld || head_tag == (watching && ahead == 0));
      a_not_lost : assert (!watching || count > ahead);
    end
  end

  // ring layout, which makes the properties above inductive
  localparam int LANE_W = $clog2(LANES);
  localparam int ROW_W = $clog2(LANE_DEPTH);
  wire [COUNT_W:0] head = u_tag.head_row_reg * LANES + u_tag.head_lane_reg;
  wire [COUNT_W:0] tail = u_tag.tail_row_reg * LANES + u_tag.tail_lane_reg;

  always_comb begin
    if (!rst) begin
      a_tail : assert ((head + count) % DEPTH == tail);
      a_lane : assert (u_tag.head_lane_reg < LANES && u_tag.tail_lane_reg < LANES);
      a_row : assert (u_tag.head_row_reg < LANE_DEPTH && u_tag.tail_row_reg < LANE_DEPTH);
      a_ahead : assert (watching || ahead == 0);
      a_done : assert (!(watching && done));
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar r = 0; r < LANE_DEPTH; r++) begin : g_row
      wire [COUNT_W:0] offset = (r * LANES + l + DEPTH - head) % DEPTH;
      always_comb begin
        if (!rst && offset < count) begin
          a_entry : assert (u_tag.g_lane[l].entry_reg[r] == (watching && offset == ahead));
        end
      end
    end
  end

endmodule
