module fv_fence #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS   = 2,
    parameter int MODULES   = 2,
    parameter int CLASSES   = 2,
    parameter bit COUNTS    = 1
) (
    input logic clk,
    input logic [CENTERS-1:0] charge_vld,
    input logic [CENTERS-1:0] charge_mc,
    input logic [CENTERS*$clog2(CLASSES)-1:0] charge_class,
    input logic [CENTERS*$clog2(MOD_PORTS)-1:0] charge_port,
    input logic [CENTERS*MODULES-1:0] charge_om,
    input logic [CENTERS*MODULES-1:0] ret_vld,
    input logic [CENTERS*MODULES-1:0] ret_lost,
    input logic [CENTERS*MODULES*$clog2((MOD_PORTS+1)*CLASSES)-1:0] ret_loc,
    input logic [CENTERS-1:0] fence_req,
    input logic [MODULES*CENTERS-1:0] cm_idle,
    input logic auto_fence,
    input logic [CENTERS-1:0] cm_fatal,
    input logic [CENTERS-1:0] lost_elsewhere,
    input logic [CENTERS-1:0] cm_repaired,
    input logic [CENTERS-1:0] cm_empty,
    input logic [CENTERS*MODULES-1:0] enter,
    input logic [CENTERS*MODULES-1:0] leave,
    input logic [8:0] loc_cap_choice,
    input logic [CLASSES*9-1:0] class_cap_choice
);

  `include "flo_defs.vh"

  localparam int ENTRIES = CENTERS * MODULES;
  localparam int BANK_LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam int LOC_W = $clog2(BANK_LOCS);
  localparam int USED_W = $clog2(CM_CLASS_SHARE + 2);
  localparam int CLS_W = $clog2(CM_CLASS_SHARE + 2);
  localparam int POOL_W = $clog2(CM_POOL + 2);
  localparam int TOTAL_W = $clog2(CENTERS * CM_CLASS_SHARE + 1);
  localparam int SHADOW_W = 5;
  localparam int LAG_MAX = 31;

  // cycles from the last enable of a module to the last charge toward it,
  // and to the last of its copies on the input link (checked by flo_fence_inv)
  localparam int CHARGE_LAG = 8;
  localparam int ENTER_LAG = 15;

  localparam int GUARD = 17;
  localparam int SETTLE = 12;

  // two reset cycles, so the registered caps settle before traffic
  logic [1:0] reset_cycles = 2'd0;
  logic rst;
  assign rst = reset_cycles != 2'd2;
  always_ff @(posedge clk) if (rst) reset_cycles <= reset_cycles + 2'd1;

  // caps take any value in the first reset cycle and hold it afterwards
  logic [8:0] cm_loc_cap;
  logic [CLASSES*9-1:0] cm_class_cap;
  always_ff @(posedge clk) begin
    if (reset_cycles == 2'd0) begin
      cm_loc_cap   <= loc_cap_choice;
      cm_class_cap <= class_cap_choice;
    end
  end

  // return words, built from the chosen location
  logic [ENTRIES*RET_CI_W-1:0] ret_payload;
  for (genvar e = 0; e < ENTRIES; e++) begin : g_ret
    localparam int OM = e % MODULES;
    wire [LOC_W-1:0] l = ret_loc[e*LOC_W+:LOC_W];
    always_comb begin
      ret_payload[e*RET_CI_W+:RET_CI_W] = '0;
      ret_payload[e*RET_CI_W+RET_CI_MC_BIT] = l / CLASSES == MOD_PORTS;
      ret_payload[e*RET_CI_W+RET_CI_CLASS_LSB+:CLASS_W] = CLASS_W'(l % CLASSES);
      ret_payload[e*RET_CI_W+RET_CI_DEST_LSB+:RET_CI_MC_BIT] =
          RET_CI_MC_BIT'(OM * MOD_PORTS + (l / CLASSES) % MOD_PORTS);
    end
  end

  // fence
  logic [CENTERS-1:0] cm_enable;
  logic [CENTERS-1:0] cm_lost;
  logic [CENTERS-1:0] im_lost;
  logic [CENTERS-1:0] resync;
  logic [CENTERS-1:0] repair;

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
      .im_lost     (im_lost),
      .cm_empty    (cm_empty),
      .cm_repaired (cm_repaired),
      .cm_enable   (cm_enable),
      .resync_im   (resync),
      .repair      (repair),
      .fence_status(),
      .draining    (),
      .fence_auto  ()
  );

  // a return lost on its way is reported against its module in that cycle
  for (genvar j = 0; j < CENTERS; j++) begin : g_lost
    assign im_lost[j] = |ret_lost[j*MODULES+:MODULES];
    assign cm_lost[j] = im_lost[j] || lost_elsewhere[j];
  end

  logic [CENTERS*CLASSES*PORTS-1:0] cred1_uc;
  logic [CENTERS*CLASSES*MODULES-1:0] cred1_mc;
  logic [CENTERS*16-1:0] load;
  logic [CENTERS-1:0] load_zero;
  logic fatal;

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
      .cred1_uc    (cred1_uc),
      .cred2_uc    (),
      .cred1_mc    (cred1_mc),
      .cred2_mc    (),
      .load        (load),
      .load_zero   (load_zero),
      .fatal       (fatal)
  );

  function automatic int charge_loc(int j);
    int cls = charge_class[j*CLASS_W+:CLASS_W];
    return charge_mc[j] ? MOD_PORTS * CLASSES + cls : charge_port[j*IN_W+:IN_W] * CLASSES + cls;
  endfunction

  // copies of this input module on the link toward each module and in it,
  // and the returns of the copies that left it, by the cycle they left
  logic [CENTERS-1:0][MODULES-1:0][7:0] transit;
  logic [CENTERS-1:0][MODULES-1:0][7:0] stored;
  logic [CENTERS-1:0][RET_LAT-1:0][MODULES-1:0] returning;
  // the dispatcher's enables clear in reset, so a module starts as long disabled
  logic [CENTERS-1:0][4:0] lag_reg;
  logic [CENTERS-1:0][4:0] lag;
  logic [CENTERS-1:0] quiet;
  logic [CENTERS-1:0] quiet_reg;

  for (genvar j = 0; j < CENTERS; j++) begin : g_lag
    assign lag[j] = cm_enable[j] ? 5'd0 : lag_reg[j];
    assign quiet[j] = stored[j] == '0 && enter[j*MODULES+:MODULES] == '0
        && leave[j*MODULES+:MODULES] == '0;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      transit <= '0;
      stored <= '0;
      returning <= '0;
      lag_reg <= {CENTERS{5'(LAG_MAX)}};
      quiet_reg <= '0;
    end else begin
      quiet_reg <= quiet;
      for (int j = 0; j < CENTERS; j++) begin
        lag_reg[j] <= lag[j] == LAG_MAX ? lag[j] : lag[j] + 5'd1;
        returning[j][0] <= leave[j*MODULES+:MODULES];
        for (int k = 1; k < RET_LAT; k++) returning[j][k] <= returning[j][k-1];
        for (int o = 0; o < MODULES; o++) begin
          transit[j][o] <= transit[j][o] + (charge_vld[j] && charge_om[j*MODULES+o])
              - enter[j*MODULES+o];
          stored[j][o] <= stored[j][o] + enter[j*MODULES+o] - leave[j*MODULES+o];
        end
      end
    end
  end

  // A copy reaches its module's input link within ENTER_LAG cycles of the
  // module's last enable, and each output link takes one copy a cycle. The
  // return of a copy reaches the input module exactly RET_LAT cycles after
  // it left, or is lost. The module reports itself empty only in the cycle
  // after one with nothing stored, arriving or leaving.
  always_comb begin
    if (rst) assume (enter == '0 && leave == '0 && cm_empty == '0);
    for (int j = 0; j < CENTERS; j++) begin
      if (cm_empty[j]) assume (quiet_reg[j]);
      for (int o = 0; o < MODULES; o++) begin
        automatic int e = j * MODULES + o;
        if (enter[e]) assume (transit[j][o] != 0);
        if (leave[e]) assume (stored[j][o] != 0);
        if (lag[j] > ENTER_LAG) assume (transit[j][o] == 0);
        assume ((ret_vld[e] || ret_lost[e]) == returning[j][RET_LAT-1][o]);
      end
    end
  end

  // copies in each center-module location, and whether a return of the
  // module was lost since its last resynchronization
  logic [CENTERS-1:0][MODULES-1:0][BANK_LOCS-1:0][SHADOW_W-1:0] cells;
  logic [CENTERS-1:0] lost;
  logic [CENTERS-1:0] resync_late;
  logic [CENTERS-1:0] cleared;

  // the credit block clears its counts in the cycle after the request
  always_ff @(posedge clk) begin
    if (rst) begin
      cells <= '0;
      lost <= '0;
      resync_late <= '0;
      cleared <= '0;
    end else begin
      resync_late <= resync;
      cleared <= resync_late;
      for (int j = 0; j < CENTERS; j++) begin
        if (resync_late[j]) lost[j] <= 1'b0;
        else if (|ret_lost[j*MODULES+:MODULES]) lost[j] <= 1'b1;
        for (int o = 0; o < MODULES; o++) begin
          for (int l = 0; l < BANK_LOCS; l++) begin
            automatic int   e = j * MODULES + o;
            automatic logic sent = charge_vld[j] && charge_om[e] && charge_loc(j) == l;
            automatic logic back = (ret_vld[e] || ret_lost[e]) && ret_loc[e*LOC_W+:LOC_W] == l;
            cells[j][o][l] <= cells[j][o][l] + sent - back;
          end
        end
      end
    end
  end

  // The dispatcher charges a location only with room for one more cell, and
  // a return, delivered or lost, belongs to a copy in that location.
  always_comb begin
    if (rst) assume (charge_vld == '0 && ret_vld == '0 && ret_lost == '0);
    for (int j = 0; j < CENTERS; j++) begin
      if (charge_vld[j]) begin
        assume (charge_class[j*CLASS_W+:CLASS_W] < CLASSES && charge_port[j*IN_W+:IN_W] < MOD_PORTS);
        assume (charge_om[j*MODULES+:MODULES] != '0);
        if (!charge_mc[j]) assume ($countones(charge_om[j*MODULES+:MODULES]) == 1);
        for (int o = 0; o < MODULES; o++) begin
          if (charge_om[j*MODULES+o]) begin
            if (charge_mc[j]) begin
              assume (cred1_mc[(j*CLASSES+charge_class[j*CLASS_W+:CLASS_W])*MODULES+o]);
            end else begin
              assume (cred1_uc[(j*CLASSES+charge_class[j*CLASS_W+:CLASS_W])*PORTS
                  +o*MOD_PORTS+charge_port[j*IN_W+:IN_W]]);
            end
          end
        end
      end
      for (int o = 0; o < MODULES; o++) begin
        automatic int e = j * MODULES + o;
        automatic int l = ret_loc[e*LOC_W+:LOC_W];
        assume (!(ret_vld[e] && ret_lost[e]));
        if (ret_vld[e] || ret_lost[e]) assume (l < BANK_LOCS && cells[j][o][l] != 0);
      end
      if (charge_vld[j]) assume (lag[j] <= CHARGE_LAG);
    end
  end

  // At a resynchronization nothing of this input module is left in the
  // module, on its links or on the return network, and the module gets no
  // charge and sends no return in that cycle.
  logic [CENTERS-1:0] drained;
  for (genvar j = 0; j < CENTERS; j++) begin : g_drained
    assign drained[j] = transit[j] == '0 && stored[j] == '0 && returning[j] == '0
        && !charge_vld[j] && ret_vld[j*MODULES+:MODULES] == '0
        && ret_lost[j*MODULES+:MODULES] == '0;
    always_comb begin
      if (!rst && resync[j]) a_drained : assert (drained[j]);
      if (!rst && resync_late[j]) a_drained_late : assert (drained[j]);
      if (COUNTS && !rst) a_resync_late : assert (resync_late[j] == u_credit.resync_reg[j]);
      if (!rst) c_resync_lost : cover (resync[j] && lost[j]);
    end
  end

  // fence state against the model
  localparam int DRAIN = 1;
  localparam int FENCED = 2;
  localparam int REPAIR = 3;
  localparam int RESYNC = 4;
  localparam int DONE = 5;

  for (genvar j = 0; j < CENTERS; j++) begin : g_fence
    wire [2:0] state = u_fence.g_center[j].state_reg;
    wire [4:0] guard = u_fence.g_center[j].guard_reg;
    wire [3:0] settle = u_fence.g_center[j].settle_reg;
    logic [MODULES-1:0] copies_ok;
    for (genvar o = 0; o < MODULES; o++) begin : g_om
      logic [7:0] copies;
      always_comb begin
        copies = '0;
        for (int l = 0; l < BANK_LOCS; l++) copies += cells[j][o][l];
      end
      logic [7:0] in_return;
      always_comb begin
        in_return = '0;
        for (int k = 0; k < RET_LAT; k++) in_return += returning[j][k][o];
      end
      assign copies_ok[o] = copies == transit[j][o] + stored[j][o] + in_return;
    end

    logic empty;
    assign empty = transit[j] == '0 && stored[j] == '0 && returning[j] == '0;

    always_comb begin
      if (!rst) begin
        if (COUNTS) h_copies : assert (copies_ok == '1);
        h_state : assert (state <= DONE && guard <= GUARD && settle <= SETTLE);
        h_lag : assert (lag_reg[j] != 0);
        if (state == 0) h_service : assert (guard == 0 || lag_reg[j] >= guard + 2 || lag_reg[j] == LAG_MAX);
        if (quiet_reg[j]) h_quiet : assert (stored[j] == '0 && returning[j][0] == '0);
        if (state == DRAIN || state == REPAIR || state == RESYNC) begin
          h_drain_lag : assert (lag[j] >= guard + 2 || lag[j] == LAG_MAX);
        end
        if (state != RESYNC) h_settle_zero : assert (settle == 0);
        if (state == RESYNC) begin
          if (settle != 0) h_settle : assert (guard == GUARD && transit[j] == '0 && stored[j] == '0);
          if (settle >= RET_LAT) h_settle_returns : assert (returning[j] == '0);
        end
        if (state == FENCED || state == DONE) begin
          h_fenced_lag : assert (guard == GUARD && lag[j] >= GUARD + 2);
        end
        if (state == DONE) h_cleared : assert (empty);
      end
    end
  end

  // counts of every center module, their pool sums, and the summed pool of
  // every location over the center modules
  logic [CENTERS-1:0][MODULES-1:0][BANK_LOCS-1:0][USED_W-1:0] used;
  for (genvar j = 0; j < CENTERS; j++) begin : g_used_cm
    for (genvar o = 0; o < MODULES; o++) begin : g_used_om
      for (genvar l = 0; l < BANK_LOCS; l++) begin : g_used_loc
        assign used[j][o][l] = u_credit.g_cm[j].g_om[o].g_loc[l].used_reg;
      end
    end
  end

  function automatic int used_of(int j, int o, int l);
    return used[j][o][l];
  endfunction

  function automatic int held_of(int j, int o, int l);
    return used_of(j, o, l) > 1 ? used_of(j, o, l) - 1 : 0;
  endfunction

  // The load count of a module is left to the bounded dispatcher proof and
  // to the twin, because its sum over twelve location counts did not close
  // by induction. Only its clearing is proved here.
  for (genvar j = 0; j < CENTERS; j++) begin : g_cm
    always_comb begin
      if (COUNTS && !rst && cleared[j]) a_load_cleared : assert (load[j*16+:16] == '0 && load_zero[j]);
    end

    for (genvar o = 0; o < MODULES; o++) begin : g_om
      logic [7:0] pool;
      logic [7:0] class_pool[CLASSES];
      always_comb begin
        pool = '0;
        for (int p = 0; p < CLASSES; p++) class_pool[p] = '0;
        for (int l = 0; l < BANK_LOCS; l++) begin
          pool += held_of(j, o, l);
          class_pool[l%CLASSES] += held_of(j, o, l);
        end
      end

      logic class_ok;
      always_comb begin
        class_ok = 1'b1;
        for (int p = 0; p < CLASSES; p++) begin
          if (u_credit.g_cm[j].g_om[o].cls_reg[p*CLS_W+:CLS_W] != class_pool[p]) class_ok = 1'b0;
        end
      end

      always_comb begin
        if (COUNTS && !rst) begin
          a_pool : assert (u_credit.g_cm[j].g_om[o].pool_reg == pool);
          a_class_pool : assert (class_ok);
        end
      end

      for (genvar l = 0; l < BANK_LOCS; l++) begin : g_loc
        always_comb begin
          if (COUNTS && !rst) begin
            a_used_room : assert (used_of(j, o, l) <= CM_CLASS_SHARE + 1);
            a_used_lost : assert (used_of(j, o, l) >= cells[j][o][l]);
            if (!lost[j]) a_used : assert (used_of(j, o, l) == cells[j][o][l]);
            if (cleared[j]) a_used_cleared : assert (used_of(j, o, l) == 0);
          end
        end
      end
    end
  end

  for (genvar o = 0; o < MODULES; o++) begin : g_total
    for (genvar l = 0; l < BANK_LOCS; l++) begin : g_loc
      logic [7:0] held;
      always_comb begin
        held = '0;
        for (int j = 0; j < CENTERS; j++) held += held_of(j, o, l);
      end
      always_comb begin
        if (COUNTS && !rst) a_total : assert (u_credit.g_total[o].g_loc[l].total_reg == held);
      end
    end
  end

  // the unit's registered caps follow the cap inputs
  logic caps_ok;
  always_comb begin
    caps_ok = u_credit.loc_cap == (cm_loc_cap > CM_CLASS_SHARE ? CM_CLASS_SHARE : cm_loc_cap);
    for (int p = 0; p < CLASSES; p++) begin
      if (u_credit.class_cap[p*CAP_W+:CAP_W] != (cm_class_cap[p*9+:9] > CM_CLASS_SHARE ?
          CM_CLASS_SHARE : cm_class_cap[p*9+:9]))
        caps_ok = 1'b0;
    end
  end

  always_comb begin
    if (COUNTS && !rst) begin
      a_no_fault : assert (u_credit.fault == '0);
      h_caps : assert (caps_ok);
    end
  end

endmodule
