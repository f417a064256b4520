module flo_im_adm (
    clk,
    rst,
    loc_cap,
    class_cap,
    adm_vld,
    adm_queue,
    adm_ok,
    admit_vld,
    rel_vld,
    rel_queue,
    avail_uc,
    avail_mc,
    avail_pool,
    range_err
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;
  parameter UPSTREAM_LAG = 2;

  `include "flo_defs.vh"
  `include "flo_queue_tables.vh"

  localparam integer AVAIL_MARGIN = (UPSTREAM_LAG + AVAIL_LAG + 1) / 2;
  localparam COUNT_W = $clog2(IM_CLASS_SHARE + 2);
  localparam POOL_W = $clog2(IM_POOL + 1);
  localparam SHARE_W = $clog2(IM_CLASS_SHARE + 1);
  localparam WIDE_W = CAP_W + 2;
  localparam integer SHARE_INT = IM_CLASS_SHARE;
  localparam integer POOL_INT = IM_POOL;
  localparam [CAP_W-1:0] SHARE_CAP = SHARE_INT[CAP_W-1:0];
  localparam [POOL_W-1:0] POOL_FULL = POOL_INT[POOL_W-1:0];
  localparam [WIDE_W-1:0] MARGIN = AVAIL_MARGIN[WIDE_W-1:0];
  localparam integer PARK_INT = IM_PARK_CAP;
  localparam [WIDE_W-1:0] PARK_CAP = PARK_INT[WIDE_W-1:0];
  localparam EPOCH_W = $clog2(IM_MOVE_EPOCH);
  localparam integer EPOCH_LAST_INT = IM_MOVE_EPOCH - 1;
  localparam [EPOCH_W-1:0] EPOCH_LAST = EPOCH_LAST_INT[EPOCH_W-1:0];

  input clk;
  input rst;
  input [CAP_W-1:0] loc_cap;
  input [CLASSES*CAP_W-1:0] class_cap;
  input adm_vld;
  input [QUEUE_W-1:0] adm_queue;
  output adm_ok;
  output admit_vld;
  input rel_vld;
  input [QUEUE_W-1:0] rel_queue;
  output [UC_QUEUES-1:0] avail_uc;
  output [CLASSES-1:0] avail_mc;
  output [CLASSES-1:0] avail_pool;
  output range_err;

  reg  [COUNT_W-1:0] count_reg      [ 0:QUEUES-1];
  reg  [COUNT_W-1:0] count_next     [ 0:QUEUES-1];
  reg  [ POOL_W-1:0] pool_used_reg;
  reg  [ POOL_W-1:0] pool_used_next;
  reg  [SHARE_W-1:0] class_used_reg [0:CLASSES-1];
  reg  [SHARE_W-1:0] class_used_next[0:CLASSES-1];
  reg                adm_ok_reg;
  reg                range_err_reg;
  reg  [ QUEUES-1:0] avail_reg;
  reg  [CLASSES-1:0] avail_pool_reg;
  reg  [ QUEUES-1:0] moved_reg;
  reg  [ QUEUES-1:0] moved_last_reg;
  reg  [EPOCH_W-1:0] epoch_reg;

  wire [  CAP_W-1:0] class_cap_eff  [0:CLASSES-1];
  wire [  CAP_W-1:0] loc_cap_eff;
  wire [CLASSES-1:0] pool_ok;
  wire [ QUEUES-1:0] loc_ok;

  wire [COUNT_W-1:0] adm_count;
  wire [CLASS_W-1:0] adm_class;
  wire [COUNT_W-1:0] rel_count;
  wire [CLASS_W-1:0] rel_class;
  wire               room;
  wire               admit;
  wire               same_queue;
  wire               pool_charge;
  wire               pool_release;
  wire               epoch_end;
  wire               adm_moved;

  genvar q;
  genvar p;

  // caps limited to the class share
  assign loc_cap_eff = (loc_cap < SHARE_CAP) ? loc_cap : SHARE_CAP;

  generate
    for (p = 0; p < CLASSES; p = p + 1) begin : g_class_cap
      wire [CAP_W-1:0] value = class_cap[p*CAP_W+:CAP_W];
      assign class_cap_eff[p] = (value < SHARE_CAP) ? value : SHARE_CAP;
    end
  endgenerate

  // admission
  assign adm_count = count_reg[adm_queue];
  assign adm_class = QUEUE_CLASS[adm_queue*CTL_CLASS_W+:CLASS_W];
  assign rel_count = count_reg[rel_queue];
  assign rel_class = QUEUE_CLASS[rel_queue*CTL_CLASS_W+:CLASS_W];

  assign adm_moved = moved_reg[adm_queue] || moved_last_reg[adm_queue];

  assign room = (adm_count == {COUNT_W{1'b0}})
      || (({{(WIDE_W - COUNT_W) {1'b0}}, adm_count} <= {2'b00, loc_cap_eff})
      && (adm_moved || ({{(WIDE_W - COUNT_W) {1'b0}}, adm_count} <= PARK_CAP))
      && (pool_used_reg < POOL_FULL)
      && ({{(WIDE_W - SHARE_W) {1'b0}}, class_used_reg[adm_class]}
          < {2'b00, class_cap_eff[adm_class]}));

  assign admit = adm_vld && room;

  // An admission and a release of one location in the same cycle leave its
  // count unchanged, so neither touches the pool.
  assign same_queue = admit && rel_vld && (adm_queue == rel_queue);
  assign pool_charge = admit && !same_queue && (adm_count != {COUNT_W{1'b0}});
  assign pool_release = rel_vld && !same_queue && (rel_count > {{(COUNT_W - 1) {1'b0}}, 1'b1});

  // occupancy update
  integer i;
  always @* begin
    for (i = 0; i < QUEUES; i = i + 1) begin
      count_next[i] = count_reg[i];
      if (admit && (adm_queue == i[QUEUE_W-1:0]) && !same_queue) begin
        count_next[i] = count_reg[i] + 1'b1;
      end
      if (rel_vld && (rel_queue == i[QUEUE_W-1:0]) && !same_queue) begin
        count_next[i] = count_reg[i] - 1'b1;
      end
    end

    pool_used_next = pool_used_reg;
    if (pool_charge && !pool_release) begin
      pool_used_next = pool_used_reg + 1'b1;
    end else if (pool_release && !pool_charge) begin
      pool_used_next = pool_used_reg - 1'b1;
    end

    for (i = 0; i < CLASSES; i = i + 1) begin
      class_used_next[i] = class_used_reg[i];
      if (pool_charge && (adm_class == i[CLASS_W-1:0])) begin
        class_used_next[i] = class_used_next[i] + 1'b1;
      end
      if (pool_release && (rel_class == i[CLASS_W-1:0])) begin
        class_used_next[i] = class_used_next[i] - 1'b1;
      end
    end
  end

  // A location that released no cell in this epoch or the last is held to
  // IM_PARK_CAP pool cells. Admission also honours the last epoch, so a bit
  // given just before an epoch ends still finds its room.
  assign epoch_end = (epoch_reg == EPOCH_LAST);

  always @(posedge clk) begin
    if (rst) begin
      epoch_reg <= {EPOCH_W{1'b0}};
      moved_reg <= {QUEUES{1'b0}};
      moved_last_reg <= {QUEUES{1'b0}};
    end else begin
      epoch_reg <= epoch_end ? {EPOCH_W{1'b0}} : epoch_reg + 1'b1;
      for (i = 0; i < QUEUES; i = i + 1) begin
        moved_reg[i] <= (rel_vld && (rel_queue == i[QUEUE_W-1:0])) || (moved_reg[i] && !epoch_end);
        if (epoch_end) moved_last_reg[i] <= moved_reg[i];
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < QUEUES; i = i + 1) begin
        count_reg[i] <= {COUNT_W{1'b0}};
      end
      for (i = 0; i < CLASSES; i = i + 1) begin
        class_used_reg[i] <= {SHARE_W{1'b0}};
      end
      pool_used_reg <= {POOL_W{1'b0}};
      adm_ok_reg <= 1'b0;
      range_err_reg <= 1'b0;
    end else begin
      for (i = 0; i < QUEUES; i = i + 1) begin
        count_reg[i] <= count_next[i];
      end
      for (i = 0; i < CLASSES; i = i + 1) begin
        class_used_reg[i] <= class_used_next[i];
      end
      pool_used_reg <= pool_used_next;
      adm_ok_reg <= admit;
      range_err_reg <= rel_vld && (rel_count == {COUNT_W{1'b0}});
    end
  end

  // availability
  generate
    for (p = 0; p < CLASSES; p = p + 1) begin : g_pool_ok
      assign pool_ok[p] = ({{(WIDE_W - POOL_W) {1'b0}}, POOL_FULL - pool_used_reg} >= MARGIN)
          && (({{(WIDE_W - SHARE_W) {1'b0}}, class_used_reg[p]} + MARGIN)
          <= {2'b00, class_cap_eff[p]});
    end

    for (q = 0; q < QUEUES; q = q + 1) begin : g_loc_ok
      localparam integer CLASS_INT = q % CLASSES;
      wire [WIDE_W-1:0] count_ahead = {{(WIDE_W - COUNT_W) {1'b0}}, count_reg[q]} + MARGIN;
      assign loc_ok[q] = (count_reg[q] == {COUNT_W{1'b0}})
          || ((count_ahead <= ({2'b00, loc_cap_eff} + 1'b1))
          && (moved_reg[q] || (count_ahead <= PARK_CAP + 1'b1)) && pool_ok[CLASS_INT]);
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      avail_reg <= {QUEUES{1'b0}};
      avail_pool_reg <= {CLASSES{1'b0}};
    end else begin
      avail_reg <= loc_ok;
      avail_pool_reg <= pool_ok;
    end
  end

  assign adm_ok = adm_ok_reg;
  assign admit_vld = admit;
  // held at 0 from the first cycle of reset, not the second
  assign avail_uc = avail_reg[UC_QUEUES-1:0] & {UC_QUEUES{~rst}};
  assign avail_mc = avail_reg[QUEUES-1:UC_QUEUES] & {CLASSES{~rst}};
  assign avail_pool = avail_pool_reg & {CLASSES{~rst}};
  assign range_err = range_err_reg;

endmodule
