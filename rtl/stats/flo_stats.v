module flo_stats (
    clk,
    rst,
    cell_in_vld,
    cell_in_class,
    cell_out_vld,
    cell_out_class,
    cell_out_latency,
    drop_room_vld,
    drop_room_class,
    drop_poison_vld,
    drop_poison_class,
    drop_flush_vld,
    drop_flush_class,
    ecc_bank_single,
    ecc_bank_double,
    ecc_bank_class,
    ecc_single,
    ecc_double,
    ecc_port,
    ecc_class,
    ecc_local_single,
    ecc_local_double,
    ecc_local_port,
    ecc_local_class,
    hdr_err_vld,
    frame_err_vld,
    stats_rd_en,
    stats_wr_en,
    stats_addr,
    stats_rd_data
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;
  parameter ECC_DOUBLE_SOURCES = 2 * CENTERS * MODULES + MOD_PORTS * MODULES;
  parameter ECC_SINGLE_FIRST = CENTERS * MODULES;
  parameter ECC_SOURCES = ECC_DOUBLE_SOURCES + CENTERS * MODULES;
  parameter ECC_LOCAL_SOURCES = 2 * CENTERS;
  parameter ECC_LOCAL_DOUBLE_SOURCES = CENTERS;
  parameter ECC_LOCAL_SINGLE_FIRST = CENTERS;

  `include "flo_defs.vh"

  localparam COUNT_W = 32;
  localparam STATS_ADDR_W = 12;
  localparam BIN_W = 4;
  localparam BINS = 16;
  localparam MAX_PORTS = 64;
  localparam MAX_CLASSES = 4;

  // counter kinds in address order within a (port, class) block
  localparam KIND_CELLS_IN = 0;
  localparam KIND_CELLS_OUT = 1;
  localparam KIND_DROP_ROOM = 2;
  localparam KIND_DROP_POISON = 3;
  localparam KIND_DROP_FLUSH = 4;
  localparam KIND_ECC_SINGLE = 5;
  localparam KIND_ECC_DOUBLE = 6;
  localparam KINDS = 7;
  localparam EVENT_KINDS = 5;
  localparam ECC_SINGLE_SOURCES = ECC_SOURCES - ECC_SINGLE_FIRST;
  localparam ECC_LOCAL_SINGLE_SOURCES = ECC_LOCAL_SOURCES - ECC_LOCAL_SINGLE_FIRST;
  localparam SINGLE_W = $clog2(ECC_LOCAL_SINGLE_SOURCES + ECC_SINGLE_SOURCES + 2);
  localparam DOUBLE_W = $clog2(ECC_LOCAL_DOUBLE_SOURCES + ECC_DOUBLE_SOURCES + 2);

  // counter windows as word addresses
  localparam [STATS_ADDR_W-1:0] CELL_BASE = 12'h400;
  localparam [STATS_ADDR_W-1:0] CELL_END = 12'hC00;
  localparam [4:0] PORT_WINDOW = 5'b11000;
  localparam [5:0] HIST_WINDOW = 6'b110100;

  localparam KIND_SLOTS = 8;
  localparam CELL_SLOTS = MAX_PORTS * MAX_CLASSES * KIND_SLOTS;
  localparam PORT_SLOTS = MAX_PORTS * 2;
  localparam HIST_SLOTS = MAX_CLASSES * BINS;

  input clk;
  input rst;
  input [PORTS-1:0] cell_in_vld;
  input [PORTS*CLASS_W-1:0] cell_in_class;
  input [PORTS-1:0] cell_out_vld;
  input [PORTS*CLASS_W-1:0] cell_out_class;
  input [PORTS*LATENCY_W-1:0] cell_out_latency;
  input [PORTS-1:0] drop_room_vld;
  input [PORTS*CLASS_W-1:0] drop_room_class;
  input [PORTS-1:0] drop_poison_vld;
  input [PORTS*CLASS_W-1:0] drop_poison_class;
  input [PORTS-1:0] drop_flush_vld;
  input [PORTS*CLASS_W-1:0] drop_flush_class;
  input [PORTS-1:0] ecc_bank_single;
  input [PORTS-1:0] ecc_bank_double;
  input [PORTS*CLASS_W-1:0] ecc_bank_class;
  input [ECC_SINGLE_SOURCES-1:0] ecc_single;
  input [ECC_DOUBLE_SOURCES-1:0] ecc_double;
  input [ECC_SOURCES*PORT_W-1:0] ecc_port;
  input [ECC_SOURCES*CLASS_W-1:0] ecc_class;
  input [MODULES*ECC_LOCAL_SINGLE_SOURCES-1:0] ecc_local_single;
  input [MODULES*ECC_LOCAL_DOUBLE_SOURCES-1:0] ecc_local_double;
  input [MODULES*ECC_LOCAL_SOURCES*PORT_W-1:0] ecc_local_port;
  input [MODULES*ECC_LOCAL_SOURCES*CLASS_W-1:0] ecc_local_class;
  input [PORTS-1:0] hdr_err_vld;
  input [PORTS-1:0] frame_err_vld;
  input stats_rd_en;
  input stats_wr_en;
  input [STATS_ADDR_W-1:0] stats_addr;
  output [COUNT_W-1:0] stats_rd_data;

  reg     [          EVENT_KINDS*PORTS-1:0] evt_vld_reg;
  reg     [  EVENT_KINDS*PORTS*CLASS_W-1:0] evt_class_reg;
  reg     [                PORTS*BIN_W-1:0] evt_bin_reg;
  reg     [                      PORTS-1:0] hdr_err_reg;
  reg     [                      PORTS-1:0] frame_err_reg;
  reg     [                    COUNT_W-1:0] rd_data_reg;
  reg     [                PORTS*BIN_W-1:0] bin;
  integer                                   port;

  wire    [          EVENT_KINDS*PORTS-1:0] evt_vld;
  wire    [  EVENT_KINDS*PORTS*CLASS_W-1:0] evt_class;
  wire    [     PORTS*CLASSES*SINGLE_W-1:0] single_inc;
  wire    [     PORTS*CLASSES*DOUBLE_W-1:0] double_inc;
  wire    [                           10:0] cell_offset;
  wire    [         CELL_SLOTS*COUNT_W-1:0] cell_view;
  wire    [         PORT_SLOTS*COUNT_W-1:0] port_view;
  wire    [                            5:0] cell_port;
  wire    [                            1:0] cell_class;
  wire    [                            2:0] cell_kind;
  wire    [                            5:0] port_index;
  wire                                      port_kind;
  wire    [                            1:0] hist_class;
  wire    [                            3:0] hist_bin;
  wire                                      in_cell;
  wire                                      in_port;
  wire                                      in_hist;
  wire    [         HIST_SLOTS*COUNT_W-1:0] hist_view;
  wire    [PORTS*KINDS*CLASSES*COUNT_W-1:0] lane_count;
  wire    [       CLASSES*BINS*COUNT_W-1:0] hist_count;
  wire    [               CLASSES*BINS-1:0] hist_clear;

  // events by kind, in address order
  assign evt_vld[KIND_CELLS_IN*PORTS+:PORTS] = cell_in_vld;
  assign evt_vld[KIND_CELLS_OUT*PORTS+:PORTS] = cell_out_vld;
  assign evt_vld[KIND_DROP_ROOM*PORTS+:PORTS] = drop_room_vld;
  assign evt_vld[KIND_DROP_POISON*PORTS+:PORTS] = drop_poison_vld;
  assign evt_vld[KIND_DROP_FLUSH*PORTS+:PORTS] = drop_flush_vld;
  assign evt_class[KIND_CELLS_IN*PORTS*CLASS_W+:PORTS*CLASS_W] = cell_in_class;
  assign evt_class[KIND_CELLS_OUT*PORTS*CLASS_W+:PORTS*CLASS_W] = cell_out_class;
  assign evt_class[KIND_DROP_ROOM*PORTS*CLASS_W+:PORTS*CLASS_W] = drop_room_class;
  assign evt_class[KIND_DROP_POISON*PORTS*CLASS_W+:PORTS*CLASS_W] = drop_poison_class;
  assign evt_class[KIND_DROP_FLUSH*PORTS*CLASS_W+:PORTS*CLASS_W] = drop_flush_class;

  // latency bin, eight cycles wide; the saturated latency puts 120 and more
  // in the last bin
  always @* begin
    for (port = 0; port < PORTS; port = port + 1) begin
      bin[port*BIN_W+:BIN_W] = cell_out_latency[port*LATENCY_W+3+:BIN_W];
    end
  end

  // event register, every counter lags its event by one cycle
  always @(posedge clk) begin
    if (rst) begin
      evt_vld_reg   <= {(EVENT_KINDS * PORTS) {1'b0}};
      hdr_err_reg   <= {PORTS{1'b0}};
      frame_err_reg <= {PORTS{1'b0}};
    end else begin
      evt_vld_reg   <= evt_vld;
      hdr_err_reg   <= hdr_err_vld;
      frame_err_reg <= frame_err_vld;
    end
    evt_class_reg <= evt_class;
    evt_bin_reg   <= bin;
  end

  // ecc reports, summed a cycle later than the other events
  flo_stats_ecc #(
      .MOD_PORTS           (MOD_PORTS),
      .CENTERS             (CENTERS),
      .MODULES             (MODULES),
      .CLASSES             (CLASSES),
      .SOURCES             (ECC_SOURCES),
      .DOUBLE_SOURCES      (ECC_DOUBLE_SOURCES),
      .SINGLE_FIRST        (ECC_SINGLE_FIRST),
      .LOCAL_SOURCES       (ECC_LOCAL_SOURCES),
      .LOCAL_DOUBLE_SOURCES(ECC_LOCAL_DOUBLE_SOURCES),
      .LOCAL_SINGLE_FIRST  (ECC_LOCAL_SINGLE_FIRST)
  ) ecc (
      .clk         (clk),
      .rst         (rst),
      .bank_single (ecc_bank_single),
      .bank_double (ecc_bank_double),
      .bank_class  (ecc_bank_class),
      .src_single  (ecc_single),
      .src_double  (ecc_double),
      .src_port    (ecc_port),
      .src_class   (ecc_class),
      .local_single(ecc_local_single),
      .local_double(ecc_local_double),
      .local_port  (ecc_local_port),
      .local_class (ecc_local_class),
      .single_inc  (single_inc),
      .double_inc  (double_inc)
  );

  // address decode
  assign cell_offset = stats_addr[10:0] - CELL_BASE[10:0];
  assign cell_port = cell_offset[10:5];
  assign cell_class = cell_offset[4:3];
  assign cell_kind = cell_offset[2:0];
  assign port_index = stats_addr[6:1];
  assign port_kind = stats_addr[0];
  assign hist_class = stats_addr[5:4];
  assign hist_bin = stats_addr[3:0];
  assign in_cell = (stats_addr >= CELL_BASE) && (stats_addr < CELL_END);
  assign in_port = (stats_addr[11:7] == PORT_WINDOW);
  assign in_hist = (stats_addr[11:6] == HIST_WINDOW);

  // per-(port, class) counters
  genvar g;
  genvar kind;
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_port
      localparam [5:0] PORT_ID = g;

      for (kind = 0; kind < KINDS; kind = kind + 1) begin : g_kind
        localparam [2:0] KIND_ID = kind;
        wire               lane_hit;
        wire [CLASSES-1:0] lane_clear;

        assign lane_hit   = stats_wr_en && in_cell && cell_port == PORT_ID && cell_kind == KIND_ID;
        assign lane_clear = lane_hit ? class_onehot(cell_class) : {CLASSES{1'b0}};

        if (kind == KIND_ECC_SINGLE) begin : g_single
          flo_stats_sum #(
              .CLASSES(CLASSES),
              .INC_W  (SINGLE_W)
          ) lane (
              .clk  (clk),
              .rst  (rst),
              .inc  (single_inc[g*CLASSES*SINGLE_W+:CLASSES*SINGLE_W]),
              .clear(lane_clear),
              .count(lane_count[(g*KINDS+kind)*CLASSES*COUNT_W+:CLASSES*COUNT_W])
          );
        end else if (kind == KIND_ECC_DOUBLE) begin : g_double
          flo_stats_sum #(
              .CLASSES(CLASSES),
              .INC_W  (DOUBLE_W)
          ) lane (
              .clk  (clk),
              .rst  (rst),
              .inc  (double_inc[g*CLASSES*DOUBLE_W+:CLASSES*DOUBLE_W]),
              .clear(lane_clear),
              .count(lane_count[(g*KINDS+kind)*CLASSES*COUNT_W+:CLASSES*COUNT_W])
          );
        end else begin : g_event
          flo_stats_lane #(
              .CLASSES(CLASSES)
          ) lane (
              .clk      (clk),
              .rst      (rst),
              .evt_vld  (evt_vld_reg[kind*PORTS+g]),
              .evt_class(evt_class_reg[(kind*PORTS+g)*CLASS_W+:CLASS_W]),
              .clear    (lane_clear),
              .count    (lane_count[(g*KINDS+kind)*CLASSES*COUNT_W+:CLASSES*COUNT_W])
          );
        end
      end

      // per-port error counters
      reg [COUNT_W-1:0] hdr_count_reg;
      reg [COUNT_W-1:0] frame_count_reg;
      wire hdr_clear;
      wire frame_clear;

      assign hdr_clear   = stats_wr_en && in_port && port_index == PORT_ID && !port_kind;
      assign frame_clear = stats_wr_en && in_port && port_index == PORT_ID && port_kind;

      always @(posedge clk) begin
        if (rst || hdr_clear) begin
          hdr_count_reg <= {COUNT_W{1'b0}};
        end else if (hdr_err_reg[g] && !(&hdr_count_reg)) begin
          hdr_count_reg <= hdr_count_reg + 1'b1;
        end
        if (rst || frame_clear) begin
          frame_count_reg <= {COUNT_W{1'b0}};
        end else if (frame_err_reg[g] && !(&frame_count_reg)) begin
          frame_count_reg <= frame_count_reg + 1'b1;
        end
      end

      assign port_view[(2*g)*COUNT_W+:COUNT_W]   = hdr_count_reg;
      assign port_view[(2*g+1)*COUNT_W+:COUNT_W] = frame_count_reg;
    end

    for (g = PORTS; g < MAX_PORTS; g = g + 1) begin : g_absent
      assign port_view[(2*g)*COUNT_W+:2*COUNT_W] = {(2 * COUNT_W) {1'b0}};
    end
  endgenerate

  function [CLASSES-1:0] class_onehot;
    input [1:0] index;
    integer class_index;
    begin
      class_onehot = {CLASSES{1'b0}};
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin
        class_onehot[class_index] = (index == class_index[1:0]);
      end
    end
  endfunction

  // latency histograms
  genvar bucket;
  generate
    for (bucket = 0; bucket < CLASSES * BINS; bucket = bucket + 1) begin : g_hist_clear
      localparam [5:0] BUCKET_ID = bucket;
      assign hist_clear[bucket] = stats_wr_en && in_hist && {hist_class, hist_bin} == BUCKET_ID;
    end
  endgenerate

  flo_stats_hist #(
      .PORTS  (PORTS),
      .CLASSES(CLASSES)
  ) hist (
      .clk      (clk),
      .rst      (rst),
      .evt_vld  (evt_vld_reg[KIND_CELLS_OUT*PORTS+:PORTS]),
      .evt_class(evt_class_reg[KIND_CELLS_OUT*PORTS*CLASS_W+:PORTS*CLASS_W]),
      .evt_bin  (evt_bin_reg),
      .clear    (hist_clear),
      .count    (hist_count)
  );

  // read view in address order, slots beyond the parameters read 0
  genvar view_port;
  genvar view_class;
  genvar view_kind;
  generate
    for (view_port = 0; view_port < MAX_PORTS; view_port = view_port + 1) begin : g_view_port
      for (
          view_class = 0; view_class < MAX_CLASSES; view_class = view_class + 1
      ) begin : g_view_class
        for (view_kind = 0; view_kind < KIND_SLOTS; view_kind = view_kind + 1) begin : g_view_kind
          localparam SLOT = (view_port * MAX_CLASSES + view_class) * KIND_SLOTS + view_kind;
          localparam LANE = view_port * KINDS + view_kind;
          if (view_port < PORTS && view_class < CLASSES && view_kind < KINDS) begin : g_used
            assign cell_view[SLOT*COUNT_W+:COUNT_W] =
                lane_count[(LANE*CLASSES+view_class)*COUNT_W+:COUNT_W];
          end else begin : g_unused
            assign cell_view[SLOT*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
          end
        end
      end
    end
  endgenerate

  assign hist_view = {{((MAX_CLASSES - CLASSES) * BINS * COUNT_W) {1'b0}}, hist_count};

  // counters read at the setup phase, before this cycle's increments
  always @(posedge clk) begin
    if (rst) begin
      rd_data_reg <= {COUNT_W{1'b0}};
    end else if (stats_rd_en) begin
      if (in_cell) begin
        rd_data_reg <= cell_view[cell_offset*COUNT_W+:COUNT_W];
      end else if (in_port) begin
        rd_data_reg <= port_view[{port_index, port_kind}*COUNT_W+:COUNT_W];
      end else if (in_hist) begin
        rd_data_reg <= hist_view[{hist_class, hist_bin}*COUNT_W+:COUNT_W];
      end else begin
        rd_data_reg <= {COUNT_W{1'b0}};
      end
    end
  end

  assign stats_rd_data = rd_data_reg;

endmodule
