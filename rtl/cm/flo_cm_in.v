module flo_cm_in (
    clk,
    rst,
    module_id,
    s_link_vld,
    s_link_sop,
    s_link_data,
    s_link_ctl,
    wr_banks,
    wr_loc,
    wr_src_in,
    wr_map,
    wr_data,
    sbe_vld,
    sbe_port,
    sbe_class,
    drop
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;

  `include "flo_defs.vh"

  localparam LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam LOC_W = (LOCS > 1) ? $clog2(LOCS) : 1;
  localparam MC_LOC = MOD_PORTS * CLASSES;
  localparam BANK_W = CELL_CODE_BITS + CODE_BITS;

  input wire clk;
  input wire rst;
  input wire [MOD_W-1:0] module_id;
  input wire s_link_vld;
  input wire s_link_sop;
  input wire [LINK_BITS-1:0] s_link_data;
  input wire [CTL_CODE_BITS-1:0] s_link_ctl;
  output wire [MODULES-1:0] wr_banks;
  output wire [LOC_W-1:0] wr_loc;
  output wire [IN_W-1:0] wr_src_in;
  output wire [PORTS-1:0] wr_map;
  output wire [BANK_W-1:0] wr_data;
  output wire sbe_vld;
  output wire [PORT_W-1:0] sbe_port;
  output wire [CLASS_W-1:0] sbe_class;
  output wire drop;

  reg  [LINK_BITS-1:0] beat0_reg;
  reg  [CODE_BITS-1:0] side_reg;
  reg                  open_reg;
  reg  [  MODULES-1:0] banks_reg;
  reg  [    LOC_W-1:0] loc_reg;
  reg  [     IN_W-1:0] src_in_reg;
  reg  [    PORTS-1:0] map_reg;
  reg                  sbe_reg;
  reg  [  CLASS_W-1:0] class_reg;
  reg                  drop_reg;

  wire [WORD_BITS-1:0] ctl_word;
  wire [WORD_BITS-1:0] map_word;
  wire                 ctl_single;
  wire                 ctl_double;
  wire                 map_single;
  wire                 map_double;

  // control words
  flo_secded_dec ctl_dec (
      .code  (s_link_ctl[0+:CODE_BITS]),
      .data  (ctl_word),
      .single(ctl_single),
      .double(ctl_double)
  );

  flo_secded_dec map_dec (
      .code  (s_link_ctl[CODE_BITS+:CODE_BITS]),
      .data  (map_word),
      .single(map_single),
      .double(map_double)
  );

  wire    [ CTL_DEST_W-1:0] dest = ctl_word[CTL_DEST_LSB+:CTL_DEST_W];
  wire                      multicast = ctl_word[CTL_MC_BIT];
  wire    [CTL_CLASS_W-1:0] class_field = ctl_word[CTL_CLASS_LSB+:CTL_CLASS_W];
  wire    [    CLASS_W-1:0] cell_class = class_field[CLASS_W-1:0];
  wire    [       IN_W-1:0] src_in = ctl_word[CTL_SRC_IN_LSB+:IN_W];

  // output module and port of a unicast destination, compared against
  // constant module boundaries instead of dividing
  wire    [           31:0] dest_wide = {{(32 - CTL_DEST_W) {1'b0}}, dest};
  reg     [    MODULES-1:0] dest_om;
  reg     [           31:0] dest_rest;
  integer                   om;
  always @* begin
    dest_om   = {{(MODULES - 1) {1'b0}}, 1'b1};
    dest_rest = dest_wide;
    for (om = 1; om < MODULES; om = om + 1) begin
      if (dest_wide >= om * MOD_PORTS) begin
        dest_om   = {{(MODULES - 1) {1'b0}}, 1'b1} << om;
        dest_rest = dest_wide - om * MOD_PORTS;
      end
    end
  end

  // output modules holding a member
  reg [MODULES-1:0] member_om;
  integer slice;
  always @* begin
    for (slice = 0; slice < MODULES; slice = slice + 1) begin
      member_om[slice] = |map_word[slice*MOD_PORTS+:MOD_PORTS];
    end
  end

  wire [31:0] class_wide = {{(32 - CLASS_W) {1'b0}}, cell_class};
  wire [31:0] loc_wide = multicast ? MC_LOC + class_wide : dest_rest * CLASSES + class_wide;
  wire [LOC_W-1:0] cell_loc = loc_wide[LOC_W-1:0];

  wire bad_class = {{(32 - CTL_CLASS_W) {1'b0}}, class_field} >= CLASSES;
  wire bad_dest = multicast ? (member_om == {MODULES{1'b0}}) : (dest_wide >= PORTS);
  wire ctl_bad = ctl_double || map_double || bad_class || bad_dest;
  wire first_beat = s_link_vld && s_link_sop;

  always @(posedge clk) begin
    if (rst) begin
      open_reg <= 1'b0;
      sbe_reg  <= 1'b0;
      drop_reg <= 1'b0;
    end else begin
      open_reg <= first_beat;
      sbe_reg  <= first_beat && !ctl_bad && map_single;
      drop_reg <= first_beat && ctl_bad;
    end
  end

  always @(posedge clk) begin
    if (first_beat) begin
      beat0_reg  <= s_link_data;
      side_reg   <= s_link_ctl[0+:CODE_BITS];
      banks_reg  <= ctl_bad ? {MODULES{1'b0}} : (multicast ? member_om : dest_om);
      loc_reg    <= cell_loc;
      src_in_reg <= src_in;
      map_reg    <= map_word[PORTS-1:0];
      class_reg  <= cell_class;
    end
  end

  wire [31:0] port_wide = {{(32 - MOD_W) {1'b0}}, module_id} * MOD_PORTS +
      {{(32 - IN_W) {1'b0}}, src_in_reg};

  // The cell is written in the cycle of its second beat, straight from the
  // link, which is always a write cycle. Word 0 of the control fields is
  // stored as it arrived and checked again on read, so its single errors are
  // counted there and only the bitmap word is counted here.
  wire second_beat = s_link_vld && !s_link_sop && open_reg;

  assign wr_banks  = second_beat ? banks_reg : {MODULES{1'b0}};
  assign wr_loc    = loc_reg;
  assign wr_src_in = src_in_reg;
  assign wr_map    = map_reg;
  assign wr_data   = {side_reg, s_link_data, beat0_reg};
  assign sbe_vld   = sbe_reg;
  assign sbe_port  = port_wide[PORT_W-1:0];
  assign sbe_class = class_reg;
  assign drop      = drop_reg;

  // single errors in word 0 are counted on read
  wire unused_bits = &{ctl_single, loc_wide[31:LOC_W], port_wide[31:PORT_W]};

endmodule
