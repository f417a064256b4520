module flo_im_check (
    module_id,
    in_queue,
    in_cell,
    in_ctl,
    out_cell,
    out_ctl,
    out_class,
    any_single,
    data_double,
    ctl_double
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;
  parameter BANK = 0;

  `include "flo_defs.vh"
  `include "flo_queue_tables.vh"

  localparam CELL_WORDS = 2 * BEAT_WORDS;
  localparam integer BANK_INT = BANK;
  localparam [CTL_SRC_IN_W-1:0] SRC_IN = BANK_INT[CTL_SRC_IN_W-1:0];

  input [MOD_W-1:0] module_id;
  input [QUEUE_W-1:0] in_queue;
  input [CELL_CODE_BITS-1:0] in_cell;
  input [CTL_CODE_BITS-1:0] in_ctl;
  output [CELL_CODE_BITS-1:0] out_cell;
  output [CTL_CODE_BITS-1:0] out_ctl;
  output [CLASS_W-1:0] out_class;
  output any_single;
  output data_double;
  output ctl_double;

  wire [ CELL_WORDS-1:0] word_single;
  wire [ CELL_WORDS-1:0] word_double;
  wire [            1:0] ctl_single;
  wire [            1:0] ctl_double_word;
  wire [  WORD_BITS-1:0] fields_in;
  wire [  WORD_BITS-1:0] map_in;
  reg  [  WORD_BITS-1:0] fields_out;
  wire                   poison_in;
  wire [           31:0] module_wide;

  wire [ CTL_DEST_W-1:0] queue_dest;
  wire [CTL_CLASS_W-1:0] queue_class;
  wire                   queue_mc;

  genvar w;

  assign queue_dest  = QUEUE_DEST[in_queue*CTL_DEST_W+:CTL_DEST_W];
  assign queue_class = QUEUE_CLASS[in_queue*CTL_CLASS_W+:CTL_CLASS_W];
  assign queue_mc    = in_queue >= FIRST_MC_QUEUE;

  // data words, corrected and encoded again
  generate
    for (w = 0; w < CELL_WORDS; w = w + 1) begin : g_word
      wire [WORD_BITS-1:0] data;

      flo_secded_dec dec (
          .code  (in_cell[w*CODE_BITS+:CODE_BITS]),
          .data  (data),
          .single(word_single[w]),
          .double(word_double[w])
      );

      flo_secded_enc enc (
          .data(data),
          .code(out_cell[w*CODE_BITS+:CODE_BITS])
      );
    end
  endgenerate

  // stored control words
  flo_secded_dec fields_dec (
      .code  (in_ctl[0+:CODE_BITS]),
      .data  (fields_in),
      .single(ctl_single[0]),
      .double(ctl_double_word[0])
  );

  flo_secded_dec map_dec (
      .code  (in_ctl[CODE_BITS+:CODE_BITS]),
      .data  (map_in),
      .single(ctl_single[1]),
      .double(ctl_double_word[1])
  );

  assign poison_in = fields_in[CTL_POISON_BIT];
  assign module_wide = {{(32 - MOD_W) {1'b0}}, module_id};

  // routing fields come from the queue, never from the bank
  always @* begin
    fields_out = {WORD_BITS{1'b0}};
    fields_out[CTL_DEST_LSB+:CTL_DEST_W] = queue_dest;
    fields_out[CTL_MC_BIT] = queue_mc;
    fields_out[CTL_CLASS_LSB+:CTL_CLASS_W] = queue_class;
    fields_out[CTL_SRC_IN_LSB+:CTL_SRC_IN_W] = SRC_IN;
    fields_out[CTL_SRC_IM_LSB+:CTL_SRC_IM_W] = module_wide[CTL_SRC_IM_W-1:0];
    fields_out[CTL_POISON_BIT] = poison_in || (|word_double);
    fields_out[CTL_LEN_LSB+:CTL_LEN_W] = fields_in[CTL_LEN_LSB+:CTL_LEN_W];
    fields_out[CTL_STAMP_LSB+:CTL_STAMP_W] = fields_in[CTL_STAMP_LSB+:CTL_STAMP_W];
  end

  flo_secded_enc fields_enc (
      .data(fields_out),
      .code(out_ctl[0+:CODE_BITS])
  );

  flo_secded_enc map_enc (
      .data(map_in),
      .code(out_ctl[CODE_BITS+:CODE_BITS])
  );

  assign out_class   = queue_class[CLASS_W-1:0];
  assign any_single  = (|word_single) || (|ctl_single);

  // a cell poisoned upstream is not counted again
  assign data_double = (|word_double) && !poison_in;
  assign ctl_double  = |ctl_double_word;

  wire unused_module = &{1'b0, module_wide[31:CTL_SRC_IM_W]};

endmodule
