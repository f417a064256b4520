module flo_stats_chk #(
    parameter int PORTS   = 64,
    parameter int KINDS   = 7,
    parameter int EVENT_KINDS = 5,
    parameter int CLASSES = 4,
    parameter int CLASS_W = 2,
    parameter int BINS    = 16
) (
    input logic                                 clk,
    input logic                                 rst,
    input logic                                 stats_rd_en,
    input logic                                 stats_wr_en,
    input logic [        EVENT_KINDS*PORTS-1:0] evt_vld,
    input logic [EVENT_KINDS*PORTS*CLASS_W-1:0] evt_class,
    input logic [   PORTS*KINDS*CLASSES*32-1:0] lane_count,
    input logic [          CLASSES*BINS*32-1:0] hist_count
);

  localparam int LANES = PORTS * KINDS * CLASSES;
  localparam int BUCKETS = CLASSES * BINS;

  logic [PORTS*KINDS*CLASSES*32-1:0] lane_count_q;
  logic [CLASSES*BINS*32-1:0] hist_count_q;
  logic out_of_reset_q;

  always_ff @(posedge clk) begin
    lane_count_q   <= lane_count;
    hist_count_q   <= hist_count;
    out_of_reset_q <= !rst;
  end

  default clocking cb @(posedge clk);
  endclocking

  // one apb phase at a time
  read_or_clear :
  assert property (disable iff (rst) !(stats_rd_en && stats_wr_en))
  else $error("flo_stats: read and clear in one cycle");

  // classes of valid events
  for (genvar event_index = 0; event_index < EVENT_KINDS * PORTS; event_index++) begin : g_event
    class_in_range :
    assert property (disable iff (rst) evt_vld[event_index] |->
        int'(evt_class[event_index*CLASS_W+:CLASS_W]) < CLASSES)
    else $error("flo_stats: event %0d with class out of range", event_index);
  end

  // an event counter steps by one, an ecc counter by any amount, and either
  // holds, saturates or is cleared
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int KIND = (lane / CLASSES) % KINDS;
    logic [31:0] current;
    logic [31:0] previous;
    assign current  = lane_count[lane*32+:32];
    assign previous = lane_count_q[lane*32+:32];

    if (KIND < EVENT_KINDS) begin : g_event_lane
      lane_step :
      assert property (disable iff (rst) out_of_reset_q |->
          current == previous || current == 32'd0 || (previous != 32'hFFFFFFFF && current == previous + 32'd1))
      else $error("flo_stats: counter %0d went from %0d to %0d", lane, previous, current);
    end else begin : g_ecc_lane
      lane_rise :
      assert property (disable iff (rst) out_of_reset_q |-> current >= previous || current == 32'd0)
      else $error("flo_stats: counter %0d went from %0d to %0d", lane, previous, current);
    end
  end

  for (genvar bucket = 0; bucket < BUCKETS; bucket++) begin : g_bucket
    logic [31:0] current;
    logic [31:0] previous;
    assign current  = hist_count[bucket*32+:32];
    assign previous = hist_count_q[bucket*32+:32];

    bucket_step :
    assert property (disable iff (rst) out_of_reset_q |->
        current == 32'd0 || (current >= previous && 33'(current) <= 33'(previous) + 33'(PORTS)))
    else $error("flo_stats: histogram bin %0d went from %0d to %0d", bucket, previous, current);
  end

endmodule

bind flo_stats flo_stats_chk #(
    .PORTS  (PORTS),
    .KINDS  (KINDS),
    .EVENT_KINDS(EVENT_KINDS),
    .CLASSES(CLASSES),
    .CLASS_W(CLASS_W),
    .BINS   (BINS)
) stats_chk (
    .clk        (clk),
    .rst        (rst),
    .stats_rd_en(stats_rd_en),
    .stats_wr_en(stats_wr_en),
    .evt_vld    (evt_vld),
    .evt_class  (evt_class),
    .lane_count (lane_count),
    .hist_count (hist_count)
);
