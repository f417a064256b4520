module flo_cm (
    clk,
    rst,
    s_link_vld,
    s_link_sop,
    s_link_data,
    s_link_ctl,
    m_link_vld,
    m_link_sop,
    m_link_data,
    m_link_ctl,
    m_ret_vld,
    m_ret_dst,
    m_ret_payload,
    s_ret_vld,
    s_ret_payload,
    s_drop,
    resync,
    om_loc_cap,
    om_class_cap,
    ecc_sbe_vld,
    ecc_dbe_vld,
    ecc_port,
    ecc_class,
    ctl_sbe_vld,
    ctl_sbe_port,
    ctl_sbe_class,
    drop_link,
    drop_vld,
    drop_port,
    drop_class,
    idle,
    fatal_range,
    m_level_lane
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;

  `include "flo_defs.vh"

  localparam LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam LOC_W = (LOCS > 1) ? $clog2(LOCS) : 1;
  localparam SLOT_W = $clog2(MOD_PORTS + 1);
  localparam BANK_W = CELL_CODE_BITS + CODE_BITS;
  localparam BANKS = MODULES * MODULES;
  localparam OM_LOCS = MOD_PORTS * CLASSES;
  localparam WAIT_W = $clog2(CM_DEPTH + 1);

  input wire clk;
  input wire rst;
  input wire [MODULES-1:0] s_link_vld;
  input wire [MODULES-1:0] s_link_sop;
  input wire [MODULES*LINK_BITS-1:0] s_link_data;
  input wire [MODULES*CTL_CODE_BITS-1:0] s_link_ctl;
  output wire [MODULES-1:0] m_link_vld;
  output wire [MODULES-1:0] m_link_sop;
  output wire [MODULES*LINK_BITS-1:0] m_link_data;
  output wire [MODULES*CTL_CODE_BITS-1:0] m_link_ctl;
  output wire [MODULES-1:0] m_ret_vld;
  output wire [MODULES*MOD_W-1:0] m_ret_dst;
  output wire [MODULES*RET_CI_W-1:0] m_ret_payload;
  input wire [MODULES*MOD_PORTS-1:0] s_ret_vld;
  input wire [MODULES*MOD_PORTS*RET_OC_W-1:0] s_ret_payload;
  input wire [MODULES-1:0] s_drop;
  input wire resync;
  input wire [CAP_W-1:0] om_loc_cap;
  input wire [CLASSES*CAP_W-1:0] om_class_cap;
  output wire [MODULES-1:0] ecc_sbe_vld;
  output wire [MODULES-1:0] ecc_dbe_vld;
  output wire [MODULES*PORT_W-1:0] ecc_port;
  output wire [MODULES*CLASS_W-1:0] ecc_class;
  output wire [MODULES-1:0] ctl_sbe_vld;
  output wire [MODULES*PORT_W-1:0] ctl_sbe_port;
  output wire [MODULES*CLASS_W-1:0] ctl_sbe_class;
  output wire [MODULES-1:0] drop_link;
  output wire [MODULES-1:0] drop_vld;
  output wire [MODULES*PORT_W-1:0] drop_port;
  output wire [MODULES*CLASS_W-1:0] drop_class;
  output wire idle;
  output wire fatal_range;
  output wire [LANE_LEVEL_W-1:0] m_level_lane;

  reg                                   phase_reg;
  reg                                   idle_reg;
  reg                                   fatal_range_reg;

  wire                                  read_cycle = phase_reg == PHASE_READ;

  // arrivals, per input link b
  wire [           MODULES*MODULES-1:0] wr_banks;
  wire [             MODULES*LOC_W-1:0] wr_loc;
  wire [                   MODULES-1:0] in_drop;
  wire [              MODULES*IN_W-1:0] wr_src_in;
  wire [             MODULES*PORTS-1:0] wr_map;
  wire [            MODULES*BANK_W-1:0] wr_data;

  // banks, index o*MODULES+b so that one output sees a contiguous slice
  wire [                BANKS*LOCS-1:0] nonempty;
  wire [         BANKS*LOCS*WAIT_W-1:0] wait_count;
  wire [   BANKS*CLASSES*MOD_PORTS-1:0] mc_head_map;
  wire [                BANKS*IN_W-1:0] rd_src_in;
  wire [           BANKS*MOD_PORTS-1:0] rd_map;
  wire [              BANKS*BANK_W-1:0] rd_data;
  wire [                     BANKS-1:0] overflow;

  // schedulers, per output o
  wire [                   MODULES-1:0] pick_vld;
  wire [             MODULES*MOD_W-1:0] pick_bank;
  wire [             MODULES*LOC_W-1:0] pick_loc;
  wire [            MODULES*SLOT_W-1:0] pick_slot;
  wire [           MODULES*CLASS_W-1:0] pick_class;
  wire [                   MODULES-1:0] sched_range;
  wire [         MODULES*MOD_PORTS-1:0] pick_members;
  wire [         MODULES*MOD_PORTS-1:0] ret_vld;
  wire [MODULES*MOD_PORTS*RET_OC_W-1:0] ret_payload;
  wire [           MODULES*OM_LOCS-1:0] uc_room;
  wire [           MODULES*OM_LOCS-1:0] mc_room;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg       <= PHASE_WRITE;
      fatal_range_reg <= 1'b0;
      idle_reg        <= 1'b0;
    end else begin
      phase_reg       <= ~phase_reg;
      fatal_range_reg <= (|overflow) || (|sched_range);
      idle_reg        <= !(|nonempty) && !(|s_link_vld) && !(|m_link_vld) && !(|pick_vld);
    end
  end

  genvar src;
  genvar dst;
  generate
    for (src = 0; src < MODULES; src = src + 1) begin : g_in
      localparam [MOD_W-1:0] SRC_ID = src;

      flo_cm_in #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES)
      ) u_in (
          .clk        (clk),
          .rst        (rst),
          .module_id  (SRC_ID),
          .s_link_vld (s_link_vld[src]),
          .s_link_sop (s_link_sop[src]),
          .s_link_data(s_link_data[src*LINK_BITS+:LINK_BITS]),
          .s_link_ctl (s_link_ctl[src*CTL_CODE_BITS+:CTL_CODE_BITS]),
          .wr_banks   (wr_banks[src*MODULES+:MODULES]),
          .wr_loc     (wr_loc[src*LOC_W+:LOC_W]),
          .wr_src_in  (wr_src_in[src*IN_W+:IN_W]),
          .wr_map     (wr_map[src*PORTS+:PORTS]),
          .wr_data    (wr_data[src*BANK_W+:BANK_W]),
          .sbe_vld    (ctl_sbe_vld[src]),
          .sbe_port   (ctl_sbe_port[src*PORT_W+:PORT_W]),
          .sbe_class  (ctl_sbe_class[src*CLASS_W+:CLASS_W]),
          .drop       (in_drop[src])
      );
    end

    for (dst = 0; dst < MODULES; dst = dst + 1) begin : g_out
      for (src = 0; src < MODULES; src = src + 1) begin : g_bank
        localparam BANK = dst * MODULES + src;

        flo_cm_bank #(
            .MOD_PORTS(MOD_PORTS),
            .CENTERS  (CENTERS),
            .MODULES  (MODULES),
            .CLASSES  (CLASSES)
        ) u_bank (
            .clk        (clk),
            .rst        (rst),
            .read_cycle (read_cycle),
            .wr_vld     (wr_banks[src*MODULES+dst]),
            .wr_loc     (wr_loc[src*LOC_W+:LOC_W]),
            .wr_src_in  (wr_src_in[src*IN_W+:IN_W]),
            .wr_map     (wr_map[src*PORTS+dst*MOD_PORTS+:MOD_PORTS]),
            .wr_data    (wr_data[src*BANK_W+:BANK_W]),
            .sel_vld    (pick_vld[dst] && (pick_bank[dst*MOD_W+:MOD_W] == src)),
            .sel_loc    (pick_loc[dst*LOC_W+:LOC_W]),
            .nonempty   (nonempty[BANK*LOCS+:LOCS]),
            .wait_count (wait_count[BANK*LOCS*WAIT_W+:LOCS*WAIT_W]),
            .mc_head_map(mc_head_map[BANK*CLASSES*MOD_PORTS+:CLASSES*MOD_PORTS]),
            .rd_src_in  (rd_src_in[BANK*IN_W+:IN_W]),
            .rd_map     (rd_map[BANK*MOD_PORTS+:MOD_PORTS]),
            .rd_data    (rd_data[BANK*BANK_W+:BANK_W]),
            .overflow   (overflow[BANK])
        );
      end

      flo_cm_sched #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES)
      ) u_sched (
          .clk          (clk),
          .rst          (rst),
          .read_cycle   (read_cycle),
          .nonempty     (nonempty[dst*MODULES*LOCS+:MODULES*LOCS]),
          .mc_head_map  (mc_head_map[dst*MODULES*CLASSES*MOD_PORTS+:MODULES*CLASSES*MOD_PORTS]),
          .s_ret_vld    (ret_vld[dst*MOD_PORTS+:MOD_PORTS]),
          .s_ret_payload(ret_payload[dst*MOD_PORTS*RET_OC_W+:MOD_PORTS*RET_OC_W]),
          .resync       (resync),
          .loc_cap      (om_loc_cap),
          .class_cap    (om_class_cap),
          .pick_vld     (pick_vld[dst]),
          .pick_bank    (pick_bank[dst*MOD_W+:MOD_W]),
          .pick_loc     (pick_loc[dst*LOC_W+:LOC_W]),
          .pick_slot    (pick_slot[dst*SLOT_W+:SLOT_W]),
          .pick_class   (pick_class[dst*CLASS_W+:CLASS_W]),
          .pick_members (pick_members[dst*MOD_PORTS+:MOD_PORTS]),
          .uc_room      (uc_room[dst*OM_LOCS+:OM_LOCS]),
          .mc_room      (mc_room[dst*OM_LOCS+:OM_LOCS]),
          .fatal_range  (sched_range[dst])
      );

      flo_cm_drop #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES)
      ) u_drop (
          .clk          (clk),
          .rst          (rst),
          .pick_vld     (pick_vld[dst]),
          .pick_bank    (pick_bank[dst*MOD_W+:MOD_W]),
          .pick_slot    (pick_slot[dst*SLOT_W+:SLOT_W]),
          .pick_class   (pick_class[dst*CLASS_W+:CLASS_W]),
          .pick_members (pick_members[dst*MOD_PORTS+:MOD_PORTS]),
          .bank_src_in  (rd_src_in[dst*MODULES*IN_W+:MODULES*IN_W]),
          .s_ret_vld    (s_ret_vld[dst*MOD_PORTS+:MOD_PORTS]),
          .s_ret_payload(s_ret_payload[dst*MOD_PORTS*RET_OC_W+:MOD_PORTS*RET_OC_W]),
          .notice       (s_drop[dst]),
          .m_ret_vld    (ret_vld[dst*MOD_PORTS+:MOD_PORTS]),
          .m_ret_payload(ret_payload[dst*MOD_PORTS*RET_OC_W+:MOD_PORTS*RET_OC_W]),
          .drop_vld     (drop_vld[dst]),
          .drop_port    (drop_port[dst*PORT_W+:PORT_W]),
          .drop_class   (drop_class[dst*CLASS_W+:CLASS_W])
      );

      flo_cm_out #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES),
          .OM_INDEX (dst)
      ) u_out (
          .clk          (clk),
          .rst          (rst),
          .pick_vld     (pick_vld[dst]),
          .pick_bank    (pick_bank[dst*MOD_W+:MOD_W]),
          .pick_slot    (pick_slot[dst*SLOT_W+:SLOT_W]),
          .pick_class   (pick_class[dst*CLASS_W+:CLASS_W]),
          .bank_src_in  (rd_src_in[dst*MODULES*IN_W+:MODULES*IN_W]),
          .bank_map     (rd_map[dst*MODULES*MOD_PORTS+:MODULES*MOD_PORTS]),
          .bank_data    (rd_data[dst*MODULES*BANK_W+:MODULES*BANK_W]),
          .m_link_vld   (m_link_vld[dst]),
          .m_link_sop   (m_link_sop[dst]),
          .m_link_data  (m_link_data[dst*LINK_BITS+:LINK_BITS]),
          .m_link_ctl   (m_link_ctl[dst*CTL_CODE_BITS+:CTL_CODE_BITS]),
          .m_ret_vld    (m_ret_vld[dst]),
          .m_ret_dst    (m_ret_dst[dst*MOD_W+:MOD_W]),
          .m_ret_payload(m_ret_payload[dst*RET_CI_W+:RET_CI_W]),
          .sbe_vld      (ecc_sbe_vld[dst]),
          .dbe_vld      (ecc_dbe_vld[dst]),
          .err_port     (ecc_port[dst*PORT_W+:PORT_W]),
          .err_class    (ecc_class[dst*CLASS_W+:CLASS_W])
      );
    end
  endgenerate

  // link backlog levels toward every OM
  flo_cm_level #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_level (
      .clk         (clk),
      .rst         (rst),
      .wait_count  (wait_count),
      .mc_head_map (mc_head_map),
      .uc_room     (uc_room),
      .mc_room     (mc_room),
      .m_level_lane(m_level_lane)
  );

  assign drop_link   = in_drop;
  assign idle        = idle_reg;
  assign fatal_range = fatal_range_reg;

endmodule
