module flo_cm_level (
    clk,
    rst,
    wait_count,
    mc_head_map,
    uc_room,
    mc_room,
    m_level_lane
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;

  `include "flo_defs.vh"

  localparam LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam MC_LOC = MOD_PORTS * CLASSES;
  localparam OM_LOCS = MOD_PORTS * CLASSES;
  localparam BANKS = MODULES * MODULES;
  localparam COUNT_W = $clog2(CM_DEPTH + 1);
  localparam HIGH_CELLS = CM_CLASS_SHARE + 1;
  localparam LOW_CELLS = HIGH_CELLS / 2;
  localparam SUM_W = $clog2(HIGH_CELLS + 1);
  localparam PORT_TREE = 1 << $clog2(MOD_PORTS + 1);
  localparam BANK_TREE = 1 << $clog2(MODULES);
  localparam integer HIGH_INT = HIGH_CELLS;
  localparam integer LOW_INT = LOW_CELLS;
  localparam [SUM_W-1:0] SUM_HIGH = HIGH_INT[SUM_W-1:0];
  localparam [SUM_W-1:0] SUM_LOW = LOW_INT[SUM_W-1:0];
  localparam [COUNT_W-1:0] COUNT_HIGH = HIGH_INT[COUNT_W-1:0];
  localparam integer LAST_OM_INT = MODULES - 1;
  localparam [MOD_W-1:0] LAST_OM = LAST_OM_INT[MOD_W-1:0];

  input wire clk;
  input wire rst;
  input wire [BANKS*LOCS*COUNT_W-1:0] wait_count;
  input wire [BANKS*CLASSES*MOD_PORTS-1:0] mc_head_map;
  input wire [MODULES*OM_LOCS-1:0] uc_room;
  input wire [MODULES*OM_LOCS-1:0] mc_room;
  output wire [LANE_LEVEL_W-1:0] m_level_lane;

  reg [MOD_W-1:0] om_reg;
  reg [MOD_W-1:0] term_om_reg;
  reg [MOD_W-1:0] sum_om_reg;
  reg [MOD_W-1:0] backlog_om_reg;
  reg [MODULES*LOCS*SUM_W-1:0] term_reg;
  reg [MODULES*LOCS*SUM_W-1:0] term_next;
  reg [MODULES*CLASSES*SUM_W-1:0] sum_reg;
  wire [MODULES*CLASSES*SUM_W-1:0] sum_next;
  reg [CLASSES*SUM_W-1:0] backlog_reg;
  reg [CLASSES*SUM_W-1:0] backlog_next;
  reg [LANE_DATA_LEVEL_W-1:0] level_reg;
  reg [LANE_DATA_LEVEL_W-1:0] level_next;
  reg [LANE_LEVEL_W-1:0] lane_reg;
  wire [LANE_LEVEL_W-1:0] lane_next;

  // Counts saturate at one loop, so every partial sum fits SUM_W bits and still
  // compares exactly against both thresholds.
  function [SUM_W-1:0] add_sat;
    input [SUM_W-1:0] left;
    input [SUM_W-1:0] right;
    reg [SUM_W:0] total;
    begin
      total   = {1'b0, left} + {1'b0, right};
      add_sat = (total >= {1'b0, SUM_HIGH}) ? SUM_HIGH : total[SUM_W-1:0];
    end
  endfunction

  // state of the OM in turn
  reg [MODULES*LOCS*COUNT_W-1:0] om_wait;
  reg [MODULES*CLASSES*MOD_PORTS-1:0] om_map;
  reg [OM_LOCS-1:0] om_uc_room;
  reg [OM_LOCS-1:0] om_mc_room;
  integer om;
  always @* begin
    om_wait = {(MODULES * LOCS * COUNT_W) {1'b0}};
    om_map = {(MODULES * CLASSES * MOD_PORTS) {1'b0}};
    om_uc_room = {OM_LOCS{1'b0}};
    om_mc_room = {OM_LOCS{1'b0}};
    for (om = 0; om < MODULES; om = om + 1) begin
      if (om_reg == om[MOD_W-1:0]) begin
        om_wait = om_wait | wait_count[om*MODULES*LOCS*COUNT_W+:MODULES*LOCS*COUNT_W];
        om_map = om_map | mc_head_map[om*MODULES*CLASSES*MOD_PORTS+:MODULES*CLASSES*MOD_PORTS];
        om_uc_room = om_uc_room | uc_room[om*OM_LOCS+:OM_LOCS];
        om_mc_room = om_mc_room | mc_room[om*OM_LOCS+:OM_LOCS];
      end
    end
  end

  // cells that wait only for the link, per location
  reg [COUNT_W-1:0] count;
  reg [MOD_PORTS-1:0] members;
  reg [MOD_PORTS-1:0] member_room;
  reg eligible;
  integer bank;
  integer loc;
  integer member;
  always @* begin
    count = {COUNT_W{1'b0}};
    members = {MOD_PORTS{1'b0}};
    member_room = {MOD_PORTS{1'b0}};
    eligible = 1'b0;
    for (bank = 0; bank < MODULES; bank = bank + 1) begin
      for (loc = 0; loc < LOCS; loc = loc + 1) begin
        count = om_wait[(bank*LOCS+loc)*COUNT_W+:COUNT_W];
        if (loc < MC_LOC) begin
          eligible = om_uc_room[loc];
        end else begin
          members = om_map[(bank*CLASSES+loc-MC_LOC)*MOD_PORTS+:MOD_PORTS];
          for (member = 0; member < MOD_PORTS; member = member + 1) begin
            member_room[member] = om_mc_room[member*CLASSES+loc-MC_LOC];
          end
          eligible = (members & ~member_room) == {MOD_PORTS{1'b0}};
        end
        term_next[(bank*LOCS+loc)*SUM_W+:SUM_W] = !eligible ? {SUM_W{1'b0}} :
            (count >= COUNT_HIGH) ? SUM_HIGH : count[SUM_W-1:0];
      end
    end
  end

  // per bank and class, over the ports and the multicast location
  genvar bank_index;
  genvar class_index;
  generate
    for (bank_index = 0; bank_index < MODULES; bank_index = bank_index + 1) begin : g_bank
      for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_class
        reg [SUM_W-1:0] node[0:PORT_TREE-1];
        integer leaf;
        integer width;
        integer pair;
        always @* begin
          for (leaf = 0; leaf < PORT_TREE; leaf = leaf + 1) begin
            node[leaf] = {SUM_W{1'b0}};
          end
          for (leaf = 0; leaf < MOD_PORTS; leaf = leaf + 1) begin
            node[leaf] = term_reg[(bank_index*LOCS+leaf*CLASSES+class_index)*SUM_W+:SUM_W];
          end
          node[MOD_PORTS] = term_reg[(bank_index*LOCS+MC_LOC+class_index)*SUM_W+:SUM_W];
          for (width = PORT_TREE / 2; width >= 1; width = width / 2) begin
            for (pair = 0; pair < width; pair = pair + 1) begin
              node[pair] = add_sat(node[2*pair], node[2*pair+1]);
            end
          end
        end
        assign sum_next[(bank_index*CLASSES+class_index)*SUM_W+:SUM_W] = node[0];
      end
    end
  endgenerate

  // per class over the banks, then down from class 0
  reg [SUM_W-1:0] bank_node[0:BANK_TREE-1];
  reg [SUM_W-1:0] running;
  integer cls;
  integer bank_leaf;
  integer bank_width;
  integer bank_pair;
  always @* begin
    running = {SUM_W{1'b0}};
    for (cls = 0; cls < CLASSES; cls = cls + 1) begin
      for (bank_leaf = 0; bank_leaf < BANK_TREE; bank_leaf = bank_leaf + 1) begin
        bank_node[bank_leaf] = {SUM_W{1'b0}};
      end
      for (bank_leaf = 0; bank_leaf < MODULES; bank_leaf = bank_leaf + 1) begin
        bank_node[bank_leaf] = sum_reg[(bank_leaf*CLASSES+cls)*SUM_W+:SUM_W];
      end
      for (bank_width = BANK_TREE / 2; bank_width >= 1; bank_width = bank_width / 2) begin
        for (bank_pair = 0; bank_pair < bank_width; bank_pair = bank_pair + 1) begin
          bank_node[bank_pair] = add_sat(bank_node[2*bank_pair], bank_node[2*bank_pair+1]);
        end
      end
      running = add_sat(running, bank_node[0]);
      backlog_next[cls*SUM_W+:SUM_W] = running;
    end
  end

  // hysteresis on the OM whose backlog is ready
  reg [SUM_W-1:0] backlog;
  reg [LEVEL_W-1:0] level;
  integer level_om;
  integer level_class;
  always @* begin
    level_next = level_reg;
    for (level_om = 0; level_om < MODULES; level_om = level_om + 1) begin
      for (level_class = 0; level_class < CLASSES; level_class = level_class + 1) begin
        backlog = backlog_reg[level_class*SUM_W+:SUM_W];
        level   = level_reg[(level_om*CLASSES+level_class)*LEVEL_W+:LEVEL_W];
        if (backlog_om_reg == level_om[MOD_W-1:0]) begin
          if (backlog == {SUM_W{1'b0}}) begin
            level = LEVEL_IDLE;
          end else if (backlog >= SUM_HIGH) begin
            level = LEVEL_HIGH;
          end else if (backlog < SUM_LOW || level != LEVEL_HIGH) begin
            level = LEVEL_LOW;
          end
          level_next[(level_om*CLASSES+level_class)*LEVEL_W+:LEVEL_W] = level;
        end
      end
    end
  end

  flo_lane_enc #(
      .DATA_W(LANE_DATA_LEVEL_W)
  ) u_enc (
      .data(level_reg),
      .lane(lane_next)
  );

  // an all-zero lane is the codeword of all levels idle
  always @(posedge clk) begin
    if (rst) begin
      om_reg         <= {MOD_W{1'b0}};
      term_om_reg    <= {MOD_W{1'b0}};
      sum_om_reg     <= {MOD_W{1'b0}};
      backlog_om_reg <= {MOD_W{1'b0}};
      term_reg       <= {(MODULES * LOCS * SUM_W) {1'b0}};
      sum_reg        <= {(MODULES * CLASSES * SUM_W) {1'b0}};
      backlog_reg    <= {(CLASSES * SUM_W) {1'b0}};
      level_reg      <= {LANE_DATA_LEVEL_W{1'b0}};
      lane_reg       <= {LANE_LEVEL_W{1'b0}};
    end else begin
      om_reg         <= (om_reg == LAST_OM) ? {MOD_W{1'b0}} : om_reg + 1'b1;
      term_om_reg    <= om_reg;
      sum_om_reg     <= term_om_reg;
      backlog_om_reg <= sum_om_reg;
      term_reg       <= term_next;
      sum_reg        <= sum_next;
      backlog_reg    <= backlog_next;
      level_reg      <= level_next;
      lane_reg       <= lane_next;
    end
  end

  assign m_level_lane = lane_reg;

endmodule
