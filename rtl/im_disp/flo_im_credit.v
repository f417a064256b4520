module flo_im_credit #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4,
    parameter SPREAD    = 4
) (
    input  wire                                                         clk,
    input  wire                                                         rst,
    input  wire [                                                  8:0] cm_loc_cap,
    input  wire [                                        CLASSES*9-1:0] cm_class_cap,
    input  wire [                                  CENTERS*MODULES-1:0] ret_vld,
    input  wire [                               CENTERS*MODULES*12-1:0] ret_payload,
    input  wire [                                          CENTERS-1:0] resync,
    input  wire [                                          CENTERS-1:0] charge_vld,
    input  wire [                                          CENTERS-1:0] charge_mc,
    input  wire [    CENTERS*((CLASSES > 1) ? $clog2(CLASSES) : 1)-1:0] charge_class,
    input  wire [CENTERS*((MOD_PORTS > 1) ? $clog2(MOD_PORTS) : 1)-1:0] charge_port,
    input  wire [                                  CENTERS*MODULES-1:0] charge_om,
    input  wire [                                          CENTERS-1:0] enable,
    output wire [                CENTERS*CLASSES*MOD_PORTS*MODULES-1:0] cred1_uc,
    output wire [                CENTERS*CLASSES*MOD_PORTS*MODULES-1:0] cred2_uc,
    output wire [                          CENTERS*CLASSES*MODULES-1:0] cred1_mc,
    output wire [                          CENTERS*CLASSES*MODULES-1:0] cred2_mc,
    output wire [                CENTERS*CLASSES*MOD_PORTS*MODULES-1:0] empty_uc,
    output wire [                          CENTERS*CLASSES*MODULES-1:0] empty_mc,
    output wire [                                  CENTERS*MODULES-1:0] pool_two,
    output wire [                          CENTERS*MODULES*CLASSES-1:0] share_two,
    output wire [                                       CENTERS*16-1:0] load,
    output wire [                                          CENTERS-1:0] load_zero,
    output reg  [                                  CENTERS*MODULES-1:0] light_reg,
    output wire [MODULES*(MOD_PORTS+1)*CLASSES*$clog2(2*MOD_PORTS+1)-1:0] sum_room,
    output wire                                                         fatal
);

  `include "flo_defs.vh"

  localparam BANK_LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam USED_W = $clog2(CM_CLASS_SHARE + 2);
  localparam POOL_W = $clog2(CM_POOL + 2);
  localparam CLS_W = $clog2(CM_CLASS_SHARE + 2);
  localparam LOAD_W = 16;
  localparam TOTAL_W = $clog2(CENTERS * CM_CLASS_SHARE + 1);
  localparam BANK_W = $clog2(BANK_LOCS + CM_POOL + 2);
  localparam ROOM_W = $clog2(2 * MOD_PORTS + 1);
  localparam integer ROOM_INT = 2 * MOD_PORTS;
  localparam [CAP_W-1:0] ROOM_MAX = ROOM_INT[CAP_W-1:0];
  localparam integer SPREAD_INT = SPREAD;
  localparam [BANK_W:0] SPREAD_WIDE = SPREAD_INT[BANK_W:0];
  localparam integer USED_MAX_INT = CM_CLASS_SHARE + 1;
  localparam integer POOL_INT = CM_POOL;
  localparam integer SHARE_INT = CM_CLASS_SHARE;
  localparam [USED_W-1:0] USED_MAX = USED_MAX_INT[USED_W-1:0];
  localparam [POOL_W-1:0] POOL_CELLS = POOL_INT[POOL_W-1:0];
  localparam [CAP_W-1:0] SHARE = SHARE_INT[CAP_W-1:0];

  // Effective caps, registered because they fan out to every credit compare
  // and the cap registers sit in another unit. A cap write therefore takes
  // effect one cycle later here than in the IM bank.
  reg [CAP_W-1:0] loc_cap;
  reg [CLASSES*CAP_W-1:0] class_cap;

  genvar j;
  genvar o;
  genvar l;
  genvar p;
  genvar lv;
  genvar n;

  always @(posedge clk) loc_cap <= (cm_loc_cap > SHARE) ? SHARE : cm_loc_cap;

  generate
    for (p = 0; p < CLASSES; p = p + 1) begin : g_cap
      always @(posedge clk)
        class_cap[p*CAP_W+:CAP_W] <= (cm_class_cap[p*CAP_W+:CAP_W] > SHARE) ?
            SHARE : cm_class_cap[p*CAP_W+:CAP_W];
    end
  endgenerate

  // Resynchronization a cycle after the request, because the held pool cells
  // summed over the center modules do not fit the cycle behind the input. The
  // module is drained and out of service then, and no charge or return for it
  // can arrive until several cycles after the request.
  reg [CENTERS-1:0] resync_reg;

  always @(posedge clk) begin
    if (rst) resync_reg <= {CENTERS{1'b0}};
    else resync_reg <= resync;
  end

  wire [CENTERS*MODULES*BANK_LOCS-1:0] fault;
  wire [CENTERS*MODULES*BANK_LOCS-1:0] pool_plus;
  wire [CENTERS*MODULES*BANK_LOCS-1:0] pool_minus;
  wire [CENTERS*MODULES*BANK_LOCS*USED_W-1:0] pool_held;
  wire [MODULES*BANK_LOCS-1:0] total_room1;
  wire [MODULES*BANK_LOCS-1:0] total_room2;
  wire [CENTERS-1:0] load_fault;
  wire [CENTERS*MODULES*BANK_W-1:0] bank_count;

  generate
    for (j = 0; j < CENTERS; j = j + 1) begin : g_cm
      wire [LOAD_W-1:0] charge_copies;
      wire [LOAD_W-1:0] return_copies;
      reg [LOAD_W-1:0] load_reg;

      // room flags of this center module, gathered before they join the others
      wire [CLASSES*PORTS-1:0] room1_uc;
      wire [CLASSES*PORTS-1:0] room2_uc;
      wire [CLASSES*MODULES-1:0] room1_mc;
      wire [CLASSES*MODULES-1:0] room2_mc;
      wire [CLASSES*PORTS-1:0] none_uc;
      wire [CLASSES*MODULES-1:0] none_mc;

      for (o = 0; o < MODULES; o = o + 1) begin : g_om
        localparam integer ENTRY = j * MODULES + o;
        wire [RET_CI_W-1:0] payload = ret_payload[ENTRY*RET_CI_W+:RET_CI_W];
        wire ret_mc = payload[RET_CI_MC_BIT];
        wire [CLASS_W-1:0] ret_class = payload[RET_CI_CLASS_LSB+:CLASS_W];
        localparam integer BASE_INT = o * MOD_PORTS;
        localparam [RET_CI_MC_BIT-1:0] BASE = BASE_INT[RET_CI_MC_BIT-1:0];
        wire [RET_CI_MC_BIT-1:0] ret_port = payload[RET_CI_DEST_LSB+:RET_CI_MC_BIT] - BASE;
        wire [CLASS_W-1:0] chg_class = charge_class[j*CLASS_W+:CLASS_W];
        wire [IN_W-1:0] chg_port = charge_port[j*IN_W+:IN_W];

        wire [BANK_LOCS-1:0] plus;
        wire [BANK_LOCS-1:0] minus;
        reg [POOL_W-1:0] pool_reg;
        reg [BANK_W-1:0] bank_reg;
        reg [CLASSES*CLS_W-1:0] cls_reg;
        integer c;

        for (l = 0; l < BANK_LOCS; l = l + 1) begin : g_loc
          localparam integer LOC_CLASS = l % CLASSES;
          localparam integer LOC_PORT = l / CLASSES;
          localparam LOC_MC = (LOC_PORT == MOD_PORTS);
          localparam [CLASS_W-1:0] CLASS_ID = LOC_CLASS[CLASS_W-1:0];
          localparam [IN_W-1:0] PORT_ID = LOC_PORT[IN_W-1:0];
          wire inc;
          wire dec;
          reg [USED_W-1:0] used_reg;
          reg [USED_W-1:0] used_next;
          wire [CAP_W-1:0] used_wide = {{(CAP_W - USED_W) {1'b0}}, used_reg};
          wire [CLS_W-1:0] cls = cls_reg[LOC_CLASS*CLS_W+:CLS_W];
          wire [CAP_W-1:0] ccap = class_cap[LOC_CLASS*CAP_W+:CAP_W];
          wire [CAP_W-1:0] cls_wide = {{(CAP_W - CLS_W) {1'b0}}, cls};
          wire room1 = total_room1[o*BANK_LOCS+l];
          wire room2 = total_room2[o*BANK_LOCS+l];

          assign inc = charge_vld[j] && charge_om[ENTRY] && (charge_mc[j] == LOC_MC)
              && (chg_class == CLASS_ID) && (LOC_MC || (chg_port == PORT_ID));
          assign dec = ret_vld[ENTRY] && (ret_mc == LOC_MC) && (ret_class == CLASS_ID)
              && (LOC_MC || (ret_port == {{(RET_CI_MC_BIT - IN_W) {1'b0}}, PORT_ID}));

          // pool cells are the cells past the first
          assign plus[l] = inc && !dec && (used_reg != 0);
          assign minus[l] = dec && !inc && (used_reg > 1);
          assign pool_plus[ENTRY*BANK_LOCS+l] = plus[l];
          assign pool_minus[ENTRY*BANK_LOCS+l] = minus[l];
          assign fault[ENTRY*BANK_LOCS+l] = (inc && !dec && used_reg == USED_MAX)
              || (dec && !inc && used_reg == 0);

          always @* begin
            used_next = used_reg;
            if (inc && !dec) used_next = used_reg + 1'b1;
            else if (dec && !inc) used_next = used_reg - 1'b1;
          end

          always @(posedge clk) begin
            if (rst || resync_reg[j]) used_reg <= {USED_W{1'b0}};
            else used_reg <= used_next;
          end

          assign pool_held[(ENTRY*BANK_LOCS+l)*USED_W+:USED_W] = (resync_reg[j] && used_reg > 1) ?
              used_reg - 1'b1 : {USED_W{1'b0}};

          // room for one more cell, and for two
          if (LOC_MC) begin : g_mc
            localparam integer FLAG = LOC_CLASS * MODULES + o;
            assign room1_mc[FLAG] = (used_reg == 0) || ((used_wide <= loc_cap) && room1
                && (pool_reg < POOL_CELLS) && (cls_wide < ccap));
            assign room2_mc[FLAG] = (used_wide + 1'b1 <= loc_cap) && room2
                && (pool_reg + 1'b1 < POOL_CELLS) && (cls_wide + 1'b1 < ccap);
            assign none_mc[FLAG] = used_reg == 0;
          end else begin : g_uc
            localparam integer FLAG = LOC_CLASS * PORTS + o * MOD_PORTS + LOC_PORT;
            assign room1_uc[FLAG] = (used_reg == 0) || ((used_wide <= loc_cap) && room1
                && (pool_reg < POOL_CELLS) && (cls_wide < ccap));
            assign room2_uc[FLAG] = (used_wide + 1'b1 <= loc_cap) && room2
                && (pool_reg + 1'b1 < POOL_CELLS) && (cls_wide + 1'b1 < ccap);
            assign none_uc[FLAG] = used_reg == 0;
          end
        end

        // cells of this input module in the crosspoint bank, a hint only
        always @(posedge clk) begin
          if (rst || resync_reg[j]) begin
            bank_reg <= {BANK_W{1'b0}};
          end else if (charge_vld[j] && charge_om[ENTRY] && !ret_vld[ENTRY]) begin
            bank_reg <= bank_reg + 1'b1;
          end else if (ret_vld[ENTRY] && !(charge_vld[j] && charge_om[ENTRY]) && bank_reg != 0) begin
            bank_reg <= bank_reg - 1'b1;
          end
        end
        assign bank_count[ENTRY*BANK_W+:BANK_W] = bank_reg;

        // one charge and one return per crosspoint bank and cycle
        always @(posedge clk) begin
          if (rst || resync_reg[j]) begin
            pool_reg <= {POOL_W{1'b0}};
            cls_reg  <= {CLASSES * CLS_W{1'b0}};
          end else begin
            pool_reg <= pool_reg + {{(POOL_W - 1) {1'b0}}, |plus} - {{(POOL_W - 1) {1'b0}}, |minus};
            for (c = 0; c < CLASSES; c = c + 1) begin
              cls_reg[c*CLS_W+:CLS_W] <= cls_reg[c*CLS_W+:CLS_W]
                  + {{(CLS_W - 1) {1'b0}}, class_plus(plus, c)} -
                  {{(CLS_W - 1) {1'b0}}, class_plus(minus, c)};
            end
          end
        end

        // room left for one more pool cell after a grant of another location
        assign pool_two[ENTRY] = pool_reg + 1'b1 < POOL_CELLS;
        for (p = 0; p < CLASSES; p = p + 1) begin : g_share
          wire [CAP_W-1:0] share_used = {{(CAP_W - CLS_W) {1'b0}}, cls_reg[p*CLS_W+:CLS_W]};
          assign share_two[ENTRY*CLASSES+p] = share_used + 1'b1 < class_cap[p*CAP_W+:CAP_W];
        end
      end

      // cells of this input module in or on their way to center module j
      assign charge_copies = charge_vld[j] ? module_count(charge_om[j*MODULES+:MODULES]) : 0;
      assign return_copies = module_count(ret_vld[j*MODULES+:MODULES]);
      assign load_fault[j] = (load_reg + charge_copies) < return_copies;

      always @(posedge clk) begin
        if (rst || resync_reg[j]) load_reg <= {LOAD_W{1'b0}};
        else load_reg <= load_reg + charge_copies - return_copies;
      end

      assign load[j*LOAD_W+:LOAD_W] = load_reg;
      assign cred1_uc[j*CLASSES*PORTS+:CLASSES*PORTS] = room1_uc;
      assign cred2_uc[j*CLASSES*PORTS+:CLASSES*PORTS] = room2_uc;
      assign cred1_mc[j*CLASSES*MODULES+:CLASSES*MODULES] = room1_mc;
      assign cred2_mc[j*CLASSES*MODULES+:CLASSES*MODULES] = room2_mc;
      assign empty_uc[j*CLASSES*PORTS+:CLASSES*PORTS] = none_uc;
      assign empty_mc[j*CLASSES*MODULES+:CLASSES*MODULES] = none_mc;
      assign load_zero[j] = load_reg == 0;
    end
  endgenerate

  // crosspoint banks within SPREAD cells of the emptiest in service, per
  // output module, the minimum by a tree of compares
  localparam TREE_LEVELS = (CENTERS > 1) ? $clog2(CENTERS) : 1;
  localparam TREE_LEAVES = 1 << TREE_LEVELS;
  localparam COUNT_W = BANK_W + 1;

  generate
    for (o = 0; o < MODULES; o = o + 1) begin : g_light
      for (lv = 0; lv <= TREE_LEVELS; lv = lv + 1) begin : g_tree
        wire [(TREE_LEAVES>>lv)*COUNT_W-1:0] least;
        for (n = 0; n < (TREE_LEAVES >> lv); n = n + 1) begin : g_node
          if (lv == 0) begin : g_leaf
            if (n < CENTERS) begin : g_cm
              assign least[n*COUNT_W+:COUNT_W] = enable[n] ?
                  {1'b0, bank_count[(n*MODULES+o)*BANK_W+:BANK_W]} : {COUNT_W{1'b1}};
            end else begin : g_pad
              assign least[n*COUNT_W+:COUNT_W] = {COUNT_W{1'b1}};
            end
          end else begin : g_min
            wire [COUNT_W-1:0] left = g_tree[lv-1].least[(2*n)*COUNT_W+:COUNT_W];
            wire [COUNT_W-1:0] right = g_tree[lv-1].least[(2*n+1)*COUNT_W+:COUNT_W];
            assign least[n*COUNT_W+:COUNT_W] = (right < left) ? right : left;
          end
        end
      end

      wire [COUNT_W-1:0] bound = g_tree[TREE_LEVELS].least[0+:COUNT_W] + SPREAD_WIDE;
      for (j = 0; j < CENTERS; j = j + 1) begin : g_cm
        always @(posedge clk) begin
          if (rst) begin
            light_reg[j*MODULES+o] <= 1'b0;
          end else begin
            light_reg[j*MODULES+o] <= enable[j]
                && {1'b0, bank_count[(j*MODULES+o)*BANK_W+:BANK_W]} <= bound;
          end
        end
      end
    end
  endgenerate

  // pool cells of each location summed over the center modules
  generate
    for (o = 0; o < MODULES; o = o + 1) begin : g_total
      for (l = 0; l < BANK_LOCS; l = l + 1) begin : g_loc
        wire [CENTERS-1:0] plus_bits;
        wire [CENTERS-1:0] minus_bits;
        wire [CENTERS*USED_W-1:0] held_cells;
        reg [TOTAL_W-1:0] total_reg;
        wire [CAP_W-1:0] total_wide = {{(CAP_W - TOTAL_W) {1'b0}}, total_reg};

        for (j = 0; j < CENTERS; j = j + 1) begin : g_bit
          assign plus_bits[j] = pool_plus[(j*MODULES+o)*BANK_LOCS+l];
          assign minus_bits[j] = pool_minus[(j*MODULES+o)*BANK_LOCS+l];
          assign held_cells[j*USED_W+:USED_W] = pool_held[((j*MODULES+o)*BANK_LOCS+l)*USED_W+:USED_W];
        end

        always @(posedge clk) begin
          if (rst) total_reg <= {TOTAL_W{1'b0}};
          else
            total_reg <= total_reg + count_centers(
                plus_bits
            ) - count_centers(
                minus_bits
            ) - sum_held(
                held_cells
            );
        end

        assign total_room1[o*BANK_LOCS+l] = total_wide < loc_cap;
        assign total_room2[o*BANK_LOCS+l] = total_wide + 1'b1 < loc_cap;

        // room under the cap, saturated where no grant budget can reach it
        wire [CAP_W-1:0] room_left = (total_wide < loc_cap) ? loc_cap - total_wide :
            {CAP_W{1'b0}};
        assign sum_room[(o*BANK_LOCS+l)*ROOM_W+:ROOM_W] = (room_left > ROOM_MAX) ?
            ROOM_MAX[ROOM_W-1:0] : room_left[ROOM_W-1:0];
      end
    end
  endgenerate

  assign fatal = |fault || |load_fault;

  function automatic class_plus;
    input [BANK_LOCS-1:0] bits;
    input integer class_index;
    integer i;
    begin
      class_plus = 1'b0;
      for (i = 0; i < BANK_LOCS; i = i + 1) begin
        if (i % CLASSES == class_index) class_plus = class_plus | bits[i];
      end
    end
  endfunction

  function automatic [TOTAL_W-1:0] count_centers;
    input [CENTERS-1:0] bits;
    integer i;
    begin
      count_centers = {TOTAL_W{1'b0}};
      for (i = 0; i < CENTERS; i = i + 1) count_centers = count_centers + bits[i];
    end
  endfunction

  // pool cells of the center modules being resynchronized
  function automatic [TOTAL_W-1:0] sum_held;
    input [CENTERS*USED_W-1:0] cells;
    integer i;
    begin
      sum_held = {TOTAL_W{1'b0}};
      for (i = 0; i < CENTERS; i = i + 1) begin
        sum_held = sum_held + {{(TOTAL_W - USED_W) {1'b0}}, cells[i*USED_W+:USED_W]};
      end
    end
  endfunction

  function automatic [LOAD_W-1:0] module_count;
    input [MODULES-1:0] bits;
    integer i;
    begin
      module_count = {LOAD_W{1'b0}};
      for (i = 0; i < MODULES; i = i + 1) module_count = module_count + bits[i];
    end
  endfunction

endmodule
