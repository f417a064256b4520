module flo_im_drop #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4
) (
    clk,
    rst,
    module_id,
    gnt_vld,
    gnt_queue,
    gnt_link,
    gnt_omset,
    local_drop,
    s_ret_lane,
    s_drop_lane,
    m_ret_vld,
    m_ret_payload,
    lost,
    drop_vld,
    drop_port,
    drop_class
);

  `include "flo_defs.vh"
  `include "flo_queue_tables.vh"

  // Stage k of the log holds the grant of k + 1 cycles ago. A double error in
  // the bank shows with stage LOCAL_TAP, and a drop notice from the center
  // module comes back with stage NOTICE_TAP.
  localparam LOCAL_TAP = 2;
  localparam NOTICE_TAP = 5;
  localparam LANES = CENTERS * MODULES;
  localparam ENTRY_W = 1 + CTL_DEST_W + 1 + CLASS_W + IN_W + MODULES;
  localparam E_MC = CTL_DEST_W;
  localparam E_CLASS = E_MC + 1;
  localparam E_SRC = E_CLASS + CLASS_W;
  localparam E_OMS = E_SRC + IN_W;
  localparam E_DROP = E_OMS + MODULES;

  input wire clk;
  input wire rst;
  input wire [MOD_W-1:0] module_id;
  input wire [MOD_PORTS-1:0] gnt_vld;
  input wire [MOD_PORTS*QUEUE_W-1:0] gnt_queue;
  input wire [MOD_PORTS*CM_W-1:0] gnt_link;
  input wire [MOD_PORTS*MODULES-1:0] gnt_omset;
  input wire [CENTERS-1:0] local_drop;
  input wire [LANES*LANE_CI_W-1:0] s_ret_lane;
  input wire [CENTERS*LANE_DROP_W-1:0] s_drop_lane;
  output wire [LANES-1:0] m_ret_vld;
  output wire [LANES*RET_CI_W-1:0] m_ret_payload;
  output wire [CENTERS-1:0] lost;
  output wire [CENTERS-1:0] drop_vld;
  output wire [CENTERS*PORT_W-1:0] drop_port;
  output wire [CENTERS*CLASS_W-1:0] drop_class;

  // network returns
  wire [LANES-1:0] net_vld;
  wire [LANES*RET_CI_W-1:0] net_payload;
  wire [LANES-1:0] net_lost;
  wire [CENTERS-1:0] notice;
  wire [CENTERS-1:0] notice_lost;
  wire [31:0] first_port = {{(32 - MOD_W) {1'b0}}, module_id} * MOD_PORTS;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ret
      wire [LANE_DATA_CI_W-1:0] data;
      wire single;

      flo_lane_dec #(
          .DATA_W(LANE_DATA_CI_W)
      ) dec (
          .lane  (s_ret_lane[lane*LANE_CI_W+:LANE_CI_W]),
          .data  (data),
          .single(single),
          .lost  (net_lost[lane])
      );

      assign net_vld[lane] = data[0] && !net_lost[lane];
      assign net_payload[lane*RET_CI_W+:RET_CI_W] = data[1+:RET_CI_W];

      wire unused_single = single;
    end
  endgenerate

  // log of the grants of each link, one stage per cycle
  genvar link;
  generate
    for (link = 0; link < CENTERS; link = link + 1) begin : g_link
      reg [ENTRY_W-1:0] log_reg[0:NOTICE_TAP];
      reg [ENTRY_W-1:0] entry;
      reg entry_vld;
      reg [ENTRY_W-1:0] pend_reg;
      reg pend_vld_reg;
      reg drop_reg;
      reg [PORT_W-1:0] drop_port_reg;
      reg [CLASS_W-1:0] drop_class_reg;
      wire [LANE_DATA_DROP_W-1:0] notice_data;
      wire notice_single;
      integer b;
      integer stage;

      flo_lane_dec #(
          .DATA_W(LANE_DATA_DROP_W)
      ) notice_dec (
          .lane  (s_drop_lane[link*LANE_DROP_W+:LANE_DROP_W]),
          .data  (notice_data),
          .single(notice_single),
          .lost  (notice_lost[link])
      );

      assign notice[link] = notice_data[0] && !notice_lost[link];

      // the grant of this link
      always @* begin
        entry = {ENTRY_W{1'b0}};
        entry_vld = 1'b0;
        for (b = 0; b < MOD_PORTS; b = b + 1) begin
          if (gnt_vld[b] && gnt_link[b*CM_W+:CM_W] == link[CM_W-1:0]) begin
            entry_vld = 1'b1;
            entry[0+:CTL_DEST_W] = QUEUE_DEST[gnt_queue[b*QUEUE_W+:QUEUE_W]*CTL_DEST_W+:CTL_DEST_W];
            entry[E_MC] = gnt_queue[b*QUEUE_W+:QUEUE_W] >= FIRST_MC_QUEUE;
            entry[E_CLASS+:CLASS_W] = QUEUE_CLASS[gnt_queue[b*QUEUE_W+:QUEUE_W]*CTL_CLASS_W+:CLASS_W];
            entry[E_SRC+:IN_W] = b[IN_W-1:0];
            entry[E_OMS+:MODULES] = gnt_omset[b*MODULES+:MODULES];
          end
        end
      end

      wire [ENTRY_W-1:0] due = log_reg[NOTICE_TAP];
      wire due_vld = due[E_OMS+:MODULES] != {MODULES{1'b0}};
      wire reverse = due_vld && (due[E_DROP] || notice[link]);
      wire [MODULES-1:0] busy = net_vld[link*MODULES+:MODULES];
      wire clash = |(busy & due[E_OMS+:MODULES]);
      wire [31:0] due_port = first_port + {{(32 - IN_W) {1'b0}}, due[E_SRC+:IN_W]};

      always @(posedge clk) begin
        if (rst) begin
          for (stage = 0; stage <= NOTICE_TAP; stage = stage + 1) begin
            log_reg[stage] <= {ENTRY_W{1'b0}};
          end
          pend_vld_reg <= 1'b0;
          drop_reg <= 1'b0;
        end else begin
          log_reg[0] <= entry_vld ? entry : {ENTRY_W{1'b0}};
          for (stage = 1; stage <= NOTICE_TAP; stage = stage + 1) begin
            log_reg[stage] <= log_reg[stage-1];
          end
          log_reg[LOCAL_TAP+1][E_DROP] <= local_drop[link];
          pend_vld_reg <= reverse && clash;
          drop_reg <= due_vld && notice[link];
        end
      end

      always @(posedge clk) begin
        if (reverse) begin
          pend_reg <= due;
        end
        if (notice[link]) begin
          drop_port_reg  <= due_port[PORT_W-1:0];
          drop_class_reg <= due[E_CLASS+:CLASS_W];
        end
      end

      // a reversal takes the lanes of its output modules in a cycle with no return on them
      wire [ENTRY_W-1:0] inject = pend_vld_reg ? pend_reg : due;
      wire inject_vld = pend_vld_reg || (reverse && !clash);

      genvar om;
      for (om = 0; om < MODULES; om = om + 1) begin : g_om
        localparam integer LANE = link * MODULES + om;
        wire take = inject_vld && inject[E_OMS+om];
        reg [RET_CI_W-1:0] payload;

        always @* begin
          payload = {RET_CI_W{1'b0}};
          if (!inject[E_MC]) begin
            payload[RET_CI_DEST_LSB+:CTL_DEST_W] = inject[0+:CTL_DEST_W];
          end
          payload[RET_CI_MC_BIT] = inject[E_MC];
          payload[RET_CI_CLASS_LSB+:CLASS_W] = inject[E_CLASS+:CLASS_W];
          payload[RET_CI_SRC_IN_LSB+:IN_W] = inject[E_SRC+:IN_W];
        end

        assign m_ret_vld[LANE] = net_vld[LANE] || take;
        assign m_ret_payload[LANE*RET_CI_W+:RET_CI_W] = net_vld[LANE] ?
            net_payload[LANE*RET_CI_W+:RET_CI_W] : payload;
      end

      assign lost[link] = (|net_lost[link*MODULES+:MODULES]) || notice_lost[link];
      assign drop_vld[link] = drop_reg;
      assign drop_port[link*PORT_W+:PORT_W] = drop_port_reg;
      assign drop_class[link*CLASS_W+:CLASS_W] = drop_class_reg;

      wire unused_link = &{1'b0, notice_single, due_port[31:PORT_W]};
    end
  endgenerate

endmodule
