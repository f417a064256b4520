module flo_im_disp_inv #(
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
  localparam int ENTRIES = CENTERS * MODULES;
  localparam int CLS_W = $clog2(CM_CLASS_SHARE + 2);

  // copies per center-module location and per queue, from grants and returns
  int location_cells[CENTERS][MODULES][BANK_LOCS];
  int queue_cells[MOD_PORTS][QUEUES];
  int queue_cm[MOD_PORTS][QUEUES];
  logic second_cm;

  // pool use of every CM bank, the sum of max(0, k - 1) over its locations,
  // the same sum of every location over the center modules, and the copies
  // in each center module
  int pool[CENTERS][MODULES];
  int class_pool[CENTERS][MODULES][CLASSES];
  int held_sum[MODULES][BANK_LOCS];
  int cm_cells[CENTERS];

  // caps may be lowered at run time, so room is checked against the largest since reset
  logic [CAP_W-1:0] loc_cap_max;
  logic [CAP_W-1:0] class_cap_max[CLASSES];

  function automatic int location_of(int queue, int om);
    if (queue >= UC_QUEUES) return MOD_PORTS * CLASSES + queue % CLASSES;
    return ((queue / CLASSES) % MOD_PORTS) * CLASSES + queue % CLASSES;
  endfunction

  function automatic void add_copy(int j, int o, int l, int step);
    int count = location_cells[j][o][l];
    int updated = count + step;
    int shared = (updated > 1 ? updated - 1 : 0) - (count > 1 ? count - 1 : 0);
    location_cells[j][o][l] = updated;
    pool[j][o] += shared;
    class_pool[j][o][l%CLASSES] += shared;
    held_sum[o][l] += shared;
    cm_cells[j] += step;
  endfunction

  // The tables change in place, entry by entry, rather than being copied whole
  // every cycle. Assertions read sampled values, so they still see the tables
  // as they were before the clock edge.
  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (location_cells[j, o, l]) location_cells[j][o][l] = 0;
      foreach (queue_cells[a, q]) begin
        queue_cells[a][q] = 0;
        queue_cm[a][q] = 0;
      end
      foreach (pool[j, o]) pool[j][o] = 0;
      foreach (class_pool[j, o, p]) class_pool[j][o][p] = 0;
      foreach (held_sum[o, l]) held_sum[o][l] = 0;
      foreach (cm_cells[j]) cm_cells[j] = 0;
      second_cm <= 1'b0;
      loc_cap_max <= '0;
      foreach (class_cap_max[p]) class_cap_max[p] <= '0;
    end else begin
      automatic logic clash = 1'b0;

      // returns of this cycle
      for (int e = 0; e < ENTRIES; e++) begin
        if (flo_im_disp.ret_vld[e]) begin
          automatic logic [RET_CI_W-1:0] word = flo_im_disp.ret_payload[e*RET_CI_W+:RET_CI_W];
          automatic int j = e / MODULES;
          automatic int o = e % MODULES;
          automatic int a = word[RET_CI_SRC_IN_LSB+:3];
          automatic int cls = word[RET_CI_CLASS_LSB+:2];
          automatic int q = word[RET_CI_MC_BIT] ? UC_QUEUES + cls :
              word[RET_CI_DEST_LSB+:6] * CLASSES + cls;
          if (queue_cells[a][q] == 0 || queue_cm[a][q] != j) clash = 1'b1;
          queue_cells[a][q]--;
          add_copy(j, o, location_of(q, o), -1);
        end
      end

      // grants of this cycle
      for (int a = 0; a < MOD_PORTS; a++) begin
        if (flo_im_disp.take_vld[a]) begin
          automatic int q = flo_im_disp.take_queue[a*QUEUE_W+:QUEUE_W];
          automatic int j = flo_im_disp.take_link[a*CM_W+:CM_W];
          if (queue_cells[a][q] != 0 && queue_cm[a][q] != j) clash = 1'b1;
          queue_cm[a][q] = j;
          for (int o = 0; o < MODULES; o++) begin
            automatic logic to_om = (q >= UC_QUEUES) ?
                flo_im_disp.mc_omset[(a*CLASSES+q%CLASSES)*MODULES+o] :
                (q / CLASSES) / MOD_PORTS == o;
            if (to_om) begin
              queue_cells[a][q]++;
              add_copy(j, o, location_of(q, o), 1);
            end
          end
        end
      end

      // a resynchronization clears every count toward its module, the queue
      // counts on the request and the credit block's a cycle after it
      for (int j = 0; j < CENTERS; j++) begin
        if (flo_im_disp.u_credit.resync_reg[j]) begin
          for (int o = 0; o < MODULES; o++) begin
            for (int l = 0; l < BANK_LOCS; l++) begin
              if (location_cells[j][o][l] > 1) held_sum[o][l] -= location_cells[j][o][l] - 1;
              location_cells[j][o][l] = 0;
            end
            pool[j][o] = 0;
            for (int p = 0; p < CLASSES; p++) class_pool[j][o][p] = 0;
          end
          cm_cells[j] = 0;
        end
        if (flo_im_disp.resync[j]) begin
          foreach (queue_cells[a, q]) begin
            if (queue_cm[a][q] == j) queue_cells[a][q] = 0;
          end
        end
      end

      second_cm <= second_cm || clash;

      if (flo_im_disp.u_credit.loc_cap > loc_cap_max) loc_cap_max <= flo_im_disp.u_credit.loc_cap;
      foreach (class_cap_max[p]) begin
        if (flo_im_disp.u_credit.class_cap[p*CAP_W+:CAP_W] > class_cap_max[p])
          class_cap_max[p] <= flo_im_disp.u_credit.class_cap[p*CAP_W+:CAP_W];
      end
    end
  end

  // a queue has cells in one center module at most
  a_one_cm :
  assert property (@(posedge clk) disable iff (rst) !second_cm);

  // One assertion a bank or CM bank over a vector of per-entry matches keeps
  // the number of assertion threads small at full size. The vectors are
  // continuous assignments, so their sampled values are those of the clock edge.
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_bank
    logic [QUEUES-1:0] pin_ok;

    for (genvar q = 0; q < QUEUES; q++) begin : g_queue
      assign pin_ok[q] = flo_im_disp.u_queue.g_bank[a].g_queue[q].inflight_reg == queue_cells[a][q]
          && (queue_cells[a][q] == 0
          || flo_im_disp.u_queue.g_bank[a].g_queue[q].pin_reg == queue_cm[a][q]);
    end

    a_pin :
    assert property (@(posedge clk) disable iff (rst) &pin_ok)
    else $error("queue pins of bank %0d, mismatch map %h", a, ~$sampled(pin_ok));
  end

  // credits plus cells in flight or stored equal the capacity of every location
  for (genvar j = 0; j < CENTERS; j++) begin : g_cm
    for (genvar o = 0; o < MODULES; o++) begin : g_om
      logic [CLASSES-1:0] class_ok;
      logic [BANK_LOCS-1:0] location_ok;

      for (genvar p = 0; p < CLASSES; p++) begin : g_class
        assign class_ok[p] =
            flo_im_disp.u_credit.g_cm[j].g_om[o].cls_reg[p*CLS_W+:CLS_W] == class_pool[j][o][p]
            && (class_pool[j][o][p] <= flo_im_disp.u_credit.class_cap[p*CAP_W+:CAP_W]
            || class_pool[j][o][p] <= class_cap_max[p]);
      end

      for (genvar l = 0; l < BANK_LOCS; l++) begin : g_loc
        assign location_ok[l] =
            flo_im_disp.u_credit.g_cm[j].g_om[o].g_loc[l].used_reg == location_cells[j][o][l]
            && (location_cells[j][o][l] <= 1 + flo_im_disp.u_credit.loc_cap
            || location_cells[j][o][l] <= 1 + loc_cap_max);
      end

      a_pool :
      assert property (@(posedge clk) disable iff (rst)
          flo_im_disp.u_credit.g_cm[j].g_om[o].pool_reg == pool[j][o] && pool[j][o] <= CM_POOL);

      a_class_pool :
      assert property (@(posedge clk) disable iff (rst) &class_ok)
      else $error("class pools of CM %0d OM %0d, mismatch map %h", j, o, ~$sampled(class_ok));

      a_location :
      assert property (@(posedge clk) disable iff (rst) &location_ok)
      else $error("locations of CM %0d OM %0d, mismatch map %h", j, o, ~$sampled(location_ok));
    end
  end

  // registered caps follow the cap registers a cycle later, clamped to the share
  function automatic logic [CAP_W-1:0] clamp(logic [CAP_W-1:0] cap);
    return cap > CM_CLASS_SHARE ? CAP_W'(CM_CLASS_SHARE) : cap;
  endfunction

  a_loc_cap :
  assert property (@(posedge clk) disable iff (rst)
      flo_im_disp.u_credit.loc_cap == clamp($past(flo_im_disp.cm_loc_cap)));

  for (genvar p = 0; p < CLASSES; p++) begin : g_cap
    a_class_cap :
    assert property (@(posedge clk) disable iff (rst)
        flo_im_disp.u_credit.class_cap[p*CAP_W+:CAP_W]
        == clamp($past(flo_im_disp.cm_class_cap[p*CAP_W+:CAP_W])));
  end

  // copies of every center module, and the summed pool of every location
  // over the center modules, which a resynchronization must take back exactly
  for (genvar j = 0; j < CENTERS; j++) begin : g_load
    a_load :
    assert property (@(posedge clk) disable iff (rst)
        flo_im_disp.u_credit.g_cm[j].load_reg == cm_cells[j]);
  end

  for (genvar o = 0; o < MODULES; o++) begin : g_total
    logic [BANK_LOCS-1:0] total_ok;
    for (genvar l = 0; l < BANK_LOCS; l++) begin : g_loc
      assign total_ok[l] = flo_im_disp.u_credit.g_total[o].g_loc[l].total_reg == held_sum[o][l];
    end

    a_total :
    assert property (@(posedge clk) disable iff (rst) &total_ok)
    else $error("summed pools of OM %0d, mismatch map %h", o, ~$sampled(total_ok));
  end

  // pool cells that the grants now in stage d will take, one charge per CM
  int flight[MODULES][BANK_LOCS];
  logic [CAP_W-1:0] sum_cap;

  assign sum_cap = flo_im_disp.u_credit.loc_cap > loc_cap_max ? flo_im_disp.u_credit.loc_cap :
      loc_cap_max;

  always_comb begin
    foreach (flight[o, l]) flight[o][l] = 0;
    for (int a = 0; a < MOD_PORTS; a++) begin
      if (flo_im_disp.take_vld[a]) begin
        automatic int q = flo_im_disp.take_queue[a*QUEUE_W+:QUEUE_W];
        automatic int j = flo_im_disp.take_link[a*CM_W+:CM_W];
        for (int o = 0; o < MODULES; o++) begin
          automatic logic to_om = (q >= UC_QUEUES) ?
              flo_im_disp.mc_omset[(a*CLASSES+q%CLASSES)*MODULES+o] :
              (q / CLASSES) / MOD_PORTS == o;
          if (to_om && location_cells[j][o][location_of(q, o)] > 0)
            flight[o][location_of(q, o)]++;
        end
      end
    end
  end

  // the summed pool of a location stays within CM_LOC_CAP with the grants in flight
  // The same sum in the credit unit, with the charges of this cycle that add
  // a pool cell. Returns of the same cycle are not netted, so a grant may not
  // lean on a cell still in the CM.
  for (genvar o = 0; o < MODULES; o++) begin : g_sum
    logic [BANK_LOCS-1:0] sum_ok;
    logic [BANK_LOCS-1:0] charged_ok;
    for (genvar l = 0; l < BANK_LOCS; l++) begin : g_loc
      logic [CENTERS-1:0] adds;
      for (genvar j = 0; j < CENTERS; j++) begin : g_cm
        assign adds[j] = flo_im_disp.u_credit.g_cm[j].g_om[o].g_loc[l].inc
            && flo_im_disp.u_credit.g_cm[j].g_om[o].g_loc[l].used_reg != 0;
      end
      assign sum_ok[l] = held_sum[o][l] + flight[o][l] <= sum_cap;
      assign charged_ok[l] = int'(flo_im_disp.u_credit.g_total[o].g_loc[l].total_reg) + $countones(adds)
          <= int'(sum_cap);
    end

    a_location_sum :
    assert property (@(posedge clk) disable iff (rst) &sum_ok)
    else $error("summed pools of OM %0d past the cap, map %h", o, ~$sampled(sum_ok));

    a_summed_cap :
    assert property (@(posedge clk) disable iff (rst) &charged_ok)
    else $error("summed pool of OM %0d past CM_LOC_CAP with the grants in flight, map %h", o,
                ~$sampled(charged_ok));
  end

endmodule

bind flo_im_disp flo_im_disp_inv #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_im_disp_inv (
    .clk(clk),
    .rst(rst)
);
