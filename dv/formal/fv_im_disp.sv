module fv_im_disp #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS = 2,
    parameter int MODULES = 2,
    parameter int CLASSES = 2,
    parameter int INV_GROUP = -1,
    parameter int URGENT = 64,
    parameter bit PINNED_ONLY = 0,
    parameter int SLACK = 0
) (
    input logic clk,
    input logic [MOD_PORTS-1:0] enq_vld,
    input logic [MOD_PORTS*$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] enq_queue,
    input logic [MOD_PORTS*MODULES-1:0] enq_omset,
    input logic [CENTERS*MODULES-1:0] ret_vld,
    input logic [CENTERS*MODULES-1:0] ret_src,
    input logic [CENTERS*MODULES-1:0] ret_port,
    input logic [CENTERS*MODULES-1:0] ret_mc,
    input logic [CENTERS*MODULES-1:0] ret_class,
    input logic [CENTERS-1:0] cm_enable,
    input logic [8:0] loc_cap_choice,
    input logic [CLASSES*9-1:0] class_cap_choice,
    input logic [$clog2(MOD_PORTS)-1:0] bank_choice,
    input logic [$clog2(MOD_PORTS*MODULES)-1:0] port_choice,
    input logic [$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] other_choice
);

  `include "flo_defs.vh"

  localparam int ENTRIES = CENTERS * MODULES;
  localparam int BANK_LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam int COUNT_MAX = IM_CLASS_SHARE + 1;
  localparam int SHADOW_W = 5;
  localparam int CLS_W = $clog2(CM_CLASS_SHARE + 2);

  // two reset cycles, so the dispatcher's registered caps settle before traffic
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

  logic [ENTRIES*12-1:0] ret_payload;
  logic [MOD_PORTS-1:0] gnt_vld;
  logic [MOD_PORTS*QUEUE_W-1:0] gnt_queue;
  logic [MOD_PORTS*CM_W-1:0] gnt_link;
  logic [CENTERS-1:0] cm_idle;
  logic move;
  logic fatal;

  flo_im_disp #(
      .MOD_PORTS   (MOD_PORTS),
      .CENTERS     (CENTERS),
      .MODULES     (MODULES),
      .CLASSES     (CLASSES),
      .URGENT_SLOTS(URGENT)
  ) u_disp (
      .clk         (clk),
      .rst         (rst),
      .module_id   ({MOD_W{1'b0}}),
      .enq_vld     (enq_vld),
      .enq_queue   (enq_queue),
      .enq_omset   (enq_omset),
      .gnt_vld     (gnt_vld),
      .gnt_queue   (gnt_queue),
      .gnt_link    (gnt_link),
      .ret_vld     (ret_vld),
      .ret_payload (ret_payload),
      .cm_loc_cap  (cm_loc_cap),
      .cm_class_cap(cm_class_cap),
      .cm_enable   (cm_enable),
      .resync      ({CENTERS{1'b0}}),
      .repair      ({CENTERS{1'b0}}),
      .cm_idle     (cm_idle),
      .s_level_lane({CENTERS * LANE_LEVEL_W{1'b0}}),
      .m_move      (move),
      .fatal       (fatal)
  );

  // copies of each queue per center and output module, granted and not returned
  logic [MOD_PORTS-1:0][QUEUES-1:0][CENTERS-1:0][MODULES-1:0][SHADOW_W-1:0] copies;
  logic [MOD_PORTS-1:0][QUEUES-1:0][7:0] stored;

  function automatic int queue_of(int port, int cls, bit mc);
    return mc ? UC_QUEUES + cls : port * CLASSES + cls;
  endfunction

  // return words, built from the chosen location
  for (genvar e = 0; e < ENTRIES; e++) begin : g_ret
    localparam int OM = e % MODULES;
    assign ret_payload[e*12+:12] = {
      3'(ret_src[e*IN_W+:IN_W]),
      2'(ret_class[e*CLASS_W+:CLASS_W]),
      ret_mc[e],
      6'(OM * MOD_PORTS + ret_port[e*IN_W+:IN_W])
    };
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int a = 0; a < MOD_PORTS; a++)
      for (int q = 0; q < QUEUES; q++) begin
        stored[a][q] <= '0;
        for (int j = 0; j < CENTERS; j++) for (int o = 0; o < MODULES; o++) copies[a][q][j][o] <= '0;
      end
    end else begin
      for (int a = 0; a < MOD_PORTS; a++) begin
        for (int q = 0; q < QUEUES; q++) begin
          automatic logic enq = enq_vld[a] && enq_queue[a*QUEUE_W+:QUEUE_W] == q;
          automatic logic take = u_disp.take_vld[a] && u_disp.take_queue[a*QUEUE_W+:QUEUE_W] == q;
          stored[a][q] <= stored[a][q] + enq - take;
          for (int j = 0; j < CENTERS; j++) begin
            for (int o = 0; o < MODULES; o++) begin
              automatic int e = j * MODULES + o;
              automatic logic sent;
              automatic logic back;
              if (q < UC_QUEUES) sent = take && u_disp.take_link[a*CM_W+:CM_W] == j
                  && (q / CLASSES) / MOD_PORTS == o;
              else sent = take && u_disp.take_link[a*CM_W+:CM_W] == j
                  && u_disp.mc_omset[(a*CLASSES+q-UC_QUEUES)*MODULES+o];
              back = ret_vld[e] && ret_src[e*IN_W+:IN_W] == a && queue_of(
                  o * MOD_PORTS + ret_port[e*IN_W+:IN_W], ret_class[e*CLASS_W+:CLASS_W], ret_mc[e]
              ) == q;
              copies[a][q][j][o] <= copies[a][q][j][o] + sent - back;
            end
          end
        end
      end
    end
  end

  // interface rules of the input-module banks and the return network
  always_comb begin
    for (int a = 0; a < MOD_PORTS; a++) begin
      automatic logic [QUEUE_W-1:0] q = enq_queue[a*QUEUE_W+:QUEUE_W];
      if (enq_vld[a]) begin
        assume (u_disp.phase_reg == PHASE_READ);
        assume (q < QUEUES);
        if (q < QUEUES) assume (stored[a][q] < COUNT_MAX);
        if (q >= UC_QUEUES) assume (enq_omset[a*MODULES+:MODULES] != '0);
        else assume (enq_omset[a*MODULES+:MODULES] == '0);
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      automatic int j = e / MODULES;
      automatic int o = e % MODULES;
      automatic int q = queue_of(
          o * MOD_PORTS + ret_port[e*IN_W+:IN_W], ret_class[e*CLASS_W+:CLASS_W], ret_mc[e]
      );
      if (ret_vld[e]) assume (copies[ret_src[e*IN_W+:IN_W]][q][j][o] != '0);
    end
  end

  // the center-module location count, from the shadow
  function automatic logic [7:0] location_cells(int j, int o, int l);
    logic [7:0] total;
    total = '0;
    for (int a = 0; a < MOD_PORTS; a++) begin
      if (l / CLASSES == MOD_PORTS) total += copies[a][UC_QUEUES+l%CLASSES][j][o];
      else total += copies[a][(o*MOD_PORTS+l/CLASSES)*CLASSES+l%CLASSES][j][o];
    end
    return total;
  endfunction

  // Every invariant is a flag first. The bounded job asserts them all, and
  // each induction job asserts one group and assumes every group in the
  // cycle before, which together make the induction step of the conjunction.
  logic [CENTERS-1:0][MODULES-1:0][BANK_LOCS-1:0] count_ok;
  logic [CENTERS-1:0][MODULES-1:0] pool_ok;
  logic [MOD_PORTS-1:0][QUEUES-1:0] queue_ok;
  logic [CENTERS-1:0] load_ok;
  logic [MOD_PORTS-1:0][CLASSES-1:0] member_ok;
  logic [MOD_PORTS-1:0] grant_ok;
  logic fatal_ok;

  // counts of the credit and queue units
  localparam int USED_W = $clog2(CM_CLASS_SHARE + 2);
  localparam int BANK_W = $clog2(BANK_LOCS + CM_POOL + 2);
  localparam int COUNT_W = $clog2(IM_CLASS_SHARE + 3);
  localparam int INFLIGHT_W = $clog2(MODULES * (CM_CLASS_SHARE + 2) + 1);

  logic [USED_W-1:0] used[CENTERS][MODULES][BANK_LOCS];
  logic [7:0] pool_used[CENTERS][MODULES];
  logic [CLS_W-1:0] class_used[CENTERS][MODULES][CLASSES];
  logic [COUNT_W-1:0] queue_count[MOD_PORTS][QUEUES];
  logic [INFLIGHT_W-1:0] queue_inflight[MOD_PORTS][QUEUES];
  logic [CM_W-1:0] queue_pin[MOD_PORTS][QUEUES];

  for (genvar j = 0; j < CENTERS; j++) begin : g_used_cm
    for (genvar o = 0; o < MODULES; o++) begin : g_used_om
      assign pool_used[j][o] = 8'(u_disp.u_credit.g_cm[j].g_om[o].pool_reg);
      for (genvar p = 0; p < CLASSES; p++) begin : g_used_class
        assign class_used[j][o][p] = u_disp.u_credit.g_cm[j].g_om[o].cls_reg[p*CLS_W+:CLS_W];
      end
      for (genvar l = 0; l < BANK_LOCS; l++) begin : g_used_loc
        assign used[j][o][l] = u_disp.u_credit.g_cm[j].g_om[o].g_loc[l].used_reg;
      end
    end
  end

  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_state_bank
    for (genvar q = 0; q < QUEUES; q++) begin : g_state_queue
      assign queue_count[a][q] = u_disp.u_queue.g_bank[a].g_queue[q].count_reg;
      assign queue_inflight[a][q] = u_disp.u_queue.g_bank[a].g_queue[q].inflight_reg;
      assign queue_pin[a][q] = u_disp.u_queue.g_bank[a].g_queue[q].pin_reg;
    end
  end

  // credit counters are exact and within capacity
  for (genvar j = 0; j < CENTERS; j++) begin : g_cm
    for (genvar o = 0; o < MODULES; o++) begin : g_om
      for (genvar l = 0; l < BANK_LOCS; l++) begin : g_loc
        assign count_ok[j][o][l] = u_disp.u_credit.g_cm[j].g_om[o].g_loc[l].used_reg
            == location_cells(j, o, l) && location_cells(j, o, l) <= 1 + u_disp.u_credit.loc_cap;
      end

      // pool counts against the location counts, which count_ok ties to the
      // shadow, because a sum over the shadow is far harder for the solver
      always_comb begin
        automatic logic [7:0] held = '0;
        automatic logic [7:0] class_held[CLASSES];
        for (int p = 0; p < CLASSES; p++) class_held[p] = '0;
        for (int l = 0; l < BANK_LOCS; l++) begin
          automatic logic [7:0] cells = 8'(used[j][o][l]);
          if (cells > 1) begin
            held += cells - 1;
            class_held[l%CLASSES] += cells - 1;
          end
        end
        pool_ok[j][o] = u_disp.u_credit.g_cm[j].g_om[o].pool_reg == held && held <= CM_POOL;
        for (int p = 0; p < CLASSES; p++) begin
          if (u_disp.u_credit.g_cm[j].g_om[o].cls_reg[p*CLS_W+:CLS_W] != class_held[p]
              || class_held[p] > u_disp.u_credit.class_cap[p*CAP_W+:CAP_W])
            pool_ok[j][o] = 1'b0;
        end
      end
    end
  end

  // a queue has copies in at most one center module, the one it is pinned to
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_bank
    for (genvar q = 0; q < QUEUES; q++) begin : g_queue
      logic [7:0] in_cm[CENTERS];
      logic [7:0] total;

      always_comb begin
        total = '0;
        for (int j = 0; j < CENTERS; j++) begin
          in_cm[j] = '0;
          for (int o = 0; o < MODULES; o++) in_cm[j] += copies[a][q][j][o];
          total += in_cm[j];
        end
      end

      always_comb begin
        queue_ok[a][q] = u_disp.u_queue.g_bank[a].g_queue[q].count_reg == stored[a][q]
            && u_disp.u_queue.g_bank[a].g_queue[q].inflight_reg == total;
        for (int j = 0; j < CENTERS; j++) begin
          if (in_cm[j] != 0 && u_disp.u_queue.g_bank[a].g_queue[q].pin_reg != j)
            queue_ok[a][q] = 1'b0;
        end
`ifdef INDUCTION
        // copies of a unicast queue sit only at its own output module, and a
        // queue holds at most its share
        if (stored[a][q] > COUNT_MAX) queue_ok[a][q] = 1'b0;
        if (q < UC_QUEUES) begin
          for (int j = 0; j < CENTERS; j++) begin
            for (int o = 0; o < MODULES; o++) begin
              if (o != (q / CLASSES) / MOD_PORTS && copies[a][q][j][o] != 0) queue_ok[a][q] = 1'b0;
            end
          end
        end
`endif
      end
    end
  end

  assign fatal_ok = !fatal && !u_disp.queue_fatal && !u_disp.credit_fatal;

  // the harness never resynchronizes, so the credit block's copy stays clear
  logic resync_ok;
  assign resync_ok = u_disp.u_credit.resync_reg == '0;

  // The load of a module is stated through the hint count of each of its
  // crosspoint banks, so that each induction step adds few terms.
  for (genvar j = 0; j < CENTERS; j++) begin : g_load
    logic [7:0] cells;
    logic [MODULES-1:0] bank_ok;
    for (genvar o = 0; o < MODULES; o++) begin : g_om
      logic [7:0] bank_cells;
      always_comb begin
        bank_cells = '0;
        for (int l = 0; l < BANK_LOCS; l++) bank_cells += 8'(used[j][o][l]);
      end
      assign bank_ok[o] = 8'(u_disp.u_credit.g_cm[j].g_om[o].bank_reg) == bank_cells;
    end
    always_comb begin
      cells = '0;
      for (int o = 0; o < MODULES; o++) cells += 8'(u_disp.u_credit.bank_count[(j*MODULES+o)*BANK_W+:BANK_W]);
    end
    assign load_ok[j] = &bank_ok && u_disp.u_credit.g_cm[j].load_reg == 16'(cells);
  end

  // a grant in stage d names the output modules of its own queue
  localparam int SLICE_W = $clog2(PORTS + 1);
  for (genvar b = 0; b < MOD_PORTS; b++) begin : g_grant
    wire [SLICE_W-1:0] idx = u_disp.c_idx[b*SLICE_W+:SLICE_W];
    wire [CLASS_W-1:0] cls = u_disp.c_class[b*CLASS_W+:CLASS_W];
    wire [MODULES-1:0] oms = u_disp.c_oms[b*MODULES+:MODULES];
    always_comb begin
      grant_ok[b] = 1'b1;
      if (u_disp.take_vld[b] && stored[b][u_disp.take_queue[b*QUEUE_W+:QUEUE_W]] == 0)
        grant_ok[b] = 1'b0;
      if (u_disp.phase_reg == PHASE_READ && u_disp.c_vld[b]) begin
        if (idx > PORTS) grant_ok[b] = 1'b0;
        else if (idx == PORTS) begin
          if (oms != u_disp.mc_omset[(b*CLASSES+cls)*MODULES+:MODULES]) grant_ok[b] = 1'b0;
        end else if (oms != MODULES'(1) << (idx / MOD_PORTS)) grant_ok[b] = 1'b0;
      end
    end
  end

  // member sets kept per multicast queue, and the cell after the head one
  // entry on, with the ring distance taken without a modulo
  localparam int OMSET_DEPTH = IM_CLASS_SHARE + 1;
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_members
    for (genvar p = 0; p < CLASSES; p++) begin : g_class
      wire [7:0] wr = 8'(u_disp.u_queue.g_bank[a].g_omset[p].wr_ptr_reg);
      wire [7:0] rd = 8'(u_disp.u_queue.g_bank[a].g_omset[p].rd_ptr_reg);
      wire [7:0] after = 8'(u_disp.u_queue.g_bank[a].g_omset[p].after_ptr_reg);
      wire [7:0] held = wr >= rd ? wr - rd : wr + 8'(OMSET_DEPTH) - rd;
      wire [7:0] cells = stored[a][UC_QUEUES+p];
      assign member_ok[a][p] = wr < OMSET_DEPTH && rd < OMSET_DEPTH
          && (held == cells || (cells == OMSET_DEPTH && held == 0))
          && after == (rd == OMSET_DEPTH - 1 ? 8'd0 : rd + 8'd1);
    end
  end

`ifdef INDUCTION
  // Room of every grant in the matching pipeline. Stage a reads the room
  // flags in a write cycle and the grant is charged three cycles later, with
  // the grant of the slot before charged in between. Room is stated per CM
  // bank, without the summed cap of a location over the CMs, which the
  // dispatcher may pass by design.

  function automatic int queue_at(int idx, int cls);
    return idx == PORTS ? UC_QUEUES + cls : idx * CLASSES + cls;
  endfunction

  function automatic int location_at(int idx, int cls);
    return idx == PORTS ? MOD_PORTS * CLASSES + cls : (idx % MOD_PORTS) * CLASSES + cls;
  endfunction

  // output modules of the head cell of a queue
  function automatic logic [MODULES-1:0] modules_at(int a, int idx, int cls);
    if (idx == PORTS) return u_disp.mc_omset[(a*CLASSES+cls)*MODULES+:MODULES];
    return MODULES'(1) << (idx / MOD_PORTS);
  endfunction

  // room in one CM bank location for one or two more cells
  function automatic logic bank_room(int j, int o, int l, int cells);
    int count = used[j][o][l];
    int cls = l % CLASSES;
    int loc_cap = u_disp.u_credit.loc_cap;
    int class_cap = u_disp.u_credit.class_cap[cls*CAP_W+:CAP_W];
    if (cells == 1 && count == 0) return 1'b1;
    return count + cells - 1 <= loc_cap && pool_used[j][o] + cells - 1 < CM_POOL
        && class_used[j][o][cls] + cells - 1 < class_cap;
  endfunction

  function automatic logic cell_room(int j, int idx, int cls, logic [MODULES-1:0] oms, int cells);
    logic ok = 1'b1;
    for (int o = 0; o < MODULES; o++) begin
      if (oms[o] && !bank_room(j, o, location_at(idx, cls), cells)) ok = 1'b0;
    end
    return ok;
  endfunction

  wire read_phase = u_disp.phase_reg == PHASE_READ;

  // registered caps follow the held cap inputs, and the load rank is cleared
  // by reset and a permutation once loaded
  function automatic int clamp(int cap);
    return cap > CM_CLASS_SHARE ? CM_CLASS_SHARE : cap;
  endfunction

  logic setup_ok;
  always_comb begin
    automatic logic [CENTERS-1:0] column = '0;
    automatic logic rank_ok = 1'b1;
    setup_ok = u_disp.u_credit.loc_cap == clamp(cm_loc_cap);
    for (int p = 0; p < CLASSES; p++) begin
      if (u_disp.u_credit.class_cap[p*CAP_W+:CAP_W] != clamp(cm_class_cap[p*9+:9])) setup_ok = 1'b0;
    end
    for (int j = 0; j < CENTERS; j++) begin
      if ($countones(u_disp.rank_reg[j*CENTERS+:CENTERS]) != 1) rank_ok = 1'b0;
      column |= u_disp.rank_reg[j*CENTERS+:CENTERS];
    end
    if (column != '1 && u_disp.rank_reg != '0) rank_ok = 1'b0;
    if (u_disp.rank_reg == '0) rank_ok = 1'b1;
    if (!rank_ok) setup_ok = 1'b0;
  end

  // stage b: candidates loaded in the write cycle before
  logic [MOD_PORTS-1:0][CLASSES-1:0] cand_ok;
  logic [MOD_PORTS-1:0][CLASSES-1:0][CENTERS-1:0] cand_room_ok;

  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_cand
    for (genvar p = 0; p < CLASSES; p++) begin : g_class
      localparam int AP = a * CLASSES + p;
      wire [SLICE_W-1:0] free_idx = u_disp.free_idx[AP*SLICE_W+:SLICE_W];
      wire [MODULES-1:0] free_oms = u_disp.free_oms[AP*MODULES+:MODULES];
      wire [CENTERS-1:0] free_req = u_disp.free_req[AP*CENTERS+:CENTERS];
      wire [CENTERS-1:0] free_least = u_disp.free_least[AP*CENTERS+:CENTERS];
      wire [MODULES-1:0] head_oms = u_disp.mc_omset[AP*MODULES+:MODULES];
      wire [MODULES-1:0] after_oms = u_disp.after_oms[AP*MODULES+:MODULES];
      wire [QUEUE_W-1:0] free_queue = QUEUE_W'(queue_at(free_idx, p));

      always_comb begin
        cand_ok[a][p] = 1'b1;
        if (read_phase) begin
          if (after_oms != u_disp.mc_after[AP*MODULES+:MODULES]) cand_ok[a][p] = 1'b0;
          if (u_disp.free_vld[AP]) begin
            if (free_idx > PORTS || queue_count[a][free_queue] == 0
                || queue_inflight[a][free_queue] != 0
                || u_disp.free_two[AP] != (queue_count[a][free_queue] > 1)
                || free_oms != modules_at(a, free_idx, p)
                || $countones(free_least) > 1 || (free_least & ~free_req) != '0)
              cand_ok[a][p] = 1'b0;
          end
        end
      end

      for (genvar j = 0; j < CENTERS; j++) begin : g_cm
        localparam int APJ = AP * CENTERS + j;
        wire [SLICE_W-1:0] pin_idx = u_disp.pin_idx[APJ*SLICE_W+:SLICE_W];
        wire [MODULES-1:0] pin_oms = u_disp.pin_oms[APJ*MODULES+:MODULES];
        wire [QUEUE_W-1:0] pin_queue = QUEUE_W'(queue_at(pin_idx, p));

        always_comb begin
          cand_room_ok[a][p][j] = 1'b1;
          if (read_phase) begin
            if (u_disp.pin_vld[APJ]) begin
              if (pin_idx > PORTS || queue_count[a][pin_queue] == 0 || queue_pin[a][pin_queue] != j
                  || u_disp.pin_two[APJ] != (queue_count[a][pin_queue] > 1)
                  || pin_oms != modules_at(a, pin_idx, p) || !cell_room(j, pin_idx, p, pin_oms, 1)
                  || (u_disp.pin_cred2[APJ] && !cell_room(j, pin_idx, p, pin_oms, 2)))
                cand_room_ok[a][p][j] = 1'b0;
            end
            if (u_disp.free_vld[AP] && free_idx <= PORTS) begin
              if ((free_req[j] && !cell_room(j, free_idx, p, free_oms, 1))
                  || (u_disp.free_cred2[APJ] && !cell_room(j, free_idx, p, free_oms, 2)))
                cand_room_ok[a][p][j] = 1'b0;
            end
            if (u_disp.after_room[APJ] && !(cell_room(j, PORTS, p, after_oms & head_oms, 2)
                && cell_room(j, PORTS, p, after_oms & ~head_oms, 1)))
              cand_room_ok[a][p][j] = 1'b0;
          end
        end
      end
    end
  end

  // stage c in the write cycle, and the grant charged in the read cycle after
  logic [MOD_PORTS-1:0] match_vld;
  logic [MOD_PORTS-1:0][CM_W-1:0] match_link;
  logic [MOD_PORTS-1:0][CLASS_W-1:0] match_class;
  logic [MOD_PORTS-1:0][SLICE_W-1:0] match_idx;
  logic [MOD_PORTS-1:0][MODULES-1:0] match_oms;

  for (genvar b = 0; b < MOD_PORTS; b++) begin : g_match
    assign match_vld[b] = u_disp.u_match.g_pick[b].vld;
    assign match_link[b] = u_disp.u_match.g_pick[b].link;
    assign match_class[b] = u_disp.u_match.g_pick[b].cls;
    assign match_idx[b] = u_disp.u_match.g_pick[b].idx;
    assign match_oms[b] = u_disp.u_match.g_pick[b].oms;
  end

  logic [MOD_PORTS-1:0] pick_vld;
  logic [MOD_PORTS-1:0][CM_W-1:0] pick_link;
  logic [MOD_PORTS-1:0][CLASS_W-1:0] pick_class;
  logic [MOD_PORTS-1:0][SLICE_W-1:0] pick_idx;
  logic [MOD_PORTS-1:0][MODULES-1:0] pick_oms;

  always_comb begin
    for (int b = 0; b < MOD_PORTS; b++) begin
      if (read_phase) begin
        pick_vld[b] = u_disp.c_vld[b];
        pick_link[b] = u_disp.c_link[b*CM_W+:CM_W];
        pick_class[b] = u_disp.c_class[b*CLASS_W+:CLASS_W];
        pick_idx[b] = u_disp.c_idx[b*SLICE_W+:SLICE_W];
        pick_oms[b] = u_disp.c_oms[b*MODULES+:MODULES];
      end else begin
        pick_vld[b] = match_vld[b];
        pick_link[b] = match_link[b];
        pick_class[b] = match_class[b];
        pick_idx[b] = match_idx[b];
        pick_oms[b] = match_oms[b];
      end
    end
  end

  logic [MOD_PORTS-1:0] take_ok;
  logic links_ok;

  always_comb begin
    links_ok = 1'b1;
    for (int b = 0; b < MOD_PORTS; b++)
    for (int c = 0; c < b; c++)
    if (pick_vld[b] && pick_vld[c] && pick_link[b] == pick_link[c]) links_ok = 1'b0;
  end

  for (genvar b = 0; b < MOD_PORTS; b++) begin : g_take
    wire [QUEUE_W-1:0] queue = QUEUE_W'(queue_at(pick_idx[b], pick_class[b]));
    assign take_ok[b] = !pick_vld[b] || (pick_idx[b] <= PORTS && queue_count[b][queue] != 0
        && (queue_inflight[b][queue] == 0 || queue_pin[b][queue] == pick_link[b])
        && pick_oms[b] == modules_at(b, pick_idx[b], pick_class[b])
        && cell_room(pick_link[b], pick_idx[b], pick_class[b], pick_oms[b], 1));
  end

  // groups: location counts, pool counts, load, queue and member state,
  // candidates, grants
  logic [5:0] group_ok;
  logic past_valid = 1'b0;
  logic past_ok;

  assign group_ok = {
    &take_ok && links_ok && &grant_ok,
    &cand_ok && &cand_room_ok,
    &queue_ok && &member_ok && setup_ok,
    &load_ok,
    &pool_ok,
    &count_ok && fatal_ok && resync_ok
  };

  always_ff @(posedge clk) begin
    past_valid <= !rst;
    past_ok <= &group_ok;
  end

  always_comb begin
    if (!rst) begin
      if (past_valid) assume (past_ok);
      if (INV_GROUP < 0 || INV_GROUP == 0) h_counts : assert (group_ok[0]);
      if (INV_GROUP < 0 || INV_GROUP == 1) h_pools : assert (group_ok[1]);
      if (INV_GROUP < 0 || INV_GROUP == 2) h_load : assert (group_ok[2]);
      if (INV_GROUP < 0 || INV_GROUP == 3) h_queues : assert (group_ok[3]);
      if (INV_GROUP < 0 || INV_GROUP == 4) h_candidates : assert (group_ok[4]);
      if (INV_GROUP < 0 || INV_GROUP == 5) h_grants : assert (group_ok[5]);
    end
  end
`elsif PROGRESS
  // A class-0 unicast queue of the watched bank, chosen in reset, is
  // eligible in a slot when stage a finds it with a cell and credit for one
  // cell at a module in service, its pinned module if it has copies in
  // flight. One other class-0 queue of the bank, also chosen in reset, may
  // hold cells, and the bound of the interface specification with k = 1 is
  // two turns of URGENT_SLOTS + 4 eligible slots and one more to the matching
  // that grants it, and one more stage-a slot before the take. The other bank
  // is not restricted.
  logic [$clog2(MOD_PORTS)-1:0] bank;
  logic [$clog2(MOD_PORTS*MODULES)-1:0] port;
  logic [QUEUE_W-1:0] other;
  always_ff @(posedge clk) begin
    if (reset_cycles == 2'd0) begin
      bank  <= bank_choice;
      port  <= port_choice;
      other <= other_choice;
    end
  end

  localparam int BOUND = 2 * (URGENT + 4) + 1 + 1 + SLACK;
  logic [QUEUE_W-1:0] queue;
  logic inflight;
  logic credit;
  logic eligible;
  logic taken;
  logic [5:0] waited;

  assign queue = QUEUE_W'(port * CLASSES);
  always_comb begin
    inflight = 1'b0;
    credit = 1'b0;
    for (int j = 0; j < CENTERS; j++) begin
      for (int o = 0; o < MODULES; o++) if (copies[bank][queue][j][o] != 0) inflight = 1'b1;
    end
    for (int j = 0; j < CENTERS; j++) begin
      if (u_disp.cred1_uc[j*CLASSES*PORTS+port]
          && (!inflight || queue_pin[bank][queue] == j))
        credit = 1'b1;
    end
  end
  assign eligible = stored[bank][queue] != 0 && credit;
  assign taken = u_disp.take_vld[bank] && u_disp.take_queue[bank*QUEUE_W+:QUEUE_W] == queue;

  // the same count for a pinned queue alone
  logic [5:0] waited_pinned;

  always_ff @(posedge clk) begin
    if (rst || taken) begin
      waited <= '0;
      waited_pinned <= '0;
    end else if (u_disp.load_a) begin
      waited <= eligible ? waited + 6'd1 : '0;
      waited_pinned <= eligible && inflight ? waited_pinned + 6'd1 : '0;
    end
  end

  always_comb begin
    if (!rst) begin
      assume (cm_enable == '1);
      assume (other < QUEUES && other % CLASSES == 0);
      for (int a = 0; a < MOD_PORTS; a++) begin
        automatic logic [QUEUE_W-1:0] q = enq_queue[a*QUEUE_W+:QUEUE_W];
        if (enq_vld[a] && a == bank && q % CLASSES == 0) assume (q == queue || q == other);
      end
      if (PINNED_ONLY) a_class0_pinned : assert (waited_pinned <= BOUND);
      else a_class0_bound : assert (waited <= BOUND);
      c_waiting : cover (waited == BOUND);
    end
  end
`else
  always_comb begin
    if (!rst) begin
      a_count : assert (&count_ok);
      a_pool : assert (&pool_ok);
      a_queue : assert (&queue_ok);
      a_load : assert (&load_ok);
      a_members : assert (&member_ok);
      a_grant : assert (&grant_ok);
      a_no_fatal : assert (fatal_ok);
    end
  end
`endif

`ifdef REACH
  // witnesses that the bound reaches a location at its cap and a queue that
  // moves to another center module
  logic [MOD_PORTS-1:0][QUEUES-1:0] was_granted;
  logic [MOD_PORTS-1:0][QUEUES-1:0][CM_W-1:0] first_link;
  logic moved;

  always_ff @(posedge clk) begin
    if (rst) begin
      was_granted <= '0;
      moved <= 1'b0;
    end else begin
      for (int a = 0; a < MOD_PORTS; a++) begin
        automatic logic [QUEUE_W-1:0] q = u_disp.take_queue[a*QUEUE_W+:QUEUE_W];
        automatic logic [CM_W-1:0] j = u_disp.take_link[a*CM_W+:CM_W];
        if (u_disp.take_vld[a]) begin
          if (!was_granted[a][q]) first_link[a][q] <= j;
          was_granted[a][q] <= 1'b1;
          if (was_granted[a][q] && first_link[a][q] != j) moved <= 1'b1;
        end
      end
    end
  end

  logic at_cap;
  always_comb begin
    at_cap = 1'b0;
    for (int j = 0; j < CENTERS; j++)
    for (int o = 0; o < MODULES; o++)
    for (int l = 0; l < BANK_LOCS; l++)
    if (location_cells(j, o, l) == 1 + u_disp.u_credit.loc_cap) at_cap = 1'b1;
  end

  always_comb begin
    if (!rst) begin
      c_cap_two : cover (at_cap && u_disp.u_credit.loc_cap >= 1);
      c_cap_three : cover (at_cap && u_disp.u_credit.loc_cap >= 2);
      c_moved : cover (moved);
    end
  end
`endif

endmodule
