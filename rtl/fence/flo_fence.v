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
    input  wire [        CENTERS-1:0] cm_lost,
    input  wire [        CENTERS-1:0] im_lost,
    input  wire [        CENTERS-1:0] cm_empty,
    input  wire [        CENTERS-1:0] cm_repaired,
    output wire [        CENTERS-1:0] cm_enable,
    output wire [        CENTERS-1:0] resync_im,
    output wire [        CENTERS-1:0] repair,
    output wire [        CENTERS-1:0] fence_status,
    output wire [        CENTERS-1:0] draining,
    output wire [        CENTERS-1:0] fence_auto
);

  `include "flo_defs.vh"

  // cycles a disable needs to pass every dispatcher's grant stage
  localparam GUARD = 17;
  localparam GUARD_W = $clog2(GUARD + 1);

  // cycles of empty banks and links before the counts are cleared, to cover
  // the returns and drop notices still on the return networks
  localparam SETTLE = 12;
  localparam SETTLE_W = $clog2(SETTLE + 1);

  localparam [2:0] STATE_SERVICE = 3'd0;
  localparam [2:0] STATE_DRAIN = 3'd1;
  localparam [2:0] STATE_FENCED = 3'd2;
  localparam [2:0] STATE_REPAIR = 3'd3;
  localparam [2:0] STATE_RESYNC = 3'd4;
  localparam [2:0] STATE_DONE = 3'd5;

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
      reg  [         2:0] state_reg;
      reg  [         2:0] state_next;
      reg  [ GUARD_W-1:0] guard_reg;
      reg  [ GUARD_W-1:0] guard_next;
      reg  [SETTLE_W-1:0] settle_reg;
      reg  [SETTLE_W-1:0] settle_next;
      reg                 repair_reg;
      reg                 im_repair_reg;
      reg                 clear_im;
      wire                all_idle;
      wire [ MODULES-1:0] idle_slice;
      wire                guard_done;
      wire                settled;

      genvar module_index;
      for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin : g_idle
        assign idle_slice[module_index] = cm_idle[module_index*CENTERS+center];
      end
      assign all_idle = &idle_slice;
      assign guard_done = guard_reg == GUARD[GUARD_W-1:0];
      assign settled = settle_reg == SETTLE[SETTLE_W-1:0];

      // A module under repair waits for the CM to repair the OM locations
      // that its losses named, then drains, and then has the IMs' counts
      // toward it cleared. It stays out of service until then, whatever the
      // request, because its counts are wrong. A further loss before the
      // clear sends it back to wait for the locations.
      always @(*) begin
        state_next = state_reg;
        guard_next = guard_reg;
        settle_next = {SETTLE_W{1'b0}};
        clear_im = 1'b0;
        if ((state_reg != STATE_SERVICE) && !guard_done) begin
          guard_next = guard_reg + 1'b1;
        end
        case (state_reg)
          STATE_SERVICE: begin
            guard_next = {GUARD_W{1'b0}};
            if (fence_req[center]) begin
              state_next = STATE_DRAIN;
            end
          end
          STATE_DRAIN: begin
            if (repair_reg) begin
              state_next = STATE_REPAIR;
            end else if (!fence_req[center]) begin
              state_next = STATE_SERVICE;
            end else if (guard_done && all_idle) begin
              state_next = STATE_FENCED;
            end
          end
          STATE_REPAIR: begin
            if (!cm_lost[center] && cm_repaired[center]) begin
              state_next = STATE_RESYNC;
            end
          end
          STATE_RESYNC: begin
            if (guard_done && cm_empty[center]) begin
              settle_next = settled ? settle_reg : settle_reg + 1'b1;
            end
            if (cm_lost[center]) begin
              state_next  = STATE_REPAIR;
              settle_next = {SETTLE_W{1'b0}};
            end else if (settled) begin
              state_next  = STATE_DONE;
              settle_next = {SETTLE_W{1'b0}};
              clear_im    = 1'b1;
            end
          end
          // one more cycle out of service while the credit blocks clear
          STATE_DONE: begin
            if (cm_lost[center]) begin
              state_next = STATE_REPAIR;
            end else begin
              state_next = fence_req[center] ? STATE_FENCED : STATE_SERVICE;
            end
          end
          default: begin
            if (repair_reg) begin
              state_next = STATE_REPAIR;
            end else if (!fence_req[center]) begin
              state_next = STATE_SERVICE;
            end
          end
        endcase
      end

      always @(posedge clk) begin
        if (rst) begin
          state_reg <= STATE_SERVICE;
          guard_reg <= {GUARD_W{1'b0}};
          settle_reg <= {SETTLE_W{1'b0}};
          repair_reg <= 1'b0;
          im_repair_reg <= 1'b0;
        end else begin
          state_reg <= state_next;
          guard_reg <= guard_next;
          settle_reg <= settle_next;
          repair_reg <= cm_lost[center] || (repair_reg && !clear_im);
          im_repair_reg <= im_lost[center] || (im_repair_reg && !clear_im);
        end
      end

      assign cm_enable[center]    = (state_reg == STATE_SERVICE) && !fence_req[center];
      assign fence_status[center] = (state_reg == STATE_FENCED);
      assign draining[center]     = (state_reg != STATE_SERVICE) && (state_reg != STATE_FENCED);
      assign resync_im[center]    = clear_im;
      // only a loss on the way to an IM leaves the IMs' counts toward it wrong
      assign repair[center]       = im_repair_reg;
    end
  endgenerate

endmodule
