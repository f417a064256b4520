module flo_ingress_port (
    clk,
    rst,
    module_id,
    phase,
    stamp,
    ready,
    s_axis_tvalid,
    s_axis_tdata,
    s_axis_tlast,
    look_vld,
    look_index,
    look_live,
    map_vld,
    map_code,
    adm_vld,
    adm_queue,
    adm_ok,
    cell_vld,
    cell_keep,
    cell_data,
    cell_ctl,
    evt_hdr_err,
    evt_frm_err,
    evt_room_drop,
    evt_cell_in,
    evt_class
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;
  parameter PORT_INDEX = 0;

  `include "flo_defs.vh"

  localparam [1:0] ST_FIRST = 2'd0;
  localparam [1:0] ST_SECOND = 2'd1;
  localparam [1:0] ST_DISCARD = 2'd2;

  localparam integer PORTS_INT = PORTS;
  localparam integer CLASSES_INT = CLASSES;
  localparam integer UC_QUEUES_INT = UC_QUEUES;
  localparam integer MAX_PAYLOAD_INT = MAX_PAYLOAD;
  localparam [CTL_SRC_IN_W-1:0] SRC_IN = PORT_INDEX[CTL_SRC_IN_W-1:0];
  localparam [HDR_DEST_W:0] DEST_LIMIT = PORTS_INT[HDR_DEST_W:0];
  localparam [HDR_CLASS_W:0] CLASS_LIMIT = CLASSES_INT[HDR_CLASS_W:0];
  localparam [HDR_LEN_W-1:0] LEN_LIMIT = MAX_PAYLOAD_INT[HDR_LEN_W-1:0];
  localparam [QUEUE_W-1:0] MC_QUEUE_BASE = UC_QUEUES_INT[QUEUE_W-1:0];
  localparam [QUEUE_W-1:0] QUEUE_CLASSES = CLASSES_INT[QUEUE_W-1:0];

  input clk;
  input rst;
  input [MOD_W-1:0] module_id;
  input phase;
  input [STAMP_W-1:0] stamp;
  input ready;
  input s_axis_tvalid;
  input [BEAT_BITS-1:0] s_axis_tdata;
  input s_axis_tlast;
  output look_vld;
  output [HDR_DEST_W-1:0] look_index;
  input look_live;
  input map_vld;
  input [CODE_BITS-1:0] map_code;
  output adm_vld;
  output [QUEUE_W-1:0] adm_queue;
  input adm_ok;
  output cell_vld;
  output cell_keep;
  output [CELL_CODE_BITS-1:0] cell_data;
  output [CTL_CODE_BITS-1:0] cell_ctl;
  output evt_hdr_err;
  output evt_frm_err;
  output evt_room_drop;
  output evt_cell_in;
  output [CLASS_W-1:0] evt_class;

  reg  [               1:0] state_reg;
  reg  [               1:0] state_next;
  reg                       hdr_ok_reg;
  reg                       mc_reg;
  reg  [       CLASS_W-1:0] class_reg;
  reg  [     BEAT_BITS-1:0] beat_reg;
  reg  [     WORD_BITS-1:0] ctl_reg;
  reg                       adm_vld_reg;
  reg  [       QUEUE_W-1:0] adm_queue_reg;
  reg                       adm_wait_reg;
  reg                       admitted_reg;
  reg                       map_got_reg;
  reg  [     CODE_BITS-1:0] map_code_reg;
  reg                       out_full_reg;
  reg                       out_keep_reg;
  reg  [CELL_CODE_BITS-1:0] out_data_reg;
  reg  [     CODE_BITS-1:0] out_ctl_reg;
  reg  [     CODE_BITS-1:0] out_map_reg;
  reg                       out_map_late_reg;
  reg                       done_reg;
  reg                       done_frame_reg;
  reg                       done_hdr_ok_reg;
  reg  [       CLASS_W-1:0] done_class_reg;
  reg                       evt_hdr_err_reg;
  reg                       evt_frm_err_reg;
  reg                       evt_room_drop_reg;
  reg                       evt_cell_in_reg;
  reg  [       CLASS_W-1:0] evt_class_reg;
  reg  [     WORD_BITS-1:0] ctl_word;

  wire                      accept;
  wire                      head;
  wire                      first_frame_err;
  wire                      second;
  wire                      second_good;
  wire                      cell_end;
  wire                      out_load;
  wire                      consume;
  wire                      admitted_now;
  wire [    HDR_DEST_W-1:0] dest;
  wire                      mc;
  wire [   HDR_CLASS_W-1:0] hdr_class;
  wire [     HDR_LEN_W-1:0] len;
  wire                      dest_ok;
  wire                      class_ok;
  wire                      len_ok;
  wire                      hdr_ok;
  wire [       QUEUE_W-1:0] queue;
  wire [     BEAT_BITS-1:0] beat_src;
  wire [     LINK_BITS-1:0] beat0_code;
  wire [     LINK_BITS-1:0] beat1_code;
  wire [     CODE_BITS-1:0] ctl_code;
  wire [     CODE_BITS-1:0] map_now;
  wire [              31:0] module_wide;
  wire [              31:0] src_wide;
  wire [     HDR_SRC_W-1:0] src;
  wire [  CTL_SRC_IM_W-1:0] src_im;

  assign accept = s_axis_tvalid && ready;
  assign head = accept && (state_reg == ST_FIRST) && !s_axis_tlast;
  assign first_frame_err = accept && (state_reg == ST_FIRST) && s_axis_tlast;
  assign second = accept && (state_reg == ST_SECOND);
  assign second_good = second && s_axis_tlast;
  assign cell_end = second || first_frame_err;

  // header check
  assign dest = s_axis_tdata[HDR_DEST_LSB+:HDR_DEST_W];
  assign mc = s_axis_tdata[HDR_MC_BIT];
  assign hdr_class = s_axis_tdata[HDR_CLASS_LSB+:HDR_CLASS_W];
  assign len = s_axis_tdata[HDR_LEN_LSB+:HDR_LEN_W];

  assign dest_ok = mc ? look_live : ({1'b0, dest} < DEST_LIMIT);
  assign class_ok = {1'b0, hdr_class} < CLASS_LIMIT;
  assign len_ok = (len != {HDR_LEN_W{1'b0}}) && (len <= LEN_LIMIT);
  assign hdr_ok = dest_ok && class_ok && len_ok;

  assign look_vld = head && mc;
  assign look_index = dest;

  assign queue = (mc ? MC_QUEUE_BASE : dest[QUEUE_W-1:0] * QUEUE_CLASSES)
      + {{(QUEUE_W - CLASS_W) {1'b0}}, hdr_class[CLASS_W-1:0]};

  // source port into the header
  assign module_wide = {{(32 - MOD_W) {1'b0}}, module_id};
  assign src_wide = module_wide * MOD_PORTS + PORT_INDEX;
  assign src = src_wide[HDR_SRC_W-1:0];
  assign src_im = module_wide[CTL_SRC_IM_W-1:0];
  assign beat_src = {
    s_axis_tdata[BEAT_BITS-1:HDR_SRC_LSB+HDR_SRC_W], src, s_axis_tdata[HDR_SRC_LSB-1:0]
  };

  always @* begin
    ctl_word = {WORD_BITS{1'b0}};
    ctl_word[CTL_DEST_LSB+:CTL_DEST_W] = mc ? {CTL_DEST_W{1'b0}} : dest[CTL_DEST_W-1:0];
    ctl_word[CTL_MC_BIT] = mc;
    ctl_word[CTL_CLASS_LSB+:CTL_CLASS_W] = hdr_class;
    ctl_word[CTL_SRC_IN_LSB+:CTL_SRC_IN_W] = SRC_IN;
    ctl_word[CTL_SRC_IM_LSB+:CTL_SRC_IM_W] = src_im;
    ctl_word[CTL_LEN_LSB+:CTL_LEN_W] = len;
    ctl_word[CTL_STAMP_LSB+:CTL_STAMP_W] = stamp;
  end

  // framing
  always @* begin
    state_next = state_reg;
    if (accept) begin
      case (state_reg)
        ST_FIRST: state_next = s_axis_tlast ? ST_FIRST : ST_SECOND;
        ST_SECOND: state_next = s_axis_tlast ? ST_FIRST : ST_DISCARD;
        ST_DISCARD: state_next = s_axis_tlast ? ST_FIRST : ST_DISCARD;
        default: state_next = ST_FIRST;
      endcase
    end
  end

  // admission
  assign admitted_now = admitted_reg || (adm_wait_reg && adm_ok);
  assign consume = out_full_reg && (phase == PHASE_WRITE);
  assign out_load = second && hdr_ok_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= ST_FIRST;
      adm_vld_reg   <= 1'b0;
      adm_queue_reg <= {QUEUE_W{1'b0}};
      adm_wait_reg  <= 1'b0;
      admitted_reg  <= 1'b0;
      map_got_reg   <= 1'b0;
      hdr_ok_reg    <= 1'b0;
      mc_reg        <= 1'b0;
      class_reg     <= {CLASS_W{1'b0}};
    end else begin
      state_reg    <= state_next;
      adm_vld_reg  <= head && hdr_ok;
      adm_wait_reg <= adm_vld_reg;
      admitted_reg <= consume ? 1'b0 : admitted_now;
      map_got_reg  <= head ? 1'b0 : (map_got_reg || map_vld);
      if (head) begin
        hdr_ok_reg    <= hdr_ok;
        mc_reg        <= mc;
        class_reg     <= hdr_class[CLASS_W-1:0];
        adm_queue_reg <= queue;
      end
    end
  end

  always @(posedge clk) begin
    if (head) begin
      beat_reg <= beat_src;
      ctl_reg  <= ctl_word;
    end
    if (map_vld) begin
      map_code_reg <= map_code;
    end
  end

  // cell encode
  genvar word;
  generate
    for (word = 0; word < BEAT_WORDS; word = word + 1) begin : g_encode
      flo_secded_enc beat0_enc (
          .data(beat_reg[word*WORD_BITS+:WORD_BITS]),
          .code(beat0_code[word*CODE_BITS+:CODE_BITS])
      );

      flo_secded_enc beat1_enc (
          .data(s_axis_tdata[word*WORD_BITS+:WORD_BITS]),
          .code(beat1_code[word*CODE_BITS+:CODE_BITS])
      );
    end
  endgenerate

  flo_secded_enc ctl_enc (
      .data(ctl_reg),
      .code(ctl_code)
  );

  assign map_now = map_vld ? map_code : map_code_reg;

  // output stage
  always @(posedge clk) begin
    if (rst) begin
      out_full_reg     <= 1'b0;
      out_keep_reg     <= 1'b0;
      out_map_late_reg <= 1'b0;
    end else begin
      out_full_reg     <= out_load || (out_full_reg && !consume);
      out_map_late_reg <= out_load ? (mc_reg && !map_got_reg && !map_vld) : 1'b0;
      if (out_load) begin
        out_keep_reg <= s_axis_tlast;
      end
    end
  end

  // a multicast map read one cycle late arrives after the second beat and
  // is loaded into the output stage then
  always @(posedge clk) begin
    if (out_load) begin
      out_data_reg <= {beat1_code, beat0_code};
      out_ctl_reg  <= ctl_code;
      out_map_reg  <= mc_reg ? map_now : {CODE_BITS{1'b0}};
    end else if (out_map_late_reg) begin
      out_map_reg <= map_code;
    end
  end

  assign adm_vld   = adm_vld_reg;
  assign adm_queue = adm_queue_reg;
  assign cell_vld  = consume && admitted_now;
  assign cell_keep = out_keep_reg;
  assign cell_data = out_data_reg;
  assign cell_ctl  = {out_map_late_reg ? map_code : out_map_reg, out_ctl_reg};

  // a framing error is counted in place of any header or room error of the
  // same cell
  always @(posedge clk) begin
    if (rst) begin
      done_reg          <= 1'b0;
      done_frame_reg    <= 1'b0;
      done_hdr_ok_reg   <= 1'b0;
      done_class_reg    <= {CLASS_W{1'b0}};
      evt_hdr_err_reg   <= 1'b0;
      evt_frm_err_reg   <= 1'b0;
      evt_room_drop_reg <= 1'b0;
      evt_cell_in_reg   <= 1'b0;
      evt_class_reg     <= {CLASS_W{1'b0}};
    end else begin
      done_reg          <= cell_end;
      evt_hdr_err_reg   <= done_reg && !done_frame_reg && !done_hdr_ok_reg;
      evt_frm_err_reg   <= done_reg && done_frame_reg;
      evt_room_drop_reg <= done_reg && !done_frame_reg && done_hdr_ok_reg && !admitted_now;
      evt_cell_in_reg   <= done_reg && !done_frame_reg && done_hdr_ok_reg && admitted_now;
      if (cell_end) begin
        done_frame_reg  <= !second_good;
        done_hdr_ok_reg <= hdr_ok_reg;
        done_class_reg  <= class_reg;
      end
      if (done_reg) begin
        evt_class_reg <= done_class_reg;
      end
    end
  end

  assign evt_hdr_err = evt_hdr_err_reg;
  assign evt_frm_err = evt_frm_err_reg;
  assign evt_room_drop = evt_room_drop_reg;
  assign evt_cell_in = evt_cell_in_reg;
  assign evt_class = evt_class_reg;

  wire unused_src = &{1'b0, module_wide[31:CTL_SRC_IM_W], src_wide[31:HDR_SRC_W]};

endmodule
