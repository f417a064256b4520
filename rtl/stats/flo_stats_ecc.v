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
    local_single,
    local_double,
    local_port,
    local_class,
    single_inc,
    double_inc
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;
  parameter SOURCES = 4;
  parameter DOUBLE_SOURCES = 2;
  parameter SINGLE_FIRST = 0;
  parameter LOCAL_SOURCES = 2;
  parameter LOCAL_DOUBLE_SOURCES = 1;
  parameter LOCAL_SINGLE_FIRST = 1;

  `include "flo_defs.vh"

  localparam SINGLE_SOURCES = SOURCES - SINGLE_FIRST;
  localparam LOCAL_SINGLE_SOURCES = LOCAL_SOURCES - LOCAL_SINGLE_FIRST;
  localparam ALL_LOCAL = MODULES * LOCAL_SOURCES;
  localparam SINGLE_BITS = 1 + LOCAL_SINGLE_SOURCES + SINGLE_SOURCES;
  localparam DOUBLE_BITS = 1 + LOCAL_DOUBLE_SOURCES + DOUBLE_SOURCES;
  localparam SINGLE_W = $clog2(SINGLE_BITS + 1);
  localparam DOUBLE_W = $clog2(DOUBLE_BITS + 1);

  input clk;
  input rst;
  input [PORTS-1:0] bank_single;
  input [PORTS-1:0] bank_double;
  input [PORTS*CLASS_W-1:0] bank_class;
  input [SINGLE_SOURCES-1:0] src_single;
  input [DOUBLE_SOURCES-1:0] src_double;
  input [SOURCES*PORT_W-1:0] src_port;
  input [SOURCES*CLASS_W-1:0] src_class;
  input [MODULES*LOCAL_SINGLE_SOURCES-1:0] local_single;
  input [MODULES*LOCAL_DOUBLE_SOURCES-1:0] local_double;
  input [ALL_LOCAL*PORT_W-1:0] local_port;
  input [ALL_LOCAL*CLASS_W-1:0] local_class;
  output [PORTS*CLASSES*SINGLE_W-1:0] single_inc;
  output [PORTS*CLASSES*DOUBLE_W-1:0] double_inc;

  reg  [                        PORTS-1:0] bank_single_reg;
  reg  [                        PORTS-1:0] bank_double_reg;
  reg  [                PORTS*CLASS_W-1:0] bank_class_reg;
  reg  [               SINGLE_SOURCES-1:0] single_reg;
  reg  [               DOUBLE_SOURCES-1:0] double_reg;
  reg  [               SOURCES*PORT_W-1:0] port_reg;
  reg  [              SOURCES*CLASS_W-1:0] class_reg;
  reg  [ MODULES*LOCAL_SINGLE_SOURCES-1:0] local_single_reg;
  reg  [ MODULES*LOCAL_DOUBLE_SOURCES-1:0] local_double_reg;
  reg  [             ALL_LOCAL*PORT_W-1:0] local_port_reg;
  reg  [            ALL_LOCAL*CLASS_W-1:0] local_class_reg;
  reg  [       PORTS*CLASSES*SINGLE_W-1:0] single_inc_reg;
  reg  [       PORTS*CLASSES*DOUBLE_W-1:0] double_inc_reg;

  wire [              CLASSES*SOURCES-1:0] class_hit;
  wire [            CLASSES*ALL_LOCAL-1:0] local_class_hit;
  wire [       PORTS*CLASSES*SINGLE_W-1:0] single_sum;
  wire [       PORTS*CLASSES*DOUBLE_W-1:0] double_sum;

  // reports, with fields held while idle to keep the match logic quiet
  genvar source;
  genvar module_index;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_source
      wire reported;

      if (source < SINGLE_FIRST) begin : g_double
        assign reported = src_double[source];
      end else if (source < DOUBLE_SOURCES) begin : g_both
        assign reported = src_single[source-SINGLE_FIRST] || src_double[source];
      end else begin : g_single
        assign reported = src_single[source-SINGLE_FIRST];
      end

      always @(posedge clk) begin
        if (reported) begin
          port_reg[source*PORT_W+:PORT_W]    <= src_port[source*PORT_W+:PORT_W];
          class_reg[source*CLASS_W+:CLASS_W] <= src_class[source*CLASS_W+:CLASS_W];
        end
      end
    end

    for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin : g_module
      for (source = 0; source < LOCAL_SOURCES; source = source + 1) begin : g_source
        localparam INDEX = module_index * LOCAL_SOURCES + source;
        wire reported;

        if (source < LOCAL_SINGLE_FIRST) begin : g_double
          assign reported = local_double[module_index*LOCAL_DOUBLE_SOURCES+source];
        end else if (source < LOCAL_DOUBLE_SOURCES) begin : g_both
          assign reported = local_single[module_index*LOCAL_SINGLE_SOURCES+source-LOCAL_SINGLE_FIRST] ||
              local_double[module_index*LOCAL_DOUBLE_SOURCES+source];
        end else begin : g_single
          assign reported = local_single[module_index*LOCAL_SINGLE_SOURCES+source-LOCAL_SINGLE_FIRST];
        end

        always @(posedge clk) begin
          if (reported) begin
            local_port_reg[INDEX*PORT_W+:PORT_W]    <= local_port[INDEX*PORT_W+:PORT_W];
            local_class_reg[INDEX*CLASS_W+:CLASS_W] <= local_class[INDEX*CLASS_W+:CLASS_W];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      bank_single_reg  <= {PORTS{1'b0}};
      bank_double_reg  <= {PORTS{1'b0}};
      single_reg       <= {SINGLE_SOURCES{1'b0}};
      double_reg       <= {DOUBLE_SOURCES{1'b0}};
      local_single_reg <= {(MODULES * LOCAL_SINGLE_SOURCES) {1'b0}};
      local_double_reg <= {(MODULES * LOCAL_DOUBLE_SOURCES) {1'b0}};
    end else begin
      bank_single_reg  <= bank_single;
      bank_double_reg  <= bank_double;
      single_reg       <= src_single;
      double_reg       <= src_double;
      local_single_reg <= local_single;
      local_double_reg <= local_double;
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

      for (source = 0; source < ALL_LOCAL; source = source + 1) begin : g_local
        assign local_class_hit[class_index*ALL_LOCAL+source] =
            local_class_reg[source*CLASS_W+:CLASS_W] == CLASS_ID;
      end
    end
  endgenerate

  // One adder tree per counter. A module's own reports name only its own
  // ports, so a counter sees those of its module and the reports of any port.
  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      localparam [PORT_W-1:0] PORT_ID = port;
      localparam MODULE = port / MOD_PORTS;
      localparam LOCAL_BASE = MODULE * LOCAL_SOURCES;
      wire [SOURCES-1:0] port_hit;
      wire [LOCAL_SOURCES-1:0] local_hit;

      for (source = 0; source < SOURCES; source = source + 1) begin : g_source
        assign port_hit[source] = port_reg[source*PORT_W+:PORT_W] == PORT_ID;
      end

      for (source = 0; source < LOCAL_SOURCES; source = source + 1) begin : g_local
        assign local_hit[source] = local_port_reg[(LOCAL_BASE+source)*PORT_W+:PORT_W] == PORT_ID;
      end

      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
        localparam [CLASS_W-1:0] CLASS_ID = class_index;
        localparam COUNTER = port * CLASSES + class_index;
        wire bank_hit;
        wire [SOURCES-1:0] hits;
        wire [LOCAL_SOURCES-1:0] local_hits;

        assign bank_hit = bank_class_reg[port*CLASS_W+:CLASS_W] == CLASS_ID;
        assign hits = port_hit & class_hit[class_index*SOURCES+:SOURCES];
        assign local_hits = local_hit & local_class_hit[class_index*ALL_LOCAL+LOCAL_BASE+:LOCAL_SOURCES];

        flo_stats_popcount #(
            .WIDTH(SINGLE_BITS)
        ) single_count (
            .bits({
              bank_single_reg[port] && bank_hit,
              local_single_reg[MODULE*LOCAL_SINGLE_SOURCES+:LOCAL_SINGLE_SOURCES] &
                  local_hits[LOCAL_SOURCES-1:LOCAL_SINGLE_FIRST],
              single_reg & hits[SOURCES-1:SINGLE_FIRST]
            }),
            .count(single_sum[COUNTER*SINGLE_W+:SINGLE_W])
        );

        flo_stats_popcount #(
            .WIDTH(DOUBLE_BITS)
        ) double_count (
            .bits({
              bank_double_reg[port] && bank_hit,
              local_double_reg[MODULE*LOCAL_DOUBLE_SOURCES+:LOCAL_DOUBLE_SOURCES] &
                  local_hits[LOCAL_DOUBLE_SOURCES-1:0],
              double_reg & hits[DOUBLE_SOURCES-1:0]
            }),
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
