module flo_cm_sched (
    clk,
    rst,
    read_cycle,
    nonempty,
    mc_head_map,
    s_ret_vld,
    s_ret_payload,
    loc_cap,
    class_cap,
    resync,
    pick_vld,
    pick_bank,
    pick_loc,
    pick_slot,
    pick_class,
    pick_members,
    uc_room,
    mc_room,
    fatal_range
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;

  `include "flo_defs.vh"

  localparam LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam LOC_W = (LOCS > 1) ? $clog2(LOCS) : 1;
  localparam MC_LOC = MOD_PORTS * CLASSES;
  localparam OM_LOCS = MOD_PORTS * CLASSES;
  localparam SLOTS = MOD_PORTS + 1;
  localparam REQS = MODULES * SLOTS;
  localparam SLOT_W = $clog2(SLOTS);
  localparam REQ_W = (REQS > 1) ? $clog2(REQS) : 1;
  localparam CAP_LIMIT = OM_CLASS_SHARE;
  localparam LOC_COUNT_W = $clog2(CAP_LIMIT + 2);
  localparam CLASS_COUNT_W = $clog2(CAP_LIMIT + 1);
  localparam POOL_W = $clog2(OM_POOL + 1);
  localparam [LOC_COUNT_W-1:0] LOC_ONE = 1;
  localparam [LOC_COUNT_W-1:0] LOC_FULL = {LOC_COUNT_W{1'b1}};
  localparam [CLASS_COUNT_W-1:0] CLASS_ONE = 1;
  localparam [POOL_W-1:0] POOL_ONE = 1;
  localparam integer POOL_INT = OM_POOL;
  localparam [POOL_W-1:0] POOL_LIMIT = POOL_INT[POOL_W-1:0];
  localparam integer CAP_INT = CAP_LIMIT;
  localparam [CAP_W-1:0] CAP_MAX = CAP_INT[CAP_W-1:0];
  localparam integer LAST_BANK_INT = MODULES - 1;
  localparam [MOD_W-1:0] LAST_BANK = LAST_BANK_INT[MOD_W-1:0];
  localparam integer LAST_REQ_INT = REQS - 1;
  localparam [REQ_W-1:0] LAST_REQ = LAST_REQ_INT[REQ_W-1:0];

  input wire clk;
  input wire rst;
  input wire read_cycle;
  input wire [MODULES*LOCS-1:0] nonempty;
  input wire [MODULES*CLASSES*MOD_PORTS-1:0] mc_head_map;
  input wire [MOD_PORTS-1:0] s_ret_vld;
  input wire [MOD_PORTS*RET_OC_W-1:0] s_ret_payload;
  input wire [CAP_W-1:0] loc_cap;
  input wire [CLASSES*CAP_W-1:0] class_cap;
  input wire resync;
  output wire pick_vld;
  output wire [MOD_W-1:0] pick_bank;
  output wire [LOC_W-1:0] pick_loc;
  output wire [SLOT_W-1:0] pick_slot;
  output wire [CLASS_W-1:0] pick_class;
  output wire [MOD_PORTS-1:0] pick_members;
  output wire [OM_LOCS-1:0] uc_room;
  output wire [OM_LOCS-1:0] mc_room;
  output wire fatal_range;

  // credit state of the OM banks (this CM, port k), location k*CLASSES+p
  reg     [  OM_LOCS*LOC_COUNT_W-1:0] uc_count_reg;
  reg     [  OM_LOCS*LOC_COUNT_W-1:0] uc_count_next;
  reg     [  OM_LOCS*LOC_COUNT_W-1:0] mc_count_reg;
  reg     [  OM_LOCS*LOC_COUNT_W-1:0] mc_count_next;
  reg     [OM_LOCS*CLASS_COUNT_W-1:0] class_used_reg;
  reg     [OM_LOCS*CLASS_COUNT_W-1:0] class_used_next;
  reg     [     MOD_PORTS*POOL_W-1:0] pool_used_reg;
  reg     [     MOD_PORTS*POOL_W-1:0] pool_used_next;
  reg     [              OM_LOCS-1:0] uc_room_reg;
  reg     [              OM_LOCS-1:0] uc_room_next;
  reg     [              OM_LOCS-1:0] mc_room_reg;
  reg     [              OM_LOCS-1:0] mc_room_next;
  reg                                 range_reg;
  reg                                 range_next;

  reg     [        CLASSES*REQ_W-1:0] ptr_reg;
  reg     [        CLASSES*REQ_W-1:0] ptr_next;
  reg     [        CLASSES*MOD_W-1:0] turn_reg;
  reg     [        CLASSES*MOD_W-1:0] turn_next;

  reg                                 pick_vld_reg;
  reg     [                MOD_W-1:0] pick_bank_reg;
  reg     [                LOC_W-1:0] pick_loc_reg;
  reg     [               SLOT_W-1:0] pick_slot_reg;
  reg     [              CLASS_W-1:0] pick_class_reg;

  // caps in use
  wire    [                CAP_W-1:0] loc_limit = (loc_cap > CAP_MAX) ? CAP_MAX : loc_cap;
  reg     [        CLASSES*CAP_W-1:0] class_limit;
  integer                             cap_class;
  always @* begin
    for (cap_class = 0; cap_class < CLASSES; cap_class = cap_class + 1) begin
      class_limit[cap_class*CAP_W+:CAP_W] = (class_cap[cap_class*CAP_W+:CAP_W] > CAP_MAX) ?
          CAP_MAX : class_cap[cap_class*CAP_W+:CAP_W];
    end
  end

  // requests per class, slot k of bank b is unicast port k, slot n multicast
  wire [REQS*CLASSES-1:0] req;
  wire [CLASSES-1:0] class_any;
  wire [REQS*CLASSES-1:0] class_gnt;
  wire [REQ_W*CLASSES-1:0] class_gnt_idx;
  wire [CLASSES-1:0] mc_waiting_any;
  wire [MODULES*CLASSES-1:0] mc_waiting;
  wire [MOD_W*CLASSES-1:0] turn_found;
  wire [MODULES*CLASSES-1:0] turn_gnt;

  genvar bank;
  genvar slot;
  genvar cls;
  generate
    for (cls = 0; cls < CLASSES; cls = cls + 1) begin : g_class
      wire [MOD_W-1:0] turn = turn_reg[cls*MOD_W+:MOD_W];
      wire [MOD_PORTS-1:0] mc_room_col;

      for (slot = 0; slot < MOD_PORTS; slot = slot + 1) begin : g_col
        assign mc_room_col[slot] = mc_room_reg[slot*CLASSES+cls];
      end

      for (bank = 0; bank < MODULES; bank = bank + 1) begin : g_bank
        wire [MOD_PORTS-1:0] members = mc_head_map[(bank*CLASSES+cls)*MOD_PORTS+:MOD_PORTS];
        wire mc_cell = nonempty[bank*LOCS+MC_LOC+cls];

        for (slot = 0; slot < MOD_PORTS; slot = slot + 1) begin : g_slot
          assign req[cls*REQS+bank*SLOTS+slot] = nonempty[bank*LOCS+slot*CLASSES+cls] &&
              uc_room_reg[slot*CLASSES+cls];
        end

        // multicast only from the bank that holds the turn, and only with
        // room at every member
        assign req[cls*REQS+bank*SLOTS+MOD_PORTS] = mc_cell && (turn == bank) &&
            ((members & ~mc_room_col) == {MOD_PORTS{1'b0}});
        assign mc_waiting[cls*MODULES+bank] = mc_cell;
      end

      flo_rr_pick #(
          .WIDTH(REQS)
      ) pick (
          .req    (req[cls*REQS+:REQS]),
          .start  (ptr_reg[cls*REQ_W+:REQ_W]),
          .gnt    (class_gnt[cls*REQS+:REQS]),
          .gnt_idx(class_gnt_idx[cls*REQ_W+:REQ_W]),
          .any    (class_any[cls])
      );

      // the turn moves on to the next source with a multicast cell waiting
      flo_rr_pick #(
          .WIDTH(MODULES)
      ) turn_pick (
          .req    (mc_waiting[cls*MODULES+:MODULES]),
          .start  (turn),
          .gnt    (turn_gnt[cls*MODULES+:MODULES]),
          .gnt_idx(turn_found[cls*MOD_W+:MOD_W]),
          .any    (mc_waiting_any[cls])
      );
    end
  endgenerate

  // strict class priority, class 0 first
  reg [CLASSES-1:0] class_hot;
  reg found;
  integer pri;
  always @* begin
    class_hot = {CLASSES{1'b0}};
    found = 1'b0;
    for (pri = 0; pri < CLASSES; pri = pri + 1) begin
      if (class_any[pri] && !found) begin
        class_hot[pri] = 1'b1;
        found = 1'b1;
      end
    end
  end

  reg [REQS-1:0] gnt;
  reg [REQ_W-1:0] gnt_idx;
  reg [CLASS_W-1:0] gnt_class;
  integer sel;
  always @* begin
    gnt = {REQS{1'b0}};
    gnt_idx = {REQ_W{1'b0}};
    gnt_class = {CLASS_W{1'b0}};
    for (sel = 0; sel < CLASSES; sel = sel + 1) begin
      if (class_hot[sel]) begin
        gnt = class_gnt[sel*REQS+:REQS];
        gnt_idx = class_gnt_idx[sel*REQ_W+:REQ_W];
        gnt_class = sel[CLASS_W-1:0];
      end
    end
  end

  // granted bank and slot, reduced from the one-hot grant
  reg [MODULES-1:0] bank_hot;
  reg [SLOTS-1:0] slot_hot;
  integer hot_bank;
  integer hot_slot;
  always @* begin
    bank_hot = {MODULES{1'b0}};
    slot_hot = {SLOTS{1'b0}};
    for (hot_bank = 0; hot_bank < MODULES; hot_bank = hot_bank + 1) begin
      for (hot_slot = 0; hot_slot < SLOTS; hot_slot = hot_slot + 1) begin
        if (gnt[hot_bank*SLOTS+hot_slot]) begin
          bank_hot[hot_bank] = 1'b1;
          slot_hot[hot_slot] = 1'b1;
        end
      end
    end
  end

  reg [MOD_W-1:0] gnt_bank;
  reg [SLOT_W-1:0] gnt_slot;
  reg [31:0] loc_base;
  integer enc;
  always @* begin
    gnt_bank = {MOD_W{1'b0}};
    gnt_slot = {SLOT_W{1'b0}};
    loc_base = 32'd0;
    for (enc = 0; enc < MODULES; enc = enc + 1) begin
      if (bank_hot[enc]) gnt_bank = gnt_bank | enc[MOD_W-1:0];
    end
    for (enc = 0; enc < SLOTS; enc = enc + 1) begin
      if (slot_hot[enc]) begin
        gnt_slot = gnt_slot | enc[SLOT_W-1:0];
        loc_base = loc_base | (enc * CLASSES);
      end
    end
  end

  wire [31:0] loc_wide = loc_base + {{(32 - CLASS_W) {1'b0}}, gnt_class};
  wire do_pick = read_cycle && (|class_any);
  wire pick_mc = slot_hot[MOD_PORTS];

  reg [MOD_PORTS-1:0] head_members;
  reg [MOD_PORTS-1:0] pick_members_reg;
  integer map_bank;
  integer map_class;
  always @* begin
    head_members = {MOD_PORTS{1'b0}};
    for (map_bank = 0; map_bank < MODULES; map_bank = map_bank + 1) begin
      for (map_class = 0; map_class < CLASSES; map_class = map_class + 1) begin
        if (bank_hot[map_bank] && class_hot[map_class]) begin
          head_members = mc_head_map[(map_bank*CLASSES+map_class)*MOD_PORTS+:MOD_PORTS];
        end
      end
    end
  end

  // pointers
  wire [REQ_W-1:0] ptr_after = (gnt_idx == LAST_REQ) ? {REQ_W{1'b0}} : gnt_idx + 1'b1;
  integer ptr_class;
  always @* begin
    ptr_next  = ptr_reg;
    turn_next = turn_reg;
    for (ptr_class = 0; ptr_class < CLASSES; ptr_class = ptr_class + 1) begin
      if (do_pick && class_hot[ptr_class]) begin
        ptr_next[ptr_class*REQ_W+:REQ_W] = ptr_after;
      end
      if (do_pick && class_hot[ptr_class] && pick_mc) begin
        turn_next[ptr_class*MOD_W+:MOD_W] = (gnt_bank == LAST_BANK) ? {MOD_W{1'b0}} :
            gnt_bank + 1'b1;
      end else if (mc_waiting_any[ptr_class]) begin
        turn_next[ptr_class*MOD_W+:MOD_W] = turn_found[ptr_class*MOD_W+:MOD_W];
      end
    end
  end

  // charges at the pick, releases by the returns of the OM ports
  reg [OM_LOCS-1:0] uc_charge;
  reg [OM_LOCS-1:0] mc_charge;
  reg [OM_LOCS-1:0] uc_release;
  reg [OM_LOCS-1:0] mc_release;
  integer port;
  integer ret_class;
  always @* begin
    for (port = 0; port < MOD_PORTS; port = port + 1) begin
      for (ret_class = 0; ret_class < CLASSES; ret_class = ret_class + 1) begin
        uc_charge[port*CLASSES+ret_class] = do_pick && !pick_mc && slot_hot[port] &&
            class_hot[ret_class];
        mc_charge[port*CLASSES+ret_class] = do_pick && pick_mc && head_members[port] &&
            class_hot[ret_class];
        uc_release[port*CLASSES+ret_class] = s_ret_vld[port] &&
            !s_ret_payload[port*RET_OC_W+RET_OC_MC_BIT] &&
            (s_ret_payload[port*RET_OC_W+RET_OC_CLASS_LSB+:CLASS_W] == ret_class[CLASS_W-1:0]);
        mc_release[port*CLASSES+ret_class] = s_ret_vld[port] &&
            s_ret_payload[port*RET_OC_W+RET_OC_MC_BIT] &&
            (s_ret_payload[port*RET_OC_W+RET_OC_CLASS_LSB+:CLASS_W] == ret_class[CLASS_W-1:0]);
      end
    end
  end

  // A location of k cells holds max(0, k-1) pool cells, so a charge takes a
  // pool cell when the location is already occupied and a release frees one
  // when two or more are left. A charge and a release of one location in the
  // same cycle leave everything unchanged.
  reg [OM_LOCS-1:0] pool_take;
  reg [OM_LOCS-1:0] pool_give;
  reg [LOC_COUNT_W-1:0] count;
  reg up;
  reg down;
  integer loc;
  always @* begin
    uc_count_next = uc_count_reg;
    mc_count_next = mc_count_reg;
    range_next = 1'b0;
    for (loc = 0; loc < OM_LOCS; loc = loc + 1) begin
      count = uc_count_reg[loc*LOC_COUNT_W+:LOC_COUNT_W];
      up = uc_charge[loc] && !uc_release[loc];
      down = uc_release[loc] && !uc_charge[loc];
      pool_take[loc] = up && (count != {LOC_COUNT_W{1'b0}});
      pool_give[loc] = down && (count > LOC_ONE);
      if (up && count != LOC_FULL) uc_count_next[loc*LOC_COUNT_W+:LOC_COUNT_W] = count + LOC_ONE;
      if (down && count != {LOC_COUNT_W{1'b0}}) begin
        uc_count_next[loc*LOC_COUNT_W+:LOC_COUNT_W] = count - LOC_ONE;
      end
      if ((up && count == LOC_FULL) || (down && count == {LOC_COUNT_W{1'b0}})) range_next = 1'b1;

      count = mc_count_reg[loc*LOC_COUNT_W+:LOC_COUNT_W];
      up = mc_charge[loc] && !mc_release[loc];
      down = mc_release[loc] && !mc_charge[loc];
      pool_take[loc] = pool_take[loc] || (up && (count != {LOC_COUNT_W{1'b0}}));
      pool_give[loc] = pool_give[loc] || (down && (count > LOC_ONE));
      if (up && count != LOC_FULL) mc_count_next[loc*LOC_COUNT_W+:LOC_COUNT_W] = count + LOC_ONE;
      if (down && count != {LOC_COUNT_W{1'b0}}) begin
        mc_count_next[loc*LOC_COUNT_W+:LOC_COUNT_W] = count - LOC_ONE;
      end
      if ((up && count == LOC_FULL) || (down && count == {LOC_COUNT_W{1'b0}})) range_next = 1'b1;
    end
  end

  // pool use per OM bank and per class
  reg bank_take;
  reg bank_give;
  reg class_take;
  reg class_give;
  integer pool_port;
  integer pool_class;
  always @* begin
    pool_used_next  = pool_used_reg;
    class_used_next = class_used_reg;
    for (pool_port = 0; pool_port < MOD_PORTS; pool_port = pool_port + 1) begin
      bank_take = |pool_take[pool_port*CLASSES+:CLASSES];
      bank_give = |pool_give[pool_port*CLASSES+:CLASSES];
      if (bank_take && !bank_give) begin
        pool_used_next[pool_port*POOL_W+:POOL_W] = pool_used_reg[pool_port*POOL_W+:POOL_W] +
            POOL_ONE;
      end
      if (bank_give && !bank_take) begin
        pool_used_next[pool_port*POOL_W+:POOL_W] = pool_used_reg[pool_port*POOL_W+:POOL_W] -
            POOL_ONE;
      end
      for (pool_class = 0; pool_class < CLASSES; pool_class = pool_class + 1) begin
        class_take = pool_take[pool_port*CLASSES+pool_class];
        class_give = pool_give[pool_port*CLASSES+pool_class];
        if (class_take && !class_give) begin
          class_used_next[(pool_port*CLASSES+pool_class)*CLASS_COUNT_W+:CLASS_COUNT_W] =
              class_used_reg[(pool_port*CLASSES+pool_class)*CLASS_COUNT_W+:CLASS_COUNT_W] +
              CLASS_ONE;
        end
        if (class_give && !class_take) begin
          class_used_next[(pool_port*CLASSES+pool_class)*CLASS_COUNT_W+:CLASS_COUNT_W] =
              class_used_reg[(pool_port*CLASSES+pool_class)*CLASS_COUNT_W+:CLASS_COUNT_W] -
              CLASS_ONE;
        end
      end
    end
  end

  // room for one more cell, from the updated counts
  reg [CAP_W:0] loc_room_limit;
  reg [CAP_W-1:0] class_room_limit;
  reg pool_room;
  reg class_room;
  integer room_port;
  integer room_class;
  always @* begin
    loc_room_limit = {1'b0, loc_limit} + 1'b1;
    for (room_port = 0; room_port < MOD_PORTS; room_port = room_port + 1) begin
      pool_room = pool_used_next[room_port*POOL_W+:POOL_W] < POOL_LIMIT;
      for (room_class = 0; room_class < CLASSES; room_class = room_class + 1) begin
        class_room_limit = class_limit[room_class*CAP_W+:CAP_W];
        class_room = {{(CAP_W - CLASS_COUNT_W) {1'b0}},
            class_used_next[(room_port*CLASSES+room_class)*CLASS_COUNT_W+:CLASS_COUNT_W]} <
            class_room_limit;
        uc_room_next[room_port*CLASSES+room_class] =
            (uc_count_next[(room_port*CLASSES+room_class)*LOC_COUNT_W+:LOC_COUNT_W] ==
            {LOC_COUNT_W{1'b0}}) || (pool_room && class_room &&
            ({{(CAP_W + 1 - LOC_COUNT_W) {1'b0}},
            uc_count_next[(room_port*CLASSES+room_class)*LOC_COUNT_W+:LOC_COUNT_W]} <
            loc_room_limit));
        mc_room_next[room_port*CLASSES+room_class] =
            (mc_count_next[(room_port*CLASSES+room_class)*LOC_COUNT_W+:LOC_COUNT_W] ==
            {LOC_COUNT_W{1'b0}}) || (pool_room && class_room &&
            ({{(CAP_W + 1 - LOC_COUNT_W) {1'b0}},
            mc_count_next[(room_port*CLASSES+room_class)*LOC_COUNT_W+:LOC_COUNT_W]} <
            loc_room_limit));
      end
    end
  end

  // a resynchronization clears the counts once this module and its output
  // modules' banks of it are empty
  always @(posedge clk) begin
    if (rst || resync) begin
      uc_count_reg   <= {(OM_LOCS * LOC_COUNT_W) {1'b0}};
      mc_count_reg   <= {(OM_LOCS * LOC_COUNT_W) {1'b0}};
      class_used_reg <= {(OM_LOCS * CLASS_COUNT_W) {1'b0}};
      pool_used_reg  <= {(MOD_PORTS * POOL_W) {1'b0}};
      uc_room_reg    <= {OM_LOCS{1'b1}};
      mc_room_reg    <= {OM_LOCS{1'b1}};
      range_reg      <= 1'b0;
      ptr_reg        <= {(CLASSES * REQ_W) {1'b0}};
      turn_reg       <= {(CLASSES * MOD_W) {1'b0}};
      pick_vld_reg   <= 1'b0;
      pick_bank_reg  <= {MOD_W{1'b0}};
      pick_loc_reg   <= {LOC_W{1'b0}};
      pick_slot_reg  <= {SLOT_W{1'b0}};
      pick_class_reg <= {CLASS_W{1'b0}};
    end else begin
      uc_count_reg   <= uc_count_next;
      mc_count_reg   <= mc_count_next;
      class_used_reg <= class_used_next;
      pool_used_reg  <= pool_used_next;
      uc_room_reg    <= uc_room_next;
      mc_room_reg    <= mc_room_next;
      range_reg      <= range_next;
      ptr_reg        <= ptr_next;
      turn_reg       <= turn_next;
      pick_vld_reg   <= do_pick;
      pick_bank_reg  <= gnt_bank;
      pick_loc_reg   <= loc_wide[LOC_W-1:0];
      pick_slot_reg  <= gnt_slot;
      pick_class_reg <= gnt_class;
    end
  end

  always @(posedge clk) begin
    pick_members_reg <= (do_pick && pick_mc) ? head_members : {MOD_PORTS{1'b0}};
  end

  assign pick_vld    = pick_vld_reg;
  assign pick_bank   = pick_bank_reg;
  assign pick_loc    = pick_loc_reg;
  assign pick_slot = pick_slot_reg;
  assign pick_class = pick_class_reg;
  assign pick_members = pick_members_reg;
  assign uc_room = uc_room_reg;
  assign mc_room = mc_room_reg;
  assign fatal_range = range_reg;

  wire unused_bits = &{loc_wide[31:LOC_W], loc_base, turn_gnt};

endmodule
