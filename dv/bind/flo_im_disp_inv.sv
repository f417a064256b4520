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

  // caps may be lowered at run time, so room is checked against the largest since reset
  logic [CAP_W-1:0] loc_cap_max;
  logic [CAP_W-1:0] class_cap_max[CLASSES];

  function automatic int location_of(int queue, int om);
    if (queue >= UC_QUEUES) return MOD_PORTS * CLASSES + queue % CLASSES;
    return ((queue / CLASSES) % MOD_PORTS) * CLASSES + queue % CLASSES;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (location_cells[j, o, l]) location_cells[j][o][l] <= 0;
      foreach (queue_cells[a, q]) begin
        queue_cells[a][q] <= 0;
        queue_cm[a][q] <= 0;
      end
      second_cm <= 1'b0;
      loc_cap_max <= '0;
      foreach (class_cap_max[p]) class_cap_max[p] <= '0;
    end else begin
      automatic int cells[MOD_PORTS][QUEUES] = queue_cells;
      automatic int where[MOD_PORTS][QUEUES] = queue_cm;
      automatic int locations[CENTERS][MODULES][BANK_LOCS] = location_cells;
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
          if (cells[a][q] == 0 || where[a][q] != j) clash = 1'b1;
          cells[a][q]--;
          locations[j][o][location_of(q, o)]--;
        end
      end

      // grants of this cycle
      for (int a = 0; a < MOD_PORTS; a++) begin
        if (flo_im_disp.take_vld[a]) begin
          automatic int q = flo_im_disp.take_queue[a*QUEUE_W+:QUEUE_W];
          automatic int j = flo_im_disp.take_link[a*CM_W+:CM_W];
          if (cells[a][q] != 0 && where[a][q] != j) clash = 1'b1;
          where[a][q] = j;
          for (int o = 0; o < MODULES; o++) begin
            automatic logic to_om = (q >= UC_QUEUES) ?
                flo_im_disp.mc_omset[(a*CLASSES+q%CLASSES)*MODULES+o] :
                (q / CLASSES) / MOD_PORTS == o;
            if (to_om) begin
              cells[a][q]++;
              locations[j][o][location_of(q, o)]++;
            end
          end
        end
      end

      // a resynchronization clears every count toward its module
      for (int j = 0; j < CENTERS; j++) begin
        if (flo_im_disp.resync[j]) begin
          for (int o = 0; o < MODULES; o++) begin
            for (int l = 0; l < BANK_LOCS; l++) locations[j][o][l] = 0;
          end
          foreach (cells[a, q]) begin
            if (where[a][q] == j) cells[a][q] = 0;
          end
        end
      end

      queue_cells <= cells;
      queue_cm <= where;
      location_cells <= locations;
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

  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_bank
    for (genvar q = 0; q < QUEUES; q++) begin : g_queue
      a_pin :
      assert property (@(posedge clk) disable iff (rst)
          flo_im_disp.u_queue.g_bank[a].g_queue[q].inflight_reg == queue_cells[a][q]
          && (queue_cells[a][q] == 0
          || flo_im_disp.u_queue.g_bank[a].g_queue[q].pin_reg == queue_cm[a][q]));
    end
  end

  // credits plus cells in flight or stored equal the capacity of every location
  for (genvar j = 0; j < CENTERS; j++) begin : g_cm
    for (genvar o = 0; o < MODULES; o++) begin : g_om
      int pool;
      int class_pool[CLASSES];

      always_comb begin
        pool = 0;
        foreach (class_pool[p]) class_pool[p] = 0;
        for (int l = 0; l < BANK_LOCS; l++) begin
          if (location_cells[j][o][l] > 1) begin
            pool += location_cells[j][o][l] - 1;
            class_pool[l%CLASSES] += location_cells[j][o][l] - 1;
          end
        end
      end

      a_pool :
      assert property (@(posedge clk) disable iff (rst)
          flo_im_disp.u_credit.g_cm[j].g_om[o].pool_reg == pool && pool <= CM_POOL);

      for (genvar p = 0; p < CLASSES; p++) begin : g_class
        a_class_pool :
        assert property (@(posedge clk) disable iff (rst)
            flo_im_disp.u_credit.g_cm[j].g_om[o].cls_reg[p*CLS_W+:CLS_W] == class_pool[p]
            && (class_pool[p] <= flo_im_disp.u_credit.class_cap[p*CAP_W+:CAP_W]
            || class_pool[p] <= class_cap_max[p]));
      end

      for (genvar l = 0; l < BANK_LOCS; l++) begin : g_loc
        a_location :
        assert property (@(posedge clk) disable iff (rst)
            flo_im_disp.u_credit.g_cm[j].g_om[o].g_loc[l].used_reg == location_cells[j][o][l]
            && (location_cells[j][o][l] <= 1 + flo_im_disp.u_credit.loc_cap
            || location_cells[j][o][l] <= 1 + loc_cap_max));
      end
    end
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
