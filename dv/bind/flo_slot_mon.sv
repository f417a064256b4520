module flo_slot_mon #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic               clk,
    input logic               rst,
    input logic [CENTERS-1:0] fence_req,
    input logic [CENTERS-1:0] cm_enable
);

  `include "flo_defs.vh"

  localparam int LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam int OM_LOCS = MOD_PORTS * CLASSES;
  localparam int SLICE_W = $clog2(PORTS + 1);

  // causes of an empty slot
  typedef enum int {
    BUSY,
    NONE,
    CREDIT,
    BANK,
    UNMATCHED,
    REPEAT,
    HELD,
    PINNED,
    FENCED,
    CAUSES
  } cause_t;

  string cause_name[CAUSES] = '{
      "busy",
      "none",
      "credit",
      "bank",
      "unmatched",
      "repeat",
      "held",
      "pinned",
      "fenced"
  };

  longint im_slots[CAUSES];
  longint cm_slots[CAUSES];
  longint im_lost[4] = '{0, 0, 0, 0};
  longint im_place[3] = '{0, 0, 0};
  longint im_urgent = 0;

  // window: 1,000 to 2,000 cycles after a fence request, else the testbench's
  string test_name;
  bit enabled;
  int trace;
  bit fence_window;
  bit printed;
  int now;
  int fence_at;
  logic [CENTERS-1:0] fence_req_q;
  logic active;

  // The scans cost about five times the simulation time of a full-size run,
  // which would push the long full-size lines past their time limit, so
  // sizes past 16 ports need +slot_mon.
  initial begin
    real w;
    test_name = "";
    w = 0.0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("w=%f", w));
    enabled = $test$plusargs("slot_mon") ||
        (PORTS <= 16 && (test_name == "fence_line_rate" ||
                         (test_name == "unbalanced" && w == 1.0) || test_name == "uniform"));
    fence_window = test_name == "fence_line_rate";
    trace = 0;
    void'($value$plusargs("slot_mon_trace=%d", trace));
    printed  = 1'b0;
    fence_at = -1;
    foreach (im_slots[k]) im_slots[k] = 0;
    foreach (cm_slots[k]) cm_slots[k] = 0;
  end

  always @(posedge clk) begin
    if (rst) begin
      now <= 0;
      fence_req_q <= '0;
    end else begin
      now <= now + 1;
      fence_req_q <= fence_req;
      if (fence_at < 0 && |(fence_req & ~fence_req_q)) fence_at <= now;
    end
  end

  always_comb begin
    if (!enabled || rst) active = 1'b0;
    else if (fence_window)
      active = fence_at >= 0 && now >= fence_at + 1000 && now < fence_at + 2000;
    else
      active = flo_tb.window_high > flo_tb.window_low && flo_tb.cycle >= flo_tb.window_low
        && flo_tb.cycle < flo_tb.window_high;
  end

  // credit loops, grant to return and return to the next grant of an exhausted location
  int im_out_min = 1 << 30;
  int im_out_max = 0;
  longint im_out_sum = 0;
  longint im_out_cnt = 0;
  int im_back_min = 1 << 30;
  int im_back_max = 0;
  longint im_back_sum = 0;
  longint im_back_cnt = 0;
  int cm_out_min = 1 << 30;
  int cm_out_max = 0;
  longint cm_out_sum = 0;
  longint cm_out_cnt = 0;
  int cm_back_min = 1 << 30;
  int cm_back_max = 0;
  longint cm_back_sum = 0;
  longint cm_back_cnt = 0;

  function automatic void im_out(int delta);
    if (delta < im_out_min) im_out_min = delta;
    if (delta > im_out_max) im_out_max = delta;
    im_out_sum += delta;
    im_out_cnt++;
  endfunction

  function automatic void im_back(int delta);
    if (delta < im_back_min) im_back_min = delta;
    if (delta > im_back_max) im_back_max = delta;
    im_back_sum += delta;
    im_back_cnt++;
  endfunction

  function automatic void cm_out(int delta);
    if (delta < cm_out_min) cm_out_min = delta;
    if (delta > cm_out_max) cm_out_max = delta;
    cm_out_sum += delta;
    cm_out_cnt++;
  endfunction

  function automatic void cm_back(int delta);
    if (delta < cm_back_min) cm_back_min = delta;
    if (delta > cm_back_max) cm_back_max = delta;
    cm_back_sum += delta;
    cm_back_cnt++;
  endfunction

  // input module links
  genvar b;
  generate
    for (b = 0; b < MODULES; b = b + 1) begin : g_im
      localparam int AQ = QUEUES;
      logic [CENTERS-1:0] enable_a;
      logic [CENTERS-1:0] credit_c, held_c, pinned_c, enable_c, repeat_c;
      logic [MOD_PORTS*CENTERS-1:0] offer_c;
      logic [MOD_PORTS*CENTERS-1:0] offer0_c;
      logic [MOD_PORTS*CENTERS-1:0] kept_c;
      logic [CENTERS-1:0] claimed_c;

      // grant times per CM location, unicast only
      int stamp[CENTERS][MODULES][OM_LOCS][$];
      int starved[CENTERS][MODULES][OM_LOCS];

      always @(posedge clk) begin
        if (flo_top.g_im[b].u_im_disp.load_a && active)
          enable_a <= flo_top.g_im[b].u_im_disp.en_in_reg;
        if (flo_top.g_im[b].u_im_disp.load_c && enabled) begin
          credit_c <= flo_top.g_im[b].u_im_disp.u_slot_scan.credit_a;
          held_c   <= flo_top.g_im[b].u_im_disp.u_slot_scan.held_a;
          pinned_c <= flo_top.g_im[b].u_im_disp.u_slot_scan.pinned_a;
          enable_c <= enable_a;
          // an offer counts once the previous slot's grant is in the tables,
          // because stage b drops a repeated one-cell queue and a spent credit
          for (int j = 0; j < CENTERS; j++) begin
            automatic bit spent = 1'b0;
            automatic bit again = 1'b0;
            for (int a = 0; a < MOD_PORTS; a++) begin
              automatic bit offer = 1'b0;
              automatic bit offer0 = 1'b0;
              for (int p = 0; p < CLASSES; p++) begin
                automatic int e = a * CLASSES + p;
                automatic int qi = -1;
                if (flo_top.g_im[b].u_im_disp.pin_vld[e*CENTERS+j])
                  qi = queue_of(
                    flo_top.g_im[b].u_im_disp.pin_idx[(e*CENTERS+j)*SLICE_W+:SLICE_W], p
                  );
                if (qi >= 0) check_offer(a, qi, j, offer, spent, again);
                qi = -1;
                if (flo_top.g_im[b].u_im_disp.free_vld[e]
                    && flo_top.g_im[b].u_im_disp.free_req[e*CENTERS+j])
                  qi = queue_of(flo_top.g_im[b].u_im_disp.free_idx[e*SLICE_W+:SLICE_W], p);
                if (qi >= 0) check_offer(a, qi, j, offer, spent, again);
                if (p == 0) offer0 = offer;
              end
              offer_c[a*CENTERS+j]  <= offer;
              offer0_c[a*CENTERS+j] <= offer0;
              kept_c[a*CENTERS+j]   <= kept_by_correction(a, j);
            end
            if (spent) credit_c[j] <= 1'b1;
            repeat_c[j]  <= again;
            claimed_c[j] <= 1'b0;
            for (int k = 0; k < MOD_PORTS * CLASSES; k++) begin
              if (flo_top.g_im[b].u_im_disp.u_match.urgent_link_reg[k*CENTERS+j])
                claimed_c[j] <= 1'b1;
            end
          end
        end
      end

      function automatic bit kept_by_correction(int a, int j);
        for (int p = 0; p < CLASSES; p++) begin
          automatic int e = (a * CLASSES + p) * CENTERS + j;
          if (flo_top.g_im[b].u_im_disp.u_match.pin_ok_reg[e]) return 1'b1;
          if (flo_top.g_im[b].u_im_disp.u_match.free_ok_reg[e]) return 1'b1;
        end
        return 1'b0;
      endfunction

      function automatic int queue_of(int slice, int p);
        return (slice == PORTS) ? UC_QUEUES + p : slice * CLASSES + p;
      endfunction

      function automatic bit room_of(int a, int q, int j);
        automatic int p = q % CLASSES;
        if (q < UC_QUEUES) return flo_top.g_im[b].u_im_disp.cred1_uc[(j*CLASSES+p)*PORTS+q/CLASSES];
        return &(flo_top.g_im[b].u_im_disp.cred1_mc[(j*CLASSES+p)*MODULES+:MODULES]
            | ~flo_top.g_im[b].u_im_disp.mc_omset[(a*CLASSES+p)*MODULES+:MODULES]);
      endfunction

      function automatic void check_offer(int a, int q, int j, inout bit offer, inout bit spent,
                                          inout bit again);
        if (!flo_top.g_im[b].u_im_disp.q_nonempty[a*QUEUES+q]) begin
          again = 1'b1;
          return;
        end
        if (!flo_top.g_im[b].u_im_disp.q_free[a*QUEUES+q]
            && !flo_top.g_im[b].u_im_disp.q_pin[(a*QUEUES+q)*CENTERS+j])
          return;
        if (room_of(a, q, j)) offer = 1'b1;
        else spent = 1'b1;
      endfunction

      // placements of free queues: beside a queue of the same bank, onto a
      // link that another bank's queues are pinned to, or onto a clear link
      always @(posedge clk) begin
        if (flo_top.g_im[b].u_im_disp.load_d && active) begin
          automatic bit [CENTERS-1:0] pinned_by[MOD_PORTS];
          automatic bit scanned = 1'b0;
          for (int a = 0; a < MOD_PORTS; a++) begin
            automatic int q = flo_top.g_im[b].u_im_disp.take_queue[a*QUEUE_W+:QUEUE_W];
            automatic int j = flo_top.g_im[b].u_im_disp.take_link[a*CM_W+:CM_W];
            if (flo_top.g_im[b].u_im_disp.take_vld[a] && flo_top.g_im[b].u_im_disp.q_free[a*QUEUES+q]) begin
              automatic bit own;
              automatic bit other = 1'b0;

              // links that each bank's pinned queues hold, gathered once a slot
              if (!scanned) begin
                scanned = 1'b1;
                for (int x = 0; x < MOD_PORTS; x++) begin
                  pinned_by[x] = '0;
                  for (int y = 0; y < QUEUES; y++) begin
                    automatic int i = x * QUEUES + y;
                    if (!flo_top.g_im[b].u_im_disp.q_free[i])
                      pinned_by[x] |= flo_top.g_im[b].u_im_disp.q_pin[i*CENTERS+:CENTERS];
                  end
                end
              end

              own = pinned_by[a][j];
              for (int x = 0; x < MOD_PORTS; x++) if (x != a && pinned_by[x][j]) other = 1'b1;
              if (own) im_place[0]++;
              else if (other) im_place[1]++;
              else im_place[2]++;
              if (!own && other && trace > 0) begin
                trace--;
                $display(
                    "slot_mon: cycle %0d IM %0d bank %0d queue %0d (port %0d class %0d) placed on link %0d, pinned there by another bank%s",
                    now, b, a, q, q / CLASSES, q % CLASSES, j,
                    flo_top.g_im[b].u_im_disp.u_match.urgent_reg[a*CLASSES+q%CLASSES] ? ", urgent" : "");
              end
            end
          end
        end
        if (flo_top.g_im[b].u_im_disp.load_c && active) begin
          for (int k = 0; k < MOD_PORTS * CLASSES; k++) begin
            if (flo_top.g_im[b].u_im_disp.u_match.urgent_reg[k]) im_urgent++;
          end
        end
      end

      // slot causes at stage d, against the offers of the same matching
      always @(posedge clk) begin
        if (flo_top.g_im[b].u_im_disp.load_d && active) begin
          for (int j = 0; j < CENTERS; j++) begin
            automatic bit busy = 1'b0;
            automatic bit offered = 1'b0;
            automatic bit lost = 1'b0;
            automatic bit lost0 = 1'b0;
            automatic bit dropped = 1'b0;
            automatic cause_t cause;
            for (int a = 0; a < MOD_PORTS; a++) begin
              if (flo_top.g_im[b].u_im_disp.take_vld[a]
                  && flo_top.g_im[b].u_im_disp.take_link[a*CM_W+:CM_W] == j)
                busy = 1'b1;
              if (offer_c[a*CENTERS+j]) begin
                offered = 1'b1;
                if (!flo_top.g_im[b].u_im_disp.take_vld[a]) lost = 1'b1;
                if (!flo_top.g_im[b].u_im_disp.take_vld[a] && offer0_c[a*CENTERS+j]) lost0 = 1'b1;
                if (!flo_top.g_im[b].u_im_disp.take_vld[a] && !kept_c[a*CENTERS+j]) dropped = 1'b1;
              end
            end
            if (busy) cause = BUSY;
            else if (!enable_c[j]) cause = FENCED;
            else if (offered) cause = lost ? UNMATCHED : BANK;
            else if (credit_c[j]) cause = CREDIT;
            else if (repeat_c[j]) cause = REPEAT;
            else if (held_c[j]) cause = HELD;
            else if (pinned_c[j]) cause = PINNED;
            else cause = NONE;
            im_slots[cause]++;
            if (cause == UNMATCHED) begin
              if (dropped) im_lost[0]++;
              else if (claimed_c[j]) im_lost[1]++;
              else if (lost0) im_lost[2]++;
              else im_lost[3]++;
            end
          end
        end
      end

      // IM-CM-IM loop, charges first so that a return never counts toward a grant of its own cycle
      always @(posedge clk) begin
        if (!rst && enabled) begin
          for (int j = 0; j < CENTERS; j++) begin
            for (int o = 0; o < MODULES; o++) begin
              if (flo_top.g_im[b].u_im_disp.charge_vld[j]
                  && !flo_top.g_im[b].u_im_disp.charge_mc[j]
                  && flo_top.g_im[b].u_im_disp.charge_om[j*MODULES+o]) begin
                automatic
                int
                l = flo_top.g_im[b].u_im_disp.charge_port[j*IN_W+:IN_W] * CLASSES
                    + flo_top.g_im[b].u_im_disp.charge_class[j*CLASS_W+:CLASS_W];
                stamp[j][o][l].push_back(now);
                if (starved[j][o][l] >= 0) begin
                  if (active) im_back(now - starved[j][o][l]);
                  starved[j][o][l] = -1;
                end
              end
              if (flo_top.g_im[b].u_im_disp.ret_vld[j*MODULES+o]) begin
                automatic
                logic [RET_CI_W-1:0]
                word = flo_top.g_im[b].u_im_disp.ret_payload[(j*MODULES+o)*RET_CI_W+:RET_CI_W];
                if (!word[RET_CI_MC_BIT]) begin
                  automatic int port = word[RET_CI_DEST_LSB+:RET_CI_MC_BIT] - o * MOD_PORTS;
                  automatic int l = port * CLASSES + word[RET_CI_CLASS_LSB+:CLASS_W];
                  automatic
                  int
                  room = flo_top.g_im[b].u_im_disp.cred1_uc[
                      (j*CLASSES+l%CLASSES)*PORTS+o*MOD_PORTS+port];
                  if (stamp[j][o][l].size() > 0) begin
                    automatic int sent = stamp[j][o][l].pop_front();
                    if (active) im_out(now - sent);
                  end
                  if (!room) starved[j][o][l] = now;
                end
              end
            end
          end
        end else if (enabled) begin
          foreach (starved[j, o, l]) begin
            starved[j][o][l] = -1;
            stamp[j][o][l].delete();
          end
        end
      end
    end
  endgenerate

  // center module outputs and the CM-OM-CM loop
  genvar j;
  genvar o;
  generate
    for (j = 0; j < CENTERS; j = j + 1) begin : g_cm
      for (o = 0; o < MODULES; o = o + 1) begin : g_out
        int stamp  [OM_LOCS] [$];
        int starved[OM_LOCS];

        always @(posedge clk) begin
          if (!rst && enabled) begin
            if (flo_top.g_cm[j].u_cm.g_out[o].u_sched.read_cycle && active) begin
              automatic cause_t cause = NONE;
              if (flo_top.g_cm[j].u_cm.g_out[o].u_sched.do_pick) cause = BUSY;
              else if (|flo_top.g_cm[j].u_cm.g_out[o].u_sched.nonempty) cause = CREDIT;
              else if (!cm_enable[j]) cause = FENCED;
              cm_slots[cause]++;
            end
            for (int l = 0; l < OM_LOCS; l++) begin
              if (flo_top.g_cm[j].u_cm.g_out[o].u_sched.uc_charge[l]) begin
                stamp[l].push_back(now);
                if (starved[l] >= 0) begin
                  if (active) cm_back(now - starved[l]);
                  starved[l] = -1;
                end
              end
              if (flo_top.g_cm[j].u_cm.g_out[o].u_sched.uc_release[l]) begin
                if (stamp[l].size() > 0) begin
                  automatic int sent = stamp[l].pop_front();
                  if (active) cm_out(now - sent);
                end
                if (!flo_top.g_cm[j].u_cm.g_out[o].u_sched.uc_room_reg[l]) starved[l] = now;
              end
            end
          end else if (enabled) begin
            foreach (starved[l]) begin
              starved[l] = -1;
              stamp[l].delete();
            end
          end
        end
      end
    end
  endgenerate

  function automatic string breakdown(longint slots[CAUSES]);
    longint total = 0;
    string  line = "";
    foreach (slots[k]) total += slots[k];
    line = $sformatf("slots=%0d", total);
    foreach (slots[k]) begin
      line = {
        line, $sformatf(" %s=%.4f", cause_name[k], total ? real'(slots[k]) / real'(total) : 0.0)
      };
    end
    return line;
  endfunction

  function automatic string loop(int lo, int hi, longint sum, longint cnt);
    if (cnt == 0) return "no samples";
    return $sformatf("min=%0d mean=%.1f max=%0d samples=%0d", lo, real'(sum) / real'(cnt), hi, cnt);
  endfunction

  logic active_q;
  always @(posedge clk) begin
    active_q <= active;
    if (active_q && !active && !printed) begin
      printed <= 1'b1;
      $display("RESULT slot_causes stage=im_link size=C(%0d,%0d,%0d) %s (not gated)", MOD_PORTS,
               CENTERS, MODULES, breakdown(im_slots));
      $display(
          "RESULT slot_causes stage=im_link unmatched_by correction=%.4f urgent_claim=%.4f class0_pass=%.4f other=%.4f (not gated)",
          real'(im_lost[0]) / real'(im_slots.sum()), real'(im_lost[1]) / real'(im_slots.sum()),
          real'(im_lost[2]) / real'(im_slots.sum()), real'(im_lost[3]) / real'(im_slots.sum()));
      $display(
          "RESULT placements beside_own_bank=%0d onto_other_bank=%0d clear=%0d urgent_slots=%0d (not gated)",
          im_place[0], im_place[1], im_place[2], im_urgent);
      $display("RESULT slot_causes stage=cm_out size=C(%0d,%0d,%0d) %s (not gated)", MOD_PORTS,
               CENTERS, MODULES, breakdown(cm_slots));
      $display("RESULT credit_loop im_cm_im grant_to_return %s, return_to_grant %s (not gated)",
               loop(im_out_min, im_out_max, im_out_sum, im_out_cnt), loop(
               im_back_min, im_back_max, im_back_sum, im_back_cnt));
      $display("RESULT credit_loop cm_om_cm pick_to_return %s, return_to_pick %s (not gated)",
               loop(cm_out_min, cm_out_max, cm_out_sum, cm_out_cnt), loop(
               cm_back_min, cm_back_max, cm_back_sum, cm_back_cnt));
    end
  end

endmodule

bind flo_top flo_slot_mon #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_slot_mon (
    .clk      (clk),
    .rst      (rst),
    .fence_req(fence_req),
    .cm_enable(cm_enable)
);

module flo_slot_scan #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic clk
);

  `include "flo_defs.vh"

  logic [CENTERS-1:0] credit_a, held_a, pinned_a;

  // The stage-a scan of the slot monitor lives here rather than in the
  // monitor's own generate loop, where the simulator's memory grew by about
  // 0.3 MB a cycle at C(4,4,4) even with the monitor off.

  always @(posedge clk) begin
    if (flo_im_disp.load_a && flo_top.u_flo_slot_mon.active) begin
      automatic logic [CENTERS-1:0] credit = '0;
      automatic logic [CENTERS-1:0] held = '0;
      automatic logic [CENTERS-1:0] pinned = '0;
      for (int a = 0; a < MOD_PORTS; a++) begin
        for (int q = 0; q < QUEUES; q++) begin
          automatic int i = a * QUEUES + q;
          automatic int p = q % CLASSES;
          if (flo_im_disp.q_nonempty[i]) begin
            automatic bit free = flo_im_disp.q_free[i];
            automatic bit stop = flo_im_disp.q_held[i] || flo_im_disp.q_avoid[i];
            automatic bit [CENTERS-1:0] here = flo_im_disp.q_pin[i*CENTERS+:CENTERS];
            if (!free) begin
              if (stop) held |= here;
              pinned |= ~here;
            end

            // room matters only where neither hold nor pin already named the link
            if (!stop && (free || here != '0)) begin
              automatic bit [CENTERS-1:0] room;
              if (q < UC_QUEUES) begin
                for (int j = 0; j < CENTERS; j++)
                  room[j] = flo_im_disp.cred1_uc[(j*CLASSES+p)*PORTS+q/CLASSES];
              end else begin
                automatic
                logic [MODULES-1:0]
                omset = flo_im_disp.mc_omset[(a*CLASSES+p)*MODULES+:MODULES];
                for (int j = 0; j < CENTERS; j++)
                  room[j] = &(flo_im_disp.cred1_mc[(j*CLASSES+p)*MODULES+:MODULES] | ~omset);
              end
              credit |= ~room & (free ? '1 : here);
            end
          end
        end
      end
      credit_a <= credit;
      held_a   <= held;
      pinned_a <= pinned;
    end
  end

endmodule

bind flo_im_disp flo_slot_scan #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_slot_scan (
    .clk(clk)
);
