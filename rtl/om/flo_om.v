module flo_om #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4
) (
    clk,
    rst,
    module_id,
    s_link_vld,
    s_link_sop,
    s_link_data,
    s_link_ctl,
    head_vld,
    head_len,
    deq_vld,
    deq_class,
    deq_drop,
    rd_vld,
    rd_data,
    rd_poison,
    rd_class,
    rd_stamp,
    rd_src,
    rd_len,
    m_ret_vld,
    m_ret_dst,
    m_ret_payload,
    link_sbe_vld,
    link_sbe_src,
    link_sbe_class,
    ecc_sbe_vld,
    ecc_dbe_vld,
    fatal_ctl_double,
    fatal_ctl_link,
    loc_empty,
    fatal_count_range,
    fatal_tag_overflow
);

  `include "flo_defs.vh"

  // one unicast and one multicast reserved cell per (center, port, class)
  // location, plus the class share of the bank pool
  localparam TAG_LANE_DEPTH = 2 + OM_CLASS_SHARE;
  localparam TAG_DEPTH = CENTERS * TAG_LANE_DEPTH;
  localparam TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam LEN_W = HDR_LEN_W;
  localparam TAG_J_LSB = 0;
  localparam TAG_ADDR_LSB = CM_W;
  localparam TAG_LEN_LSB = TAG_ADDR_LSB + OM_ADDR_W;
  localparam TAG_MC_BIT = TAG_LEN_LSB + LEN_W;
  localparam TAG_W = TAG_MC_BIT + 1;
  localparam BANKS = CENTERS * MOD_PORTS;
  localparam SIDE_LSB = CELL_CODE_BITS;
  localparam BANK_W = CELL_CODE_BITS + CODE_BITS;
  localparam QUEUES_OUT = MOD_PORTS * CLASSES;
  localparam LOCS = CENTERS * QUEUES_OUT;
  localparam LOC_CELLS_W = $clog2(TAG_LANE_DEPTH + 1);
  localparam integer MOD_PORTS_INT = MOD_PORTS;
  localparam [PORT_W-1:0] PORT_STRIDE = MOD_PORTS_INT[PORT_W-1:0];

  input wire clk;
  input wire rst;
  input wire [MOD_W-1:0] module_id;

  input wire [CENTERS-1:0] s_link_vld;
  input wire [CENTERS-1:0] s_link_sop;
  input wire [CENTERS*LINK_BITS-1:0] s_link_data;
  input wire [CENTERS*CTL_CODE_BITS-1:0] s_link_ctl;

  output wire [QUEUES_OUT-1:0] head_vld;
  output wire [QUEUES_OUT*LEN_W-1:0] head_len;
  input wire [MOD_PORTS-1:0] deq_vld;
  input wire [MOD_PORTS*CLASS_W-1:0] deq_class;
  input wire [MOD_PORTS-1:0] deq_drop;
  output wire [MOD_PORTS-1:0] rd_vld;
  output wire [MOD_PORTS*CELL_BITS-1:0] rd_data;
  output wire [MOD_PORTS-1:0] rd_poison;
  output wire [MOD_PORTS*CLASS_W-1:0] rd_class;
  output wire [MOD_PORTS*STAMP_W-1:0] rd_stamp;
  output wire [MOD_PORTS*PORT_W-1:0] rd_src;
  output wire [MOD_PORTS*LEN_W-1:0] rd_len;

  output wire [MOD_PORTS-1:0] m_ret_vld;
  output wire [MOD_PORTS*CM_W-1:0] m_ret_dst;
  output wire [MOD_PORTS*RET_OC_W-1:0] m_ret_payload;

  output wire [CENTERS-1:0] link_sbe_vld;
  output wire [CENTERS*PORT_W-1:0] link_sbe_src;
  output wire [CENTERS*CLASS_W-1:0] link_sbe_class;
  output wire [MOD_PORTS-1:0] ecc_sbe_vld;
  output wire [MOD_PORTS-1:0] ecc_dbe_vld;
  output wire fatal_ctl_double;
  output wire [CENTERS-1:0] fatal_ctl_link;
  output wire [LOCS-1:0] loc_empty;
  output wire fatal_count_range;
  output wire fatal_tag_overflow;

  reg                               phase_reg;

  wire [                      31:0] first_port_wide;
  wire [            CTL_DEST_W-1:0] first_port;

  wire [                 BANKS-1:0] bank_we;
  wire [                 BANKS-1:0] bank_re;
  wire [                 BANKS-1:0] bank_free;
  wire [       BANKS*OM_ADDR_W-1:0] bank_wr_addr;
  wire [          BANKS*BANK_W-1:0] bank_rdata;
  // bank contents are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        BANKS*OM_DEPTH-1:0] bank_used;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 BANKS-1:0] bank_full;

  wire [               CENTERS-1:0] link_write;
  wire [        CENTERS*BANK_W-1:0] link_wdata;
  wire [       CENTERS*CLASS_W-1:0] link_class;
  wire [         CENTERS*LEN_W-1:0] link_len;
  wire [               CENTERS-1:0] link_mc;
  wire [     CENTERS*MOD_PORTS-1:0] link_map;
  wire [               CENTERS-1:0] link_ctl_bad;
  wire [               CENTERS-1:0] link_no_room;

  wire [    QUEUES_OUT*CENTERS-1:0] push_decode;
  reg  [    QUEUES_OUT*CENTERS-1:0] push_vld_reg;
  reg  [       BANKS*OM_ADDR_W-1:0] push_addr_reg;
  reg  [         CENTERS*LEN_W-1:0] push_len_reg;
  reg  [               CENTERS-1:0] push_mc_reg;

  wire [            QUEUES_OUT-1:0] tag_pop;
  wire [      QUEUES_OUT*TAG_W-1:0] tag_head;
  // tag counts are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUES_OUT*TAG_COUNT_W-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            QUEUES_OUT-1:0] tag_overflow;

  wire [   MOD_PORTS*OM_ADDR_W-1:0] req_addr;
  wire [     MOD_PORTS*CLASS_W-1:0] free_class;

  reg                               fatal_ctl_reg;
  reg  [               CENTERS-1:0] fatal_link_reg;
  reg                               fatal_range_reg;
  reg                               fatal_tag_reg;

  function [OM_ADDR_W-1:0] first_zero;
    input [OM_DEPTH-1:0] bits;
    integer index;
    begin
      first_zero = {OM_ADDR_W{1'b0}};
      for (index = OM_DEPTH - 1; index >= 0; index = index - 1) begin
        if (!bits[index]) begin
          first_zero = index[OM_ADDR_W-1:0];
        end
      end
    end
  endfunction

  function [PORT_W-1:0] source_port;
    input [MOD_W-1:0] module_index;
    input [IN_W-1:0] input_index;
    begin
      source_port = {{(PORT_W - MOD_W) {1'b0}}, module_index} * PORT_STRIDE +
          {{(PORT_W - IN_W) {1'b0}}, input_index};
    end
  endfunction

  assign first_port_wide = {{(32 - MOD_W) {1'b0}}, module_id} * MOD_PORTS;
  assign first_port = first_port_wide[CTL_DEST_W-1:0];

  // slot phase
  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PHASE_WRITE;
    end else begin
      phase_reg <= ~phase_reg;
    end
  end

  // arrival, one block per center module link
  genvar link;
  genvar port;
  genvar class_index;
  genvar word;
  generate
    for (link = 0; link < CENTERS; link = link + 1) begin : g_link
      wire [    LINK_BITS-1:0] beat;
      wire [CTL_CODE_BITS-1:0] ctl_code;
      wire [    WORD_BITS-1:0] ctl_word;
      // only the member bits of this output module are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [    WORD_BITS-1:0] map_word;
      /* verilator lint_on UNUSEDSIGNAL */
      wire                     ctl_single;
      wire                     ctl_double;
      wire                     map_single;
      wire                     map_double;
      wire [    CODE_BITS-1:0] side_code;
      wire                     head_beat;
      wire                     tail_beat;
      wire [   CTL_DEST_W-1:0] local_dest;
      wire [    MOD_PORTS-1:0] dest_map;

      reg                      pend_reg;
      reg                      pend_next;
      reg                      ready_reg;
      reg                      ready_next;
      reg  [    LINK_BITS-1:0] beat0_reg;
      reg  [    LINK_BITS-1:0] beat1_reg;
      reg  [    CODE_BITS-1:0] side_reg;
      reg  [      CLASS_W-1:0] class_reg;
      reg  [        LEN_W-1:0] len_reg;
      reg                      mc_reg;
      reg  [    MOD_PORTS-1:0] map_reg;
      reg                      sbe_reg;
      reg  [       PORT_W-1:0] sbe_src_reg;
      reg  [      CLASS_W-1:0] sbe_class_reg;

      assign beat = s_link_data[link*LINK_BITS+:LINK_BITS];
      assign ctl_code = s_link_ctl[link*CTL_CODE_BITS+:CTL_CODE_BITS];
      assign head_beat = s_link_vld[link] && s_link_sop[link];
      assign tail_beat = s_link_vld[link] && !s_link_sop[link];

      flo_secded_dec ctl_dec (
          .code  (ctl_code[CODE_BITS-1:0]),
          .data  (ctl_word),
          .single(ctl_single),
          .double(ctl_double)
      );

      flo_secded_dec map_dec (
          .code  (ctl_code[CODE_BITS+:CODE_BITS]),
          .data  (map_word),
          .single(map_single),
          .double(map_double)
      );

      // the stored copy of the control word is the corrected one
      flo_secded_enc side_enc (
          .data(ctl_word),
          .code(side_code)
      );

      assign local_dest = ctl_word[CTL_DEST_LSB+:CTL_DEST_W] - first_port;

      for (port = 0; port < MOD_PORTS; port = port + 1) begin : g_dest
        localparam integer PORT_INT = port;
        localparam [CTL_DEST_W-1:0] PORT_ID = PORT_INT[CTL_DEST_W-1:0];

        assign dest_map[port] = local_dest == PORT_ID;
      end

      always @* begin
        pend_next  = pend_reg;
        ready_next = ready_reg;
        if (tail_beat) begin
          pend_next = 1'b0;
        end
        if (head_beat) begin
          pend_next = !(ctl_double || map_double);
        end
        if (tail_beat && pend_reg && (phase_reg == PHASE_READ)) begin
          ready_next = 1'b1;
        end else if (phase_reg == PHASE_WRITE) begin
          ready_next = 1'b0;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          pend_reg  <= 1'b0;
          ready_reg <= 1'b0;
          sbe_reg   <= 1'b0;
        end else begin
          pend_reg  <= pend_next;
          ready_reg <= ready_next;
          sbe_reg   <= head_beat && (ctl_single || map_single) && !(ctl_double || map_double);
        end
      end

      always @(posedge clk) begin
        if (head_beat) begin
          beat0_reg <= beat;
          side_reg <= side_code;
          class_reg <= ctl_word[CTL_CLASS_LSB+:CLASS_W];
          len_reg <= ctl_word[CTL_LEN_LSB+:LEN_W];
          mc_reg <= ctl_word[CTL_MC_BIT];
          map_reg <= ctl_word[CTL_MC_BIT] ? map_word[MOD_PORTS-1:0] : dest_map;
          sbe_src_reg <= source_port(
              ctl_word[CTL_SRC_IM_LSB+:MOD_W], ctl_word[CTL_SRC_IN_LSB+:IN_W]
          );
          sbe_class_reg <= ctl_word[CTL_CLASS_LSB+:CLASS_W];
        end
        if (tail_beat) begin
          beat1_reg <= beat;
        end
      end

      // a cell is written in the write cycle of its second beat, or in the
      // next write cycle when that beat came in a read cycle
      assign link_write[link] = (phase_reg == PHASE_WRITE) && (ready_reg || (tail_beat && pend_reg));
      assign link_wdata[link*BANK_W+:BANK_W] = {side_reg, ready_reg ? beat1_reg : beat, beat0_reg};
      assign link_class[link*CLASS_W+:CLASS_W] = class_reg;
      assign link_len[link*LEN_W+:LEN_W] = len_reg;
      assign link_mc[link] = mc_reg;
      assign link_map[link*MOD_PORTS+:MOD_PORTS] = map_reg;
      assign link_ctl_bad[link] = head_beat && (ctl_double || map_double);
      assign link_no_room[link] = link_write[link] &&
          (|(map_reg & bank_full[link*MOD_PORTS+:MOD_PORTS]));

      assign link_sbe_vld[link] = sbe_reg;
      assign link_sbe_src[link*PORT_W+:PORT_W] = sbe_src_reg;
      assign link_sbe_class[link*CLASS_W+:CLASS_W] = sbe_class_reg;
    end
  endgenerate

  // tag pushes follow the bank write by one cycle, so they land in read
  // cycles and never meet a pop
  always @(posedge clk) begin
    if (rst) begin
      push_vld_reg <= {(QUEUES_OUT * CENTERS) {1'b0}};
    end else begin
      push_vld_reg <= push_decode;
    end
    push_addr_reg <= bank_wr_addr;
    push_len_reg  <= link_len;
    push_mc_reg   <= link_mc;
  end

  // read requests per port
  generate
    for (port = 0; port < MOD_PORTS; port = port + 1) begin : g_port
      wire [     CLASS_W-1:0] class_sel;
      wire [     CLASSES-1:0] class_hit;
      wire [       TAG_W-1:0] tag_sel;
      wire                    queued;
      wire                    take;
      wire [      BANK_W-1:0] cell_code;
      wire [   CELL_BITS-1:0] cell_data;
      wire [2*BEAT_WORDS-1:0] word_single;
      wire [2*BEAT_WORDS-1:0] word_double;
      wire [   WORD_BITS-1:0] side_word;
      wire                    side_single;
      wire                    side_double;
      wire                    stored_poison;
      wire                    found_double;

      reg                     req_vld_reg;
      reg                     req_drop_reg;
      reg  [     CLASS_W-1:0] req_class_reg;
      reg  [       TAG_W-1:0] req_tag_reg;
      reg  [    RET_OC_W-1:0] ret_payload;
      reg                     load_vld_reg;
      reg  [     CENTERS-1:0] load_select_reg;
      reg  [     CLASS_W-1:0] load_class_reg;
      reg  [       LEN_W-1:0] load_len_reg;
      reg                     out_vld_reg;
      reg  [   CELL_BITS-1:0] out_data_reg;
      reg                     out_poison_reg;
      reg  [     CLASS_W-1:0] out_class_reg;
      reg  [     STAMP_W-1:0] out_stamp_reg;
      reg  [      PORT_W-1:0] out_src_reg;
      reg  [       LEN_W-1:0] out_len_reg;
      reg                     out_sbe_reg;
      reg                     out_dbe_reg;

      assign class_sel = deq_class[port*CLASS_W+:CLASS_W];
      assign queued = |(class_hit & head_vld[port*CLASSES+:CLASSES]);
      assign take = deq_vld[port] && queued && (phase_reg == PHASE_WRITE);

      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_pop
        localparam integer CLASS_INT = class_index;
        localparam [CLASS_W-1:0] CLASS_ID = CLASS_INT[CLASS_W-1:0];

        wire [TAG_W-1:0] tag_own;
        wire [TAG_W-1:0] tag_any;

        assign class_hit[class_index] = class_sel == CLASS_ID;
        assign tag_own = {TAG_W{class_hit[class_index]}} &
            tag_head[(port*CLASSES+class_index)*TAG_W+:TAG_W];
        if (class_index == 0) begin : g_first
          assign tag_any = tag_own;
        end else begin : g_next
          assign tag_any = g_pop[class_index-1].tag_any | tag_own;
        end
        assign tag_pop[port*CLASSES+class_index] = take && class_hit[class_index];
      end
      assign tag_sel = g_pop[CLASSES-1].tag_any;

      // pop the tag in the write cycle
      always @(posedge clk) begin
        if (rst) begin
          req_vld_reg <= 1'b0;
        end else begin
          req_vld_reg <= take;
        end
        if (take) begin
          req_drop_reg  <= deq_drop[port];
          req_class_reg <= class_sel;
          req_tag_reg   <= tag_sel;
        end
      end

      // read or free the cell and send the return
      for (link = 0; link < CENTERS; link = link + 1) begin : g_bank_sel
        localparam integer LINK_INT = link;
        localparam [CM_W-1:0] LINK_ID = LINK_INT[CM_W-1:0];

        assign bank_free[link*MOD_PORTS+port] = req_vld_reg &&
            (req_tag_reg[TAG_J_LSB+:CM_W] == LINK_ID);
        assign bank_re[link*MOD_PORTS+port] = bank_free[link*MOD_PORTS+port] && !req_drop_reg;

        always @(posedge clk) begin
          load_select_reg[link] <= bank_re[link*MOD_PORTS+port];
        end
      end

      always @* begin
        ret_payload = {RET_OC_W{1'b0}};
        ret_payload[RET_OC_MC_BIT] = req_tag_reg[TAG_MC_BIT];
        ret_payload[RET_OC_CLASS_LSB+:CLASS_W] = req_class_reg;
      end

      assign req_addr[port*OM_ADDR_W+:OM_ADDR_W] = req_tag_reg[TAG_ADDR_LSB+:OM_ADDR_W];
      assign free_class[port*CLASS_W+:CLASS_W] = req_class_reg;
      assign m_ret_vld[port] = req_vld_reg;
      assign m_ret_dst[port*CM_W+:CM_W] = req_tag_reg[TAG_J_LSB+:CM_W];
      assign m_ret_payload[port*RET_OC_W+:RET_OC_W] = ret_payload;

      always @(posedge clk) begin
        if (rst) begin
          load_vld_reg <= 1'b0;
        end else begin
          load_vld_reg <= req_vld_reg && !req_drop_reg;
        end
        load_class_reg <= req_class_reg;
        load_len_reg   <= req_tag_reg[TAG_LEN_LSB+:LEN_W];
      end

      // The and-or select is built from one wire per link. A single vector
      // of partial results reads itself and costs lint and simulation a
      // false loop.
      for (link = 0; link < CENTERS; link = link + 1) begin : g_cell_sel
        wire [BANK_W-1:0] cell_own;
        wire [BANK_W-1:0] cell_any;

        assign cell_own = {BANK_W{load_select_reg[link]}} &
            bank_rdata[(link*MOD_PORTS+port)*BANK_W+:BANK_W];
        if (link == 0) begin : g_first
          assign cell_any = cell_own;
        end else begin : g_next
          assign cell_any = g_cell_sel[link-1].cell_any | cell_own;
        end
      end
      assign cell_code = g_cell_sel[CENTERS-1].cell_any;

      // check and correct the cell
      for (word = 0; word < 2 * BEAT_WORDS; word = word + 1) begin : g_word
        flo_secded_dec word_dec (
            .code  (cell_code[word*CODE_BITS+:CODE_BITS]),
            .data  (cell_data[word*WORD_BITS+:WORD_BITS]),
            .single(word_single[word]),
            .double(word_double[word])
        );
      end

      flo_secded_dec side_dec (
          .code  (cell_code[SIDE_LSB+:CODE_BITS]),
          .data  (side_word),
          .single(side_single),
          .double(side_double)
      );

      // a double error in the stored control word leaves the stamp and source
      // unknown, so the cell is poisoned like one with bad data
      assign stored_poison = side_word[CTL_POISON_BIT] && !side_double;
      assign found_double  = (|word_double) || side_double;

      always @(posedge clk) begin
        if (rst) begin
          out_vld_reg <= 1'b0;
          out_sbe_reg <= 1'b0;
          out_dbe_reg <= 1'b0;
        end else begin
          out_vld_reg <= load_vld_reg;
          out_sbe_reg <= load_vld_reg && ((|word_single) || side_single);
          out_dbe_reg <= load_vld_reg && found_double && !stored_poison;
        end
        out_data_reg <= cell_data;
        out_poison_reg <= stored_poison || found_double;
        out_class_reg <= load_class_reg;
        out_stamp_reg <= side_word[CTL_STAMP_LSB+:STAMP_W];
        out_src_reg <= source_port(
            side_word[CTL_SRC_IM_LSB+:MOD_W], side_word[CTL_SRC_IN_LSB+:IN_W]
        );
        out_len_reg <= load_len_reg;
      end

      assign rd_vld[port] = out_vld_reg;
      assign rd_data[port*CELL_BITS+:CELL_BITS] = out_data_reg;
      assign rd_poison[port] = out_poison_reg;
      assign rd_class[port*CLASS_W+:CLASS_W] = out_class_reg;
      assign rd_stamp[port*STAMP_W+:STAMP_W] = out_stamp_reg;
      assign rd_src[port*PORT_W+:PORT_W] = out_src_reg;
      assign rd_len[port*LEN_W+:LEN_W] = out_len_reg;
      assign ecc_sbe_vld[port] = out_sbe_reg;
      assign ecc_dbe_vld[port] = out_dbe_reg;
    end
  endgenerate

  // crosspoint banks, bank j*MOD_PORTS + a holds the cells of link j for port a
  generate
    for (link = 0; link < CENTERS; link = link + 1) begin : g_bank_link
      for (port = 0; port < MOD_PORTS; port = port + 1) begin : g_bank
        localparam BANK = link * MOD_PORTS + port;

        reg  [ OM_DEPTH-1:0] used_reg;
        reg  [ OM_DEPTH-1:0] used_next;
        reg  [OM_ADDR_W-1:0] free_addr_reg;
        reg                  full_reg;
        reg  [ OM_DEPTH-1:0] used_after_free;
        wire [OM_ADDR_W-1:0] read_addr;
        wire [OM_ADDR_W-1:0] addr;

        assign bank_used[BANK*OM_DEPTH+:OM_DEPTH] = used_reg;
        assign bank_full[BANK] = full_reg;
        assign bank_we[BANK] = link_write[link] && link_map[link*MOD_PORTS+port] && !full_reg;
        assign bank_wr_addr[BANK*OM_ADDR_W+:OM_ADDR_W] = free_addr_reg;
        assign read_addr = req_addr[port*OM_ADDR_W+:OM_ADDR_W];
        assign addr = (phase_reg == PHASE_WRITE) ? free_addr_reg : read_addr;

        always @* begin
          used_next = used_reg;
          if (bank_we[BANK]) begin
            used_next[free_addr_reg] = 1'b1;
          end
          if (bank_free[BANK]) begin
            used_next[read_addr] = 1'b0;
          end
        end

        // the free address for the next write is found in the read cycle,
        // which holds no write, to keep the priority encoder off the ram path
        always @* begin
          used_after_free = used_reg;
          if (bank_free[BANK]) begin
            used_after_free[read_addr] = 1'b0;
          end
        end

        always @(posedge clk) begin
          if (rst) begin
            used_reg      <= {OM_DEPTH{1'b0}};
            free_addr_reg <= {OM_ADDR_W{1'b0}};
            full_reg      <= 1'b0;
          end else begin
            used_reg <= used_next;
            if (phase_reg == PHASE_READ) begin
              free_addr_reg <= first_zero(used_after_free);
              full_reg      <= &used_after_free;
            end
          end
        end

        flo_ram_sp #(
            .WIDTH(BANK_W),
            .DEPTH(OM_DEPTH)
        ) ram (
            .clk  (clk),
            .en   (bank_we[BANK] || bank_re[BANK]),
            .we   (bank_we[BANK]),
            .addr (addr),
            .wdata(link_wdata[link*BANK_W+:BANK_W]),
            .rdata(bank_rdata[BANK*BANK_W+:BANK_W])
        );
      end
    end
  endgenerate

  // arrival-order tag fifos per (port, class)
  generate
    for (port = 0; port < MOD_PORTS; port = port + 1) begin : g_tag_port
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_tag
        localparam QUEUE = port * CLASSES + class_index;
        localparam integer CLASS_INT = class_index;
        localparam [CLASS_W-1:0] CLASS_ID = CLASS_INT[CLASS_W-1:0];

        wire [CENTERS*TAG_W-1:0] push_tag;

        for (link = 0; link < CENTERS; link = link + 1) begin : g_source
          localparam integer LINK_INT = link;
          localparam [CM_W-1:0] LINK_ID = LINK_INT[CM_W-1:0];

          assign push_decode[QUEUE*CENTERS+link] = bank_we[link*MOD_PORTS+port] &&
              (link_class[link*CLASS_W+:CLASS_W] == CLASS_ID);
          assign push_tag[link*TAG_W+:TAG_W] = {
            push_mc_reg[link],
            push_len_reg[link*LEN_W+:LEN_W],
            push_addr_reg[(link*MOD_PORTS+port)*OM_ADDR_W+:OM_ADDR_W],
            LINK_ID
          };
        end

        flo_om_tag #(
            .LANES     (CENTERS),
            .LANE_DEPTH(TAG_LANE_DEPTH),
            .TAG_W     (TAG_W)
        ) tag (
            .clk     (clk),
            .rst     (rst),
            .push    (push_vld_reg[QUEUE*CENTERS+:CENTERS]),
            .push_tag(push_tag),
            .pop     (tag_pop[QUEUE]),
            .head_tag(tag_head[QUEUE*TAG_W+:TAG_W]),
            .head_vld(head_vld[QUEUE]),
            .count   (tag_count[QUEUE*TAG_COUNT_W+:TAG_COUNT_W]),
            .overflow(tag_overflow[QUEUE])
        );

        assign head_len[QUEUE*LEN_W+:LEN_W] = tag_head[QUEUE*TAG_W+TAG_LEN_LSB+:LEN_W];
      end
    end
  endgenerate

  // cells held per (center module, port, class) location, for the repair of
  // the center module's counts after a lost return
  generate
    for (link = 0; link < CENTERS; link = link + 1) begin : g_loc_link
      for (port = 0; port < MOD_PORTS; port = port + 1) begin : g_loc_port
        localparam BANK = link * MOD_PORTS + port;

        for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_loc
          localparam LOC = BANK * CLASSES + class_index;
          localparam integer CLASS_INT = class_index;
          localparam [CLASS_W-1:0] CLASS_ID = CLASS_INT[CLASS_W-1:0];

          reg  [LOC_CELLS_W-1:0] cells_reg;
          reg  [LOC_CELLS_W-1:0] cells_next;
          reg                    empty_reg;
          wire                   arrive;
          wire                   leave;

          assign arrive = bank_we[BANK] && (link_class[link*CLASS_W+:CLASS_W] == CLASS_ID);
          assign leave  = bank_free[BANK] && (free_class[port*CLASS_W+:CLASS_W] == CLASS_ID);

          always @* begin
            cells_next = cells_reg;
            if (arrive && !leave) begin
              cells_next = cells_reg + 1'b1;
            end
            if (leave && !arrive) begin
              cells_next = cells_reg - 1'b1;
            end
          end

          always @(posedge clk) begin
            if (rst) begin
              cells_reg <= {LOC_CELLS_W{1'b0}};
              empty_reg <= 1'b1;
            end else begin
              cells_reg <= cells_next;
              empty_reg <= cells_next == {LOC_CELLS_W{1'b0}};
            end
          end

          assign loc_empty[LOC] = empty_reg;
        end
      end
    end
  endgenerate

  // fatal events
  always @(posedge clk) begin
    if (rst) begin
      fatal_ctl_reg   <= 1'b0;
      fatal_link_reg  <= {CENTERS{1'b0}};
      fatal_range_reg <= 1'b0;
      fatal_tag_reg   <= 1'b0;
    end else begin
      fatal_ctl_reg   <= |link_ctl_bad;
      fatal_link_reg  <= link_ctl_bad;
      fatal_range_reg <= |link_no_room;
      fatal_tag_reg   <= |tag_overflow;
    end
  end

  assign fatal_ctl_double   = fatal_ctl_reg;
  assign fatal_ctl_link     = fatal_link_reg;
  assign fatal_count_range  = fatal_range_reg;
  assign fatal_tag_overflow = fatal_tag_reg;

  wire unused_first_port = &{1'b0, first_port_wide[31:CTL_DEST_W]};

endmodule
