module flo_om_tag #(
    parameter LANES      = 8,
    parameter LANE_DEPTH = 8,
    parameter TAG_W      = 16
) (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire [                     LANES-1:0] push,
    input  wire [               LANES*TAG_W-1:0] push_tag,
    input  wire                                  pop,
    output wire [                     TAG_W-1:0] head_tag,
    output wire                                  head_vld,
    output wire [$clog2(LANES*LANE_DEPTH+1)-1:0] count,
    output wire                                  overflow
);

  localparam LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam ROW_W = (LANE_DEPTH > 1) ? $clog2(LANE_DEPTH) : 1;
  localparam DEPTH = LANES * LANE_DEPTH;
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam SUM_W = LANE_W + 1;
  localparam integer LANES_INT = LANES;
  localparam integer LAST_ROW_INT = LANE_DEPTH - 1;
  localparam integer DEPTH_INT = DEPTH;
  localparam [SUM_W-1:0] LANE_COUNT = LANES_INT[SUM_W-1:0];
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_INT[ROW_W-1:0];
  localparam [COUNT_W:0] DEPTH_WIDE = DEPTH_INT[COUNT_W:0];

  reg  [     LANE_W-1:0] tail_lane_reg;
  reg  [     LANE_W-1:0] tail_lane_next;
  reg  [      ROW_W-1:0] tail_row_reg;
  reg  [      ROW_W-1:0] tail_row_next;
  reg  [     LANE_W-1:0] head_lane_reg;
  reg  [     LANE_W-1:0] head_lane_next;
  reg  [      ROW_W-1:0] head_row_reg;
  reg  [      ROW_W-1:0] head_row_next;
  reg  [    COUNT_W-1:0] count_reg;
  reg  [    COUNT_W-1:0] count_next;
  reg                    overflow_next;

  wire [LANES*SUM_W-1:0] position;
  wire [      SUM_W-1:0] push_total;
  wire [      COUNT_W:0] fill;
  wire                   do_pop;
  wire                   accept;
  wire [LANES*TAG_W-1:0] lane_head;

  function [ROW_W-1:0] next_row;
    input [ROW_W-1:0] row;
    begin
      next_row = (row == LAST_ROW) ? {ROW_W{1'b0}} : row + 1'b1;
    end
  endfunction

  // rank of each push among this slot's pushes
  genvar link;
  generate
    for (link = 0; link < LANES; link = link + 1) begin : g_rank
      wire [SUM_W-1:0] rank;
      wire [SUM_W-1:0] raw_position;

      if (link == 0) begin : g_first
        assign rank = {SUM_W{1'b0}};
      end else begin : g_next
        assign rank = g_rank[link-1].rank + {{(SUM_W - 1) {1'b0}}, push[link-1]};
      end
      assign raw_position = {1'b0, tail_lane_reg} + rank;
      assign position[link*SUM_W+:SUM_W] = (raw_position >= LANE_COUNT) ?
          raw_position - LANE_COUNT : raw_position;
    end
  endgenerate

  assign push_total = g_rank[LANES-1].rank + {{(SUM_W - 1) {1'b0}}, push[LANES-1]};
  assign do_pop = pop && (count_reg != {COUNT_W{1'b0}});

  // a group of pushes that would overflow is dropped whole
  assign fill = {1'b0, count_reg} - {{COUNT_W{1'b0}}, do_pop} +
      {{(COUNT_W + 1 - SUM_W) {1'b0}}, push_total};
  assign accept = fill <= DEPTH_WIDE;

  // lanes
  genvar lane;
  genvar source;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg  [TAG_W-1:0] entry_reg [0:LANE_DEPTH-1];
      wire [LANES-1:0] hit;
      wire [TAG_W-1:0] write_tag;
      wire [ROW_W-1:0] write_row;

      localparam integer LANE_INT = lane;
      localparam [SUM_W-1:0] LANE_ID = LANE_INT[SUM_W-1:0];

      for (source = 0; source < LANES; source = source + 1) begin : g_hit
        assign hit[source] = push[source] && (position[source*SUM_W+:SUM_W] == LANE_ID);
      end

      // at most one source maps to a lane, so an and-or select is enough
      wire [TAG_W-1:0] chain;
      assign chain[TAG_W-1:0] = {TAG_W{1'b0}};
      for (source = 0; source < LANES; source = source + 1) begin : g_select
        wire [TAG_W-1:0] tag_any;

        if (source == 0) begin : g_first
          assign tag_any = chain | ({TAG_W{hit[source]}} & push_tag[source*TAG_W+:TAG_W]);
        end else begin : g_next
          assign tag_any = g_select[source-1].tag_any |
              ({TAG_W{hit[source]}} & push_tag[source*TAG_W+:TAG_W]);
        end
      end
      assign write_tag = g_select[LANES-1].tag_any;

      assign write_row = (LANE_ID >= {1'b0, tail_lane_reg}) ? tail_row_reg : next_row(tail_row_reg);

      always @(posedge clk) begin
        if (accept && (|hit)) begin
          entry_reg[write_row] <= write_tag;
        end
      end

      wire [TAG_W-1:0] head_own;
      wire [TAG_W-1:0] head_any;

      assign lane_head[lane*TAG_W+:TAG_W] = entry_reg[head_row_reg];
      assign head_own = {TAG_W{head_lane_reg == LANE_ID[LANE_W-1:0]}} & lane_head[lane*TAG_W+:TAG_W];
      if (lane == 0) begin : g_first
        assign head_any = head_own;
      end else begin : g_next
        assign head_any = g_lane[lane-1].head_any | head_own;
      end
    end
  endgenerate

  // pointers and count
  always @* begin
    tail_lane_next = tail_lane_reg;
    tail_row_next  = tail_row_reg;
    head_lane_next = head_lane_reg;
    head_row_next  = head_row_reg;
    count_next     = count_reg;
    overflow_next  = 1'b0;

    if (accept) begin
      count_next = fill[COUNT_W-1:0];
      if ({1'b0, tail_lane_reg} + push_total >= LANE_COUNT) begin
        tail_lane_next = tail_lane_reg + push_total[LANE_W-1:0] - LANE_COUNT[LANE_W-1:0];
        tail_row_next  = next_row(tail_row_reg);
      end else begin
        tail_lane_next = tail_lane_reg + push_total[LANE_W-1:0];
      end
    end else begin
      overflow_next = 1'b1;
      if (do_pop) begin
        count_next = count_reg - 1'b1;
      end
    end

    if (do_pop) begin
      if ({1'b0, head_lane_reg} + 1'b1 == LANE_COUNT) begin
        head_lane_next = {LANE_W{1'b0}};
        head_row_next  = next_row(head_row_reg);
      end else begin
        head_lane_next = head_lane_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      tail_lane_reg <= {LANE_W{1'b0}};
      tail_row_reg  <= {ROW_W{1'b0}};
      head_lane_reg <= {LANE_W{1'b0}};
      head_row_reg  <= {ROW_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
    end else begin
      tail_lane_reg <= tail_lane_next;
      tail_row_reg  <= tail_row_next;
      head_lane_reg <= head_lane_next;
      head_row_reg  <= head_row_next;
      count_reg     <= count_next;
    end
  end

  assign head_tag = g_lane[LANES-1].head_any;
  assign head_vld = count_reg != {COUNT_W{1'b0}};
  assign count    = count_reg;
  assign overflow = overflow_next;

endmodule
