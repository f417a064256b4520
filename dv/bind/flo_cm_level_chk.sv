module flo_cm_level_chk #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS = 8,
    parameter int MODULES = 8,
    parameter int CLASSES = 4,
    parameter int OM_W = 3,
    parameter int SUM_W = 4
) (
    input logic                           clk,
    input logic                           rst,
    input logic [               OM_W-1:0] om_reg,
    input logic [               OM_W-1:0] backlog_om_reg,
    input logic [      CLASSES*SUM_W-1:0] backlog_reg,
    input logic [  MODULES*CLASSES*2-1:0] level_reg,
    input logic [MODULES*CLASSES*2+8-1:0] m_level_lane
);

  `include "flo_defs.vh"

  localparam int HIGH_CELLS = CM_CLASS_SHARE + 1;
  localparam int LOW_CELLS = HIGH_CELLS / 2;

  logic settled;

  // every lane leaves as a codeword
  logic [LANE_DATA_LEVEL_W-1:0] lane_data;
  logic lane_single;
  logic lane_lost;

  flo_lane_dec #(
      .DATA_W(LANE_DATA_LEVEL_W)
  ) u_dec (
      .lane  (m_level_lane),
      .data  (lane_data),
      .single(lane_single),
      .lost  (lane_lost)
  );

  a_lane_code :
  assert property (@(posedge clk) disable iff (rst) !lane_single && !lane_lost)
  else $error("flo_cm_level: lane %h is not a codeword", $sampled(m_level_lane));

  // a center module never reports the level kept for a lost lane
  logic [MODULES*CLASSES-1:0] level_max;
  for (genvar field = 0; field < MODULES * CLASSES; field++) begin : g_field
    assign level_max[field] = level_reg[field*LEVEL_W+:LEVEL_W] == LEVEL_MAX;
  end

  a_no_max :
  assert property (@(posedge clk) disable iff (rst) level_max == '0)
  else $error("flo_cm_level: LEVEL_MAX in fields %b", $sampled(level_max));

  logic [OM_W-1:0] om_past;
  always_ff @(posedge clk) om_past <= om_reg;

  a_rotation :
  assert property (@(posedge clk) disable iff (rst) !settled ||
      int'(om_reg) == ((int'(om_past) == MODULES - 1) ? 0 : int'(om_past) + 1))
  else $error("flo_cm_level: OM %0d after %0d", $sampled(om_reg), $sampled(om_past));

  // the level written for the OM whose backlog was ready, and no other
  logic [MODULES*CLASSES-1:0] kept;
  logic [MODULES*CLASSES*LEVEL_W-1:0] want;
  logic [MODULES*CLASSES*LEVEL_W-1:0] level_past;
  always_ff @(posedge clk) begin
    settled <= !rst;
    level_past <= level_reg;
    for (int om = 0; om < MODULES; om++) begin
      for (int p = 0; p < CLASSES; p++) begin
        automatic int field = om * CLASSES + p;
        automatic int backlog = int'(backlog_reg[p*SUM_W+:SUM_W]);
        automatic logic [LEVEL_W-1:0] old = level_reg[field*LEVEL_W+:LEVEL_W];
        kept[field] <= om != int'(backlog_om_reg);
        if (backlog == 0) want[field*LEVEL_W+:LEVEL_W] <= LEVEL_IDLE;
        else if (backlog >= HIGH_CELLS) want[field*LEVEL_W+:LEVEL_W] <= LEVEL_HIGH;
        else if (old == LEVEL_HIGH && backlog >= LOW_CELLS)
          want[field*LEVEL_W+:LEVEL_W] <= LEVEL_HIGH;
        else want[field*LEVEL_W+:LEVEL_W] <= LEVEL_LOW;
      end
    end
  end

  logic [MODULES*CLASSES-1:0] field_ok;
  for (genvar field = 0; field < MODULES * CLASSES; field++) begin : g_rule
    assign field_ok[field] = level_reg[field*LEVEL_W+:LEVEL_W] == (kept[field] ?
        level_past[field*LEVEL_W+:LEVEL_W] : want[field*LEVEL_W+:LEVEL_W]);
  end

  a_level_rule :
  assert property (@(posedge clk) disable iff (rst) !settled || &field_ok)
  else $error("flo_cm_level: levels break the rule, fields %b", ~$sampled(field_ok));

endmodule

bind flo_cm_level flo_cm_level_chk #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES),
    .OM_W     (MOD_W),
    .SUM_W    (SUM_W)
) u_flo_cm_level_chk (
    .clk           (clk),
    .rst           (rst),
    .om_reg        (om_reg),
    .backlog_om_reg(backlog_om_reg),
    .backlog_reg   (backlog_reg),
    .level_reg     (level_reg),
    .m_level_lane  (m_level_lane)
);
