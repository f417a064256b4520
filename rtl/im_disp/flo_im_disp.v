module flo_im_disp #(
    parameter MOD_PORTS = 8,
    parameter CENTERS = 8,
    parameter MODULES = 8,
    parameter CLASSES = 4,
    parameter HOLD_SLOTS = 5,
    parameter URGENT_SLOTS = 64
) (
    input  wire                                                           clk,
    input  wire                                                           rst,
    input  wire [              ((MODULES > 1) ? $clog2(MODULES) : 1)-1:0] module_id,
    input  wire [                                          MOD_PORTS-1:0] enq_vld,
    input  wire [MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] enq_queue,
    input  wire [                                  MOD_PORTS*MODULES-1:0] enq_omset,
    output reg  [                                          MOD_PORTS-1:0] gnt_vld,
    output reg  [MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] gnt_queue,
    output reg  [    MOD_PORTS*((CENTERS > 1) ? $clog2(CENTERS) : 1)-1:0] gnt_link,
    output reg  [                                  MOD_PORTS*MODULES-1:0] gnt_omset,
    input  wire [                                    CENTERS*MODULES-1:0] ret_vld,
    input  wire [                                 CENTERS*MODULES*12-1:0] ret_payload,
    input  wire [                                                    8:0] cm_loc_cap,
    input  wire [                                          CLASSES*9-1:0] cm_class_cap,
    input  wire [                                            CENTERS-1:0] cm_enable,
    input  wire [                                            CENTERS-1:0] resync,
    input  wire [                                            CENTERS-1:0] repair,
    output wire [                                            CENTERS-1:0] cm_idle,
    input  wire [                      CENTERS*(MODULES*CLASSES*2+8)-1:0] s_level_lane,
    output wire                                                           m_move,
    output reg                                                            fatal
);

  `include "flo_defs.vh"

  // levels are not used by placement yet
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CENTERS*LANE_LEVEL_W-1:0] level_lane = s_level_lane;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_move = 1'b0;

  localparam SLICE = PORTS + 1;
  localparam SLICE_W = $clog2(SLICE);
  localparam LOAD_W = 16;
  localparam ROOM_W = $clog2(2 * MOD_PORTS + 1);
  localparam HOLD_W = $clog2(2 * HOLD_SLOTS + 1);
  localparam integer HOLD_FIRE_INT = 2 * HOLD_SLOTS - 2;
  localparam [HOLD_W-1:0] HOLD_FIRE = HOLD_FIRE_INT[HOLD_W-1:0];
  localparam [HOLD_W-1:0] HOLD_STEP = 2;
  localparam URGENT_W = $clog2(URGENT_SLOTS + 1);
  localparam integer PORTS_INT = PORTS;
  localparam integer UC_INT = UC_QUEUES;
  localparam integer CLASSES_INT = CLASSES;
  localparam integer CENTERS_INT = CENTERS;
  localparam [SLICE_W-1:0] MC_IDX = PORTS_INT[SLICE_W-1:0];
  localparam [QUEUE_W-1:0] UC_BASE = UC_INT[QUEUE_W-1:0];
  localparam [QUEUE_W-1:0] CLASSES_WIDE = CLASSES_INT[QUEUE_W-1:0];

  // slot phase, stages a and c in write cycles, b and d in read cycles
  reg  phase_reg;
  wire load_a = phase_reg == PHASE_WRITE;
  wire load_b = phase_reg == PHASE_READ;
  wire load_c = phase_reg == PHASE_WRITE;
  wire load_d = phase_reg == PHASE_READ;

  always @(posedge clk) begin
    if (rst) phase_reg <= PHASE_WRITE;
    else phase_reg <= ~phase_reg;
  end

  // tables
  wire [MOD_PORTS*QUEUES-1:0] q_nonempty;
  wire [MOD_PORTS*QUEUES-1:0] q_two;
  wire [MOD_PORTS*QUEUES-1:0] q_free;
  wire [MOD_PORTS*QUEUES-1:0] q_held;
  wire [MOD_PORTS*QUEUES-1:0] q_avoid;
  wire [MOD_PORTS*QUEUES*CENTERS-1:0] q_pin;
  wire [MOD_PORTS*CLASSES*MODULES-1:0] mc_omset;
  wire [MOD_PORTS*CLASSES*MODULES-1:0] mc_after;
  wire [CENTERS*CLASSES*PORTS-1:0] cred1_uc;
  wire [CENTERS*CLASSES*PORTS-1:0] cred2_uc;
  wire [CENTERS*CLASSES*MODULES-1:0] cred1_mc;
  wire [CENTERS*CLASSES*MODULES-1:0] cred2_mc;
  wire [CENTERS*CLASSES*PORTS-1:0] empty_uc;
  wire [CENTERS*CLASSES*MODULES-1:0] empty_mc;
  wire [CENTERS*MODULES-1:0] pool_two;
  wire [CENTERS*MODULES*CLASSES-1:0] share_two;
  wire [CENTERS*LOAD_W-1:0] load;
  wire [CENTERS-1:0] load_zero;
  wire [CENTERS*MODULES-1:0] light;
  wire [MODULES*(MOD_PORTS+1)*CLASSES*ROOM_W-1:0] sum_room;
  wire [MODULES*(MOD_PORTS+1)*CLASSES-1:0] sum_open;
  wire queue_fatal;
  wire credit_fatal;

  reg [MOD_PORTS-1:0] take_vld;
  reg [MOD_PORTS*QUEUE_W-1:0] take_queue;
  reg [MOD_PORTS*CM_W-1:0] take_link;
  reg [MOD_PORTS-1:0] hold_vld;
  reg [MOD_PORTS*QUEUE_W-1:0] hold_queue;
  reg [CENTERS-1:0] charge_vld;
  reg [CENTERS-1:0] charge_mc;
  reg [CENTERS*CLASS_W-1:0] charge_class;
  reg [CENTERS*IN_W-1:0] charge_port;
  reg [CENTERS*MODULES-1:0] charge_om;

  flo_im_queue #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_queue (
      .clk        (clk),
      .rst        (rst),
      .enq_vld    (enq_vld),
      .enq_queue  (enq_queue),
      .enq_omset  (enq_omset),
      .take_vld   (take_vld),
      .take_queue (take_queue),
      .take_link  (take_link),
      .hold_vld   (hold_vld),
      .hold_queue (hold_queue),
      .ret_vld    (ret_vld),
      .ret_payload(ret_payload),
      .resync     (resync),
      .repair     (repair),
      .q_nonempty (q_nonempty),
      .q_two      (q_two),
      .q_free     (q_free),
      .q_held     (q_held),
      .q_avoid    (q_avoid),
      .q_pin      (q_pin),
      .mc_omset   (mc_omset),
      .mc_after   (mc_after),
      .fatal      (queue_fatal)
  );

  // center module enables, registered to keep the fence unit's decode off the
  // candidate stage and the spread flags, which the fence's guard covers
  reg [CENTERS-1:0] en_in_reg;
  always @(posedge clk) begin
    if (rst) en_in_reg <= {CENTERS{1'b0}};
    else en_in_reg <= cm_enable;
  end

  flo_im_credit #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_credit (
      .clk         (clk),
      .rst         (rst),
      .cm_loc_cap  (cm_loc_cap),
      .cm_class_cap(cm_class_cap),
      .ret_vld     (ret_vld),
      .ret_payload (ret_payload),
      .resync      (resync),
      .charge_vld  (charge_vld),
      .charge_mc   (charge_mc),
      .charge_class(charge_class),
      .charge_port (charge_port),
      .charge_om   (charge_om),
      .enable      (en_in_reg),
      .cred1_uc    (cred1_uc),
      .cred2_uc    (cred2_uc),
      .cred1_mc    (cred1_mc),
      .cred2_mc    (cred2_mc),
      .empty_uc    (empty_uc),
      .empty_mc    (empty_mc),
      .pool_two    (pool_two),
      .share_two   (share_two),
      .load        (load),
      .load_zero   (load_zero),
      .light_reg   (light),
      .sum_room    (sum_room),
      .fatal       (credit_fatal)
  );

  // stage a: rotation, load rank and enables
  reg [IN_W-1:0] rot_reg;
  reg [IN_W-1:0] rot_a_reg;
  reg [CM_W-1:0] tie_reg;
  reg [CENTERS*CENTERS-1:0] rank_reg;
  reg [CENTERS-1:0] en_a_reg;
  reg [CENTERS-1:0] en_b_reg;
  reg [CENTERS-1:0] en_c_reg;
  wire [CENTERS*CENTERS-1:0] rank;
  localparam integer ROT_LAST_INT = MOD_PORTS - 1;
  localparam integer TIE_LAST_INT = CENTERS - 1;
  localparam [IN_W-1:0] ROT_LAST = ROT_LAST_INT[IN_W-1:0];
  localparam [CM_W-1:0] TIE_LAST = TIE_LAST_INT[CM_W-1:0];
  localparam [CM_W:0] CENTERS_WIDE = CENTERS_INT[CM_W:0];

  // round-robin starts of this module, looked up so that every instance is the same
  reg [IN_W-1:0] rot_start;
  reg [CM_W-1:0] tie_start;
  integer mi;
  always @* begin
    rot_start = {IN_W{1'b0}};
    tie_start = {CM_W{1'b0}};
    for (mi = 0; mi < MODULES; mi = mi + 1) begin
      if ({{(32 - MOD_W) {1'b0}}, module_id} == mi) begin
        rot_start = rot_start_of(mi);
        tie_start = tie_start_of(mi);
      end
    end
  end

  genvar j;
  genvar k;
  generate
    for (j = 0; j < CENTERS; j = j + 1) begin : g_rank
      localparam [CM_W:0] SELF = j;
      wire [CM_W:0] tie_sum = SELF + {1'b0, tie_reg};
      wire [CM_W-1:0] tie_wrap = tie_sum[CM_W-1:0] - CENTERS_WIDE[CM_W-1:0];
      wire [CM_W-1:0] tie = (tie_sum >= CENTERS_WIDE) ? tie_wrap : tie_sum[CM_W-1:0];
      wire [LOAD_W+CM_W-1:0] key = {load[j*LOAD_W+:LOAD_W], tie};
      wire [CENTERS-1:0] below;
      for (k = 0; k < CENTERS; k = k + 1) begin : g_cmp
        localparam [CM_W:0] OTHER = k;
        wire [  CM_W:0] other_sum = OTHER + {1'b0, tie_reg};
        wire [CM_W-1:0] other_wrap = other_sum[CM_W-1:0] - CENTERS_WIDE[CM_W-1:0];
        wire [CM_W-1:0] other_tie = (other_sum >= CENTERS_WIDE) ? other_wrap : other_sum[CM_W-1:0];
        assign below[k] = {load[k*LOAD_W+:LOAD_W], other_tie} < key;
      end
      wire [CM_W:0] position = count_ones(below);
      for (k = 0; k < CENTERS; k = k + 1) begin : g_hot
        assign rank[j*CENTERS+k] = position == k;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      rot_reg   <= rot_start;
      rot_a_reg <= rot_start;
      tie_reg   <= tie_start;
      rank_reg  <= {CENTERS * CENTERS{1'b0}};
      en_a_reg  <= {CENTERS{1'b0}};
      en_b_reg  <= {CENTERS{1'b0}};
      en_c_reg  <= {CENTERS{1'b0}};
    end else begin
      if (load_a) begin
        rot_a_reg <= rot_reg;
        rot_reg   <= (rot_reg == ROT_LAST) ? {IN_W{1'b0}} : rot_reg + 1'b1;
        tie_reg   <= (tie_reg == TIE_LAST) ? {CM_W{1'b0}} : tie_reg + 1'b1;
        rank_reg  <= rank;
        en_a_reg  <= en_in_reg;
      end
      if (load_b) en_b_reg <= en_a_reg;
      if (load_c) en_c_reg <= en_b_reg;
    end
  end

  generate
    for (k = 0; k < MODULES * (MOD_PORTS + 1) * CLASSES; k = k + 1) begin : g_open
      assign sum_open[k] = |sum_room[k*ROOM_W+:ROOM_W];
    end
  endgenerate

  // Room of every location under its summed cap. The charges of the
  // matching in stage d come after this read, so stage b takes them off.
  reg [MODULES*(MOD_PORTS+1)*CLASSES*ROOM_W-1:0] room_a_reg;
  always @(posedge clk) begin
    if (rst) room_a_reg <= {MODULES * (MOD_PORTS + 1) * CLASSES * ROOM_W{1'b0}};
    else if (load_a) room_a_reg <= sum_room;
  end

  // no grant to j can be in the pipeline once every stage saw it disabled
  assign cm_idle = ~cm_enable & ~en_in_reg & ~en_a_reg & ~en_b_reg & ~en_c_reg & load_zero;

  // starvation counts, class 0 per bank and the other classes per bank and class
  reg [MOD_PORTS*CLASSES*URGENT_W-1:0] wait_reg;
  wire [MOD_PORTS*CLASSES-1:0] urgent;

  generate
    for (k = 0; k < MOD_PORTS * CLASSES; k = k + 1) begin : g_urgent
      assign urgent[k] = wait_reg[k*URGENT_W+:URGENT_W] == URGENT_SLOTS;
    end
  endgenerate

  // candidates per bank
  reg [MOD_PORTS*CLASSES*CENTERS*SLICE_W-1:0] pin_ptr_reg;
  reg [MOD_PORTS*CLASSES*SLICE_W-1:0] free_ptr_reg;
  reg [CLASSES*IN_W-1:0] turn_reg;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] pin_vld;
  wire [MOD_PORTS*CLASSES*CENTERS*SLICE_W-1:0] pin_idx;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] pin_two;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] pin_cred2;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] pin_empty;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] pin_pool2;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] pin_share2;
  wire [MOD_PORTS*CLASSES*CENTERS*MODULES-1:0] pin_oms;
  wire [MOD_PORTS*CLASSES-1:0] free_vld;
  wire [MOD_PORTS*CLASSES*SLICE_W-1:0] free_idx;
  wire [MOD_PORTS*CLASSES-1:0] free_two;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] free_req;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] free_least;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] free_cred2;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] free_empty;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] free_pool2;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] free_share2;
  wire [MOD_PORTS*CENTERS-1:0] claim_keep;
  wire [MOD_PORTS-1:0] turn_vld;
  wire [MOD_PORTS*SLICE_W-1:0] turn_idx;
  wire [MOD_PORTS-1:0] turn_two;
  wire [MOD_PORTS-1:0] turn_kept;
  reg [MOD_PORTS*SLICE_W-1:0] turn_ptr_reg;
  reg [MOD_PORTS*SLICE_W-1:0] turn_ptr_next;
  wire [MOD_PORTS*CLASSES*MODULES-1:0] free_oms;
  wire [MOD_PORTS*CLASSES-1:0] stall_vld;
  wire [MOD_PORTS*CLASSES*SLICE_W-1:0] stall_idx;
  wire [MOD_PORTS*CLASSES*MODULES-1:0] after_oms;
  wire [MOD_PORTS*CLASSES*CENTERS-1:0] after_room;

  genvar a;
  genvar p;
  generate
    for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_cand
      localparam integer AC = a * CLASSES;
      wire [CLASSES-1:0] turn;
      for (p = 0; p < CLASSES; p = p + 1) begin : g_turn
        assign turn[p] = turn_reg[p*IN_W+:IN_W] == a;
      end
      flo_im_cand #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES)
      ) u_cand (
          .clk           (clk),
          .rst           (rst),
          .load          (load_a),
          .cm_enable     (en_in_reg),
          .q_nonempty    (q_nonempty[a*QUEUES+:QUEUES]),
          .q_two         (q_two[a*QUEUES+:QUEUES]),
          .q_free        (q_free[a*QUEUES+:QUEUES]),
          .q_held        (q_held[a*QUEUES+:QUEUES]),
          .q_avoid       (q_avoid[a*QUEUES+:QUEUES]),
          .q_pin         (q_pin[a*QUEUES*CENTERS+:QUEUES*CENTERS]),
          .mc_omset      (mc_omset[a*CLASSES*MODULES+:CLASSES*MODULES]),
          .mc_after      (mc_after[a*CLASSES*MODULES+:CLASSES*MODULES]),
          .mc_turn       (turn),
          .rank          (rank_reg),
          .light         (light),
          .cred1_uc      (cred1_uc),
          .cred2_uc      (cred2_uc),
          .cred1_mc      (cred1_mc),
          .cred2_mc      (cred2_mc),
          .empty_uc      (empty_uc),
          .empty_mc      (empty_mc),
          .pool_two      (pool_two),
          .share_two     (share_two),
          .claim_keep    (claim_keep[a*CENTERS+:CENTERS]),
          .sum_open      (sum_open),
          .urgent0       (urgent[a*CLASSES]),
          .turn_kept     (turn_kept[a]),
          .turn_ptr      (turn_ptr_reg[a*SLICE_W+:SLICE_W]),
          .turn_vld_reg  (turn_vld[a]),
          .turn_idx_reg  (turn_idx[a*SLICE_W+:SLICE_W]),
          .turn_two_reg  (turn_two[a]),
          .pin_ptr       (pin_ptr_reg[AC*CENTERS*SLICE_W+:CLASSES*CENTERS*SLICE_W]),
          .free_ptr      (free_ptr_reg[AC*SLICE_W+:CLASSES*SLICE_W]),
          .pin_vld_reg   (pin_vld[AC*CENTERS+:CLASSES*CENTERS]),
          .pin_idx_reg   (pin_idx[AC*CENTERS*SLICE_W+:CLASSES*CENTERS*SLICE_W]),
          .pin_two_reg   (pin_two[AC*CENTERS+:CLASSES*CENTERS]),
          .pin_cred2_reg (pin_cred2[AC*CENTERS+:CLASSES*CENTERS]),
          .pin_empty_reg (pin_empty[AC*CENTERS+:CLASSES*CENTERS]),
          .pin_pool2_reg (pin_pool2[AC*CENTERS+:CLASSES*CENTERS]),
          .pin_share2_reg(pin_share2[AC*CENTERS+:CLASSES*CENTERS]),
          .pin_oms_reg   (pin_oms[AC*CENTERS*MODULES+:CLASSES*CENTERS*MODULES]),
          .free_vld_reg  (free_vld[AC+:CLASSES]),
          .free_idx_reg  (free_idx[AC*SLICE_W+:CLASSES*SLICE_W]),
          .free_two_reg  (free_two[AC+:CLASSES]),
          .free_req_reg  (free_req[AC*CENTERS+:CLASSES*CENTERS]),
          .free_least_reg(free_least[AC*CENTERS+:CLASSES*CENTERS]),
          .free_cred2_reg(free_cred2[AC*CENTERS+:CLASSES*CENTERS]),
          .free_empty_reg(free_empty[AC*CENTERS+:CLASSES*CENTERS]),
          .free_pool2_reg(free_pool2[AC*CENTERS+:CLASSES*CENTERS]),
          .free_share2_reg(free_share2[AC*CENTERS+:CLASSES*CENTERS]),
          .free_oms_reg  (free_oms[AC*MODULES+:CLASSES*MODULES]),
          .stall_vld_reg (stall_vld[AC+:CLASSES]),
          .stall_idx_reg (stall_idx[AC*SLICE_W+:CLASSES*SLICE_W]),
          .after_oms_reg (after_oms[AC*MODULES+:CLASSES*MODULES]),
          .after_room_reg(after_room[AC*CENTERS+:CLASSES*CENTERS])
      );
    end
  endgenerate

  // stages b and c
  wire [MOD_PORTS-1:0] c_vld;
  wire [MOD_PORTS*CM_W-1:0] c_link;
  wire [MOD_PORTS*CLASS_W-1:0] c_class;
  wire [MOD_PORTS*SLICE_W-1:0] c_idx;
  wire [MOD_PORTS*MODULES-1:0] c_oms;
  wire [MOD_PORTS-1:0] c_pool;
  wire [MOD_PORTS-1:0] c_turn;
  wire [CENTERS-1:0] c_share;
  wire [CENTERS*IN_W-1:0] c_share_bank;
  wire [CENTERS*CLASS_W-1:0] c_share_class;
  wire [CENTERS*SLICE_W-1:0] c_share_idx;
  wire [MOD_PORTS-1:0] c_stall;
  wire [MOD_PORTS*CLASS_W-1:0] c_stall_class;
  wire [MOD_PORTS*SLICE_W-1:0] c_stall_idx;
  wire [MOD_PORTS*CLASSES-1:0] c_fwait;
  wire c_idle;

  flo_im_match #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_match (
      .clk            (clk),
      .rst            (rst),
      .load_b         (load_b),
      .load_c         (load_c),
      .rank           (rank_reg),
      .rot            (rot_a_reg),
      .enable         (en_a_reg),
      .pin_vld        (pin_vld),
      .pin_idx        (pin_idx),
      .pin_two        (pin_two),
      .pin_cred2      (pin_cred2),
      .pin_empty      (pin_empty),
      .pin_pool2      (pin_pool2),
      .pin_share2     (pin_share2),
      .pin_oms        (pin_oms),
      .free_vld       (free_vld),
      .free_idx       (free_idx),
      .free_two       (free_two),
      .free_req       (free_req),
      .free_least     (free_least),
      .free_cred2     (free_cred2),
      .free_empty     (free_empty),
      .free_pool2     (free_pool2),
      .free_share2    (free_share2),
      .free_oms       (free_oms),
      .stall_vld      (stall_vld),
      .stall_idx      (stall_idx),
      .after_oms      (after_oms),
      .after_room     (after_room),
      .urgent         (urgent),
      .room           (room_a_reg),
      .turn_vld       (turn_vld),
      .turn_idx       (turn_idx),
      .turn_two       (turn_two),
      .prev_vld       (c_vld),
      .prev_link      (c_link),
      .prev_class     (c_class),
      .prev_idx       (c_idx),
      .prev_oms       (c_oms),
      .prev_pool      (c_pool),
      .gnt_vld_reg    (c_vld),
      .gnt_link_reg   (c_link),
      .gnt_class_reg  (c_class),
      .gnt_idx_reg    (c_idx),
      .gnt_oms_reg    (c_oms),
      .gnt_pool_reg   (c_pool),
      .gnt_turn_reg   (c_turn),
      .turn_kept      (turn_kept),
      .claim_keep_reg (claim_keep),
      .share_reg      (c_share),
      .share_bank_reg (c_share_bank),
      .share_class_reg(c_share_class),
      .share_idx_reg  (c_share_idx),
      .stall_reg      (c_stall),
      .stall_class_reg(c_stall_class),
      .stall_idx_reg  (c_stall_idx),
      .fwait_reg      (c_fwait),
      .idle_reg       (c_idle)
  );

  // stage d: write the tables and drive the grants
  reg [MOD_PORTS*HOLD_W-1:0] watch_reg;
  reg [MOD_PORTS*HOLD_W-1:0] watch_next;
  reg [CENTERS*HOLD_W-1:0] share_watch_reg;
  reg [CENTERS*HOLD_W-1:0] share_watch_next;
  reg [IN_W-1:0] loser;
  reg [MOD_PORTS*CLASSES*URGENT_W-1:0] wait_next;
  reg [MOD_PORTS*CLASSES*CENTERS*SLICE_W-1:0] pin_ptr_next;
  reg [MOD_PORTS*CLASSES*SLICE_W-1:0] free_ptr_next;
  integer b;
  integer c;
  integer s;
  integer e;
  reg [CLASS_W-1:0] cls;
  reg [SLICE_W-1:0] idx;
  reg [CM_W-1:0] link;
  reg cond;
  reg [HOLD_W-1:0] watch;
  reg [URGENT_W-1:0] wait_count;

  always @* begin
    take_vld = {MOD_PORTS{1'b0}};
    take_queue = {MOD_PORTS * QUEUE_W{1'b0}};
    take_link = {MOD_PORTS * CM_W{1'b0}};
    hold_vld = {MOD_PORTS{1'b0}};
    hold_queue = {MOD_PORTS * QUEUE_W{1'b0}};
    charge_vld = {CENTERS{1'b0}};
    charge_mc = {CENTERS{1'b0}};
    charge_class = {CENTERS * CLASS_W{1'b0}};
    charge_port = {CENTERS * IN_W{1'b0}};
    charge_om = {CENTERS * MODULES{1'b0}};
    watch = {HOLD_W{1'b0}};
    cond = 1'b0;
    wait_count = {URGENT_W{1'b0}};
    loser = {IN_W{1'b0}};
    cls = {CLASS_W{1'b0}};
    idx = {SLICE_W{1'b0}};
    link = {CM_W{1'b0}};
    watch_next = watch_reg;
    share_watch_next = share_watch_reg;
    wait_next = wait_reg;
    pin_ptr_next = pin_ptr_reg;
    free_ptr_next = free_ptr_reg;
    turn_ptr_next = turn_ptr_reg;
    for (b = 0; b < MOD_PORTS; b = b + 1) begin
      cls  = c_class[b*CLASS_W+:CLASS_W];
      idx  = c_idx[b*SLICE_W+:SLICE_W];
      link = c_link[b*CM_W+:CM_W];
      if (load_d && c_vld[b]) begin
        take_vld[b] = 1'b1;
        take_queue[b*QUEUE_W+:QUEUE_W] = queue_index(idx, cls);
        take_link[b*CM_W+:CM_W] = link;
        charge_vld[link] = 1'b1;
        charge_mc[link] = idx == MC_IDX;
        charge_class[link*CLASS_W+:CLASS_W] = cls;
        charge_om[link*MODULES+:MODULES] = c_oms[b*MODULES+:MODULES];
        charge_port[link*IN_W+:IN_W] = port_in_om(idx, c_oms[b*MODULES+:MODULES]);
      end

      // hold a queue stuck without credit while another module has room
      watch = watch_reg[b*HOLD_W+:HOLD_W];
      cond  = c_stall[b];
      if (load_d) begin
        // counts up two per stalled slot and down one per other slot, because
        // returning credit keeps the stall flickering
        if (!cond) begin
          if (watch != 0) watch_next[b*HOLD_W+:HOLD_W] = watch - 1'b1;
        end else if (watch >= HOLD_FIRE) begin
          watch_next[b*HOLD_W+:HOLD_W] = {HOLD_W{1'b0}};
          hold_vld[b] = 1'b1;
          hold_queue[b*QUEUE_W+:QUEUE_W] =
              queue_index(c_stall_idx[b*SLICE_W+:SLICE_W], c_stall_class[b*CLASS_W+:CLASS_W]);
        end else begin
          watch_next[b*HOLD_W+:HOLD_W] = watch + HOLD_STEP;
        end

        // Starvation bound of the bank's class-0 turn, cleared only by a grant
        // of the turn queue, and of free queues of the other classes. A slot
        // with no class-0 turn keeps the count.
        wait_count = wait_reg[(b*CLASSES)*URGENT_W+:URGENT_W];
        if (c_turn[b]) wait_next[(b*CLASSES)*URGENT_W+:URGENT_W] = 0;
        else if (c_fwait[b*CLASSES] && wait_count != URGENT_SLOTS)
          wait_next[(b*CLASSES)*URGENT_W+:URGENT_W] = wait_count + 1'b1;
        for (c = 1; c < CLASSES; c = c + 1) begin
          wait_count = wait_reg[(b*CLASSES+c)*URGENT_W+:URGENT_W];
          if (!c_fwait[b*CLASSES+c]) wait_next[(b*CLASSES+c)*URGENT_W+:URGENT_W] = 0;
          else if (wait_count != URGENT_SLOTS)
            wait_next[(b*CLASSES+c)*URGENT_W+:URGENT_W] = wait_count + 1'b1;
        end
      end

      // The class-0 turn passes a queue once its grant leaves stage d, or a
      // slot earlier when the first pass of an urgent bank granted it.
      if (load_a && turn_kept[b]) begin
        turn_ptr_next[b*SLICE_W+:SLICE_W] = next_index(turn_idx[b*SLICE_W+:SLICE_W]);
      end else if (load_d && c_turn[b]) begin
        turn_ptr_next[b*SLICE_W+:SLICE_W] = next_index(idx);
      end
    end

    // the pointers pass the queue offered to the matching, granted or not,
    // because the next slot's offer is read before this grant is known and a
    // repeated offer of a one-cell queue is dropped in stage b
    if (load_b) begin
      for (e = 0; e < MOD_PORTS * CLASSES * CENTERS; e = e + 1) begin
        if (pin_vld[e]) pin_ptr_next[e*SLICE_W+:SLICE_W] = next_index(pin_idx[e*SLICE_W+:SLICE_W]);
      end
      for (e = 0; e < MOD_PORTS * CLASSES; e = e + 1) begin
        if (free_vld[e])
          free_ptr_next[e*SLICE_W+:SLICE_W] = next_index(free_idx[e*SLICE_W+:SLICE_W]);
      end
    end

    // hold the losing queue of a link shared by two banks while a link idles
    for (s = 0; s < CENTERS; s = s + 1) begin
      watch = share_watch_reg[s*HOLD_W+:HOLD_W];
      loser = c_share_bank[s*IN_W+:IN_W];
      if (load_d) begin
        // the same count, because the two queues rarely both ask in every slot
        if (!(c_share[s] && c_idle)) begin
          if (watch != 0) share_watch_next[s*HOLD_W+:HOLD_W] = watch - 1'b1;
        end else if (watch >= HOLD_FIRE) begin
          share_watch_next[s*HOLD_W+:HOLD_W] = {HOLD_W{1'b0}};
          if (!hold_vld[loser]) begin
            hold_vld[loser] = 1'b1;
            hold_queue[loser*QUEUE_W+:QUEUE_W] =
                queue_index(c_share_idx[s*SLICE_W+:SLICE_W], c_share_class[s*CLASS_W+:CLASS_W]);
          end
        end else begin
          share_watch_next[s*HOLD_W+:HOLD_W] = watch + HOLD_STEP;
        end
      end
    end
  end

  // multicast turn per class, kept by a queue until its cell goes
  reg [CLASSES*IN_W-1:0] turn_next;
  generate
    for (p = 0; p < CLASSES; p = p + 1) begin : g_mc_turn
      wire [MOD_PORTS-1:0] waiting;
      /* verilator lint_off UNUSEDSIGNAL */
      // the turn moves by index, the one-hot grant is not needed
      wire [MOD_PORTS-1:0] next_gnt;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [IN_W-1:0] next_idx;
      wire next_any;
      wire [IN_W-1:0] holder = turn_reg[p*IN_W+:IN_W];
      wire [IN_W-1:0] after = (holder == ROT_LAST) ? {IN_W{1'b0}} : holder + 1'b1;
      wire sent = load_d && c_vld[holder] && c_class[holder*CLASS_W+:CLASS_W] == p
          && c_idx[holder*SLICE_W+:SLICE_W] == MC_IDX;
      for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_wait
        assign waiting[a] = q_nonempty[a*QUEUES+UC_QUEUES+p];
      end
      flo_rr_pick #(
          .WIDTH(MOD_PORTS)
      ) u_pick (
          .req    (waiting),
          .start  (after),
          .gnt    (next_gnt),
          .gnt_idx(next_idx),
          .any    (next_any)
      );
      always @* begin
        turn_next[p*IN_W+:IN_W] = holder;
        if ((sent || (load_d && !waiting[holder])) && next_any) begin
          turn_next[p*IN_W+:IN_W] = next_idx;
        end
      end
    end
  endgenerate

  integer r;
  always @(posedge clk) begin
    if (rst) begin
      gnt_vld <= {MOD_PORTS{1'b0}};
      watch_reg <= {MOD_PORTS * HOLD_W{1'b0}};
      share_watch_reg <= {CENTERS * HOLD_W{1'b0}};
      wait_reg <= {MOD_PORTS * CLASSES * URGENT_W{1'b0}};
      turn_reg <= {CLASSES * IN_W{1'b0}};
      fatal <= 1'b0;
      for (r = 0; r < MOD_PORTS * CLASSES * CENTERS; r = r + 1) begin
        pin_ptr_reg[r*SLICE_W+:SLICE_W] <= pointer_select(r);
      end
      for (r = 0; r < MOD_PORTS * CLASSES; r = r + 1) begin
        free_ptr_reg[r*SLICE_W+:SLICE_W] <= pointer_select(r * CENTERS + 1);
      end
      for (r = 0; r < MOD_PORTS; r = r + 1) begin
        turn_ptr_reg[r*SLICE_W+:SLICE_W] <= pointer_select(r * CENTERS + 2);
      end
    end else begin
      gnt_vld <= take_vld;
      watch_reg <= watch_next;
      share_watch_reg <= share_watch_next;
      wait_reg <= wait_next;
      turn_reg <= turn_next;
      fatal <= queue_fatal || credit_fatal;
      pin_ptr_reg <= pin_ptr_next;
      free_ptr_reg <= free_ptr_next;
      turn_ptr_reg <= turn_ptr_next;
    end
  end

  always @(posedge clk) begin
    gnt_queue <= take_queue;
    gnt_link  <= take_link;
    gnt_omset <= c_oms;
  end

  function automatic [QUEUE_W-1:0] queue_index;
    input [SLICE_W-1:0] slice_idx;
    input [CLASS_W-1:0] slice_class;
    begin
      if (slice_idx == MC_IDX) queue_index = UC_BASE + {{(QUEUE_W - CLASS_W) {1'b0}}, slice_class};
      else
        queue_index = {{(QUEUE_W - SLICE_W) {1'b0}}, slice_idx} * CLASSES_WIDE
            + {{(QUEUE_W - CLASS_W) {1'b0}}, slice_class};
    end
  endfunction

  function automatic [SLICE_W-1:0] next_index;
    input [SLICE_W-1:0] slice_idx;
    begin
      next_index = (slice_idx == MC_IDX) ? {SLICE_W{1'b0}} : slice_idx + 1'b1;
    end
  endfunction

  // port within the output module, from the destination and its one-hot module
  function automatic [IN_W-1:0] port_in_om;
    input [SLICE_W-1:0] slice_idx;
    input [MODULES-1:0] oms;
    integer i;
    /* verilator lint_off UNUSEDSIGNAL */
    // only the low bits of the difference are the port
    integer diff;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      port_in_om = {IN_W{1'b0}};
      for (i = 0; i < MODULES; i = i + 1) begin
        diff = {{(32 - SLICE_W) {1'b0}}, slice_idx} - i * MOD_PORTS;
        if (oms[i]) port_in_om = diff[IN_W-1:0];
      end
    end
  endfunction

  function automatic [SLICE_W-1:0] pointer_start;
    input integer module_index;
    input integer position;
    /* verilator lint_off UNUSEDSIGNAL */
    // the start is below SLICE, so its high bits are zero
    integer start;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      start = (module_index * 7 + position * 5) % SLICE;
      pointer_start = start[SLICE_W-1:0];
    end
  endfunction

  function automatic [SLICE_W-1:0] pointer_select;
    input integer position;
    integer i;
    begin
      pointer_select = {SLICE_W{1'b0}};
      for (i = 0; i < MODULES; i = i + 1) begin
        if ({{(32 - MOD_W) {1'b0}}, module_id} == i) pointer_select = pointer_start(i, position);
      end
    end
  endfunction

  function automatic [IN_W-1:0] rot_start_of;
    input integer module_index;
    /* verilator lint_off UNUSEDSIGNAL */
    integer start;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      start = module_index % MOD_PORTS;
      rot_start_of = start[IN_W-1:0];
    end
  endfunction

  function automatic [CM_W-1:0] tie_start_of;
    input integer module_index;
    /* verilator lint_off UNUSEDSIGNAL */
    integer start;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      start = (module_index * 3) % CENTERS;
      tie_start_of = start[CM_W-1:0];
    end
  endfunction

  function automatic [CM_W:0] count_ones;
    input [CENTERS-1:0] bits;
    integer i;
    begin
      count_ones = {(CM_W + 1) {1'b0}};
      for (i = 0; i < CENTERS; i = i + 1) count_ones = count_ones + bits[i];
    end
  endfunction

endmodule
