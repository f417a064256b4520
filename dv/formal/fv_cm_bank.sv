module fv_cm_bank #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS   = 2,
    parameter int MODULES   = 2,
    parameter int CLASSES   = 2,
    parameter int INV_GROUP = -1
) (
    input logic clk,
    input logic wr_vld,
    input logic [$clog2((MOD_PORTS+1)*CLASSES)-1:0] wr_loc,
    input logic [MOD_PORTS-1:0] wr_map,
    input logic sel_vld,
    input logic [$clog2((MOD_PORTS+1)*CLASSES)-1:0] sel_loc,
    input logic watch_start
);

  `include "flo_defs.vh"

  localparam int LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam int LOC_W = $clog2(LOCS);
  localparam int BANK_W = CELL_CODE_BITS + CODE_BITS;
  localparam int COUNT_W = $clog2(CM_DEPTH + 1);
  localparam int SEQ_W = COUNT_W;
  localparam int NEXT_W = CM_ADDR_W + MOD_PORTS;

  logic rst = 1'b1;
  logic read_cycle;
  always_ff @(posedge clk) begin
    rst <= 1'b0;
    read_cycle <= !rst && !read_cycle;
  end

  logic [LOCS-1:0] nonempty;
  logic [CLASSES*MOD_PORTS-1:0] mc_head_map;
  logic [IN_W-1:0] rd_src_in;
  logic [MOD_PORTS-1:0] rd_map;
  logic [BANK_W-1:0] rd_data;
  logic overflow;

  flo_cm_bank #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) u_bank (
      .clk        (clk),
      .rst        (rst),
      .read_cycle (read_cycle),
      .wr_vld     (wr_vld),
      .wr_loc     (wr_loc),
      .wr_src_in  ('0),
      .wr_map     (wr_map),
      .wr_data    ('0),
      .sel_vld    (sel_vld),
      .sel_loc    (sel_loc),
      .nonempty   (nonempty),
      .mc_head_map(mc_head_map),
      .rd_src_in  (rd_src_in),
      .rd_map     (rd_map),
      .rd_data    (rd_data),
      .overflow   (overflow)
  );

  wire do_write = wr_vld && !read_cycle;
  wire do_sel = sel_vld && !read_cycle;
  wire do_read = u_bank.rd_vld_reg && read_cycle;
  wire [LOC_W-1:0] read_loc = u_bank.rd_loc_reg;
  wire [CM_ADDR_W-1:0] read_addr = u_bank.rd_addr_reg;
  wire [CM_ADDR_W-1:0] write_addr = u_bank.alloc_addr;

  // cells written and read per location, and their difference
  logic [LOCS-1:0][SEQ_W-1:0] enq_seq;
  logic [LOCS-1:0][SEQ_W-1:0] deq_seq;
  logic [LOCS-1:0][SEQ_W-1:0] stored;
  logic [$clog2(LOCS*CM_DEPTH+1)-1:0] total;

  always_comb begin
    total = '0;
    for (int l = 0; l < LOCS; l++) begin
      stored[l] = enq_seq[l] - deq_seq[l];
      total += stored[l];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      enq_seq <= '0;
      deq_seq <= '0;
    end else begin
      if (do_write) enq_seq[wr_loc] <= enq_seq[wr_loc] + 1'b1;
      if (do_read) deq_seq[read_loc] <= deq_seq[read_loc] + 1'b1;
    end
  end

  // credits upstream keep the bank within its depth, and the scheduler picks
  // in the write cycle only a location with a cell not yet picked
  always_comb begin
    if (rst) assume (!wr_vld && !sel_vld);
    if (wr_vld) assume (!read_cycle && wr_loc < LOCS && total < CM_DEPTH);
    if (sel_vld) assume (!read_cycle && sel_loc < LOCS && nonempty[sel_loc]);
  end

  // one watched cell, known by its address, with the cells ahead of it counted
  logic watching;
  logic done;
  logic [LOC_W-1:0] watch_loc;
  logic [CM_ADDR_W-1:0] watch_addr;
  logic [COUNT_W-1:0] ahead;
  wire watch_fire = watch_start && do_write && !watching && !done && !rst;

  always_ff @(posedge clk) begin
    if (rst) begin
      watching <= 1'b0;
      done <= 1'b0;
      ahead <= '0;
    end else if (watch_fire) begin
      watching <= 1'b1;
      watch_loc <= wr_loc;
      watch_addr <= write_addr;
      ahead <= stored[wr_loc];
    end else if (watching && do_read && read_loc == watch_loc) begin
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

  // the watched cell leaves its location after every earlier cell and before
  // any later one, its address is not reused while it waits, and it is read
  // once
  always_comb begin
    if (!rst) begin
      a_no_overflow : assert (!overflow);
      if (watching && do_read && read_loc == watch_loc) begin
        a_in_order : assert ((read_addr == watch_addr) == (ahead == 0));
      end
      if (watching) begin
        a_not_lost : assert (stored[watch_loc] > ahead);
        a_not_overwritten : assert (!(do_write && write_addr == watch_addr));
      end
      if (done) a_read_once : assert (!(do_read && read_addr == watch_addr));
    end
  end

`ifdef INDUCTION
  // shadow of every address: held, its location and its place in it, or
  // its slot in the recycled list once freed
  logic [CM_DEPTH-1:0] used;
  logic [CM_DEPTH-1:0][LOC_W-1:0] owner;
  logic [CM_DEPTH-1:0][SEQ_W-1:0] seq;
  logic [CM_DEPTH-1:0][CM_ADDR_W-1:0] prev;

  always_ff @(posedge clk) begin
    if (rst) begin
      used <= '0;
    end else begin
      if (do_write) begin
        used[write_addr]  <= 1'b1;
        owner[write_addr] <= wr_loc;
        seq[write_addr]   <= enq_seq[wr_loc];
        prev[write_addr]  <= u_bank.wr_tail;
      end
      if (do_read) begin
        used[read_addr] <= 1'b0;
        seq[read_addr]  <= u_bank.free_fifo.wr_ptr_reg;
      end
    end
  end

  // induction invariants, location lists
  wire [LOCS*CM_ADDR_W-1:0] head = u_bank.head_reg;
  wire [LOCS*CM_ADDR_W-1:0] tail = u_bank.tail_reg;
  wire [LOCS-1:0] empty = u_bank.empty_reg;
  wire [LOCS*COUNT_W-1:0] wait_count = u_bank.wait_reg;
  wire [COUNT_W-1:0] fresh = u_bank.fresh_reg;
  wire [NEXT_W-1:0] successor = u_bank.successor;
  wire [COUNT_W-1:0] free_count = u_bank.free_fifo.count_reg;
  wire [CM_ADDR_W-1:0] free_rd = u_bank.free_fifo.rd_ptr_reg;
  wire [CM_ADDR_W-1:0] free_wr = u_bank.free_fifo.wr_ptr_reg;

  function automatic logic [COUNT_W-1:0] ring_offset(input logic [CM_ADDR_W-1:0] slot);
    ring_offset = (slot >= free_rd) ? slot - free_rd : slot + CM_DEPTH - free_rd;
  endfunction

  // The invariants are gathered in four groups: counts and pipeline, lists,
  // addresses, free list. A job can assert one group while it assumes every
  // group in the cycle before, which makes its induction step far smaller.
  // The address group can also be asserted in two halves (groups 4 and 5).
  logic [3:0] group_ok;
  logic past_ok;
  logic past_valid;
  logic count_ok;
  logic [LOCS-1:0] list_ok;
  logic [CM_DEPTH-1:0] place_ok;
  logic [CM_DEPTH-1:0] prev_ok;
  logic [CM_DEPTH-1:0] free_ok;

  always_comb begin
    count_ok = (!u_bank.rd_vld_reg || read_cycle) && fresh <= CM_DEPTH
        && total <= CM_DEPTH
        && total + free_count + CM_DEPTH - fresh == CM_DEPTH
        && free_rd < CM_DEPTH && free_wr < CM_DEPTH && free_count <= CM_DEPTH
        && ring_offset(free_wr) == (free_count == CM_DEPTH ? 0 : free_count);
    if (u_bank.rd_vld_reg) begin
      count_ok = count_ok && read_loc < LOCS && !empty[read_loc]
          && read_addr == head[read_loc*CM_ADDR_W+:CM_ADDR_W];
      if (seq[read_addr] != enq_seq[read_loc] - 1'b1) begin
        count_ok = count_ok && successor == u_bank.next_ram.flops.mem_reg[read_addr];
      end
    end
    count_ok = count_ok && !(watching && done);
    if (watching || done) count_ok = count_ok && watch_addr < CM_DEPTH;
    if (watching) begin
      count_ok = count_ok && used[watch_addr] && owner[watch_addr] == watch_loc
          && seq[watch_addr] - deq_seq[watch_loc] == ahead;
    end
    if (done) count_ok = count_ok && !used[watch_addr];
  end

  for (genvar l = 0; l < LOCS; l++) begin : g_loc
    wire [CM_ADDR_W-1:0] h = head[l*CM_ADDR_W+:CM_ADDR_W];
    wire [CM_ADDR_W-1:0] t = tail[l*CM_ADDR_W+:CM_ADDR_W];
    wire picked = u_bank.rd_vld_reg && read_loc == l;
    assign list_ok[l] = stored[l] <= CM_DEPTH && empty[l] == (stored[l] == 0)
        && wait_count[l*COUNT_W+:COUNT_W] == stored[l] - picked
        && nonempty[l] == (stored[l] != picked)
        && (empty[l] || (h < CM_DEPTH && used[h] && owner[h] == l && seq[h] == deq_seq[l]
        && t < CM_DEPTH && used[t] && owner[t] == l && seq[t] == enq_seq[l] - 1'b1));
  end

  for (genvar a = 0; a < CM_DEPTH; a++) begin : g_addr
    wire [NEXT_W-1:0] link = u_bank.next_ram.flops.mem_reg[a];
    wire [CM_ADDR_W-1:0] n = link[CM_ADDR_W-1:0];
    wire [CM_ADDR_W-1:0] f = u_bank.free_fifo.data_reg[a];
    wire [LOC_W-1:0] l = owner[a];
    wire [CM_ADDR_W-1:0] p = prev[a];
    wire [NEXT_W-1:0] prev_link = u_bank.next_ram.flops.mem_reg[p];
    assign place_ok[a] = !used[a] || (a < fresh && l < LOCS
        && seq[a] - deq_seq[l] < stored[l]
        && (seq[a] == enq_seq[l] - 1'b1
        || (n < CM_DEPTH && used[n] && owner[n] == l && seq[n] == seq[a] + 1'b1)));
    assign prev_ok[a] = !used[a] || (seq[a] == deq_seq[l] ? a == head[l*CM_ADDR_W+:CM_ADDR_W] :
        (p < CM_DEPTH && used[p] && owner[p] == l && seq[p] == seq[a] - 1'b1
        && prev_link[CM_ADDR_W-1:0] == a));
    assign free_ok[a] = (used[a] || a >= fresh || (seq[a] < CM_DEPTH && ring_offset(
        seq[a]
    ) < free_count && u_bank.free_fifo.data_reg[seq[a]] == a)) && (ring_offset(
        a
    ) >= free_count || (f < fresh && !used[f] && seq[f] == a));
  end

  assign group_ok = {&free_ok, &place_ok && &prev_ok, &list_ok, count_ok};

  always_ff @(posedge clk) begin
    past_valid <= !rst;
    past_ok <= &group_ok;
  end

  always_comb begin
    if (!rst) begin
      if (past_valid) assume (past_ok);
      if (INV_GROUP < 0 || INV_GROUP == 0) h_counts : assert (group_ok[0]);
      if (INV_GROUP < 0 || INV_GROUP == 1) h_lists : assert (group_ok[1]);
      if (INV_GROUP < 0 || INV_GROUP == 2) h_addresses : assert (group_ok[2]);
      if (INV_GROUP == 4) h_places : assert (&place_ok);
      if (INV_GROUP == 5) h_predecessors : assert (&prev_ok);
      if (INV_GROUP < 0 || INV_GROUP == 3) h_free_list : assert (group_ok[3]);
    end
  end
`endif

endmodule
