module fv_cm_sched #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS = 2,
    parameter int MODULES = 2,
    parameter int CLASSES = 2
) (
    input logic clk,
    input logic [MODULES*(MOD_PORTS+1)*CLASSES-1:0] nonempty,
    input logic [MODULES*CLASSES*MOD_PORTS-1:0] mc_head_map,
    input logic [MOD_PORTS-1:0] ret_vld,
    input logic [MOD_PORTS-1:0] ret_mc,
    input logic [MOD_PORTS-1:0] ret_class,
    input logic [MOD_PORTS-1:0] ret_lost,
    input logic [MOD_PORTS-1:0] lost_ports,
    input logic [MOD_PORTS*CLASSES-1:0] loc_empty,
    input logic [8:0] loc_cap_choice,
    input logic [CLASSES*9-1:0] class_cap_choice
);

  `include "flo_defs.vh"

  localparam int LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam int LOC_W = $clog2(LOCS);
  localparam int SLOTS = MOD_PORTS + 1;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int REQS = MODULES * SLOTS;
  localparam int OM_LOCS = MOD_PORTS * CLASSES;
  localparam int COUNT_W = $clog2(OM_CLASS_SHARE + 2);
  localparam int CLASS_COUNT_W = $clog2(OM_CLASS_SHARE + 1);
  localparam int POOL_W = $clog2(OM_POOL + 1);
  localparam int REQ_W = $clog2(REQS);

  logic rst = 1'b1;
  logic read_cycle;
  always_ff @(posedge clk) begin
    rst <= 1'b0;
    read_cycle <= !rst && !read_cycle;
  end

  // caps take any value in reset and hold it afterwards
  logic [CAP_W-1:0] loc_cap;
  logic [CLASSES*CAP_W-1:0] class_cap;
  always_ff @(posedge clk) begin
    if (rst) begin
      loc_cap   <= loc_cap_choice;
      class_cap <= class_cap_choice;
    end
  end

  logic [MOD_PORTS*RET_OC_W-1:0] ret_payload;
  logic pick_vld;
  logic [MOD_W-1:0] pick_bank;
  logic [LOC_W-1:0] pick_loc;
  logic [SLOT_W-1:0] pick_slot;
  logic [CLASS_W-1:0] pick_class;
  logic fatal_range;

  for (genvar k = 0; k < MOD_PORTS; k++) begin : g_ret
    assign ret_payload[k*RET_OC_W+:RET_OC_W] = {2'(ret_class[k]), ret_mc[k]};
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
      .nonempty     (nonempty),
      .mc_head_map  (mc_head_map),
      .s_ret_vld    (ret_vld & ~ret_lost),
      .s_ret_payload(ret_payload),
      .loc_cap      (loc_cap),
      .class_cap    (class_cap),
      .loc_empty    (loc_empty),
      .lost_ports   (lost_ports),
      .repaired     (),
      .pick_vld     (pick_vld),
      .pick_bank    (pick_bank),
      .pick_loc     (pick_loc),
      .pick_slot    (pick_slot),
      .pick_class   (pick_class),
      .fatal_range  (fatal_range)
  );

  // cells sent to each output-module location and not yet returned, counted
  // from the registered pick, so the pick in flight is added separately
  logic [MOD_PORTS*CLASSES*MODULES-1:0] map_reg;
  logic [COUNT_W:0] uc_cells[OM_LOCS];
  logic [COUNT_W:0] mc_cells[OM_LOCS];
  logic [OM_LOCS-1:0] uc_pending;
  logic [OM_LOCS-1:0] mc_pending;
  logic [MOD_PORTS-1:0] members;

  // returns lost on their way, by which each count exceeds its cells until
  // the location is repaired
  logic [COUNT_W:0] uc_wrong[OM_LOCS];
  logic [COUNT_W:0] mc_wrong[OM_LOCS];

  assign members = map_reg[(pick_bank*CLASSES+pick_class)*MOD_PORTS+:MOD_PORTS];

  always_comb begin
    for (int k = 0; k < MOD_PORTS; k++) begin
      for (int p = 0; p < CLASSES; p++) begin
        uc_pending[k*CLASSES+p] = pick_vld && pick_class == p && pick_slot == k;
        mc_pending[k*CLASSES+p] = pick_vld && pick_class == p && pick_slot == MOD_PORTS
            && members[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    map_reg <= mc_head_map;
    for (int k = 0; k < MOD_PORTS; k++) begin
      for (int p = 0; p < CLASSES; p++) begin
        automatic int l = k * CLASSES + p;
        automatic logic back = ret_vld[k] && ret_class[k] == p;
        automatic logic lost = back && ret_lost[k];
        if (rst) begin
          uc_cells[l] <= '0;
          mc_cells[l] <= '0;
          uc_wrong[l] <= '0;
          mc_wrong[l] <= '0;
        end else begin
          uc_cells[l] <= uc_cells[l] + uc_pending[l] - (back && !ret_mc[k]);
          mc_cells[l] <= mc_cells[l] + mc_pending[l] - (back && ret_mc[k]);
          if (u_sched.loc_clear[l]) begin
            uc_wrong[l] <= '0;
            mc_wrong[l] <= '0;
          end else begin
            uc_wrong[l] <= uc_wrong[l] + (lost && !ret_mc[k]);
            mc_wrong[l] <= mc_wrong[l] + (lost && ret_mc[k]);
          end
        end
      end
    end
  end

  // An output-module port returns only cells it holds, one per cycle, and
  // reports a location empty only with none of its cells held or on the way.
  // The link and return latencies that the settling window covers are left
  // out, so this checks the accounting of the repair, not its window.
  always_comb begin
    for (int l = 0; l < OM_LOCS; l++) begin
      if (loc_empty[l]) begin
        assume (uc_cells[l] + uc_pending[l] == 0 && mc_cells[l] + mc_pending[l] == 0);
      end
    end
    for (int k = 0; k < MOD_PORTS; k++) begin
      if (!ret_vld[k]) assume (!ret_lost[k]);
      if (ret_lost[k]) assume (lost_ports[k]);
      if (ret_vld[k]) begin
        if (ret_mc[k]) assume (mc_cells[k*CLASSES+ret_class[k]] != '0);
        else assume (uc_cells[k*CLASSES+ret_class[k]] != '0);
      end
    end
  end

  // credit counters are exact and within capacity
  for (genvar k = 0; k < MOD_PORTS; k++) begin : g_port
    int pool;
    int class_pool[CLASSES];

    always_comb begin
      pool = 0;
      for (int p = 0; p < CLASSES; p++) begin
        automatic int uc = uc_cells[k*CLASSES+p] + uc_pending[k*CLASSES+p] + uc_wrong[k*CLASSES+p];
        automatic int mc = mc_cells[k*CLASSES+p] + mc_pending[k*CLASSES+p] + mc_wrong[k*CLASSES+p];
        class_pool[p] = (uc > 1 ? uc - 1 : 0) + (mc > 1 ? mc - 1 : 0);
        pool += class_pool[p];
      end
    end

    for (genvar p = 0; p < CLASSES; p++) begin : g_class
      localparam int L = k * CLASSES + p;
      always_comb begin
        if (!rst) begin
          a_uc_count : assert (u_sched.uc_count_reg[L*COUNT_W+:COUNT_W]
              == uc_cells[L] + uc_pending[L] + uc_wrong[L]);
          a_mc_count : assert (u_sched.mc_count_reg[L*COUNT_W+:COUNT_W]
              == mc_cells[L] + mc_pending[L] + mc_wrong[L]);
          a_uc_room : assert (uc_cells[L] + uc_pending[L] + uc_wrong[L] <= 1 + u_sched.loc_limit);
          a_mc_room : assert (mc_cells[L] + mc_pending[L] + mc_wrong[L] <= 1 + u_sched.loc_limit);
          a_class_pool : assert (class_pool[p] <= u_sched.class_limit[p*CAP_W+:CAP_W]);
        end
      end
    end

    always_comb begin
      if (!rst) a_pool : assert (pool <= OM_POOL);
    end

    // pool and room registers follow the counts, which makes the proof inductive
    always_comb begin
      if (!rst) begin
        a_pool_reg : assert (u_sched.pool_used_reg[k*POOL_W+:POOL_W] == pool);
        for (int p = 0; p < CLASSES; p++) begin
          automatic int l = k * CLASSES + p;
          automatic int uc = uc_cells[l] + uc_pending[l] + uc_wrong[l];
          automatic int mc = mc_cells[l] + mc_pending[l] + mc_wrong[l];
          automatic logic shared_room = pool < OM_POOL && class_pool[p] < u_sched.class_limit[p*CAP_W+:CAP_W];
          assert (u_sched.class_used_reg[l*CLASS_COUNT_W+:CLASS_COUNT_W] == class_pool[p]);
          assert (u_sched.uc_room_reg[l] == (uc == 0 || (shared_room && uc < u_sched.loc_limit + 1)));
          assert (u_sched.mc_room_reg[l] == (mc == 0 || (shared_room && mc < u_sched.loc_limit + 1)));
        end
      end
    end
  end

  always_comb begin
    if (!rst) a_no_range : assert (!fatal_range);
  end

  // a location under repair takes no cell, and is cleared with none held
  for (genvar l = 0; l < OM_LOCS; l++) begin : g_repair
    wire [3:0] settle = u_sched.settle_reg[l*4+:4];
    always_comb begin
      if (!rst) begin
        a_repair_stopped : assert (!u_sched.pending_reg[l] || (!u_sched.uc_charge[l] && !u_sched.mc_charge[l]));
        if (u_sched.pending_reg[l] && settle >= 2) begin
          a_repair_empty : assert (uc_cells[l] + uc_pending[l] == 0 && mc_cells[l] + mc_pending[l] == 0);
        end
        if (!u_sched.pending_reg[l]) h_settle_idle : assert (settle == 0);
        a_wrong_repaired : assert (uc_wrong[l] == 0 && mc_wrong[l] == 0 || u_sched.pending_reg[l]);
        h_settle_range : assert (settle <= 12);
        c_repair_lost : cover (u_sched.loc_clear[l] && uc_wrong[l] != 0);
      end
    end
  end

  // progress: a class-0 request that stays eligible is picked within REQS read cycles
  for (genvar r = 0; r < REQS; r++) begin : g_wait
    logic [3:0] waited;
    wire eligible = u_sched.req[r];
    wire picked = u_sched.do_pick && u_sched.class_hot[0] && u_sched.gnt[r];

    always_ff @(posedge clk) begin
      if (rst || !eligible) waited <= '0;
      else if (read_cycle) waited <= picked ? '0 : waited + 1'b1;
    end

    always_comb begin
      if (!rst) a_progress : assert (waited < REQS);
    end

    // every slot passed over moves the class-0 pointer closer to this request
    wire [REQ_W:0] distance = (r + REQS - u_sched.ptr_reg[REQ_W-1:0]) % REQS;
    always_comb begin
      if (!rst) a_closer : assert (waited + distance < REQS);
    end
  end

  always_comb begin
    if (!rst) begin
      for (int p = 0; p < CLASSES; p++) assert (u_sched.ptr_reg[p*REQ_W+:REQ_W] < REQS);
    end
  end

endmodule
