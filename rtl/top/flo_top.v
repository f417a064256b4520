module flo_top #(
    parameter MOD_PORTS    = 8,
    parameter CENTERS      = 8,
    parameter MODULES      = 8,
    parameter CLASSES      = 4,
    parameter GROUPS       = 1024,
    parameter UPSTREAM_LAG = 2
) (
    input  wire                                                   clk,
    input  wire                                                   rst,
    input  wire [                          MOD_PORTS*MODULES-1:0] s_axis_tvalid,
    output wire [                          MOD_PORTS*MODULES-1:0] s_axis_tready,
    input  wire [                      MOD_PORTS*MODULES*512-1:0] s_axis_tdata,
    input  wire [                          MOD_PORTS*MODULES-1:0] s_axis_tlast,
    output wire [MOD_PORTS*MODULES*MOD_PORTS*MODULES*CLASSES-1:0] avail_uc,
    output wire [                  MOD_PORTS*MODULES*CLASSES-1:0] avail_mc,
    output wire [                  MOD_PORTS*MODULES*CLASSES-1:0] avail_pool,
    output wire [                          MOD_PORTS*MODULES-1:0] m_axis_tvalid,
    input  wire [                          MOD_PORTS*MODULES-1:0] m_axis_tready,
    output wire [                      MOD_PORTS*MODULES*512-1:0] m_axis_tdata,
    output wire [                          MOD_PORTS*MODULES-1:0] m_axis_tlast,
    input  wire [                  MOD_PORTS*MODULES*CLASSES-1:0] pause,
    input  wire                                                   s_apb_psel,
    input  wire                                                   s_apb_penable,
    input  wire                                                   s_apb_pwrite,
    input  wire [                                           15:0] s_apb_paddr,
    input  wire [                                           31:0] s_apb_pwdata,
    input  wire [                                            3:0] s_apb_pstrb,
    input  wire [                                            2:0] s_apb_pprot,
    output wire [                                           31:0] s_apb_prdata,
    output wire                                                   s_apb_pready,
    output wire                                                   s_apb_pslverr,
    output wire                                                   irq
);

  `include "flo_defs.vh"

  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam LEN_W = HDR_LEN_W;
  localparam OUT_QUEUES = MOD_PORTS * CLASSES;

  // error sources: ingress ports, im banks, cm outputs (data and control), om links and ports,
  // fatal causes
  localparam SRC_INGRESS = 0;
  localparam SRC_IM = SRC_INGRESS + PORTS;
  localparam SRC_CM_DATA = SRC_IM + PORTS;
  localparam SRC_CM_CTL = SRC_CM_DATA + CENTERS * MODULES;
  localparam SRC_OM_LINK = SRC_CM_CTL + CENTERS * MODULES;
  localparam SRC_OM_PORT = SRC_OM_LINK + MODULES * CENTERS;
  localparam SRC_IM_DROP = SRC_OM_PORT + PORTS;
  localparam SRC_CM_DROP = SRC_IM_DROP + MODULES * CENTERS;
  localparam SRC_LOST = SRC_CM_DROP + CENTERS * MODULES;
  localparam SRC_FATAL = SRC_LOST + CENTERS;
  localparam FATAL_W = 3;
  localparam ERR_SOURCES = SRC_FATAL + FATAL_W;
  localparam ERR_CAUSE_W = 4;
  localparam ERR_PORT_W = 6;
  localparam ERR_CLASS_W = 2;

  // ecc reports of any source port: double only, then both, then single only
  localparam ECC_CM_DROP = 0;
  localparam ECC_CM_DATA = ECC_CM_DROP + CENTERS * MODULES;
  localparam ECC_OM_PORT = ECC_CM_DATA + CENTERS * MODULES;
  localparam ECC_DOUBLE_SOURCES = ECC_OM_PORT + PORTS;
  localparam ECC_OM_LINK = ECC_DOUBLE_SOURCES;
  localparam ECC_SOURCES = ECC_OM_LINK + MODULES * CENTERS;
  localparam ECC_SINGLE_FIRST = ECC_CM_DATA;
  localparam ECC_SINGLE_SOURCES = ECC_SOURCES - ECC_SINGLE_FIRST;

  // ecc reports that name only ports of one input module: its link drops,
  // then the control errors found by each center module on its link
  localparam ECC_LOCAL_IM_DROP = 0;
  localparam ECC_LOCAL_CM_CTL = ECC_LOCAL_IM_DROP + CENTERS;
  localparam ECC_LOCAL_SOURCES = ECC_LOCAL_CM_CTL + CENTERS;
  localparam ECC_LOCAL_DOUBLE_SOURCES = ECC_LOCAL_CM_CTL;
  localparam ECC_LOCAL_SINGLE_FIRST = ECC_LOCAL_CM_CTL;
  localparam ECC_LOCAL_SINGLE_SOURCES = ECC_LOCAL_SOURCES - ECC_LOCAL_SINGLE_FIRST;

  // registers
  wire [                              CAP_W-1:0] im_loc_cap;
  wire [                      CLASSES*CAP_W-1:0] im_class_cap;
  wire [                              CAP_W-1:0] cm_loc_cap;
  wire [                      CLASSES*CAP_W-1:0] cm_class_cap;
  wire [                              CAP_W-1:0] om_loc_cap;
  wire [                      CLASSES*CAP_W-1:0] om_class_cap;
  wire [                  CLASSES*QUANTUM_W-1:0] quantum;
  wire [                            CENTERS-1:0] fence_req;
  wire [                            CENTERS-1:0] fence_status;
  wire [                            CENTERS-1:0] draining;
  wire [                            CENTERS-1:0] cm_enable;
  wire [                    MODULES*CENTERS-1:0] cm_idle;
  wire [                            MODULES-1:0] im_move;
  wire [                              PORTS-1:0] flush_req;
  wire [                              PORTS-1:0] flush_empty;
  wire                                           commit_vld;
  wire [                            GROUP_W-1:0] commit_index;
  wire [                              PORTS-1:0] commit_map;
  wire                                           commit_invalidate;
  wire                                           auto_fence;
  wire [                            CENTERS-1:0] fence_auto;
  wire [                            CENTERS-1:0] cm_fatal;
  wire [                    MODULES*CENTERS-1:0] om_fatal_link;
  wire                                           stats_rd_en;
  wire                                           stats_wr_en;
  wire [                                   11:0] stats_addr;
  wire [                        ERR_SOURCES-1:0] err_vld;
  wire [            ERR_SOURCES*ERR_CAUSE_W-1:0] err_cause;
  wire [             ERR_SOURCES*ERR_PORT_W-1:0] err_port;
  wire [            ERR_SOURCES*ERR_CLASS_W-1:0] err_class;
  wire [                            MODULES-1:0] im_fatal_ctl;
  wire [                            MODULES-1:0] im_fatal_range;
  wire [                            MODULES-1:0] disp_fatal_range;
  wire [                            CENTERS-1:0] cm_lost;
  wire [                            CENTERS-1:0] im_side_lost;
  wire [                            CENTERS-1:0] cm_empty;
  wire [                            CENTERS-1:0] cm_repaired;
  wire [                            CENTERS-1:0] resync_im;
  wire [                            CENTERS-1:0] repair;
  wire [                    MODULES*CENTERS-1:0] im_lost;
  wire [                            CENTERS-1:0] cm_side_lost;
  wire [         MODULES*CENTERS*OUT_QUEUES-1:0] om_loc_empty;
  wire [         CENTERS*MODULES*OUT_QUEUES-1:0] cm_loc_empty;
  wire [                            CENTERS-1:0] cm_fatal_range;
  wire [                            MODULES-1:0] om_fatal_ctl;
  wire [                            MODULES-1:0] om_fatal_range;
  wire [                            MODULES-1:0] om_fatal_tag;
  wire [                            FATAL_W-1:0] fatal;

  // statistics events, per global port
  wire [                              PORTS-1:0] in_hdr_err;
  wire [                              PORTS-1:0] in_frm_err;
  wire [                              PORTS-1:0] in_room_drop;
  wire [                              PORTS-1:0] in_cell;
  wire [                      PORTS*CLASS_W-1:0] in_class;
  wire [                              PORTS-1:0] out_cell;
  wire [                      PORTS*CLASS_W-1:0] out_class;
  wire [                    PORTS*LATENCY_W-1:0] out_latency;
  wire [                              PORTS-1:0] out_poison;
  wire [                      PORTS*CLASS_W-1:0] out_poison_class;
  wire [                              PORTS-1:0] out_flush;
  wire [                      PORTS*CLASS_W-1:0] out_flush_class;
  wire [                              PORTS-1:0] bank_ecc_single;
  wire [                              PORTS-1:0] bank_ecc_double;
  wire [                      PORTS*CLASS_W-1:0] bank_ecc_class;
  wire [                 ECC_SINGLE_SOURCES-1:0] report_single;
  wire [                 ECC_DOUBLE_SOURCES-1:0] report_double;
  wire [                 ECC_SOURCES*PORT_W-1:0] report_port;
  wire [                ECC_SOURCES*CLASS_W-1:0] report_class;
  wire [   MODULES*ECC_LOCAL_SINGLE_SOURCES-1:0] local_single;
  wire [   MODULES*ECC_LOCAL_DOUBLE_SOURCES-1:0] local_double;
  wire [   MODULES*ECC_LOCAL_SOURCES*PORT_W-1:0] local_port;
  wire [  MODULES*ECC_LOCAL_SOURCES*CLASS_W-1:0] local_class;
  wire [                                   31:0] stats_rd_data;

  // input side links, index b*CENTERS + j
  wire [                    MODULES*CENTERS-1:0] im_link_vld;
  wire [                    MODULES*CENTERS-1:0] im_link_sop;
  wire [          MODULES*CENTERS*LINK_BITS-1:0] im_link_data;
  wire [      MODULES*CENTERS*CTL_CODE_BITS-1:0] im_link_ctl;

  // center side links, index j*MODULES + b (in) and j*MODULES + o (out)
  wire [                    CENTERS*MODULES-1:0] cm_in_vld;
  wire [                    CENTERS*MODULES-1:0] cm_in_sop;
  wire [          CENTERS*MODULES*LINK_BITS-1:0] cm_in_data;
  wire [      CENTERS*MODULES*CTL_CODE_BITS-1:0] cm_in_ctl;
  wire [                    CENTERS*MODULES-1:0] cm_out_vld;
  wire [                    CENTERS*MODULES-1:0] cm_out_sop;
  wire [          CENTERS*MODULES*LINK_BITS-1:0] cm_out_data;
  wire [      CENTERS*MODULES*CTL_CODE_BITS-1:0] cm_out_ctl;

  // output side links, index o*CENTERS + j
  wire [                    MODULES*CENTERS-1:0] om_in_vld;
  wire [                    MODULES*CENTERS-1:0] om_in_sop;
  wire [          MODULES*CENTERS*LINK_BITS-1:0] om_in_data;
  wire [      MODULES*CENTERS*CTL_CODE_BITS-1:0] om_in_ctl;

  // Return networks. Every lane is coded: bit 0 valid, the payload above it,
  // the check bits on top (LANE_*_W in flo_defs.vh). A lane not addressed to a
  // destination reads zero.
  wire [          CENTERS*MODULES*LANE_CI_W-1:0] cm_ret_lane;
  wire [  MODULES*CENTERS*MODULES*LANE_CI_W-1:0] im_ret_lane;
  wire [                    PORTS*LANE_OC_W-1:0] om_ret_lane;
  wire [CENTERS*MODULES*MOD_PORTS*LANE_OC_W-1:0] cm_oret_lane;
  wire [                    CENTERS*MODULES-1:0] cm_drop_link;
  wire [        CENTERS*MODULES*LANE_DROP_W-1:0] cm_drop_lane;
  wire [              CENTERS*MODULES*MOD_W-1:0] cm_drop_dst;
  wire [MODULES*CENTERS*MODULES*LANE_DROP_W-1:0] im_drop_lane;
  wire [        MODULES*CENTERS*LANE_DROP_W-1:0] om_drop_lane;
  wire [               MODULES*CENTERS*CM_W-1:0] om_drop_dst;
  wire [CENTERS*MODULES*CENTERS*LANE_DROP_W-1:0] cm_odrop_lane;
  wire [            MODULES*CENTERS*MODULES-1:0] im_ret_unused;
  wire [          CENTERS*MODULES*MOD_PORTS-1:0] cm_oret_unused;
  wire [            MODULES*CENTERS*MODULES-1:0] im_drop_unused;
  wire [            CENTERS*MODULES*CENTERS-1:0] cm_odrop_unused;

  // link backlog levels, CM j to every IM, index b*CENTERS + j at the IMs
  wire [               CENTERS*LANE_LEVEL_W-1:0] cm_level_lane;
  wire [       MODULES*CENTERS*LANE_LEVEL_W-1:0] im_level_lane;

  // returns
  wire [                    CENTERS*MODULES-1:0] cm_ret_vld;
  wire [              CENTERS*MODULES*MOD_W-1:0] cm_ret_dst;
  wire [           CENTERS*MODULES*RET_CI_W-1:0] cm_ret_payload;
  wire [                              PORTS-1:0] om_ret_vld;
  wire [                         PORTS*CM_W-1:0] om_ret_dst;
  wire [                     PORTS*RET_OC_W-1:0] om_ret_payload;

  // link transpose
  genvar side_a;
  genvar side_b;
  generate
    for (side_a = 0; side_a < MODULES; side_a = side_a + 1) begin : g_row
      for (side_b = 0; side_b < CENTERS; side_b = side_b + 1) begin : g_col
        assign cm_in_vld[side_b*MODULES+side_a] = im_link_vld[side_a*CENTERS+side_b];
        assign cm_in_sop[side_b*MODULES+side_a] = im_link_sop[side_a*CENTERS+side_b];
        assign cm_in_data[(side_b*MODULES+side_a)*LINK_BITS+:LINK_BITS] =
            im_link_data[(side_a*CENTERS+side_b)*LINK_BITS+:LINK_BITS];
        assign cm_in_ctl[(side_b*MODULES+side_a)*CTL_CODE_BITS+:CTL_CODE_BITS] =
            im_link_ctl[(side_a*CENTERS+side_b)*CTL_CODE_BITS+:CTL_CODE_BITS];
        assign om_in_vld[side_a*CENTERS+side_b] = cm_out_vld[side_b*MODULES+side_a];
        assign om_in_sop[side_a*CENTERS+side_b] = cm_out_sop[side_b*MODULES+side_a];
        assign om_in_data[(side_a*CENTERS+side_b)*LINK_BITS+:LINK_BITS] =
            cm_out_data[(side_b*MODULES+side_a)*LINK_BITS+:LINK_BITS];
        assign om_in_ctl[(side_a*CENTERS+side_b)*CTL_CODE_BITS+:CTL_CODE_BITS] =
            cm_out_ctl[(side_b*MODULES+side_a)*CTL_CODE_BITS+:CTL_CODE_BITS];
        assign cm_loc_empty[(side_b*MODULES+side_a)*OUT_QUEUES+:OUT_QUEUES] =
            om_loc_empty[(side_a*CENTERS+side_b)*OUT_QUEUES+:OUT_QUEUES];
      end
    end
  endgenerate

  // input modules
  genvar im;
  generate
    for (im = 0; im < MODULES; im = im + 1) begin : g_im
      localparam [MOD_W-1:0] IM_ID = im;
      wire [               MOD_PORTS-1:0] adm_vld;
      wire [       MOD_PORTS*QUEUE_W-1:0] adm_queue;
      wire [               MOD_PORTS-1:0] adm_ok;
      wire [               MOD_PORTS-1:0] cell_vld;
      wire [               MOD_PORTS-1:0] cell_keep;
      wire [MOD_PORTS*CELL_CODE_BITS-1:0] cell_data;
      wire [ MOD_PORTS*CTL_CODE_BITS-1:0] cell_ctl;
      wire [               MOD_PORTS-1:0] enq_vld;
      wire [       MOD_PORTS*QUEUE_W-1:0] enq_queue;
      wire [       MOD_PORTS*MODULES-1:0] enq_omset;
      wire [               MOD_PORTS-1:0] gnt_vld;
      wire [       MOD_PORTS*QUEUE_W-1:0] gnt_queue;
      wire [          MOD_PORTS*CM_W-1:0] gnt_link;
      wire [       MOD_PORTS*MODULES-1:0] gnt_omset;
      wire [                 CENTERS-1:0] bank_drop;
      wire [         CENTERS*MODULES-1:0] ret_vld;
      wire [CENTERS*MODULES*RET_CI_W-1:0] ret_payload;
      wire [     CENTERS*LANE_DROP_W-1:0] notice_lane;
      wire [                 CENTERS-1:0] drop_vld;
      wire [          CENTERS*PORT_W-1:0] drop_port;
      wire [         CENTERS*CLASS_W-1:0] drop_class;
      wire [               MOD_PORTS-1:0] evt_hdr_err;
      wire [               MOD_PORTS-1:0] evt_frm_err;
      wire [               MOD_PORTS-1:0] evt_room_drop;
      wire [               MOD_PORTS-1:0] evt_cell_in;
      wire [       MOD_PORTS*CLASS_W-1:0] evt_class;
      wire [               MOD_PORTS-1:0] ecc_sbe_vld;
      wire [               MOD_PORTS-1:0] ecc_dbe_vld;
      wire [        MOD_PORTS*PORT_W-1:0] ecc_port;
      wire [       MOD_PORTS*CLASS_W-1:0] ecc_class;

      flo_ingress #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES),
          .GROUPS   (GROUPS)
      ) u_ingress (
          .clk              (clk),
          .rst              (rst),
          .module_id        (IM_ID),
          .s_axis_tvalid    (s_axis_tvalid[im*MOD_PORTS+:MOD_PORTS]),
          .s_axis_tready    (s_axis_tready[im*MOD_PORTS+:MOD_PORTS]),
          .s_axis_tdata     (s_axis_tdata[im*MOD_PORTS*BEAT_BITS+:MOD_PORTS*BEAT_BITS]),
          .s_axis_tlast     (s_axis_tlast[im*MOD_PORTS+:MOD_PORTS]),
          .commit_vld       (commit_vld),
          .commit_index     (commit_index),
          .commit_map       (commit_map),
          .commit_invalidate(commit_invalidate),
          .adm_vld          (adm_vld),
          .adm_queue        (adm_queue),
          .adm_ok           (adm_ok),
          .cell_vld         (cell_vld),
          .cell_keep        (cell_keep),
          .cell_data        (cell_data),
          .cell_ctl         (cell_ctl),
          .evt_hdr_err      (evt_hdr_err),
          .evt_frm_err      (evt_frm_err),
          .evt_room_drop    (evt_room_drop),
          .evt_cell_in      (evt_cell_in),
          .evt_class        (evt_class)
      );

      assign in_hdr_err[im*MOD_PORTS+:MOD_PORTS] = evt_hdr_err;
      assign in_frm_err[im*MOD_PORTS+:MOD_PORTS] = evt_frm_err;
      assign in_room_drop[im*MOD_PORTS+:MOD_PORTS] = evt_room_drop;
      assign in_cell[im*MOD_PORTS+:MOD_PORTS] = evt_cell_in;
      assign in_class[im*MOD_PORTS*CLASS_W+:MOD_PORTS*CLASS_W] = evt_class;

      flo_im_buf #(
          .MOD_PORTS   (MOD_PORTS),
          .CENTERS     (CENTERS),
          .MODULES     (MODULES),
          .CLASSES     (CLASSES),
          .UPSTREAM_LAG(UPSTREAM_LAG)
      ) u_im_buf (
          .clk        (clk),
          .rst        (rst),
          .module_id  (IM_ID),
          .loc_cap    (im_loc_cap),
          .class_cap  (im_class_cap),
          .adm_vld    (adm_vld),
          .adm_queue  (adm_queue),
          .adm_ok     (adm_ok),
          .cell_vld   (cell_vld),
          .cell_keep  (cell_keep),
          .cell_data  (cell_data),
          .cell_ctl   (cell_ctl),
          .avail_uc   (avail_uc[im*MOD_PORTS*UC_QUEUES+:MOD_PORTS*UC_QUEUES]),
          .avail_mc   (avail_mc[im*MOD_PORTS*CLASSES+:MOD_PORTS*CLASSES]),
          .avail_pool (avail_pool[im*MOD_PORTS*CLASSES+:MOD_PORTS*CLASSES]),
          .enq_vld    (enq_vld),
          .enq_queue  (enq_queue),
          .enq_omset  (enq_omset),
          .gnt_vld    (gnt_vld),
          .gnt_queue  (gnt_queue),
          .gnt_link   (gnt_link),
          .link_vld   (im_link_vld[im*CENTERS+:CENTERS]),
          .link_sop   (im_link_sop[im*CENTERS+:CENTERS]),
          .link_data  (im_link_data[im*CENTERS*LINK_BITS+:CENTERS*LINK_BITS]),
          .link_ctl   (im_link_ctl[im*CENTERS*CTL_CODE_BITS+:CENTERS*CTL_CODE_BITS]),
          .ecc_sbe_vld(ecc_sbe_vld),
          .ecc_dbe_vld(ecc_dbe_vld),
          .ecc_port   (ecc_port),
          .ecc_class  (ecc_class),
          .drop_link  (bank_drop),
          .fatal_ctl  (im_fatal_ctl[im]),
          .fatal_range(im_fatal_range[im])
      );

      flo_im_disp #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES)
      ) u_im_disp (
          .clk         (clk),
          .rst         (rst),
          .module_id   (IM_ID),
          .enq_vld     (enq_vld),
          .enq_queue   (enq_queue),
          .enq_omset   (enq_omset),
          .gnt_vld     (gnt_vld),
          .gnt_queue   (gnt_queue),
          .gnt_link    (gnt_link),
          .gnt_omset   (gnt_omset),
          .ret_vld     (ret_vld),
          .ret_payload (ret_payload),
          .cm_loc_cap  (cm_loc_cap),
          .cm_class_cap(cm_class_cap),
          .cm_enable   (cm_enable),
          .resync      (resync_im),
          .repair      (repair),
          .cm_idle     (cm_idle[im*CENTERS+:CENTERS]),
          .s_level_lane(im_level_lane[im*CENTERS*LANE_LEVEL_W+:CENTERS*LANE_LEVEL_W]),
          .m_move      (im_move[im]),
          .fatal       (disp_fatal_range[im])
      );

      // drop notices of this module's links
      genvar notice_link;
      for (notice_link = 0; notice_link < CENTERS; notice_link = notice_link + 1) begin : g_notice
        localparam integer NOTICE_LANE = (im * CENTERS + notice_link) * MODULES + im;
        assign notice_lane[notice_link*LANE_DROP_W+:LANE_DROP_W] =
            im_drop_lane[NOTICE_LANE*LANE_DROP_W+:LANE_DROP_W];
      end

      flo_im_drop #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES)
      ) u_im_drop (
          .clk          (clk),
          .rst          (rst),
          .module_id    (IM_ID),
          .gnt_vld      (gnt_vld),
          .gnt_queue    (gnt_queue),
          .gnt_link     (gnt_link),
          .gnt_omset    (gnt_omset),
          .local_drop   (bank_drop),
          .s_ret_lane   (im_ret_lane[im*CENTERS*MODULES*LANE_CI_W+:CENTERS*MODULES*LANE_CI_W]),
          .s_drop_lane  (notice_lane),
          .m_ret_vld    (ret_vld),
          .m_ret_payload(ret_payload),
          .lost         (im_lost[im*CENTERS+:CENTERS]),
          .drop_vld     (drop_vld),
          .drop_port    (drop_port),
          .drop_class   (drop_class)
      );

      // drops of this module's cells, counted once as double errors
      genvar drop_link;
      for (drop_link = 0; drop_link < CENTERS; drop_link = drop_link + 1) begin : g_drop_err
        localparam integer DROP_SOURCE = SRC_IM_DROP + im * CENTERS + drop_link;
        localparam integer DROP_REPORT = im * ECC_LOCAL_SOURCES + ECC_LOCAL_IM_DROP + drop_link;
        localparam integer DROP_DOUBLE = im * ECC_LOCAL_DOUBLE_SOURCES + ECC_LOCAL_IM_DROP + drop_link;

        flo_err_record #(
            .PORT_W (PORT_W),
            .CLASS_W(CLASS_W)
        ) u_drop_record (
            .hit({3'd0, drop_vld[drop_link], 4'd0}),
            .port(drop_port[drop_link*PORT_W+:PORT_W]),
            .class_id(drop_class[drop_link*CLASS_W+:CLASS_W]),
            .vld(err_vld[DROP_SOURCE]),
            .cause(err_cause[DROP_SOURCE*ERR_CAUSE_W+:ERR_CAUSE_W]),
            .record_port(err_port[DROP_SOURCE*ERR_PORT_W+:ERR_PORT_W]),
            .record_class(err_class[DROP_SOURCE*ERR_CLASS_W+:ERR_CLASS_W])
        );

        assign local_double[DROP_DOUBLE] = drop_vld[drop_link];
        assign local_port[DROP_REPORT*PORT_W+:PORT_W] = drop_port[drop_link*PORT_W+:PORT_W];
        assign local_class[DROP_REPORT*CLASS_W+:CLASS_W] = drop_class[drop_link*CLASS_W+:CLASS_W];
      end

      assign bank_ecc_single[im*MOD_PORTS+:MOD_PORTS] = ecc_sbe_vld;
      assign bank_ecc_double[im*MOD_PORTS+:MOD_PORTS] = ecc_dbe_vld;
      assign bank_ecc_class[im*MOD_PORTS*CLASS_W+:MOD_PORTS*CLASS_W] = ecc_class;

      // error records
      genvar port;
      for (port = 0; port < MOD_PORTS; port = port + 1) begin : g_err
        localparam integer GLOBAL = im * MOD_PORTS + port;
        localparam integer IN_SOURCE = SRC_INGRESS + GLOBAL;
        localparam integer IM_SOURCE = SRC_IM + GLOBAL;
        localparam [PORT_W-1:0] PORT_ID = GLOBAL[PORT_W-1:0];

        flo_err_record #(
            .PORT_W (PORT_W),
            .CLASS_W(CLASS_W)
        ) u_in_record (
            .hit({5'd0, evt_room_drop[port], evt_frm_err[port], evt_hdr_err[port]}),
            .port(PORT_ID),
            .class_id(evt_class[port*CLASS_W+:CLASS_W]),
            .vld(err_vld[IN_SOURCE]),
            .cause(err_cause[IN_SOURCE*ERR_CAUSE_W+:ERR_CAUSE_W]),
            .record_port(err_port[IN_SOURCE*ERR_PORT_W+:ERR_PORT_W]),
            .record_class(err_class[IN_SOURCE*ERR_CLASS_W+:ERR_CLASS_W])
        );

        flo_err_record #(
            .PORT_W (PORT_W),
            .CLASS_W(CLASS_W)
        ) u_im_record (
            .hit({3'd0, ecc_dbe_vld[port], ecc_sbe_vld[port], 3'd0}),
            .port(ecc_port[port*PORT_W+:PORT_W]),
            .class_id(ecc_class[port*CLASS_W+:CLASS_W]),
            .vld(err_vld[IM_SOURCE]),
            .cause(err_cause[IM_SOURCE*ERR_CAUSE_W+:ERR_CAUSE_W]),
            .record_port(err_port[IM_SOURCE*ERR_PORT_W+:ERR_PORT_W]),
            .record_class(err_class[IM_SOURCE*ERR_CLASS_W+:ERR_CLASS_W])
        );
      end
    end
  endgenerate

  // center modules
  genvar cm;
  generate
    for (cm = 0; cm < CENTERS; cm = cm + 1) begin : g_cm
      wire [                   MODULES-1:0] ecc_sbe_vld;
      wire [                   MODULES-1:0] ecc_dbe_vld;
      wire [            MODULES*PORT_W-1:0] ecc_port;
      wire [           MODULES*CLASS_W-1:0] ecc_class;
      wire [                   MODULES-1:0] ctl_sbe_vld;
      wire [            MODULES*PORT_W-1:0] ctl_sbe_port;
      wire [           MODULES*CLASS_W-1:0] ctl_sbe_class;
      wire [                   MODULES-1:0] notice;
      wire [                   MODULES-1:0] notice_lost;
      wire [         MODULES*MOD_PORTS-1:0] oret_vld;
      wire [MODULES*MOD_PORTS*RET_OC_W-1:0] oret_payload;
      wire [         MODULES*MOD_PORTS-1:0] oret_lost;
      wire [                   MODULES-1:0] drop_vld;
      wire [         MODULES*MOD_PORTS-1:0] lost_ports;
      wire [            MODULES*PORT_W-1:0] drop_port;
      wire [           MODULES*CLASS_W-1:0] drop_class;

      // returns and drop notices from the output modules
      genvar ret_lane;
      for (ret_lane = 0; ret_lane < MODULES * MOD_PORTS; ret_lane = ret_lane + 1) begin : g_oret
        localparam integer LANE = cm * MODULES * MOD_PORTS + ret_lane;
        wire [LANE_DATA_OC_W-1:0] data;
        wire single;

        flo_lane_dec #(
            .DATA_W(LANE_DATA_OC_W)
        ) u_dec (
            .lane  (cm_oret_lane[LANE*LANE_OC_W+:LANE_OC_W]),
            .data  (data),
            .single(single),
            .lost  (oret_lost[ret_lane])
        );

        assign oret_vld[ret_lane] = data[0] && !oret_lost[ret_lane];
        assign oret_payload[ret_lane*RET_OC_W+:RET_OC_W] = data[1+:RET_OC_W];

        wire unused_single = single;
      end

      genvar notice_om;
      for (notice_om = 0; notice_om < MODULES; notice_om = notice_om + 1) begin : g_notice
        localparam integer LANE = (cm * MODULES + notice_om) * CENTERS + cm;
        wire [LANE_DATA_DROP_W-1:0] data;
        wire single;

        flo_lane_dec #(
            .DATA_W(LANE_DATA_DROP_W)
        ) u_dec (
            .lane  (cm_odrop_lane[LANE*LANE_DROP_W+:LANE_DROP_W]),
            .data  (data),
            .single(single),
            .lost  (notice_lost[notice_om])
        );

        assign notice[notice_om] = data[0] && !notice_lost[notice_om];

        wire unused_single = single;
      end

      assign cm_side_lost[cm] = (|notice_lost) || (|oret_lost);

      // a lost return names its OM port, a lost drop notice only its OM
      genvar lost_om;
      for (lost_om = 0; lost_om < MODULES; lost_om = lost_om + 1) begin : g_lost
        assign lost_ports[lost_om*MOD_PORTS+:MOD_PORTS] =
            oret_lost[lost_om*MOD_PORTS+:MOD_PORTS] | {MOD_PORTS{notice_lost[lost_om]}};
      end

      flo_cm #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES)
      ) u_cm (
          .clk(clk),
          .rst(rst),
          .s_link_vld(cm_in_vld[cm*MODULES+:MODULES]),
          .s_link_sop(cm_in_sop[cm*MODULES+:MODULES]),
          .s_link_data(cm_in_data[cm*MODULES*LINK_BITS+:MODULES*LINK_BITS]),
          .s_link_ctl(cm_in_ctl[cm*MODULES*CTL_CODE_BITS+:MODULES*CTL_CODE_BITS]),
          .m_link_vld(cm_out_vld[cm*MODULES+:MODULES]),
          .m_link_sop(cm_out_sop[cm*MODULES+:MODULES]),
          .m_link_data(cm_out_data[cm*MODULES*LINK_BITS+:MODULES*LINK_BITS]),
          .m_link_ctl(cm_out_ctl[cm*MODULES*CTL_CODE_BITS+:MODULES*CTL_CODE_BITS]),
          .m_ret_vld(cm_ret_vld[cm*MODULES+:MODULES]),
          .m_ret_dst(cm_ret_dst[cm*MODULES*MOD_W+:MODULES*MOD_W]),
          .m_ret_payload(cm_ret_payload[cm*MODULES*RET_CI_W+:MODULES*RET_CI_W]),
          .s_ret_vld(oret_vld),
          .s_ret_payload(oret_payload),
          .s_drop(notice),
          .om_loc_empty(cm_loc_empty[cm*MODULES*OUT_QUEUES+:MODULES*OUT_QUEUES]),
          .lost_ports(lost_ports),
          .repaired(cm_repaired[cm]),
          .om_loc_cap(om_loc_cap),
          .om_class_cap(om_class_cap),
          .ecc_sbe_vld(ecc_sbe_vld),
          .ecc_dbe_vld(ecc_dbe_vld),
          .ecc_port(ecc_port),
          .ecc_class(ecc_class),
          .ctl_sbe_vld(ctl_sbe_vld),
          .ctl_sbe_port(ctl_sbe_port),
          .ctl_sbe_class(ctl_sbe_class),
          .drop_link(cm_drop_link[cm*MODULES+:MODULES]),
          .drop_vld(drop_vld),
          .drop_port(drop_port),
          .drop_class(drop_class),
          .idle(cm_empty[cm]),
          .fatal_range(cm_fatal_range[cm]),
          .m_level_lane(cm_level_lane[cm*LANE_LEVEL_W+:LANE_LEVEL_W])
      );


      genvar lane;
      for (lane = 0; lane < MODULES; lane = lane + 1) begin : g_err
        localparam integer DROP_SOURCE = SRC_CM_DROP + cm * MODULES + lane;
        localparam integer DROP_REPORT = ECC_CM_DROP + cm * MODULES + lane;
        localparam integer DATA_SOURCE = SRC_CM_DATA + cm * MODULES + lane;
        localparam integer CTL_SOURCE = SRC_CM_CTL + cm * MODULES + lane;
        localparam integer DATA_REPORT = ECC_CM_DATA + cm * MODULES + lane;
        localparam integer CTL_REPORT = lane * ECC_LOCAL_SOURCES + ECC_LOCAL_CM_CTL + cm;
        localparam integer CTL_SINGLE = lane * ECC_LOCAL_SINGLE_SOURCES + ECC_LOCAL_CM_CTL + cm -
            ECC_LOCAL_SINGLE_FIRST;

        flo_err_record #(
            .PORT_W (PORT_W),
            .CLASS_W(CLASS_W)
        ) u_data_record (
            .hit({3'd0, ecc_dbe_vld[lane], ecc_sbe_vld[lane], 3'd0}),
            .port(ecc_port[lane*PORT_W+:PORT_W]),
            .class_id(ecc_class[lane*CLASS_W+:CLASS_W]),
            .vld(err_vld[DATA_SOURCE]),
            .cause(err_cause[DATA_SOURCE*ERR_CAUSE_W+:ERR_CAUSE_W]),
            .record_port(err_port[DATA_SOURCE*ERR_PORT_W+:ERR_PORT_W]),
            .record_class(err_class[DATA_SOURCE*ERR_CLASS_W+:ERR_CLASS_W])
        );

        flo_err_record #(
            .PORT_W (PORT_W),
            .CLASS_W(CLASS_W)
        ) u_ctl_record (
            .hit({4'd0, ctl_sbe_vld[lane], 3'd0}),
            .port(ctl_sbe_port[lane*PORT_W+:PORT_W]),
            .class_id(ctl_sbe_class[lane*CLASS_W+:CLASS_W]),
            .vld(err_vld[CTL_SOURCE]),
            .cause(err_cause[CTL_SOURCE*ERR_CAUSE_W+:ERR_CAUSE_W]),
            .record_port(err_port[CTL_SOURCE*ERR_PORT_W+:ERR_PORT_W]),
            .record_class(err_class[CTL_SOURCE*ERR_CLASS_W+:ERR_CLASS_W])
        );

        flo_err_record #(
            .PORT_W (PORT_W),
            .CLASS_W(CLASS_W)
        ) u_drop_record (
            .hit({3'd0, drop_vld[lane], 4'd0}),
            .port(drop_port[lane*PORT_W+:PORT_W]),
            .class_id(drop_class[lane*CLASS_W+:CLASS_W]),
            .vld(err_vld[DROP_SOURCE]),
            .cause(err_cause[DROP_SOURCE*ERR_CAUSE_W+:ERR_CAUSE_W]),
            .record_port(err_port[DROP_SOURCE*ERR_PORT_W+:ERR_PORT_W]),
            .record_class(err_class[DROP_SOURCE*ERR_CLASS_W+:ERR_CLASS_W])
        );

        assign report_double[DROP_REPORT] = drop_vld[lane];
        assign report_port[DROP_REPORT*PORT_W+:PORT_W] = drop_port[lane*PORT_W+:PORT_W];
        assign report_class[DROP_REPORT*CLASS_W+:CLASS_W] = drop_class[lane*CLASS_W+:CLASS_W];

        assign report_single[DATA_REPORT-ECC_SINGLE_FIRST] = ecc_sbe_vld[lane];
        assign report_double[DATA_REPORT] = ecc_dbe_vld[lane];
        assign report_port[DATA_REPORT*PORT_W+:PORT_W] = ecc_port[lane*PORT_W+:PORT_W];
        assign report_class[DATA_REPORT*CLASS_W+:CLASS_W] = ecc_class[lane*CLASS_W+:CLASS_W];

        // the control errors at input link b name ports of input module b
        assign local_single[CTL_SINGLE] = ctl_sbe_vld[lane];
        assign local_port[CTL_REPORT*PORT_W+:PORT_W] = ctl_sbe_port[lane*PORT_W+:PORT_W];
        assign local_class[CTL_REPORT*CLASS_W+:CLASS_W] = ctl_sbe_class[lane*CLASS_W+:CLASS_W];
      end
    end
  endgenerate

  // output modules
  genvar om;
  generate
    for (om = 0; om < MODULES; om = om + 1) begin : g_om
      localparam [MOD_W-1:0] OM_ID = om;
      wire [         OUT_QUEUES-1:0] head_vld;
      wire [   OUT_QUEUES*LEN_W-1:0] head_len;
      wire [          MOD_PORTS-1:0] deq_vld;
      wire [  MOD_PORTS*CLASS_W-1:0] deq_class;
      wire [          MOD_PORTS-1:0] deq_drop;
      wire [          MOD_PORTS-1:0] rd_vld;
      wire [MOD_PORTS*CELL_BITS-1:0] rd_data;
      wire [          MOD_PORTS-1:0] rd_poison;
      wire [  MOD_PORTS*CLASS_W-1:0] rd_class;
      wire [  MOD_PORTS*STAMP_W-1:0] rd_stamp;
      wire [   MOD_PORTS*PORT_W-1:0] rd_src;
      // the egress charges its deficit from head_len before the read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [    MOD_PORTS*LEN_W-1:0] rd_len;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [            CENTERS-1:0] link_sbe_vld;
      wire [     CENTERS*PORT_W-1:0] link_sbe_src;
      wire [    CENTERS*CLASS_W-1:0] link_sbe_class;
      wire [          MOD_PORTS-1:0] ecc_sbe_vld;
      wire [          MOD_PORTS-1:0] ecc_dbe_vld;
      wire [          MOD_PORTS-1:0] cell_out_vld;
      wire [  MOD_PORTS*CLASS_W-1:0] cell_out_class;
      wire [MOD_PORTS*LATENCY_W-1:0] cell_out_latency;
      wire [          MOD_PORTS-1:0] poison_drop_vld;
      wire [  MOD_PORTS*CLASS_W-1:0] poison_drop_class;
      wire [          MOD_PORTS-1:0] flush_drop_vld;
      wire [  MOD_PORTS*CLASS_W-1:0] flush_drop_class;

      flo_om #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES)
      ) u_om (
          .clk               (clk),
          .rst               (rst),
          .module_id         (OM_ID),
          .s_link_vld        (om_in_vld[om*CENTERS+:CENTERS]),
          .s_link_sop        (om_in_sop[om*CENTERS+:CENTERS]),
          .s_link_data       (om_in_data[om*CENTERS*LINK_BITS+:CENTERS*LINK_BITS]),
          .s_link_ctl        (om_in_ctl[om*CENTERS*CTL_CODE_BITS+:CENTERS*CTL_CODE_BITS]),
          .head_vld          (head_vld),
          .head_len          (head_len),
          .deq_vld           (deq_vld),
          .deq_class         (deq_class),
          .deq_drop          (deq_drop),
          .rd_vld            (rd_vld),
          .rd_data           (rd_data),
          .rd_poison         (rd_poison),
          .rd_class          (rd_class),
          .rd_stamp          (rd_stamp),
          .rd_src            (rd_src),
          .rd_len            (rd_len),
          .m_ret_vld         (om_ret_vld[om*MOD_PORTS+:MOD_PORTS]),
          .m_ret_dst         (om_ret_dst[om*MOD_PORTS*CM_W+:MOD_PORTS*CM_W]),
          .m_ret_payload     (om_ret_payload[om*MOD_PORTS*RET_OC_W+:MOD_PORTS*RET_OC_W]),
          .link_sbe_vld      (link_sbe_vld),
          .link_sbe_src      (link_sbe_src),
          .link_sbe_class    (link_sbe_class),
          .ecc_sbe_vld       (ecc_sbe_vld),
          .ecc_dbe_vld       (ecc_dbe_vld),
          .fatal_ctl_double  (om_fatal_ctl[om]),
          .fatal_ctl_link    (om_fatal_link[om*CENTERS+:CENTERS]),
          .loc_empty         (om_loc_empty[om*CENTERS*OUT_QUEUES+:CENTERS*OUT_QUEUES]),
          .fatal_count_range (om_fatal_range[om]),
          .fatal_tag_overflow(om_fatal_tag[om])
      );

      flo_egress #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES)
      ) u_egress (
          .clk              (clk),
          .rst              (rst),
          .head_vld         (head_vld),
          .head_len         (head_len),
          .deq_vld          (deq_vld),
          .deq_class        (deq_class),
          .deq_drop         (deq_drop),
          .rd_vld           (rd_vld),
          .rd_data          (rd_data),
          .rd_poison        (rd_poison),
          .rd_class         (rd_class),
          .rd_stamp         (rd_stamp),
          .pause            (pause[om*OUT_QUEUES+:OUT_QUEUES]),
          .flush            (flush_req[om*MOD_PORTS+:MOD_PORTS]),
          .quantum          (quantum),
          .m_axis_tvalid    (m_axis_tvalid[om*MOD_PORTS+:MOD_PORTS]),
          .m_axis_tready    (m_axis_tready[om*MOD_PORTS+:MOD_PORTS]),
          .m_axis_tdata     (m_axis_tdata[om*MOD_PORTS*BEAT_BITS+:MOD_PORTS*BEAT_BITS]),
          .m_axis_tlast     (m_axis_tlast[om*MOD_PORTS+:MOD_PORTS]),
          .flush_empty      (flush_empty[om*MOD_PORTS+:MOD_PORTS]),
          .cell_out_vld     (cell_out_vld),
          .cell_out_class   (cell_out_class),
          .cell_out_latency (cell_out_latency),
          .poison_drop_vld  (poison_drop_vld),
          .poison_drop_class(poison_drop_class),
          .flush_drop_vld   (flush_drop_vld),
          .flush_drop_class (flush_drop_class)
      );

      assign out_cell[om*MOD_PORTS+:MOD_PORTS] = cell_out_vld;
      assign out_class[om*MOD_PORTS*CLASS_W+:MOD_PORTS*CLASS_W] = cell_out_class;
      assign out_latency[om*MOD_PORTS*LATENCY_W+:MOD_PORTS*LATENCY_W] = cell_out_latency;
      assign out_poison[om*MOD_PORTS+:MOD_PORTS] = poison_drop_vld;
      assign out_poison_class[om*MOD_PORTS*CLASS_W+:MOD_PORTS*CLASS_W] = poison_drop_class;
      assign out_flush[om*MOD_PORTS+:MOD_PORTS] = flush_drop_vld;
      assign out_flush_class[om*MOD_PORTS*CLASS_W+:MOD_PORTS*CLASS_W] = flush_drop_class;

      genvar lane;
      for (lane = 0; lane < CENTERS; lane = lane + 1) begin : g_link_err
        localparam integer LINK_SOURCE = SRC_OM_LINK + om * CENTERS + lane;
        localparam integer LINK_REPORT = ECC_OM_LINK + om * CENTERS + lane;

        flo_err_record #(
            .PORT_W (PORT_W),
            .CLASS_W(CLASS_W)
        ) u_link_record (
            .hit({4'd0, link_sbe_vld[lane], 3'd0}),
            .port(link_sbe_src[lane*PORT_W+:PORT_W]),
            .class_id(link_sbe_class[lane*CLASS_W+:CLASS_W]),
            .vld(err_vld[LINK_SOURCE]),
            .cause(err_cause[LINK_SOURCE*ERR_CAUSE_W+:ERR_CAUSE_W]),
            .record_port(err_port[LINK_SOURCE*ERR_PORT_W+:ERR_PORT_W]),
            .record_class(err_class[LINK_SOURCE*ERR_CLASS_W+:ERR_CLASS_W])
        );

        assign report_single[LINK_REPORT-ECC_SINGLE_FIRST] = link_sbe_vld[lane];
        assign report_port[LINK_REPORT*PORT_W+:PORT_W] = link_sbe_src[lane*PORT_W+:PORT_W];
        assign report_class[LINK_REPORT*CLASS_W+:CLASS_W] = link_sbe_class[lane*CLASS_W+:CLASS_W];
      end

      genvar port;
      for (port = 0; port < MOD_PORTS; port = port + 1) begin : g_port_err
        localparam integer PORT_SOURCE = SRC_OM_PORT + om * MOD_PORTS + port;
        localparam integer PORT_REPORT = ECC_OM_PORT + om * MOD_PORTS + port;

        flo_err_record #(
            .PORT_W (PORT_W),
            .CLASS_W(CLASS_W)
        ) u_port_record (
            .hit({3'd0, ecc_dbe_vld[port], ecc_sbe_vld[port], 3'd0}),
            .port(rd_src[port*PORT_W+:PORT_W]),
            .class_id(rd_class[port*CLASS_W+:CLASS_W]),
            .vld(err_vld[PORT_SOURCE]),
            .cause(err_cause[PORT_SOURCE*ERR_CAUSE_W+:ERR_CAUSE_W]),
            .record_port(err_port[PORT_SOURCE*ERR_PORT_W+:ERR_PORT_W]),
            .record_class(err_class[PORT_SOURCE*ERR_CLASS_W+:ERR_CLASS_W])
        );

        assign report_single[PORT_REPORT-ECC_SINGLE_FIRST] = ecc_sbe_vld[port];
        assign report_double[PORT_REPORT] = ecc_dbe_vld[port];
        assign report_port[PORT_REPORT*PORT_W+:PORT_W] = rd_src[port*PORT_W+:PORT_W];
        assign report_class[PORT_REPORT*CLASS_W+:CLASS_W] = rd_class[port*CLASS_W+:CLASS_W];
      end
    end
  endgenerate

  // return lanes and drop notices, coded at the sender
  genvar sender;
  generate
    for (sender = 0; sender < CENTERS * MODULES; sender = sender + 1) begin : g_cm_lane
      flo_lane_enc #(
          .DATA_W(LANE_DATA_CI_W)
      ) u_ret_enc (
          .data({cm_ret_payload[sender*RET_CI_W+:RET_CI_W], cm_ret_vld[sender]}),
          .lane(cm_ret_lane[sender*LANE_CI_W+:LANE_CI_W])
      );

      flo_lane_enc #(
          .DATA_W(LANE_DATA_DROP_W)
      ) u_drop_enc (
          .data(cm_drop_link[sender]),
          .lane(cm_drop_lane[sender*LANE_DROP_W+:LANE_DROP_W])
      );

      // a notice goes back on the link it came in on
      localparam integer SOURCE_IM = sender % MODULES;
      assign cm_drop_dst[sender*MOD_W+:MOD_W] = SOURCE_IM[MOD_W-1:0];
    end

    for (sender = 0; sender < PORTS; sender = sender + 1) begin : g_om_lane
      flo_lane_enc #(
          .DATA_W(LANE_DATA_OC_W)
      ) u_ret_enc (
          .data({om_ret_payload[sender*RET_OC_W+:RET_OC_W], om_ret_vld[sender]}),
          .lane(om_ret_lane[sender*LANE_OC_W+:LANE_OC_W])
      );
    end

    for (sender = 0; sender < MODULES * CENTERS; sender = sender + 1) begin : g_om_drop
      flo_lane_enc #(
          .DATA_W(LANE_DATA_DROP_W)
      ) u_drop_enc (
          .data(om_fatal_link[sender]),
          .lane(om_drop_lane[sender*LANE_DROP_W+:LANE_DROP_W])
      );

      localparam integer SOURCE_CM = sender % CENTERS;
      assign om_drop_dst[sender*CM_W+:CM_W] = SOURCE_CM[CM_W-1:0];
    end
  endgenerate

  // return networks
  flo_credit #(
      .SOURCES  (CENTERS),
      .ENTRIES  (MODULES),
      .DESTS    (MODULES),
      .PAYLOAD_W(LANE_CI_W),
      .LATENCY  (RET_LAT)
  ) u_credit_cm_im (
      .clk          (clk),
      .rst          (rst),
      .s_ret_vld    (cm_ret_vld),
      .s_ret_dst    (cm_ret_dst),
      .s_ret_payload(cm_ret_lane),
      .m_ret_vld    (im_ret_unused),
      .m_ret_payload(im_ret_lane)
  );

  flo_credit #(
      .SOURCES  (CENTERS),
      .ENTRIES  (MODULES),
      .DESTS    (MODULES),
      .PAYLOAD_W(LANE_DROP_W),
      .LATENCY  (RET_LAT)
  ) u_drop_cm_im (
      .clk          (clk),
      .rst          (rst),
      .s_ret_vld    (cm_drop_link),
      .s_ret_dst    (cm_drop_dst),
      .s_ret_payload(cm_drop_lane),
      .m_ret_vld    (im_drop_unused),
      .m_ret_payload(im_drop_lane)
  );

  flo_credit #(
      .SOURCES  (MODULES),
      .ENTRIES  (MOD_PORTS),
      .DESTS    (CENTERS),
      .PAYLOAD_W(LANE_OC_W),
      .LATENCY  (RET_LAT)
  ) u_credit_om_cm (
      .clk          (clk),
      .rst          (rst),
      .s_ret_vld    (om_ret_vld),
      .s_ret_dst    (om_ret_dst),
      .s_ret_payload(om_ret_lane),
      .m_ret_vld    (cm_oret_unused),
      .m_ret_payload(cm_oret_lane)
  );

  flo_credit #(
      .SOURCES  (MODULES),
      .ENTRIES  (CENTERS),
      .DESTS    (CENTERS),
      .PAYLOAD_W(LANE_DROP_W),
      .LATENCY  (RET_LAT)
  ) u_drop_om_cm (
      .clk          (clk),
      .rst          (rst),
      .s_ret_vld    (om_fatal_link),
      .s_ret_dst    (om_drop_dst),
      .s_ret_payload(om_drop_lane),
      .m_ret_vld    (cm_odrop_unused),
      .m_ret_payload(cm_odrop_lane)
  );

  flo_level_net #(
      .SOURCES(CENTERS),
      .DESTS  (MODULES),
      .LANE_W (LANE_LEVEL_W),
      .LATENCY(LEVEL_LAT)
  ) u_level_cm_im (
      .clk   (clk),
      .rst   (rst),
      .s_lane(cm_level_lane),
      .m_lane(im_level_lane)
  );

  // fence
  flo_fence #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_fence (
      .clk         (clk),
      .rst         (rst),
      .fence_req   (fence_req),
      .cm_idle     (cm_idle),
      .auto_fence  (auto_fence),
      .cm_fatal    (cm_fatal),
      .cm_lost     (cm_lost),
      .im_lost     (im_side_lost),
      .cm_empty    (cm_empty),
      .cm_repaired (cm_repaired),
      .cm_enable   (cm_enable),
      .resync_im   (resync_im),
      .repair      (repair),
      .fence_status(fence_status),
      .draining    (draining),
      .fence_auto  (fence_auto)
  );

  // errors that a center module is blamed for: a counter out of range, and a
  // return or drop notice lost on its way from or to it
  genvar blamed;
  generate
    for (blamed = 0; blamed < CENTERS; blamed = blamed + 1) begin : g_blame
      localparam integer LOST_SOURCE = SRC_LOST + blamed;
      localparam [PORT_W-1:0] CENTER_ID = blamed;
      wire [MODULES-1:0] im_side;

      genvar module_index;
      for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin : g_om
        assign im_side[module_index] = im_lost[module_index*CENTERS+blamed];
      end

      assign im_side_lost[blamed] = |im_side;
      assign cm_lost[blamed] = (|im_side) || cm_side_lost[blamed];
      assign cm_fatal[blamed] = cm_fatal_range[blamed] || cm_lost[blamed];

      flo_err_record #(
          .PORT_W (PORT_W),
          .CLASS_W(1)
      ) u_lost_record (
          .hit({2'd0, cm_lost[blamed], 5'd0}),
          .port(CENTER_ID),
          .class_id(1'b0),
          .vld(err_vld[LOST_SOURCE]),
          .cause(err_cause[LOST_SOURCE*ERR_CAUSE_W+:ERR_CAUSE_W]),
          .record_port(err_port[LOST_SOURCE*ERR_PORT_W+:ERR_PORT_W]),
          .record_class(err_class[LOST_SOURCE*ERR_CLASS_W+:ERR_CLASS_W])
      );
    end
  endgenerate

  // fatal causes, also logged after every other error
  assign fatal[0] = |im_fatal_ctl;
  assign fatal[1] = |{im_fatal_range, disp_fatal_range, cm_fatal_range, om_fatal_range};
  assign fatal[2] = |om_fatal_tag;

  genvar fatal_index;
  generate
    for (fatal_index = 0; fatal_index < FATAL_W; fatal_index = fatal_index + 1) begin : g_fatal_err
      localparam integer FATAL_SOURCE = SRC_FATAL + fatal_index;

      flo_err_record #(
          .PORT_W (1),
          .CLASS_W(1)
      ) u_fatal_record (
          .hit({fatal[fatal_index] ? (3'b001 << fatal_index) : 3'b000, 5'd0}),
          .port(1'b0),
          .class_id(1'b0),
          .vld(err_vld[FATAL_SOURCE]),
          .cause(err_cause[FATAL_SOURCE*ERR_CAUSE_W+:ERR_CAUSE_W]),
          .record_port(err_port[FATAL_SOURCE*ERR_PORT_W+:ERR_PORT_W]),
          .record_class(err_class[FATAL_SOURCE*ERR_CLASS_W+:ERR_CLASS_W])
      );
    end
  endgenerate

  // registers
  flo_regs #(
      .MOD_PORTS  (MOD_PORTS),
      .CENTERS    (CENTERS),
      .MODULES    (MODULES),
      .CLASSES    (CLASSES),
      .GROUPS     (GROUPS),
      .ERR_SOURCES(ERR_SOURCES)
  ) u_regs (
      .clk              (clk),
      .rst              (rst),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .auto_fence       (auto_fence),
      .im_loc_cap       (im_loc_cap),
      .im_class_cap     (im_class_cap),
      .cm_loc_cap       (cm_loc_cap),
      .cm_class_cap     (cm_class_cap),
      .om_loc_cap       (om_loc_cap),
      .om_class_cap     (om_class_cap),
      .quantum          (quantum),
      .fence_req        (fence_req),
      .fence_status     (fence_status),
      .draining         (draining),
      .fence_auto       (fence_auto),
      .flush_req        (flush_req),
      .flush_empty      (flush_empty),
      .commit_vld       (commit_vld),
      .commit_index     (commit_index),
      .commit_map       (commit_map),
      .commit_invalidate(commit_invalidate),
      .err_vld          (err_vld),
      .err_cause        (err_cause),
      .err_port         (err_port),
      .err_class        (err_class),
      .fatal            (fatal),
      .move             (im_move),
      .stats_rd_en      (stats_rd_en),
      .stats_wr_en      (stats_wr_en),
      .stats_addr       (stats_addr),
      .stats_rd_data    (stats_rd_data)
  );

  // statistics
  flo_stats #(
      .MOD_PORTS               (MOD_PORTS),
      .CENTERS                 (CENTERS),
      .MODULES                 (MODULES),
      .CLASSES                 (CLASSES),
      .ECC_DOUBLE_SOURCES      (ECC_DOUBLE_SOURCES),
      .ECC_SINGLE_FIRST        (ECC_SINGLE_FIRST),
      .ECC_SOURCES             (ECC_SOURCES),
      .ECC_LOCAL_SOURCES       (ECC_LOCAL_SOURCES),
      .ECC_LOCAL_DOUBLE_SOURCES(ECC_LOCAL_DOUBLE_SOURCES),
      .ECC_LOCAL_SINGLE_FIRST  (ECC_LOCAL_SINGLE_FIRST)
  ) u_stats (
      .clk              (clk),
      .rst              (rst),
      .cell_in_vld      (in_cell),
      .cell_in_class    (in_class),
      .cell_out_vld     (out_cell),
      .cell_out_class   (out_class),
      .cell_out_latency (out_latency),
      .drop_room_vld    (in_room_drop),
      .drop_room_class  (in_class),
      .drop_poison_vld  (out_poison),
      .drop_poison_class(out_poison_class),
      .drop_flush_vld   (out_flush),
      .drop_flush_class (out_flush_class),
      .ecc_bank_single  (bank_ecc_single),
      .ecc_bank_double  (bank_ecc_double),
      .ecc_bank_class   (bank_ecc_class),
      .ecc_single       (report_single),
      .ecc_double       (report_double),
      .ecc_port         (report_port),
      .ecc_class        (report_class),
      .ecc_local_single (local_single),
      .ecc_local_double (local_double),
      .ecc_local_port   (local_port),
      .ecc_local_class  (local_class),
      .hdr_err_vld      (in_hdr_err),
      .frame_err_vld    (in_frm_err),
      .stats_rd_en      (stats_rd_en),
      .stats_wr_en      (stats_wr_en),
      .stats_addr       (stats_addr),
      .stats_rd_data    (stats_rd_data)
  );

  // the coded lanes stand without their valid bits, and a drop in the output
  // module is counted by the center module from its own log
  wire unused_top = &{
    1'b0,
    im_ret_unused,
    cm_oret_unused,
    im_drop_unused,
    cm_odrop_unused,
    im_drop_lane,
    cm_odrop_lane,
    om_fatal_ctl
  };

endmodule
