module flo_fence #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire [        CENTERS-1:0] fence_req,
    input  wire [MODULES*CENTERS-1:0] cm_idle,
    input  wire                       auto_fence,
    input  wire [        CENTERS-1:0] cm_fatal,
    output wire [        CENTERS-1:0] cm_enable,
    output wire [        CENTERS-1:0] fence_status,
    output wire [        CENTERS-1:0] draining,
    output wire [        CENTERS-1:0] fence_auto
);

  `include "flo_defs.vh"

  // cycles a disable needs to pass every dispatcher's grant stage
  localparam GUARD = 16;
  localparam GUARD_W = $clog2(GUARD + 1);

  localparam [1:0] STATE_SERVICE = 2'd0;
  localparam [1:0] STATE_DRAIN = 2'd1;
  localparam [1:0] STATE_FENCED = 2'd2;

  reg  [CENTERS-1:0] fatal_reg;
  wire [CENTERS-1:0] in_service;
  wire [CENTERS-1:0] blamed;
  wire [CENTERS-1:0] spared;

  // automatic fence
  always @(posedge clk) begin
    if (rst) begin
      fatal_reg <= {CENTERS{1'b0}};
    end else begin
      fatal_reg <= cm_fatal;
    end
  end

  assign in_service = ~fence_req;
  assign blamed = auto_fence ? (fatal_reg & in_service) : {CENTERS{1'b0}};

  // when every module left in service is blamed, the lowest-numbered one stays
  assign spared = ((in_service & ~blamed) == {CENTERS{1'b0}}) ? (blamed & (~blamed + 1'b1)) :
      {CENTERS{1'b0}};
  assign fence_auto = blamed & ~spared;

  genvar center;
  generate
    for (center = 0; center < CENTERS; center = center + 1) begin : g_center
      reg  [        1:0] state_reg;
      reg  [        1:0] state_next;
      reg  [GUARD_W-1:0] guard_reg;
      reg  [GUARD_W-1:0] guard_next;
      wire               all_idle;
      wire [MODULES-1:0] idle_slice;

      genvar module_index;
      for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin : g_idle
        assign idle_slice[module_index] = cm_idle[module_index*CENTERS+center];
      end
      assign all_idle = &idle_slice;

      always @(*) begin
        state_next = state_reg;
        guard_next = guard_reg;
        case (state_reg)
          STATE_SERVICE: begin
            guard_next = {GUARD_W{1'b0}};
            if (fence_req[center]) begin
              state_next = STATE_DRAIN;
            end
          end
          STATE_DRAIN: begin
            if (guard_reg != GUARD[GUARD_W-1:0]) begin
              guard_next = guard_reg + 1'b1;
            end
            if (!fence_req[center]) begin
              state_next = STATE_SERVICE;
            end else if (guard_reg == GUARD[GUARD_W-1:0] && all_idle) begin
              state_next = STATE_FENCED;
            end
          end
          default: begin
            if (!fence_req[center]) begin
              state_next = STATE_SERVICE;
            end
          end
        endcase
      end

      always @(posedge clk) begin
        if (rst) begin
          state_reg <= STATE_SERVICE;
          guard_reg <= {GUARD_W{1'b0}};
        end else begin
          state_reg <= state_next;
          guard_reg <= guard_next;
        end
      end

      assign cm_enable[center]    = (state_reg == STATE_SERVICE) && !fence_req[center];
      assign fence_status[center] = (state_reg == STATE_FENCED);
      assign draining[center]     = (state_reg == STATE_DRAIN);
    end
  endgenerate

endmodule
