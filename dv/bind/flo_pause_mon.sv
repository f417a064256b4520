module flo_pause_mon
  import flo_tb_pkg::*;
#(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic                                                 clk,
    input logic                                                 rst,
    input logic [                  MOD_PORTS*MODULES*CLASSES-1:0] pause,
    input logic [MOD_PORTS*MODULES*MOD_PORTS*MODULES*CLASSES-1:0] avail_uc,
    input logic [                  MOD_PORTS*MODULES*CLASSES-1:0] avail_pool
);

  `include "flo_defs.vh"

  localparam int LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam int OM_LOCS = MOD_PORTS * CLASSES;
  localparam int FLOWS = PORTS * PORTS * CLASSES;
  localparam int SAMPLE = 8;
  localparam int SHOWN = 6;

  // what a waiting flow waits on
  typedef enum int {
    IM_SHARE,
    IM_LOCATION,
    CM_SHARE,
    CM_LOCATION,
    IM_LINK,
    OM_BANK,
    CM_LINK,
    OM_OR_EGRESS,
    CAUSES
  } cause_t;

  string cause_name[CAUSES] = '{
      "im_class_share",
      "im_location",
      "cm_class_share",
      "cm_location",
      "im_link",
      "om_bank",
      "cm_link",
      "om_or_egress"
  };

  string test_name;
  bit enabled;
  bit active;
  bit active_q;
  bit sample_now;
  bit sample_q;
  int run;
  int now;

  initial begin
    test_name = "";
    void'($value$plusargs("test=%s", test_name));
    enabled = $test$plusargs("pause_mon") || test_name == "pause_flows"
        || test_name == "pause_isolation" || test_name == "pause_parked"
        || test_name == "pause_in_turn" || test_name == "pause_spread"
        || test_name == "im_cap_pause";
    if ($test$plusargs("no_pause_mon")) enabled = 1'b0;
    run = 0;
  end

  always_comb begin
    active = enabled && !rst && flo_tb.window_high > flo_tb.window_low
        && flo_tb.cycle >= flo_tb.window_low && flo_tb.cycle < flo_tb.window_high;
  end

  always @(posedge clk) begin
    now <= rst ? 0 : now + 1;
    sample_now <= active && (now % SAMPLE == 0);
    sample_q <= sample_now;
    active_q <= active;
  end

  // state copied at each sample
  int im_count[PORTS][QUEUES];
  int im_class_used[PORTS][CLASSES];
  bit im_moving[PORTS][QUEUES];
  int last_release[PORTS][QUEUES];
  logic [MOD_PORTS*QUEUES-1:0] q_nonempty[MODULES];
  logic [MOD_PORTS*QUEUES-1:0] q_free[MODULES];
  logic [MOD_PORTS*QUEUES*CENTERS-1:0] q_pin[MODULES];
  logic [CENTERS*CLASSES*PORTS-1:0] cred1_uc[MODULES];
  int cm_class_used[MODULES][CENTERS][MODULES][CLASSES];
  int cm_total[MODULES][MODULES][LOCS];
  int cm_used[MODULES][CENTERS][MODULES][LOCS];
  logic [MODULES*LOCS-1:0] cm_nonempty[CENTERS][MODULES];
  logic [OM_LOCS-1:0] om_room[CENTERS][MODULES];
  int om_count[CENTERS][MODULES][OM_LOCS];
  int om_class_used[CENTERS][MODULES][OM_LOCS];

  // input module banks and dispatchers
  genvar b;
  genvar a;
  genvar j;
  genvar o;
  genvar l;
  generate
    for (b = 0; b < MODULES; b = b + 1) begin : g_im
      for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_bank
        always @(posedge clk) begin
          if (sample_now) begin
            for (int q = 0; q < QUEUES; q++) begin
              im_count[b*MOD_PORTS+a][q] <= flo_top.g_im[b].u_im_buf.g_bank[a].adm.count_reg[q];
              im_moving[b*MOD_PORTS+a][q] <= now - last_release[b*MOD_PORTS+a][q] < 32;
            end
            for (int p = 0; p < CLASSES; p++)
              im_class_used[b*MOD_PORTS+a][p] <=
                  flo_top.g_im[b].u_im_buf.g_bank[a].adm.class_used_reg[p];
          end
        end

        // a location that released nothing for 32 cycles counts as parked
        always @(posedge clk) begin
          if (enabled && rst) for (int q = 0; q < QUEUES; q++) last_release[b*MOD_PORTS+a][q] <= -64;
          else if (enabled && flo_top.g_im[b].u_im_buf.rel_vld[a])
            last_release[b*MOD_PORTS+a][flo_top.g_im[b].u_im_buf.rel_queue[a*QUEUE_W+:QUEUE_W]] <= now;
        end
      end

      always @(posedge clk) begin
        if (sample_now) begin
          q_nonempty[b] <= flo_top.g_im[b].u_im_disp.q_nonempty;
          q_free[b] <= flo_top.g_im[b].u_im_disp.q_free;
          q_pin[b] <= flo_top.g_im[b].u_im_disp.q_pin;
          cred1_uc[b] <= flo_top.g_im[b].u_im_disp.cred1_uc;
        end
      end

      for (j = 0; j < CENTERS; j = j + 1) begin : g_cm
        for (o = 0; o < MODULES; o = o + 1) begin : g_om
          localparam int WIDTH = $clog2(CM_CLASS_SHARE + 2);
          always @(posedge clk) begin
            if (sample_now)
              for (int p = 0; p < CLASSES; p++)
                cm_class_used[b][j][o][p] <=
                    flo_top.g_im[b].u_im_disp.u_credit.g_cm[j].g_om[o].cls_reg[p*WIDTH+:WIDTH];
          end
        end
      end

      for (o = 0; o < MODULES; o = o + 1) begin : g_total
        for (l = 0; l < LOCS; l = l + 1) begin : g_loc
          always @(posedge clk)
            if (sample_now)
              cm_total[b][o][l] <= flo_top.g_im[b].u_im_disp.u_credit.g_total[o].g_loc[l].total_reg;
        end
      end

      // The CM location counts are kept here from the dispatcher's charges
      // and returns, because the credit unit holds them in generate blocks
      // too many to copy. No fence runs in these tests, so no resync.
      always @(posedge clk) begin
        if (enabled && rst) begin
          for (int k = 0; k < CENTERS; k++)
            for (int m = 0; m < MODULES; m++) for (int x = 0; x < LOCS; x++) cm_used[b][k][m][x] = 0;
        end else if (enabled) begin
          for (int k = 0; k < CENTERS; k++) begin
            for (int m = 0; m < MODULES; m++) begin
              if (flo_top.g_im[b].u_im_disp.charge_vld[k]
                  && flo_top.g_im[b].u_im_disp.charge_om[k*MODULES+m]) begin
                automatic int x = flo_top.g_im[b].u_im_disp.charge_mc[k] ? MOD_PORTS * CLASSES
                    + flo_top.g_im[b].u_im_disp.charge_class[k*CLASS_W+:CLASS_W] :
                    flo_top.g_im[b].u_im_disp.charge_port[k*IN_W+:IN_W] * CLASSES
                    + flo_top.g_im[b].u_im_disp.charge_class[k*CLASS_W+:CLASS_W];
                cm_used[b][k][m][x]++;
              end
              if (flo_top.g_im[b].u_im_disp.ret_vld[k*MODULES+m]) begin
                automatic
                logic [RET_CI_W-1:0]
                word = flo_top.g_im[b].u_im_disp.ret_payload[(k*MODULES+m)*RET_CI_W+:RET_CI_W];
                automatic int p = word[RET_CI_CLASS_LSB+:CLASS_W];
                automatic int x = word[RET_CI_MC_BIT] ? MOD_PORTS * CLASSES + p :
                    (word[RET_CI_DEST_LSB+:RET_CI_MC_BIT] - m * MOD_PORTS) * CLASSES + p;
                if (cm_used[b][k][m][x] > 0) cm_used[b][k][m][x]--;
              end
            end
          end
        end
      end
    end
  endgenerate

  // center module schedulers, which hold the counts of the OM locations
  localparam int OM_COUNT_W = $clog2(OM_CLASS_SHARE + 2);
  localparam int OM_CLASS_W = $clog2(OM_CLASS_SHARE + 1);

  generate
    for (j = 0; j < CENTERS; j = j + 1) begin : g_center
      for (o = 0; o < MODULES; o = o + 1) begin : g_out
        always @(posedge clk) begin
          if (sample_now) begin
            cm_nonempty[j][o] <= flo_top.g_cm[j].u_cm.g_out[o].u_sched.nonempty;
            om_room[j][o] <= flo_top.g_cm[j].u_cm.g_out[o].u_sched.uc_room_reg;
            for (int x = 0; x < OM_LOCS; x++) begin
              om_count[j][o][x] <=
                  flo_top.g_cm[j].u_cm.g_out[o].u_sched.uc_count_reg[x*OM_COUNT_W+:OM_COUNT_W];
              om_class_used[j][o][x] <=
                  flo_top.g_cm[j].u_cm.g_out[o].u_sched.class_used_reg[x*OM_CLASS_W+:OM_CLASS_W];
            end
          end
        end
      end
    end
  endgenerate

  // pool cells held by parked locations, largest sample of the window per bank and class
  int im_parked_max[PORTS][CLASSES];
  int im_parked_use[PORTS][CLASSES];
  int cm_parked_max[MODULES][CENTERS][MODULES][CLASSES];
  int cm_parked_use[MODULES][CENTERS][MODULES][CLASSES];
  int cm_total_max[MODULES][MODULES][CLASSES];
  int om_parked_max[CENTERS][PORTS][CLASSES];
  int om_parked_use[CENTERS][PORTS][CLASSES];

  // waits per flow and run, in samples
  int waits[2][FLOWS][CAUSES];
  int owed_up[2][FLOWS];
  int owed_in[2][FLOWS];
  longint pair_owed[2][PORTS*CLASSES];
  bit paused_seen[PORTS*CLASSES];

  function automatic void clear_window();
    int r = run > 1 ? 1 : run;
    foreach (im_parked_max[s, p]) begin
      im_parked_max[s][p] = 0;
      im_parked_use[s][p] = 0;
    end
    foreach (cm_parked_max[x, k, m, p]) begin
      cm_parked_max[x][k][m][p] = 0;
      cm_parked_use[x][k][m][p] = 0;
    end
    foreach (cm_total_max[x, m, p]) cm_total_max[x][m][p] = 0;
    foreach (om_parked_max[k, d, p]) begin
      om_parked_max[k][d][p] = 0;
      om_parked_use[k][d][p] = 0;
    end
    for (int f = 0; f < FLOWS; f++) for (int c = 0; c < CAUSES; c++) waits[r][f][c] = 0;
    foreach (paused_seen[i]) paused_seen[i] = 1'b0;
  endfunction

  always @(posedge clk) if (active && !active_q) clear_window();

  function automatic int pool_of(int count);
    return count > 1 ? count - 1 : 0;
  endfunction

  // parked cells of one sample
  function automatic void sample_parked();
    for (int i = 0; i < PORTS * CLASSES; i++) if (pause[i]) paused_seen[i] = 1'b1;
    for (int s = 0; s < PORTS; s++) begin
      for (int p = 0; p < CLASSES; p++) begin
        int held = 0;
        for (int d = 0; d < PORTS; d++)
          if (pause[d*CLASSES+p]) held += pool_of(im_count[s][d*CLASSES+p]);
        if (!im_moving[s][UC_QUEUES+p]) held += pool_of(im_count[s][UC_QUEUES+p]);
        if (held > im_parked_max[s][p]) begin
          im_parked_max[s][p] = held;
          im_parked_use[s][p] = im_class_used[s][p];
        end
      end
    end
    for (int x = 0; x < MODULES; x++) begin
      for (int m = 0; m < MODULES; m++) begin
        for (int p = 0; p < CLASSES; p++) begin
          int total = 0;
          for (int t = 0; t < MOD_PORTS; t++)
            if (pause[(m*MOD_PORTS+t)*CLASSES+p]) total += cm_total[x][m][t*CLASSES+p];
          if (total > cm_total_max[x][m][p]) cm_total_max[x][m][p] = total;
          for (int k = 0; k < CENTERS; k++) begin
            int held = 0;
            for (int t = 0; t < MOD_PORTS; t++)
              if (pause[(m*MOD_PORTS+t)*CLASSES+p]) held += pool_of(cm_used[x][k][m][t*CLASSES+p]);
            if (held > cm_parked_max[x][k][m][p]) begin
              cm_parked_max[x][k][m][p] = held;
              cm_parked_use[x][k][m][p] = cm_class_used[x][k][m][p];
            end
          end
        end
      end
    end
    for (int k = 0; k < CENTERS; k++) begin
      for (int d = 0; d < PORTS; d++) begin
        for (int p = 0; p < CLASSES; p++) begin
          int x = (d % MOD_PORTS) * CLASSES + p;
          if (pause[d*CLASSES+p]) begin
            int held = pool_of(om_count[k][d/MOD_PORTS][x]);
            if (held > om_parked_max[k][d][p]) begin
              om_parked_max[k][d][p] = held;
              om_parked_use[k][d][p] = om_class_used[k][d/MOD_PORTS][x];
            end
          end
        end
      end
    end
  endfunction

  // The flow's cells may wait in several stages at once, so each stage that
  // holds one counts a sample.
  // Flows are found by a scan of every flow once in SCAN samples, to keep the
  // cost of a full-size run down.
  localparam int SCAN = 16;
  bit known[FLOWS];
  int flow_list[$];
  int samples;

  function automatic void sample_waits();
    int r = run > 1 ? 1 : run;
    if (samples % SCAN == 0)
      for (int f = 0; f < FLOWS; f++)
      if (!known[f] && flo_model_count(COUNT_FLOW_UPSTREAM, f) + flo_model_count(
              COUNT_FLOW_INSIDE, f
          ) > 0) begin
        known[f] = 1'b1;
        flow_list.push_back(f);
      end
    samples++;
    foreach (flow_list[n]) begin
      int f = flow_list[n];
      int s = f / (PORTS * CLASSES);
      int d = (f / CLASSES) % PORTS;
      int p = f % CLASSES;
      int x = s / MOD_PORTS;
      int i = (s % MOD_PORTS) * QUEUES + d * CLASSES + p;
      int m = d / MOD_PORTS;
      int t = (d % MOD_PORTS) * CLASSES + p;
      longint up;
      longint stored;
      int in_cm = 0;
      if (pause[d*CLASSES+p]) continue;
      up = flo_model_count(COUNT_FLOW_UPSTREAM, f);
      stored = flo_model_count(COUNT_FLOW_INSIDE, f);
      if (up == 0 && stored == 0) continue;

      // upstream, held back by the availability bit
      if (up > 0 && !avail_uc[s*PORTS*CLASSES+d*CLASSES+p])
        waits[r][f][avail_pool[s*CLASSES+p] ? IM_LOCATION : IM_SHARE]++;

      // in the IM bank, waiting for credit or for a link
      if (q_nonempty[x][i]) begin
        bit credit = 1'b0;
        bit share = 1'b0;
        for (int k = 0; k < CENTERS; k++) begin
          if (q_free[x][i] || q_pin[x][i*CENTERS+k]) begin
            if (cred1_uc[x][(k*CLASSES+p)*PORTS+d]) credit = 1'b1;
            else if (cm_class_used[x][k][m][p] >= CM_CLASS_SHARE) share = 1'b1;
          end
        end
        if (credit) waits[r][f][IM_LINK]++;
        else waits[r][f][share ? CM_SHARE : CM_LOCATION]++;
      end

      // in a center module, waiting for OM room or for its output link
      for (int k = 0; k < CENTERS; k++) begin
        if (cm_nonempty[k][m][x*LOCS+t]) begin
          in_cm += cm_used[x][k][m][t];
          waits[r][f][om_room[k][m][t] ? CM_LINK : OM_BANK]++;
        end
      end

      // what is left is in the OM or at the egress
      if (stored > im_count[s][d*CLASSES+p] + in_cm) waits[r][f][OM_OR_EGRESS]++;
    end
  endfunction

  always @(posedge clk) begin
    if (sample_q && active) begin
      if (|pause) sample_parked();
      sample_waits();
    end
  end

  // reports at the end of each window
  function automatic string parked_line();
    string line = "";
    int shown = 0;
    line = "IM (input.class max/class use):";
    foreach (im_parked_max[s, p])
    if (im_parked_max[s][p] > 0) begin
      line = {line, $sformatf(" %0d.%0d %0d/%0d", s, p, im_parked_max[s][p], im_parked_use[s][p])};
    end
    line = {line, "\npause_mon: CM (cm.im.om.class max/class use):"};
    foreach (cm_parked_max[x, k, m, p])
    if (cm_parked_max[x][k][m][p] > 0) begin
      line = {
        line,
        $sformatf(
            " %0d.%0d.%0d.%0d %0d/%0d", k, x, m, p, cm_parked_max[x][k][m][p], cm_parked_use[x][k][m][p]
        )
      };
    end
    line = {line, "\npause_mon: CM summed over center modules (im.om.class max):"};
    foreach (cm_total_max[x, m, p])
    if (cm_total_max[x][m][p] > 0)
      line = {line, $sformatf(" %0d.%0d.%0d %0d", x, m, p, cm_total_max[x][m][p])};
    line = {line, "\npause_mon: OM (cm.port.class max/class use):"};
    foreach (om_parked_max[k, d, p])
    if (om_parked_max[k][d][p] > 0)
      line = {
        line, $sformatf(" %0d.%0d.%0d %0d/%0d", k, d, p, om_parked_max[k][d][p], om_parked_use[k][d][p])
      };
    return line;
  endfunction

  function automatic string wait_line(int r, int f);
    string line = "";
    for (int c = 0; c < CAUSES; c++)
    if (waits[r][f][c] > 0) line = {line, $sformatf(" %s=%0d", cause_name[c], waits[r][f][c])};
    return line == "" ? " none" : line;
  endfunction

  function automatic void report_flows();
    int top[$];
    longint change[$];
    for (int f = 0; f < FLOWS; f++) begin
      longint base = flo_model_count(COUNT_FLOW_BASELINE, f);
      longint got = flo_model_count(COUNT_FLOW_DELIVERED, f);
      longint diff = got > base ? got - base : base - got;
      if (base < 100 || paused_seen[(f/CLASSES)%PORTS*CLASSES+f%CLASSES]) continue;
      // keep the SHOWN largest changes in relative terms, largest first
      for (int k = 0; k <= top.size(); k++) begin
        if (k == top.size() || diff * 1000000 / base > change[k]) begin
          top.insert(k, f);
          change.insert(k, diff * 1000000 / base);
          break;
        end
      end
      if (top.size() > SHOWN) begin
        void'(top.pop_back());
        void'(change.pop_back());
      end
    end
    foreach (top[k]) begin
      int f = top[k];
      $display(
          "pause_mon: flow %0d>%0d.%0d delivered %0d against %0d (%.3f%%), owed at the window end %0d upstream + %0d inside against %0d + %0d",
          f / (PORTS * CLASSES), (f / CLASSES) % PORTS, f % CLASSES, flo_model_count(
          COUNT_FLOW_DELIVERED, f), flo_model_count(COUNT_FLOW_BASELINE, f), real'(change[k]) / 1e4,
          owed_up[1][f], owed_in[1][f], owed_up[0][f], owed_in[0][f]);
      $display("pause_mon: flow %0d>%0d.%0d waits without pause:%s", f / (PORTS * CLASSES),
               (f / CLASSES) % PORTS, f % CLASSES, wait_line(0, f));
      $display("pause_mon: flow %0d>%0d.%0d waits with pause:%s", f / (PORTS * CLASSES),
               (f / CLASSES) % PORTS, f % CLASSES, wait_line(1, f));
    end
  endfunction

  function automatic void report_pairs();
    int worst = -1;
    longint worst_change = -1;
    for (int i = 0; i < PORTS * CLASSES; i++) begin
      longint base = flo_model_count(COUNT_BASELINE_PAIR, i);
      longint got = flo_model_count(COUNT_DELIVERED_PAIR, i);
      longint diff = got > base ? got - base : base - got;
      if (base == 0 || paused_seen[i]) continue;
      if (diff * 1000000 / base > worst_change) begin
        worst = i;
        worst_change = diff * 1000000 / base;
      end
    end
    if (worst >= 0)
      $display(
          "pause_mon: worst pair %0d.%0d delivered %0d against %0d, owed at the window end %0d against %0d",
          worst / CLASSES, worst % CLASSES, flo_model_count(COUNT_DELIVERED_PAIR, worst),
          flo_model_count(COUNT_BASELINE_PAIR, worst), pair_owed[1][worst], pair_owed[0][worst]);
  endfunction

  always @(posedge clk) begin
    if (active_q && !active) begin
      automatic int r = run > 1 ? 1 : run;
      for (int f = 0; f < FLOWS; f++) begin
        owed_up[r][f] = flo_model_count(COUNT_FLOW_UPSTREAM, f);
        owed_in[r][f] = flo_model_count(COUNT_FLOW_INSIDE, f);
      end
      for (int i = 0; i < PORTS * CLASSES; i++) begin
        pair_owed[r][i] = flo_model_count(COUNT_OWED_PAIR, i);
        for (int s = 0; s < PORTS; s++)
          pair_owed[r][i] += flo_model_count(COUNT_FLOW_UPSTREAM, s * PORTS * CLASSES + i);
      end
      $display("pause_mon: run %0d, pool cells held by parked locations, most in one sample of %0d cycles", r, SAMPLE);
      $display("pause_mon: %s", parked_line());
      if (r == 1) begin
        report_flows();
        report_pairs();
      end
      run <= run + 1;
    end
  end

endmodule

bind flo_top flo_pause_mon #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_pause_mon (
    .clk       (clk),
    .rst       (rst),
    .pause     (pause),
    .avail_uc  (avail_uc),
    .avail_pool(avail_pool)
);
