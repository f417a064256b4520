module flo_im_disp_room #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic clk,
    input logic rst
);

  `include "flo_defs.vh"

  localparam int BANK_LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam int SLICE_W = $clog2(PORTS + 1);
  localparam int CLS_W = $clog2(CM_CLASS_SHARE + 2);
  localparam int USED_W = $clog2(CM_CLASS_SHARE + 2);
  localparam int COUNT_W = $clog2(IM_CLASS_SHARE + 3);
  localparam int INFLIGHT_W = $clog2(MODULES * (CM_CLASS_SHARE + 2) + 1);

  // counts of the credit and queue units
  logic [USED_W-1:0] used[CENTERS][MODULES][BANK_LOCS];
  int pool_used[CENTERS][MODULES];
  logic [CLS_W-1:0] class_used[CENTERS][MODULES][CLASSES];
  logic [COUNT_W-1:0] queue_count[MOD_PORTS][QUEUES];
  logic [INFLIGHT_W-1:0] queue_inflight[MOD_PORTS][QUEUES];
  logic [CM_W-1:0] queue_pin[MOD_PORTS][QUEUES];

  for (genvar j = 0; j < CENTERS; j++) begin : g_cm
    for (genvar o = 0; o < MODULES; o++) begin : g_om
      assign pool_used[j][o] = int'(flo_im_disp.u_credit.g_cm[j].g_om[o].pool_reg);
      for (genvar p = 0; p < CLASSES; p++) begin : g_class
        assign class_used[j][o][p] = flo_im_disp.u_credit.g_cm[j].g_om[o].cls_reg[p*CLS_W+:CLS_W];
      end
      for (genvar l = 0; l < BANK_LOCS; l++) begin : g_loc
        assign used[j][o][l] = flo_im_disp.u_credit.g_cm[j].g_om[o].g_loc[l].used_reg;
      end
    end
  end

  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_bank
    for (genvar q = 0; q < QUEUES; q++) begin : g_queue
      assign queue_count[a][q] = flo_im_disp.u_queue.g_bank[a].g_queue[q].count_reg;
      assign queue_inflight[a][q] = flo_im_disp.u_queue.g_bank[a].g_queue[q].inflight_reg;
      assign queue_pin[a][q] = flo_im_disp.u_queue.g_bank[a].g_queue[q].pin_reg;
    end
  end

  // caps may be lowered at run time, so room is judged by the largest since reset
  logic [CAP_W-1:0] loc_cap_max;
  logic [CAP_W-1:0] class_cap_max[CLASSES];

  always_ff @(posedge clk) begin
    if (rst) begin
      loc_cap_max <= '0;
      foreach (class_cap_max[p]) class_cap_max[p] <= '0;
    end else begin
      if (flo_im_disp.u_credit.loc_cap > loc_cap_max) loc_cap_max <= flo_im_disp.u_credit.loc_cap;
      foreach (class_cap_max[p]) begin
        if (flo_im_disp.u_credit.class_cap[p*CAP_W+:CAP_W] > class_cap_max[p])
          class_cap_max[p] <= flo_im_disp.u_credit.class_cap[p*CAP_W+:CAP_W];
      end
    end
  end

  function automatic int cap_of(logic [CAP_W-1:0] now, logic [CAP_W-1:0] seen);
    return now > seen ? int'(now) : int'(seen);
  endfunction

  function automatic int queue_at(int idx, int cls);
    return idx == PORTS ? UC_QUEUES + cls : idx * CLASSES + cls;
  endfunction

  function automatic int location_at(int idx, int cls);
    return idx == PORTS ? MOD_PORTS * CLASSES + cls : (idx % MOD_PORTS) * CLASSES + cls;
  endfunction

  function automatic logic [MODULES-1:0] modules_at(int a, int idx, int cls);
    if (idx == PORTS) return flo_im_disp.mc_omset[(a*CLASSES+cls)*MODULES+:MODULES];
    return MODULES'(1) << (idx / MOD_PORTS);
  endfunction

  // room for one or two more cells in every CM bank location a cell goes to,
  // without the summed cap of a location over the center modules
  function automatic logic cell_room(int j, int idx, int cls, logic [MODULES-1:0] oms, int cells);
    int loc_cap = cap_of(flo_im_disp.u_credit.loc_cap, loc_cap_max);
    int class_cap = cap_of(flo_im_disp.u_credit.class_cap[cls*CAP_W+:CAP_W], class_cap_max[cls]);
    int l = location_at(idx, cls);
    logic ok = 1'b1;
    for (int o = 0; o < MODULES; o++) begin
      if (oms[o] && !(cells == 1 && used[j][o][l] == 0) && !(used[j][o][l] + cells - 1 <= loc_cap
          && pool_used[j][o] + cells - 1 < CM_POOL && class_used[j][o][cls] + cells - 1 < class_cap))
        ok = 1'b0;
    end
    return ok;
  endfunction

  wire read_phase = flo_im_disp.phase_reg == PHASE_READ;

  // Stage b, in the read cycle after stage a read the room flags. The grant
  // of the slot before is charged in this cycle, which the candidates that
  // hold room for two cells or the multicast cell after the head allow for.
  logic [MOD_PORTS-1:0] cand_ok;

  always_comb begin
    for (int a = 0; a < MOD_PORTS; a++) begin
      cand_ok[a] = 1'b1;
      for (int p = 0; p < CLASSES; p++) begin
        automatic int ap = a * CLASSES + p;
        automatic int free_idx = flo_im_disp.free_idx[ap*SLICE_W+:SLICE_W];
        automatic logic [MODULES-1:0] free_oms = flo_im_disp.free_oms[ap*MODULES+:MODULES];
        automatic logic [MODULES-1:0] head_oms = flo_im_disp.mc_omset[ap*MODULES+:MODULES];
        automatic logic [MODULES-1:0] after_oms = flo_im_disp.after_oms[ap*MODULES+:MODULES];
        if (after_oms != flo_im_disp.mc_after[ap*MODULES+:MODULES]) cand_ok[a] = 1'b0;
        if (flo_im_disp.free_vld[ap]) begin
          if (free_idx > PORTS || queue_count[a][queue_at(free_idx, p)] == 0
              || queue_inflight[a][queue_at(free_idx, p)] != 0
              || free_oms != modules_at(a, free_idx, p))
            cand_ok[a] = 1'b0;
        end
        for (int j = 0; j < CENTERS; j++) begin
          automatic int apj = ap * CENTERS + j;
          automatic int pin_idx = flo_im_disp.pin_idx[apj*SLICE_W+:SLICE_W];
          automatic logic [MODULES-1:0] pin_oms = flo_im_disp.pin_oms[apj*MODULES+:MODULES];
          if (flo_im_disp.pin_vld[apj]) begin
            if (pin_idx > PORTS || queue_count[a][queue_at(pin_idx, p)] == 0
                || queue_pin[a][queue_at(pin_idx, p)] != j
                || pin_oms != modules_at(a, pin_idx, p) || !cell_room(j, pin_idx, p, pin_oms, 1)
                || (flo_im_disp.pin_cred2[apj] && !cell_room(j, pin_idx, p, pin_oms, 2)))
              cand_ok[a] = 1'b0;
          end
          if (flo_im_disp.free_vld[ap] && free_idx <= PORTS) begin
            if ((flo_im_disp.free_req[apj] && !cell_room(j, free_idx, p, free_oms, 1))
                || (flo_im_disp.free_cred2[apj] && !cell_room(j, free_idx, p, free_oms, 2)))
              cand_ok[a] = 1'b0;
          end
          if (flo_im_disp.after_room[apj] && !(cell_room(j, PORTS, p, after_oms & head_oms, 2)
              && cell_room(j, PORTS, p, after_oms & ~head_oms, 1)))
            cand_ok[a] = 1'b0;
        end
      end
    end
  end

  a_cand_room :
  assert property (@(posedge clk) disable iff (rst) read_phase |-> &cand_ok)
  else $error("candidates without room, bank map %h", ~$sampled(cand_ok));

  // the grant of stage c in the write cycle, and the same grant charged in
  // the read cycle after
  logic [MOD_PORTS-1:0] take_ok;
  logic links_ok;
  logic [MOD_PORTS-1:0] take_vld;
  logic [MOD_PORTS-1:0][CM_W-1:0] take_link;
  logic [MOD_PORTS-1:0] pick_vld;
  logic [MOD_PORTS-1:0][CM_W-1:0] pick_link;
  logic [MOD_PORTS-1:0][CLASS_W-1:0] pick_class;
  logic [MOD_PORTS-1:0][SLICE_W-1:0] pick_idx;
  logic [MOD_PORTS-1:0][MODULES-1:0] pick_oms;

  for (genvar b = 0; b < MOD_PORTS; b++) begin : g_pick
    assign pick_vld[b] = flo_im_disp.u_match.g_pick[b].vld;
    assign pick_link[b] = flo_im_disp.u_match.g_pick[b].link;
    assign pick_class[b] = flo_im_disp.u_match.g_pick[b].cls;
    assign pick_idx[b] = flo_im_disp.u_match.g_pick[b].idx;
    assign pick_oms[b] = flo_im_disp.u_match.g_pick[b].oms;
  end


  always_comb begin
    links_ok = 1'b1;
    for (int b = 0; b < MOD_PORTS; b++) begin
      automatic logic vld;
      automatic int link;
      automatic int cls;
      automatic int idx;
      automatic logic [MODULES-1:0] oms;
      automatic int queue;
      if (read_phase) begin
        vld = flo_im_disp.c_vld[b];
        link = flo_im_disp.c_link[b*CM_W+:CM_W];
        cls = flo_im_disp.c_class[b*CLASS_W+:CLASS_W];
        idx = flo_im_disp.c_idx[b*SLICE_W+:SLICE_W];
        oms = flo_im_disp.c_oms[b*MODULES+:MODULES];
      end else begin
        vld = pick_vld[b];
        link = pick_link[b];
        cls = pick_class[b];
        idx = pick_idx[b];
        oms = pick_oms[b];
      end
      queue = queue_at(idx, cls);
      take_ok[b] = !vld || (idx <= PORTS && queue_count[b][queue] != 0
          && (queue_inflight[b][queue] == 0 || queue_pin[b][queue] == link)
          && oms == modules_at(b, idx, cls) && cell_room(link, idx, cls, oms, 1));
      for (int c = 0; c < b; c++) begin
        if (vld && take_vld[c] && link == take_link[c]) links_ok = 1'b0;
      end
      take_vld[b] = vld;
      take_link[b] = link;
    end
  end

  a_take_room :
  assert property (@(posedge clk) disable iff (rst) &take_ok && links_ok)
  else $error("grants without room, bank map %h", ~$sampled(take_ok));

endmodule

bind flo_im_disp flo_im_disp_room #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_im_disp_room (
    .clk(clk),
    .rst(rst)
);
