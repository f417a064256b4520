module fv_im_store #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS   = 2,
    parameter int MODULES   = 2,
    parameter int CLASSES   = 2,
    parameter int INV_GROUP = -1
) (
    input logic clk,
    input logic admit_vld,
    input logic [$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] admit_queue,
    input logic cell_vld,
    input logic cell_keep,
    input logic gnt_vld,
    input logic [$clog2(MOD_PORTS*MODULES*CLASSES+CLASSES)-1:0] gnt_queue,
    input logic watch_start
);

  `include "flo_defs.vh"

  localparam int COUNT_W = $clog2(IM_DEPTH + 1);
  localparam int PENDING_DEPTH = 4;

  logic rst = 1'b1;
  logic phase;
  always_ff @(posedge clk) begin
    rst   <= 1'b0;
    phase <= rst ? PHASE_WRITE : !phase;
  end

  logic rel_vld;
  logic [QUEUE_W-1:0] rel_queue;
  logic enq_vld;
  logic [QUEUE_W-1:0] enq_queue;
  logic [MODULES-1:0] enq_omset;
  logic out_vld;
  logic [QUEUE_W-1:0] out_queue;
  logic [CELL_CODE_BITS-1:0] out_cell;
  logic [CTL_CODE_BITS-1:0] out_ctl;
  logic ctl_double;
  logic range_err;

  flo_im_store #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_store (
      .clk        (clk),
      .rst        (rst),
      .phase      (phase),
      .admit_vld  (admit_vld),
      .admit_queue(admit_queue),
      .cell_vld   (cell_vld),
      .cell_keep  (cell_keep),
      .cell_data  ('0),
      .cell_ctl   ('0),
      .rel_vld    (rel_vld),
      .rel_queue  (rel_queue),
      .enq_vld    (enq_vld),
      .enq_queue  (enq_queue),
      .enq_omset  (enq_omset),
      .gnt_vld    (gnt_vld),
      .gnt_queue  (gnt_queue),
      .out_vld    (out_vld),
      .out_queue  (out_queue),
      .out_cell   (out_cell),
      .out_ctl    (out_ctl),
      .ctl_double (ctl_double),
      .range_err  (range_err)
  );

  // cells stored and cells not yet granted, per queue
  logic [QUEUES-1:0][COUNT_W-1:0] stored;
  logic [QUEUES-1:0][COUNT_W-1:0] waiting;
  logic [$clog2(QUEUES*IM_DEPTH+1)-1:0] total;
  logic [2:0] pending;
  wire do_write = u_store.enq;
  wire [QUEUE_W-1:0] write_queue = u_store.pend_queue;
  wire [IM_ADDR_W-1:0] write_addr = u_store.alloc_addr;
  wire do_read = u_store.free_push;
  wire [QUEUE_W-1:0] read_queue = u_store.rd_queue_reg;
  wire [IM_ADDR_W-1:0] read_addr = u_store.rd_addr_reg;

  always_comb begin
    total = '0;
    for (int q = 0; q < QUEUES; q++) total += stored[q];
  end

  always_ff @(posedge clk) begin
    if (rst) pending <= '0;
    else pending <= pending + admit_vld - cell_vld;
    for (int q = 0; q < QUEUES; q++) begin
      if (rst) begin
        stored[q]  <= '0;
        waiting[q] <= '0;
      end else begin
        stored[q] <= stored[q] + (do_write && write_queue == q) - (do_read && read_queue == q);
        waiting[q] <= waiting[q] + (do_write && write_queue == q)
            - (gnt_vld && phase == PHASE_WRITE && gnt_queue == q);
      end
    end
  end

  // admission keeps a cell's queue ahead of it and an address for every cell
  // admitted and not yet released, and the dispatcher grants only cells not
  // yet granted
  always_comb begin
    if (rst) assume (!admit_vld && !cell_vld && !gnt_vld);
    if (admit_vld)
      assume (admit_queue < QUEUES && (pending < PENDING_DEPTH || cell_vld)
        && total + pending < IM_DEPTH);
    if (cell_vld) assume (phase == PHASE_WRITE && pending != 0);
    if (gnt_vld) assume (phase == PHASE_WRITE && gnt_queue < QUEUES && waiting[gnt_queue] != 0);
  end

  // one watched cell, known by its address, with the cells ahead of it counted
  logic watching;
  logic done;
  logic [QUEUE_W-1:0] watch_queue;
  logic [IM_ADDR_W-1:0] watch_addr;
  logic [COUNT_W-1:0] ahead;
  wire watch_fire = watch_start && do_write && !watching && !done && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      watching <= 1'b0;
      done <= 1'b0;
      ahead <= '0;
    end else if (watch_fire) begin
      watching <= 1'b1;
      watch_queue <= write_queue;
      watch_addr <= write_addr;
      ahead <= stored[write_queue];
    end else if (watching && do_read && read_queue == watch_queue) begin
      if (ahead == 0) begin
        watching <= 1'b0;
        done <= 1'b1;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end else if (done && do_write && write_addr == watch_addr) begin
      done <= 1'b0;
    end
  end

  // the watched cell leaves its queue after every earlier cell and before any
  // later one, its address is not reused while it waits, and it is read once
  always_comb begin
    if (!rst) begin
      a_no_range_err : assert (!range_err);
      a_release : assert (rel_vld == ((cell_vld && !cell_keep) || do_read));
      if (watching && do_read && read_queue == watch_queue) begin
        a_in_order : assert ((read_addr == watch_addr) == (ahead == 0));
      end
      if (watching) begin
        a_not_lost : assert (stored[watch_queue] > ahead);
        a_not_overwritten : assert (!(do_write && write_addr == watch_addr));
        a_live : assert (u_store.live_reg[watch_queue]);
      end
      if (done) a_read_once : assert (!(do_read && read_addr == watch_addr));
    end
  end

`ifdef INDUCTION
  // shadow of every address: held, its queue and its place in it, or its
  // slot in the recycled list once freed
  localparam int SEQ_W = IM_ADDR_W;
  logic [IM_DEPTH-1:0] used;
  logic [IM_DEPTH-1:0][QUEUE_W-1:0] owner;
  logic [IM_DEPTH-1:0][SEQ_W-1:0] seq;
  logic [QUEUES-1:0][SEQ_W-1:0] enq_seq;
  logic [QUEUES-1:0][SEQ_W-1:0] deq_seq;
  logic [IM_DEPTH-1:0][IM_ADDR_W-1:0] prev;

  always_ff @(posedge clk) begin
    if (rst) begin
      used <= '0;
      enq_seq <= '0;
      deq_seq <= '0;
    end else begin
      if (do_write) begin
        used[write_addr] <= 1'b1;
        owner[write_addr] <= write_queue;
        seq[write_addr] <= enq_seq[write_queue];
        prev[write_addr] <= u_store.tail_reg[write_queue];
        enq_seq[write_queue] <= enq_seq[write_queue] + 1'b1;
      end
      if (do_read) begin
        used[read_addr] <= 1'b0;
        seq[read_addr] <= u_store.free_wr_ptr_reg;
        deq_seq[read_queue] <= deq_seq[read_queue] + 1'b1;
      end
    end
  end

  // induction invariants
  wire write_cycle = phase == PHASE_WRITE;
  wire [COUNT_W-1:0] fresh = u_store.fresh_reg;
  wire [COUNT_W-1:0] free_count = u_store.free_count_reg;
  wire [IM_ADDR_W-1:0] free_rd = u_store.free_rd_ptr_reg;
  wire [IM_ADDR_W-1:0] free_wr = u_store.free_wr_ptr_reg;
  wire done_vld = u_store.done_vld_reg;
  wire [QUEUE_W-1:0] done_queue = u_store.done_queue_reg;
  wire [IM_ADDR_W-1:0] next_read = u_store.next_rdata;
  wire [IM_ADDR_W-1:0] free_read = u_store.free_rdata;

  function automatic logic [COUNT_W-1:0] ring_offset(input logic [IM_ADDR_W-1:0] slot);
    ring_offset = (slot >= free_rd) ? slot - free_rd : slot + IM_DEPTH - free_rd;
  endfunction

  // The invariants are gathered in four groups: counts and pipeline, queues,
  // addresses, free list. A job can assert one group while it assumes every
  // group in the cycle before, which makes its induction step far smaller.
  logic count_ok;
  logic [PENDING_DEPTH-1:0] pending_ok;
  logic [QUEUES-1:0] queue_ok;
  logic [IM_DEPTH-1:0] addr_ok;
  logic [IM_DEPTH-1:0] free_ok;

  always_comb begin
    count_ok = !(u_store.rd_vld_reg && write_cycle) && !(done_vld && !write_cycle)
        && fresh <= IM_DEPTH && total + pending <= IM_DEPTH
        && pending == u_store.pend_count && pending <= PENDING_DEPTH
        && total + free_count + IM_DEPTH - fresh == IM_DEPTH
        && (!done_vld || total + pending < IM_DEPTH)
        && free_rd < IM_DEPTH && free_wr < IM_DEPTH && free_count <= IM_DEPTH
        && ring_offset(free_wr) == (free_count == IM_DEPTH ? 0 : free_count);
    if (write_cycle && free_count != 0 && !(done_vld && free_count == 1)) begin
      count_ok = count_ok && free_read == u_store.free_ram.flops.mem_reg[free_rd];
    end
    if (u_store.rd_vld_reg) begin
      count_ok = count_ok && read_queue < QUEUES && u_store.live_reg[read_queue]
          && read_addr == u_store.head_reg[read_queue] && read_addr < IM_DEPTH
          && used[read_addr] && owner[read_addr] == read_queue
          && seq[read_addr] == deq_seq[read_queue];
    end
    if (done_vld) begin
      count_ok = count_ok && done_queue < QUEUES && u_store.done_hit_reg == (1 << done_queue)
          && u_store.done_last_reg == (stored[done_queue] == 0);
      if (stored[done_queue] != 0) begin
        count_ok = count_ok && next_read < IM_DEPTH && used[next_read]
            && owner[next_read] == done_queue && seq[next_read] == deq_seq[done_queue];
      end
    end else begin
      count_ok = count_ok && u_store.done_hit_reg == '0;
    end
    count_ok = count_ok && !(watching && done);
    if (watching || done) count_ok = count_ok && watch_addr < IM_DEPTH;
    if (watching) begin
      count_ok = count_ok && watch_queue < QUEUES && used[watch_addr]
          && owner[watch_addr] == watch_queue && seq[watch_addr] - deq_seq[watch_queue] == ahead;
    end
    if (done) count_ok = count_ok && !used[watch_addr];
  end

  for (genvar p = 0; p < PENDING_DEPTH; p++) begin : g_pending
    wire [1:0] offset = p - u_store.pending.rd_ptr_reg;
    assign pending_ok[p] = offset >= pending || u_store.pending.data_reg[p] < QUEUES;
  end

  // the oldest cell of each queue, which the head register names except in
  // the cycle that completes a read
  logic [QUEUES-1:0][IM_ADDR_W-1:0] oldest;
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      oldest[q] = (done_vld && done_queue == q) ? next_read : u_store.head_reg[q];
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    wire [IM_ADDR_W-1:0] h = u_store.head_reg[q];
    wire [IM_ADDR_W-1:0] t = u_store.tail_reg[q];
    wire granted = u_store.rd_vld_reg && read_queue == q;
    wire finishing = done_vld && done_queue == q;
    assign queue_ok[q] = stored[q] == enq_seq[q] - deq_seq[q] && stored[q] <= IM_DEPTH
        && waiting[q] == stored[q] - granted
        && u_store.live_reg[q] == (stored[q] != 0 || (finishing && u_store.done_last_reg))
        && (stored[q] == 0 || finishing
        || (h < IM_DEPTH && used[h] && owner[h] == q && seq[h] == deq_seq[q]))
        && (stored[q] == 0
        || (t < IM_DEPTH && used[t] && owner[t] == q && seq[t] == enq_seq[q] - 1'b1));
  end

  for (genvar a = 0; a < IM_DEPTH; a++) begin : g_addr
    wire [IM_ADDR_W-1:0] n = u_store.next_ram.flops.mem_reg[a];
    wire [IM_ADDR_W-1:0] f = u_store.free_ram.flops.mem_reg[a];
    wire [  QUEUE_W-1:0] q = owner[a];
    wire [IM_ADDR_W-1:0] p = prev[a];
    assign addr_ok[a] = !used[a] || (a < fresh && q < QUEUES
        && seq[a] - deq_seq[q] < stored[q]
        && (seq[a] == deq_seq[q] ? a == oldest[q] : (p < IM_DEPTH && used[p] && owner[p] == q
        && seq[p] == seq[a] - 1'b1 && u_store.next_ram.flops.mem_reg[p] == a))
        && (seq[a] == enq_seq[q] - 1'b1
        || (n < IM_DEPTH && used[n] && owner[n] == q && seq[n] == seq[a] + 1'b1)));
    assign free_ok[a] = (used[a] || a >= fresh || (seq[a] < IM_DEPTH && ring_offset(
        seq[a]
    ) < free_count && u_store.free_ram.flops.mem_reg[seq[a]] == a)) && (ring_offset(
        a
    ) >= free_count || (f < fresh && !used[f] && seq[f] == a));
  end

  wire [3:0] group_ok = {&free_ok, &addr_ok, &queue_ok, count_ok && &pending_ok};
  logic past_ok;
  logic past_valid;

  always_ff @(posedge clk) begin
    past_valid <= !rst;
    past_ok <= &group_ok;
  end

  always_comb begin
    if (!rst) begin
      if (past_valid) assume (past_ok);
      if (INV_GROUP < 0 || INV_GROUP == 0) h_counts : assert (group_ok[0]);
      if (INV_GROUP < 0 || INV_GROUP == 1) h_queues : assert (group_ok[1]);
      if (INV_GROUP < 0 || INV_GROUP == 2) h_addresses : assert (group_ok[2]);
      if (INV_GROUP < 0 || INV_GROUP == 3) h_free_list : assert (group_ok[3]);
    end
  end
`endif

endmodule
