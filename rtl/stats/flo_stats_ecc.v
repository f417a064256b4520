module flo_stats_ecc (
    clk,
    rst,
    bank_single,
    bank_double,
    bank_class,
    src_single,
    src_double,
    src_port,
    src_class,
    single_inc,
    double_inc
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;
  parameter SOURCES = 4;
  parameter DOUBLE_SOURCES = 2;

  `include "flo_defs.vh"

  localparam SINGLE_W = $clog2(SOURCES + 2);
  localparam DOUBLE_W = $clog2(DOUBLE_SOURCES + 2);

  input clk;
  input rst;
  input [PORTS-1:0] bank_single;
  input [PORTS-1:0] bank_double;
  input [PORTS*CLASS_W-1:0] bank_class;
  input [SOURCES-1:0] src_single;
  input [DOUBLE_SOURCES-1:0] src_double;
  input [SOURCES*PORT_W-1:0] src_port;
  input [SOURCES*CLASS_W-1:0] src_class;
  output [PORTS*CLASSES*SINGLE_W-1:0] single_inc;
  output [PORTS*CLASSES*DOUBLE_W-1:0] double_inc;

  reg  [                 PORTS-1:0] bank_single_reg;
  reg  [                 PORTS-1:0] bank_double_reg;
  reg  [         PORTS*CLASS_W-1:0] bank_class_reg;
  reg  [               SOURCES-1:0] single_reg;
  reg  [        DOUBLE_SOURCES-1:0] double_reg;
  reg  [        SOURCES*PORT_W-1:0] port_reg;
  reg  [       SOURCES*CLASS_W-1:0] class_reg;
  reg  [PORTS*CLASSES*SINGLE_W-1:0] single_inc_reg;
  reg  [PORTS*CLASSES*DOUBLE_W-1:0] double_inc_reg;

  wire [       CLASSES*SOURCES-1:0] class_hit;
  wire [PORTS*CLASSES*SINGLE_W-1:0] single_sum;
  wire [PORTS*CLASSES*DOUBLE_W-1:0] double_sum;

  // reports, with fields held while idle to keep the match logic quiet
  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      wire reported;

      if (source < DOUBLE_SOURCES) begin : g_both
        assign reported = src_single[source] || src_double[source];
      end else begin : g_single
        assign reported = src_single[source];
      end

      always @(posedge clk) begin
        if (reported) begin
          port_reg[source*PORT_W+:PORT_W]    <= src_port[source*PORT_W+:PORT_W];
          class_reg[source*CLASS_W+:CLASS_W] <= src_class[source*CLASS_W+:CLASS_W];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      bank_single_reg <= {PORTS{1'b0}};
      bank_double_reg <= {PORTS{1'b0}};
      single_reg      <= {SOURCES{1'b0}};
      double_reg      <= {DOUBLE_SOURCES{1'b0}};
    end else begin
      bank_single_reg <= bank_single;
      bank_double_reg <= bank_double;
      single_reg      <= src_single;
      double_reg      <= src_double;
    end
    bank_class_reg <= bank_class;
  end

  // class match, shared by every port
  genvar class_index;
  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class_hit
      localparam [CLASS_W-1:0] CLASS_ID = class_index;

      for (source = 0; source < SOURCES; source = source + 1) begin : g_source
        assign class_hit[class_index*SOURCES+source] =
            class_reg[source*CLASS_W+:CLASS_W] == CLASS_ID;
      end
    end
  endgenerate

  // one adder tree per counter
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      localparam [PORT_W-1:0] PORT_ID = port;
      wire [SOURCES-1:0] port_hit;

      for (source = 0; source < SOURCES; source = source + 1) begin : g_source
        assign port_hit[source] = port_reg[source*PORT_W+:PORT_W] == PORT_ID;
      end

      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
        localparam [CLASS_W-1:0] CLASS_ID = class_index;
        localparam COUNTER = port * CLASSES + class_index;
        wire bank_hit;
        wire [SOURCES-1:0] hits;

        assign bank_hit = bank_class_reg[port*CLASS_W+:CLASS_W] == CLASS_ID;
        assign hits = port_hit & class_hit[class_index*SOURCES+:SOURCES];

        flo_stats_popcount #(
            .WIDTH(SOURCES + 1)
        ) single_count (
            .bits ({bank_single_reg[port] && bank_hit, single_reg & hits}),
            .count(single_sum[COUNTER*SINGLE_W+:SINGLE_W])
        );

        flo_stats_popcount #(
            .WIDTH(DOUBLE_SOURCES + 1)
        ) double_count (
            .bits ({bank_double_reg[port] && bank_hit, double_reg & hits[DOUBLE_SOURCES-1:0]}),
            .count(double_sum[COUNTER*DOUBLE_W+:DOUBLE_W])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      single_inc_reg <= {(PORTS * CLASSES * SINGLE_W) {1'b0}};
      double_inc_reg <= {(PORTS * CLASSES * DOUBLE_W) {1'b0}};
    end else begin
      single_inc_reg <= single_sum;
      double_inc_reg <= double_sum;
    end
  end

  assign single_inc = single_inc_reg;
  assign double_inc = double_inc_reg;

endmodule
