module flo_cm_out (
    clk,
    rst,
    pick_vld,
    pick_bank,
    pick_slot,
    pick_class,
    bank_src_in,
    bank_map,
    bank_data,
    m_link_vld,
    m_link_sop,
    m_link_data,
    m_link_ctl,
    m_ret_vld,
    m_ret_dst,
    m_ret_payload,
    sbe_vld,
    dbe_vld,
    err_port,
    err_class
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;
  parameter OM_INDEX = 0;

  `include "flo_defs.vh"

  localparam SLOT_W = $clog2(MOD_PORTS + 1);
  localparam BANK_W = CELL_CODE_BITS + CODE_BITS;
  localparam CELL_WORDS = 2 * BEAT_WORDS;
  localparam integer MC_SLOT_INT = MOD_PORTS;
  localparam [SLOT_W-1:0] MC_SLOT = MC_SLOT_INT[SLOT_W-1:0];

  input wire clk;
  input wire rst;
  input wire pick_vld;
  input wire [MOD_W-1:0] pick_bank;
  input wire [SLOT_W-1:0] pick_slot;
  input wire [CLASS_W-1:0] pick_class;
  input wire [MODULES*IN_W-1:0] bank_src_in;
  input wire [MODULES*MOD_PORTS-1:0] bank_map;
  input wire [MODULES*BANK_W-1:0] bank_data;
  output wire m_link_vld;
  output wire m_link_sop;
  output wire [LINK_BITS-1:0] m_link_data;
  output wire [CTL_CODE_BITS-1:0] m_link_ctl;
  output wire m_ret_vld;
  output wire [MOD_W-1:0] m_ret_dst;
  output wire [RET_CI_W-1:0] m_ret_payload;
  output wire sbe_vld;
  output wire dbe_vld;
  output wire [PORT_W-1:0] err_port;
  output wire [CLASS_W-1:0] err_class;

  // read cycle, bank read and return
  reg read_vld_reg;
  reg [MOD_W-1:0] read_bank_reg;
  reg [SLOT_W-1:0] read_slot_reg;
  reg [CLASS_W-1:0] read_class_reg;

  // check, then send both beats
  reg data_vld_reg;
  reg second_reg;
  reg [MOD_W-1:0] data_bank_reg;
  reg [SLOT_W-1:0] data_slot_reg;
  reg [CLASS_W-1:0] data_class_reg;
  reg [IN_W-1:0] data_src_in_reg;
  reg [MOD_PORTS-1:0] data_map_reg;

  reg link_vld_reg;
  reg link_sop_reg;
  reg [LINK_BITS-1:0] link_data_reg;
  reg [CTL_CODE_BITS-1:0] link_ctl_reg;
  reg sbe_reg;
  reg dbe_reg;
  reg [PORT_W-1:0] err_port_reg;
  reg [CLASS_W-1:0] err_class_reg;

  wire read_mc = read_slot_reg == MC_SLOT;
  wire [IN_W-1:0] read_src_in = bank_src_in[read_bank_reg*IN_W+:IN_W];
  wire [31:0] read_dest_wide = OM_INDEX * MOD_PORTS + {{(32 - SLOT_W) {1'b0}}, read_slot_reg};
  reg [RET_CI_W-1:0] ret_payload;

  always @* begin
    ret_payload = {RET_CI_W{1'b0}};
    if (!read_mc) begin
      ret_payload[RET_CI_DEST_LSB+:CTL_DEST_W] = read_dest_wide[CTL_DEST_W-1:0];
    end
    ret_payload[RET_CI_MC_BIT] = read_mc;
    ret_payload[RET_CI_CLASS_LSB+:CLASS_W] = read_class_reg;
    ret_payload[RET_CI_SRC_IN_LSB+:IN_W] = read_src_in;
  end

  always @(posedge clk) begin
    if (rst) begin
      read_vld_reg <= 1'b0;
      data_vld_reg <= 1'b0;
      second_reg   <= 1'b0;
    end else begin
      read_vld_reg <= pick_vld;
      data_vld_reg <= read_vld_reg;
      second_reg   <= data_vld_reg;
    end
  end

  always @(posedge clk) begin
    if (pick_vld) begin
      read_bank_reg  <= pick_bank;
      read_slot_reg  <= pick_slot;
      read_class_reg <= pick_class;
    end
    if (read_vld_reg) begin
      data_bank_reg   <= read_bank_reg;
      data_slot_reg   <= read_slot_reg;
      data_class_reg  <= read_class_reg;
      data_src_in_reg <= read_src_in;
      data_map_reg    <= read_mc ? bank_map[read_bank_reg*MOD_PORTS+:MOD_PORTS] :
          {MOD_PORTS{1'b0}};
    end
  end

  // check every word of the cell read, and the stored control word
  wire [BANK_W-1:0] stored = bank_data[data_bank_reg*BANK_W+:BANK_W];
  wire [CELL_WORDS*WORD_BITS-1:0] word;
  wire [CELL_WORDS-1:0] word_single;
  wire [CELL_WORDS-1:0] word_double;
  wire [WORD_BITS-1:0] side_word;
  wire side_single;
  wire side_double;

  genvar index;
  generate
    for (index = 0; index < CELL_WORDS; index = index + 1) begin : g_check
      flo_secded_dec dec (
          .code  (stored[index*CODE_BITS+:CODE_BITS]),
          .data  (word[index*WORD_BITS+:WORD_BITS]),
          .single(word_single[index]),
          .double(word_double[index])
      );
    end
  endgenerate

  flo_secded_dec side_dec (
      .code  (stored[CELL_CODE_BITS+:CODE_BITS]),
      .data  (side_word),
      .single(side_single),
      .double(side_double)
  );

  // A cell that arrived poisoned is not counted again. An error in the
  // stored control word poisons the cell, because its length and stamp
  // can no longer be trusted.
  wire arrived_poison = side_word[CTL_POISON_BIT] && !side_double;
  wire new_double = (|word_double) || side_double;
  wire poison = arrived_poison || new_double;
  wire any_single = (|word_single) || side_single;

  wire data_mc = data_slot_reg == MC_SLOT;
  wire [31:0] data_dest_wide = OM_INDEX * MOD_PORTS + {{(32 - SLOT_W) {1'b0}}, data_slot_reg};
  wire [31:0] data_port_wide = data_bank_reg * MOD_PORTS + {{(32 - IN_W) {1'b0}}, data_src_in_reg};

  // outgoing control fields, rebuilt from control state
  reg [WORD_BITS-1:0] ctl_out;
  always @* begin
    ctl_out = {WORD_BITS{1'b0}};
    if (!data_mc) begin
      ctl_out[CTL_DEST_LSB+:CTL_DEST_W] = data_dest_wide[CTL_DEST_W-1:0];
    end
    ctl_out[CTL_MC_BIT] = data_mc;
    ctl_out[CTL_CLASS_LSB+:CLASS_W] = data_class_reg;
    ctl_out[CTL_SRC_IN_LSB+:IN_W] = data_src_in_reg;
    ctl_out[CTL_SRC_IM_LSB+:MOD_W] = data_bank_reg;
    ctl_out[CTL_POISON_BIT] = poison;
    ctl_out[CTL_LEN_LSB+:CTL_LEN_W] = side_word[CTL_LEN_LSB+:CTL_LEN_W];
    ctl_out[CTL_STAMP_LSB+:CTL_STAMP_W] = side_word[CTL_STAMP_LSB+:CTL_STAMP_W];
  end

  wire [WORD_BITS-1:0] map_out = {{(WORD_BITS - MOD_PORTS) {1'b0}}, data_map_reg};
  wire [CTL_CODE_BITS-1:0] ctl_code;

  flo_secded_enc ctl_enc (
      .data(ctl_out),
      .code(ctl_code[0+:CODE_BITS])
  );

  flo_secded_enc map_enc (
      .data(map_out),
      .code(ctl_code[CODE_BITS+:CODE_BITS])
  );

  // re-encode the corrected words, first beat then second
  wire [BEAT_BITS-1:0] beat_words = second_reg ? word[BEAT_BITS+:BEAT_BITS] : word[0+:BEAT_BITS];
  wire [LINK_BITS-1:0] beat_code;

  generate
    for (index = 0; index < BEAT_WORDS; index = index + 1) begin : g_encode
      flo_secded_enc enc (
          .data(beat_words[index*WORD_BITS+:WORD_BITS]),
          .code(beat_code[index*CODE_BITS+:CODE_BITS])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      link_vld_reg <= 1'b0;
      link_sop_reg <= 1'b0;
      sbe_reg      <= 1'b0;
      dbe_reg      <= 1'b0;
    end else begin
      link_vld_reg <= data_vld_reg || second_reg;
      link_sop_reg <= data_vld_reg;
      sbe_reg      <= data_vld_reg && any_single;
      dbe_reg      <= data_vld_reg && new_double && !arrived_poison;
    end
  end

  always @(posedge clk) begin
    if (data_vld_reg || second_reg) begin
      link_data_reg <= beat_code;
    end
    if (data_vld_reg) begin
      link_ctl_reg  <= ctl_code;
      err_port_reg  <= data_port_wide[PORT_W-1:0];
      err_class_reg <= data_class_reg;
    end
  end

  assign m_link_vld    = link_vld_reg;
  assign m_link_sop    = link_sop_reg;
  assign m_link_data   = link_data_reg;
  assign m_link_ctl    = link_ctl_reg;
  assign m_ret_vld     = read_vld_reg;
  assign m_ret_dst     = read_bank_reg;
  assign m_ret_payload = ret_payload;
  assign sbe_vld       = sbe_reg;
  assign dbe_vld       = dbe_reg;
  assign err_port      = err_port_reg;
  assign err_class     = err_class_reg;

  wire unused_bits = &{
    read_dest_wide[31:CTL_DEST_W],
    data_dest_wide[31:CTL_DEST_W],
    data_port_wide[31:PORT_W],
    side_word
  };

endmodule
