module flo_ecc_merge #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4,
    parameter SOURCES   = 8,
    parameter CAUSE_W   = 4,
    parameter FIELD_W   = 6
) (
    input  wire [                                                SOURCES-1:0] err_vld,
    input  wire [                                        SOURCES*CAUSE_W-1:0] err_cause,
    input  wire [                                        SOURCES*FIELD_W-1:0] err_port,
    input  wire [                                              SOURCES*2-1:0] err_class,
    output reg  [                                      MOD_PORTS*MODULES-1:0] ecc_single_vld,
    output reg  [MOD_PORTS*MODULES*((CLASSES > 1) ? $clog2(CLASSES) : 1)-1:0] ecc_single_class,
    output reg  [                                      MOD_PORTS*MODULES-1:0] ecc_double_vld,
    output reg  [MOD_PORTS*MODULES*((CLASSES > 1) ? $clog2(CLASSES) : 1)-1:0] ecc_double_class
);

  `include "flo_defs.vh"

  localparam [CAUSE_W-1:0] CAUSE_SINGLE = 4;
  localparam [CAUSE_W-1:0] CAUSE_DOUBLE = 5;

  integer port;
  integer source;

  // per source port, the lowest-numbered source wins the class
  always @(*) begin
    ecc_single_vld   = {PORTS{1'b0}};
    ecc_single_class = {PORTS * CLASS_W{1'b0}};
    ecc_double_vld   = {PORTS{1'b0}};
    ecc_double_class = {PORTS * CLASS_W{1'b0}};
    for (port = 0; port < PORTS; port = port + 1) begin
      for (source = SOURCES - 1; source >= 0; source = source - 1) begin
        if (err_vld[source] && err_port[source*FIELD_W+:FIELD_W] == port[FIELD_W-1:0]) begin
          if (err_cause[source*CAUSE_W+:CAUSE_W] == CAUSE_SINGLE) begin
            ecc_single_vld[port] = 1'b1;
            ecc_single_class[port*CLASS_W+:CLASS_W] = err_class[source*2+:CLASS_W];
          end
          if (err_cause[source*CAUSE_W+:CAUSE_W] == CAUSE_DOUBLE) begin
            ecc_double_vld[port] = 1'b1;
            ecc_double_class[port*CLASS_W+:CLASS_W] = err_class[source*2+:CLASS_W];
          end
        end
      end
    end
  end

endmodule
