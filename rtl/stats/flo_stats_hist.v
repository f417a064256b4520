module flo_stats_hist (
    clk,
    rst,
    evt_vld,
    evt_class,
    evt_bin,
    clear,
    count
);

  parameter PORTS = 64;
  parameter CLASSES = 4;

  localparam CLASS_W = (CLASSES > 1) ? $clog2(CLASSES) : 1;
  localparam BINS = 16;
  localparam BIN_W = 4;
  localparam BUCKETS = CLASSES * BINS;
  localparam COUNT_W = 32;
  localparam TREE = 64;
  localparam SUM_W = 7;

  input clk;
  input rst;
  input [PORTS-1:0] evt_vld;
  input [PORTS*CLASS_W-1:0] evt_class;
  input [PORTS*BIN_W-1:0] evt_bin;
  input [BUCKETS-1:0] clear;
  output [BUCKETS*COUNT_W-1:0] count;

  genvar bucket;
  generate
    for (bucket = 0; bucket < BUCKETS; bucket = bucket + 1) begin : g_bucket
      localparam integer CLASS_INT = bucket / BINS;
      localparam integer BIN_INT = bucket % BINS;
      localparam [CLASS_W-1:0] CLASS_ID = CLASS_INT[CLASS_W-1:0];
      localparam [BIN_W-1:0] BIN_ID = BIN_INT[BIN_W-1:0];

      reg     [COUNT_W-1:0] count_reg;
      reg     [  SUM_W-1:0] tree      [0:TREE-1];
      wire    [  COUNT_W:0] sum;
      integer               leaf;
      integer               level;
      integer               node;

      // adder tree over the ports, written in place level by level
      always @* begin
        for (leaf = 0; leaf < TREE; leaf = leaf + 1) begin
          tree[leaf] = {SUM_W{1'b0}};
        end
        for (leaf = 0; leaf < PORTS; leaf = leaf + 1) begin
          tree[leaf][0] = evt_vld[leaf] && evt_class[leaf*CLASS_W+:CLASS_W] == CLASS_ID
              && evt_bin[leaf*BIN_W+:BIN_W] == BIN_ID;
        end
        for (level = TREE / 2; level >= 1; level = level / 2) begin
          for (node = 0; node < level; node = node + 1) begin
            tree[node] = tree[2*node] + tree[2*node+1];
          end
        end
      end

      assign sum = {1'b0, count_reg} + {{(COUNT_W + 1 - SUM_W) {1'b0}}, tree[0]};

      always @(posedge clk) begin
        if (rst || clear[bucket]) begin
          count_reg <= {COUNT_W{1'b0}};
        end else if (sum[COUNT_W]) begin
          count_reg <= {COUNT_W{1'b1}};
        end else begin
          count_reg <= sum[COUNT_W-1:0];
        end
      end

      assign count[bucket*COUNT_W+:COUNT_W] = count_reg;
    end
  endgenerate

endmodule
