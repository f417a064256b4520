module fv_om_bank #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS   = 2,
    parameter int MODULES   = 2,
    parameter int CLASSES   = 2,
    parameter int INV_GROUP = -1
) (
    input logic clk,
    input logic [CENTERS-1:0] s_link_vld,
    input logic [CENTERS-1:0] s_link_sop,
    input logic [CENTERS-1:0] link_port,
    input logic [CENTERS-1:0] link_class,
    input logic [CENTERS-1:0] link_mc,
    input logic [CENTERS*MOD_PORTS-1:0] link_members,
    input logic [MOD_PORTS-1:0] deq_vld,
    input logic [MOD_PORTS-1:0] deq_class,
    input logic [MOD_PORTS-1:0] deq_drop,
    input logic watch_start,
    input logic [$clog2(CENTERS)-1:0] watch_link,
    input logic [$clog2(MOD_PORTS)-1:0] watch_port
);

  `include "flo_defs.vh"

  localparam int BANKS = CENTERS * MOD_PORTS;
  localparam int QUEUES_OUT = MOD_PORTS * CLASSES;
  localparam int TAG_LANE_DEPTH = 2 + OM_CLASS_SHARE;
  localparam int TAG_DEPTH = CENTERS * TAG_LANE_DEPTH;
  localparam int TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam int TAG_W = CM_W + OM_ADDR_W + HDR_LEN_W + 1;

  logic rst = 1'b1;
  always_ff @(posedge clk) rst <= 1'b0;

  // control words without errors, cell data reduced to zero
  logic [CENTERS*CTL_CODE_BITS-1:0] s_link_ctl;
  for (genvar j = 0; j < CENTERS; j++) begin : g_ctl
    logic [WORD_BITS-1:0] ctl_word;
    logic [WORD_BITS-1:0] map_word;
    always_comb begin
      ctl_word = '0;
      ctl_word[CTL_DEST_LSB+:IN_W] = link_port[j];
      ctl_word[CTL_MC_BIT] = link_mc[j];
      ctl_word[CTL_CLASS_LSB+:CLASS_W] = link_class[j];
      map_word = '0;
      map_word[MOD_PORTS-1:0] = link_members[j*MOD_PORTS+:MOD_PORTS];
    end
    flo_secded_enc ctl_enc (
        .data(ctl_word),
        .code(s_link_ctl[j*CTL_CODE_BITS+:CODE_BITS])
    );
    flo_secded_enc map_enc (
        .data(map_word),
        .code(s_link_ctl[j*CTL_CODE_BITS+CODE_BITS+:CODE_BITS])
    );
  end

  logic [QUEUES_OUT-1:0] head_vld;
  logic [MOD_PORTS-1:0] rd_vld;
  logic [MOD_PORTS-1:0] m_ret_vld;
  logic fatal_ctl_double;
  logic [CENTERS-1:0] fatal_ctl_link;
  logic fatal_count_range;
  logic fatal_tag_overflow;

  flo_om #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_om (
      .clk               (clk),
      .rst               (rst),
      .module_id         ({MOD_W{1'b0}}),
      .s_link_vld        (s_link_vld),
      .s_link_sop        (s_link_sop),
      .s_link_data       ('0),
      .s_link_ctl        (s_link_ctl),
      .head_vld          (head_vld),
      .head_len          (),
      .deq_vld           (deq_vld),
      .deq_class         (deq_class),
      .deq_drop          (deq_drop),
      .rd_vld            (rd_vld),
      .rd_data           (),
      .rd_poison         (),
      .rd_class          (),
      .rd_stamp          (),
      .rd_src            (),
      .rd_len            (),
      .m_ret_vld         (m_ret_vld),
      .m_ret_dst         (),
      .m_ret_payload     (),
      .link_sbe_vld      (),
      .link_sbe_src      (),
      .link_sbe_class    (),
      .ecc_sbe_vld       (),
      .ecc_dbe_vld       (),
      .fatal_ctl_double  (fatal_ctl_double),
      .fatal_ctl_link    (fatal_ctl_link),
      .fatal_count_range (fatal_count_range),
      .fatal_tag_overflow(fatal_tag_overflow)
  );

  // each link sends a cell as a head beat and a tail beat in the next cycle
  logic [CENTERS-1:0] tail_due;
  always_ff @(posedge clk) begin
    if (rst) tail_due <= '0;
    else tail_due <= s_link_vld & s_link_sop;
  end

  // credits upstream keep room in every bank and tag FIFO a cell goes to
  always_comb begin
    if (rst) assume (s_link_vld == '0 && deq_vld == '0);
    for (int j = 0; j < CENTERS; j++) begin
      if (tail_due[j])
        assume (s_link_vld[j] && !s_link_sop[j]);
        else if (s_link_vld[j]) assume (s_link_sop[j]);
      if (s_link_vld[j] && s_link_sop[j] && link_mc[j])
        assume (link_members[j*MOD_PORTS+:MOD_PORTS] != '0);
      assume (!u_om.link_no_room[j]);
    end
    assume (u_om.tag_overflow == '0);
  end

  // one watched cell, known by its bank and address
  localparam int BANK_W = $clog2(BANKS);
  wire [BANK_W-1:0] watch_bank_now = watch_link * MOD_PORTS + watch_port;
  logic written;
  logic queued;
  logic requested;
  logic done;
  logic [BANK_W-1:0] watch_bank;
  logic [$clog2(CENTERS)-1:0] wlink;
  logic [$clog2(MOD_PORTS)-1:0] wport;
  logic [CLASS_W-1:0] wclass;
  logic [OM_ADDR_W-1:0] watch_addr;
  logic [TAG_COUNT_W-1:0] ahead;
  wire watch_fire = watch_start && u_om.bank_we[watch_bank_now] && !rst
      && !written && !queued && !requested && !done;
  wire [$clog2(QUEUES_OUT)-1:0] wqueue = wport * CLASSES + wclass;

  // per-queue views of the tag FIFOs
  logic [QUEUES_OUT-1:0] tag_do_pop;
  logic [QUEUES_OUT-1:0][TAG_COUNT_W-1:0] tag_count;
  logic [QUEUES_OUT-1:0][TAG_W-1:0] tag_head;
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_port
    for (genvar c = 0; c < CLASSES; c++) begin : g_class
      assign tag_do_pop[a*CLASSES+c] = u_om.g_tag_port[a].g_tag[c].tag.do_pop;
      assign tag_count[a*CLASSES+c]  = u_om.g_tag_port[a].g_tag[c].tag.count_reg;
      assign tag_head[a*CLASSES+c]   = u_om.tag_head[(a*CLASSES+c)*TAG_W+:TAG_W];
    end
  end

  // pushes of the watched cell's cycle from lower links go ahead of it
  logic [TAG_COUNT_W-1:0] lower;
  always_comb begin
    lower = '0;
    for (int j = 0; j < CENTERS; j++) if (j < wlink) lower += u_om.push_vld_reg[wqueue*CENTERS+j];
  end

  wire [OM_ADDR_W-1:0] watch_read_addr = u_om.req_addr[wport*OM_ADDR_W+:OM_ADDR_W];
  wire watch_freed = u_om.bank_free[watch_bank] && watch_read_addr == watch_addr;
  wire head_is_watched = tag_head[wqueue][CM_W-1:0] == wlink
      && tag_head[wqueue][CM_W+:OM_ADDR_W] == watch_addr;

  always_ff @(posedge clk) begin
    if (rst) begin
      written <= 1'b0;
      queued <= 1'b0;
      requested <= 1'b0;
      done <= 1'b0;
      ahead <= '0;
    end else if (watch_fire) begin
      written <= 1'b1;
      watch_bank <= watch_bank_now;
      wlink <= watch_link;
      wport <= watch_port;
      wclass <= u_om.link_class[watch_link*CLASS_W+:CLASS_W];
      watch_addr <= u_om.bank_wr_addr[watch_bank_now*OM_ADDR_W+:OM_ADDR_W];
    end else if (written) begin
      written <= 1'b0;
      queued  <= 1'b1;
      ahead   <= tag_count[wqueue] - tag_do_pop[wqueue] + lower;
    end else if (queued && tag_do_pop[wqueue]) begin
      if (ahead == 0) begin
        queued <= 1'b0;
        requested <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end else if (requested) begin
      requested <= 1'b0;
      done <= 1'b1;
    end else if (done && u_om.bank_we[watch_bank]
        && u_om.bank_wr_addr[watch_bank*OM_ADDR_W+:OM_ADDR_W] == watch_addr) begin
      done <= 1'b0;
    end
  end

  // a write takes a free address and a release frees a stored cell
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    wire [OM_ADDR_W-1:0] write_addr = u_om.bank_wr_addr[b*OM_ADDR_W+:OM_ADDR_W];
    wire [OM_ADDR_W-1:0] free_addr = u_om.req_addr[(b%MOD_PORTS)*OM_ADDR_W+:OM_ADDR_W];
    always_comb begin
      if (!rst) begin
        if (u_om.bank_we[b]) a_write_free : assert (!u_om.bank_used[b*OM_DEPTH+write_addr]);
        if (u_om.bank_free[b]) a_free_used : assert (u_om.bank_used[b*OM_DEPTH+free_addr]);
      end
    end
  end

  // the watched cell leaves its (port, class) queue after every earlier cell
  // and before any later one, its address is held until then, and it is
  // released once
  always_comb begin
    if (!rst) begin
      a_no_fatal : assert (!fatal_ctl_double && !fatal_count_range && !fatal_tag_overflow);
      if (queued && tag_do_pop[wqueue]) a_in_order : assert (head_is_watched == (ahead == 0));
      if (queued) a_not_lost : assert (tag_count[wqueue] > ahead);
      if (queued || requested) begin
        a_held : assert (u_om.bank_used[watch_bank*OM_DEPTH+watch_addr]);
        a_not_overwritten :
        assert (!(u_om.bank_we[watch_bank]
            && u_om.bank_wr_addr[watch_bank*OM_ADDR_W+:OM_ADDR_W] == watch_addr));
        a_not_early : assert (queued || watch_freed);
      end
      if (queued) a_no_early_free : assert (!watch_freed);
      if (done) a_read_once : assert (!watch_freed);
    end
  end

`ifdef INDUCTION
  // shadow of every bank address: free, written with its tag push pending,
  // queued at a place in its (port, class) tag FIFO, or popped with its
  // release pending
  localparam int SEQ_W = TAG_COUNT_W;
  localparam int LANE_W = $clog2(CENTERS);
  localparam int ROW_W = $clog2(TAG_LANE_DEPTH);
  localparam logic [1:0] CELL_FREE = 2'd0;
  localparam logic [1:0] CELL_PUSHING = 2'd1;
  localparam logic [1:0] CELL_QUEUED = 2'd2;
  localparam logic [1:0] CELL_RELEASING = 2'd3;

  logic [BANKS-1:0][OM_DEPTH-1:0][1:0] state;
  logic [BANKS-1:0][OM_DEPTH-1:0][CLASS_W-1:0] cls;
  logic [BANKS-1:0][OM_DEPTH-1:0][SEQ_W-1:0] seq;
  logic [QUEUES_OUT-1:0][SEQ_W-1:0] push_seq;
  logic [QUEUES_OUT-1:0][SEQ_W-1:0] pop_seq;
  wire write_cycle = u_om.phase_reg == PHASE_WRITE;
  logic [BANKS-1:0] bank_ok;
  logic [BANKS*CLASSES-1:0] push_ok;
  logic [BANKS*OM_DEPTH-1:0] addr_ok;
  logic [QUEUES_OUT*TAG_DEPTH-1:0] entry_ok;
  logic [QUEUES_OUT-1:0] tag_ok;
  logic watch_ok;

  always_ff @(posedge clk) begin
    if (rst) begin
      state <= '0;
      push_seq <= '0;
      pop_seq <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        automatic logic [OM_ADDR_W-1:0] wa = u_om.bank_wr_addr[b*OM_ADDR_W+:OM_ADDR_W];
        automatic logic [OM_ADDR_W-1:0] fa = u_om.req_addr[(b%MOD_PORTS)*OM_ADDR_W+:OM_ADDR_W];
        if (u_om.bank_we[b]) begin
          state[b][wa] <= CELL_PUSHING;
          cls[b][wa]   <= u_om.link_class[(b/MOD_PORTS)*CLASS_W+:CLASS_W];
        end
        if (u_om.bank_free[b]) state[b][fa] <= CELL_FREE;
      end
      for (int q = 0; q < QUEUES_OUT; q++) begin
        automatic logic [SEQ_W-1:0] next_seq = push_seq[q];
        for (int j = 0; j < CENTERS; j++) begin
          automatic int b = j * MOD_PORTS + q / CLASSES;
          automatic logic [OM_ADDR_W-1:0] pa = u_om.push_addr_reg[b*OM_ADDR_W+:OM_ADDR_W];
          if (u_om.push_vld_reg[q*CENTERS+j]) begin
            state[b][pa] <= CELL_QUEUED;
            seq[b][pa]   <= next_seq;
            next_seq = next_seq + 1'b1;
          end
        end
        push_seq[q] <= next_seq;
        if (tag_do_pop[q]) begin
          automatic int b = tag_head[q][CM_W-1:0] * MOD_PORTS + q / CLASSES;
          state[b][tag_head[q][CM_W+:OM_ADDR_W]] <= CELL_RELEASING;
          pop_seq[q] <= pop_seq[q] + 1'b1;
        end
      end
    end
  end

  // induction invariants, banks and pending pushes and releases
  for (genvar b = 0; b < BANKS; b++) begin : g_shadow
    localparam int J = b / MOD_PORTS;
    localparam int P = b % MOD_PORTS;
    wire [OM_DEPTH-1:0] used = u_om.bank_used[b*OM_DEPTH+:OM_DEPTH];
    wire [OM_ADDR_W-1:0] free_addr = u_om.bank_wr_addr[b*OM_ADDR_W+:OM_ADDR_W];
    wire [OM_ADDR_W-1:0] push_addr = u_om.push_addr_reg[b*OM_ADDR_W+:OM_ADDR_W];
    wire [TAG_W-1:0] req_tag = u_om.g_port[P].req_tag_reg;
    wire req_vld = u_om.g_port[P].req_vld_reg;
    assign bank_ok[b] = (!write_cycle
        || (u_om.bank_full[b] == (&used) && (u_om.bank_full[b] || !used[free_addr])))
        && (!(req_vld && req_tag[CM_W-1:0] == J)
        || (!write_cycle && state[b][req_tag[CM_W+:OM_ADDR_W]] == CELL_RELEASING));
    for (genvar c = 0; c < CLASSES; c++) begin : g_push
      assign push_ok[b*CLASSES+c] = !u_om.push_vld_reg[(P*CLASSES+c)*CENTERS+J]
          || (!write_cycle && state[b][push_addr] == CELL_PUSHING && cls[b][push_addr] == c);
    end
    for (genvar a = 0; a < OM_DEPTH; a++) begin : g_addr
      wire [$clog2(QUEUES_OUT)-1:0] q = P * CLASSES + cls[b][a];
      wire [SEQ_W-1:0] place = seq[b][a] - pop_seq[q];
      wire [TAG_W-1:0] entry = tag_at(q, place);
      assign addr_ok[b*OM_DEPTH+a] = used[a] == (state[b][a] != CELL_FREE)
          && (state[b][a] != CELL_PUSHING || (!write_cycle && cls[b][a] < CLASSES
          && push_addr == a && u_om.push_vld_reg[q*CENTERS+J]))
          && (state[b][a] != CELL_QUEUED || (cls[b][a] < CLASSES && place < tag_count[q]
          && entry[CM_W-1:0] == J && entry[CM_W+:OM_ADDR_W] == a))
          && (state[b][a] != CELL_RELEASING || (!write_cycle && req_vld
          && req_tag[CM_W-1:0] == J && req_tag[CM_W+:OM_ADDR_W] == a));
    end
  end

  // induction invariants, tag FIFOs, with each entry named by its place
  // behind the head
  logic [TAG_W-1:0] slot_of[QUEUES_OUT][TAG_DEPTH];

  function automatic logic [TAG_W-1:0] tag_at(input logic [$clog2(QUEUES_OUT)-1:0] q,
                                              input logic [SEQ_W-1:0] place);
    tag_at = '0;
    for (int k = 0; k < TAG_DEPTH; k++) if (place == k) tag_at = slot_of[q][k];
  endfunction

  for (genvar p = 0; p < MOD_PORTS; p++) begin : g_tag_port
    for (genvar c = 0; c < CLASSES; c++) begin : g_tag_class
      localparam int Q = p * CLASSES + c;
      wire [LANE_W-1:0] head_lane = u_om.g_tag_port[p].g_tag[c].tag.head_lane_reg;
      wire [ROW_W-1:0] head_row = u_om.g_tag_port[p].g_tag[c].tag.head_row_reg;
      wire [LANE_W-1:0] tail_lane = u_om.g_tag_port[p].g_tag[c].tag.tail_lane_reg;
      wire [ROW_W-1:0] tail_row = u_om.g_tag_port[p].g_tag[c].tag.tail_row_reg;
      wire [ROW_W+LANE_W-1:0] tail_flat = {head_row, head_lane} + tag_count[Q];
      for (genvar k = 0; k < TAG_DEPTH; k++) begin : g_slot
        wire [ROW_W+LANE_W-1:0] flat = {head_row, head_lane} + k;
        wire [LANE_W-1:0] lane = flat[LANE_W-1:0];
        wire [ROW_W-1:0] row = flat[LANE_W+:ROW_W];
        wire [TAG_W-1:0] lane_value[CENTERS];
        for (genvar m = 0; m < CENTERS; m++) begin : g_lane
          assign lane_value[m] = u_om.g_tag_port[p].g_tag[c].tag.g_lane[m].entry_reg[row];
        end
        wire [TAG_W-1:0] value = lane_value[lane];
        wire [BANK_W-1:0] bank = value[CM_W-1:0] * MOD_PORTS + p;
        wire [OM_ADDR_W-1:0] addr = value[CM_W+:OM_ADDR_W];
        wire [SEQ_W-1:0] place = pop_seq[Q] + k;
        assign slot_of[Q][k] = value;
        assign entry_ok[Q*TAG_DEPTH+k] = k >= tag_count[Q] || (state[bank][addr] == CELL_QUEUED
            && cls[bank][addr] == c && seq[bank][addr] == place);
      end
      assign tag_ok[Q] = tag_count[Q] == push_seq[Q] - pop_seq[Q] && tag_count[Q] <= TAG_DEPTH
          && {tail_row, tail_lane} == tail_flat
          && (tag_count[Q] == 0 || tag_head[Q] == slot_of[Q][0]);
    end
  end

  // induction invariants, watched cell
  always_comb begin
    watch_ok = written + queued + requested + done <= 1;
    if (written || queued || requested || done) begin
      watch_ok = watch_ok && watch_bank == wlink * MOD_PORTS + wport && wclass < CLASSES;
    end
    if (written) begin
      watch_ok = watch_ok && !write_cycle && state[watch_bank][watch_addr] == CELL_PUSHING
          && cls[watch_bank][watch_addr] == wclass;
    end
    if (queued) begin
      watch_ok = watch_ok && state[watch_bank][watch_addr] == CELL_QUEUED
          && cls[watch_bank][watch_addr] == wclass
          && seq[watch_bank][watch_addr] - pop_seq[wqueue] == ahead;
    end
    if (requested) watch_ok = watch_ok && state[watch_bank][watch_addr] == CELL_RELEASING;
    if (done) watch_ok = watch_ok && state[watch_bank][watch_addr] == CELL_FREE;
  end

  // The invariants are gathered in four groups: banks and pending pushes,
  // addresses, tag FIFOs, watched cell. A job can assert one group while it
  // assumes every group in the cycle before, which makes its induction step
  // far smaller.
  wire [3:0] group_ok = {watch_ok, &entry_ok && &tag_ok, &addr_ok, &bank_ok && &push_ok};
  logic past_ok;
  logic past_valid;

  always_ff @(posedge clk) begin
    past_valid <= !rst;
    past_ok <= &group_ok;
  end

  always_comb begin
    if (!rst) begin
      if (past_valid) assume (past_ok);
      if (INV_GROUP < 0 || INV_GROUP == 0) h_banks : assert (group_ok[0]);
      if (INV_GROUP < 0 || INV_GROUP == 1) h_addresses : assert (group_ok[1]);
      if (INV_GROUP < 0 || INV_GROUP == 2) h_tags : assert (group_ok[2]);
      if (INV_GROUP < 0 || INV_GROUP == 3) h_watch : assert (group_ok[3]);
    end
  end
`endif

endmodule
