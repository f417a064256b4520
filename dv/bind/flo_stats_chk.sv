module flo_stats_chk #(
    parameter int MOD_PORTS = 8,
    parameter int MODULES = 8,
    parameter int PORTS = 64,
    parameter int PORT_W = 6,
    parameter int KINDS = 7,
    parameter int EVENT_KINDS = 5,
    parameter int CLASSES = 4,
    parameter int CLASS_W = 2,
    parameter int BINS = 16,
    parameter int LOCAL_SOURCES = 16,
    parameter int LOCAL_DOUBLE_SOURCES = 8,
    parameter int LOCAL_SINGLE_FIRST = 8
) (
    input logic                                                  clk,
    input logic                                                  rst,
    input logic                                                  stats_rd_en,
    input logic                                                  stats_wr_en,
    input logic [                         EVENT_KINDS*PORTS-1:0] evt_vld,
    input logic [                 EVENT_KINDS*PORTS*CLASS_W-1:0] evt_class,
    input logic [                    PORTS*KINDS*CLASSES*32-1:0] lane_count,
    input logic [                           CLASSES*BINS*32-1:0] hist_count,
    input logic [MODULES*(LOCAL_SOURCES-LOCAL_SINGLE_FIRST)-1:0] local_single,
    input logic [              MODULES*LOCAL_DOUBLE_SOURCES-1:0] local_double,
    input logic [              MODULES*LOCAL_SOURCES*PORT_W-1:0] local_port
);

  localparam int LANES = PORTS * KINDS * CLASSES;
  localparam int BUCKETS = CLASSES * BINS;
  localparam int LOCAL_SINGLE_SOURCES = LOCAL_SOURCES - LOCAL_SINGLE_FIRST;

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

  // a report counted only against its own module's ports must name one of them
  for (genvar module_index = 0; module_index < MODULES; module_index++) begin : g_module
    for (genvar source = 0; source < LOCAL_SOURCES; source++) begin : g_local
      localparam int INDEX = module_index * LOCAL_SOURCES + source;
      logic reported;
      int   port;

      if (source < LOCAL_SINGLE_FIRST) begin : g_double
        assign reported = local_double[module_index*LOCAL_DOUBLE_SOURCES+source];
      end else if (source < LOCAL_DOUBLE_SOURCES) begin : g_both
        assign reported = local_double[module_index*LOCAL_DOUBLE_SOURCES+source] ||
            local_single[module_index*LOCAL_SINGLE_SOURCES+source-LOCAL_SINGLE_FIRST];
      end else begin : g_single
        assign reported = local_single[module_index*LOCAL_SINGLE_SOURCES+source-LOCAL_SINGLE_FIRST];
      end
      assign port = int'(local_port[INDEX*PORT_W+:PORT_W]);

      local_port_in_module :
      assert property (disable iff (rst) reported |->
          port >= module_index * MOD_PORTS && port < (module_index + 1) * MOD_PORTS)
      else $error("flo_stats: report %0d of module %0d names port %0d", source, module_index, port);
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
    .MOD_PORTS           (MOD_PORTS),
    .MODULES             (MODULES),
    .PORTS               (PORTS),
    .PORT_W              (PORT_W),
    .KINDS               (KINDS),
    .EVENT_KINDS         (EVENT_KINDS),
    .CLASSES             (CLASSES),
    .CLASS_W             (CLASS_W),
    .BINS                (BINS),
    .LOCAL_SOURCES       (ECC_LOCAL_SOURCES),
    .LOCAL_DOUBLE_SOURCES(ECC_LOCAL_DOUBLE_SOURCES),
    .LOCAL_SINGLE_FIRST  (ECC_LOCAL_SINGLE_FIRST)
) stats_chk (
    .clk         (clk),
    .rst         (rst),
    .stats_rd_en (stats_rd_en),
    .stats_wr_en (stats_wr_en),
    .evt_vld     (evt_vld),
    .evt_class   (evt_class),
    .lane_count  (lane_count),
    .hist_count  (hist_count),
    .local_single(ecc_local_single),
    .local_double(ecc_local_double),
    .local_port  (ecc_local_port)
);
