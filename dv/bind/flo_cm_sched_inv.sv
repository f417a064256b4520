module flo_cm_sched_inv #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic clk,
    input logic rst
);

  `include "flo_defs.vh"

  localparam int SLOTS = MOD_PORTS + 1;
  localparam int REQS = MODULES * SLOTS;
  localparam int OM_LOCS = MOD_PORTS * CLASSES;
  localparam int COUNT_W = $clog2(OM_CLASS_SHARE + 2);
  localparam int POOL_W = $clog2(OM_POOL + 1);

  // cells sent to each output-module location and not yet returned, counted
  // from the registered pick, so the pick in flight is added separately
  logic [MODULES*CLASSES*MOD_PORTS-1:0] map_reg;
  int uc_cells[OM_LOCS];
  int mc_cells[OM_LOCS];
  logic [OM_LOCS-1:0] uc_pending;
  logic [OM_LOCS-1:0] mc_pending;
  logic [MOD_PORTS-1:0] members;
  logic [CAP_W-1:0] loc_cap_max;
  logic [CAP_W-1:0] class_cap_max[CLASSES];

  assign members = map_reg[(flo_cm_sched.pick_bank*CLASSES+flo_cm_sched.pick_class)*MOD_PORTS+:
      MOD_PORTS];

  always_comb begin
    for (int k = 0; k < MOD_PORTS; k++) begin
      for (int p = 0; p < CLASSES; p++) begin
        uc_pending[k*CLASSES+p] = flo_cm_sched.pick_vld && flo_cm_sched.pick_class == p
            && flo_cm_sched.pick_slot == k;
        mc_pending[k*CLASSES+p] = flo_cm_sched.pick_vld && flo_cm_sched.pick_class == p
            && flo_cm_sched.pick_slot == MOD_PORTS && members[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    map_reg <= flo_cm_sched.mc_head_map;
    if (rst) begin
      foreach (uc_cells[l]) begin
        uc_cells[l] <= 0;
        mc_cells[l] <= 0;
      end
      loc_cap_max <= '0;
      foreach (class_cap_max[p]) class_cap_max[p] <= '0;
    end else begin
      for (int k = 0; k < MOD_PORTS; k++) begin
        for (int p = 0; p < CLASSES; p++) begin
          automatic int l = k * CLASSES + p;
          automatic logic back = flo_cm_sched.s_ret_vld[k]
              && flo_cm_sched.s_ret_payload[k*RET_OC_W+RET_OC_CLASS_LSB+:CLASS_W] == p;
          automatic logic back_mc = flo_cm_sched.s_ret_payload[k*RET_OC_W+RET_OC_MC_BIT];
          if (flo_cm_sched.loc_clear[l]) begin
            uc_cells[l] <= 0;
            mc_cells[l] <= 0;
          end else begin
            uc_cells[l] <= uc_cells[l] + uc_pending[l] - (back && !back_mc);
            mc_cells[l] <= mc_cells[l] + mc_pending[l] - (back && back_mc);
          end
        end
      end
      if (flo_cm_sched.loc_limit > loc_cap_max) loc_cap_max <= flo_cm_sched.loc_limit;
      foreach (class_cap_max[p]) begin
        if (flo_cm_sched.class_limit[p*CAP_W+:CAP_W] > class_cap_max[p])
          class_cap_max[p] <= flo_cm_sched.class_limit[p*CAP_W+:CAP_W];
      end
    end
  end

  // credits plus cells in flight or stored equal the capacity of every OM
  // location, one assertion a port over the match of each class
  for (genvar k = 0; k < MOD_PORTS; k++) begin : g_port
    int pool;
    int class_pool[CLASSES];
    logic [CLASSES-1:0] uc_ok;
    logic [CLASSES-1:0] mc_ok;
    logic [CLASSES-1:0] class_ok;

    always_comb begin
      pool = 0;
      for (int p = 0; p < CLASSES; p++) begin
        automatic int uc = uc_cells[k*CLASSES+p] + uc_pending[k*CLASSES+p];
        automatic int mc = mc_cells[k*CLASSES+p] + mc_pending[k*CLASSES+p];
        class_pool[p] = (uc > 1 ? uc - 1 : 0) + (mc > 1 ? mc - 1 : 0);
        pool += class_pool[p];
      end
    end

    for (genvar p = 0; p < CLASSES; p++) begin : g_class
      localparam int L = k * CLASSES + p;

      assign uc_ok[p] = flo_cm_sched.uc_count_reg[L*COUNT_W+:COUNT_W] == uc_cells[L] + uc_pending[L]
          && uc_cells[L] + uc_pending[L] <= 1 + loc_cap_max;
      assign mc_ok[p] = flo_cm_sched.mc_count_reg[L*COUNT_W+:COUNT_W] == mc_cells[L] + mc_pending[L]
          && mc_cells[L] + mc_pending[L] <= 1 + loc_cap_max;
      assign class_ok[p] = class_pool[p] <= class_cap_max[p];
    end

    a_pool :
    assert property (@(posedge clk) disable iff (rst) pool <= OM_POOL);

    // the pool count follows the locations, also across their repairs
    a_pool_used :
    assert property (@(posedge clk) disable iff (rst)
        flo_cm_sched.pool_used_reg[k*POOL_W+:POOL_W] == pool)
    else
      $error(
          "pool count of port %0d is %0d, its locations hold %0d",
          k,
          $sampled(
              flo_cm_sched.pool_used_reg[k*POOL_W+:POOL_W]
          ),
          $sampled(
              pool
          )
      );

    a_uc_location :
    assert property (@(posedge clk) disable iff (rst) &uc_ok)
    else $error("unicast counts of port %0d, mismatch map %h", k, ~$sampled(uc_ok));

    a_mc_location :
    assert property (@(posedge clk) disable iff (rst) &mc_ok)
    else $error("multicast counts of port %0d, mismatch map %h", k, ~$sampled(mc_ok));

    a_class_pool :
    assert property (@(posedge clk) disable iff (rst) &class_ok)
    else $error("class pools of port %0d, mismatch map %h", k, ~$sampled(class_ok));
  end

  // A location under repair takes no new cell, and its last return comes back
  // early in its settling window. A return late in the window would mean the
  // window is too short for the link and return latencies.
  localparam int LOC_QUIET = 8;
  localparam int LOC_SETTLE_W = $clog2(12 + 1);

  for (genvar l = 0; l < OM_LOCS; l++) begin : g_repair
    a_repair_stopped :
    assert property (@(posedge clk) disable iff (rst)
        flo_cm_sched.pending_reg[l] |-> !flo_cm_sched.uc_charge[l] && !flo_cm_sched.mc_charge[l])
    else $error("pick to OM location %0d under repair", l);

    a_repair_quiet :
    assert property (@(posedge clk) disable iff (rst)
        flo_cm_sched.pending_reg[l] &&
        flo_cm_sched.settle_reg[l*LOC_SETTLE_W+:LOC_SETTLE_W] >= LOC_QUIET
        |-> !flo_cm_sched.uc_release[l] && !flo_cm_sched.mc_release[l])
    else $error("return to OM location %0d late in its repair window", l);

    c_repair_clear :
    cover property (@(posedge clk) disable iff (rst) flo_cm_sched.loc_clear[l]);
  end

  // a class-0 request that stays eligible is picked within REQS read cycles
  int waited[REQS];
  logic [REQS-1:0] waited_ok;

  always_ff @(posedge clk) begin
    for (int r = 0; r < REQS; r++) begin
      if (rst || !flo_cm_sched.req[r]) waited[r] <= 0;
      else if (flo_cm_sched.read_cycle)
        waited[r] <= flo_cm_sched.do_pick && flo_cm_sched.class_hot[0] && flo_cm_sched.gnt[r] ?
            0 : waited[r] + 1;
    end
  end

  for (genvar r = 0; r < REQS; r++) begin : g_wait
    assign waited_ok[r] = waited[r] < REQS;
  end

  a_progress :
  assert property (@(posedge clk) disable iff (rst) &waited_ok)
  else $error("class-0 requests waiting too long, map %h", ~$sampled(waited_ok));

endmodule

bind flo_cm_sched flo_cm_sched_inv #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_cm_sched_inv (
    .clk(clk),
    .rst(rst)
);
