module flo_cm_bank (
    clk,
    rst,
    read_cycle,
    wr_vld,
    wr_loc,
    wr_src_in,
    wr_map,
    wr_data,
    sel_vld,
    sel_loc,
    nonempty,
    wait_count,
    mc_head_map,
    rd_src_in,
    rd_map,
    rd_data,
    overflow
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;

  `include "flo_defs.vh"

  localparam LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam LOC_W = (LOCS > 1) ? $clog2(LOCS) : 1;
  localparam MC_LOC = MOD_PORTS * CLASSES;
  localparam integer MC_LOC_INT = MC_LOC;
  localparam [LOC_W-1:0] MC_BASE = MC_LOC_INT[LOC_W-1:0];
  localparam BANK_W = CELL_CODE_BITS + CODE_BITS;
  localparam COUNT_W = $clog2(CM_DEPTH + 1);
  localparam NEXT_W = CM_ADDR_W + MOD_PORTS;
  localparam integer DEPTH_INT = CM_DEPTH;
  localparam [COUNT_W-1:0] DEPTH_COUNT = DEPTH_INT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] ONE = 1;

  input wire clk;
  input wire rst;
  input wire read_cycle;
  input wire wr_vld;
  input wire [LOC_W-1:0] wr_loc;
  input wire [IN_W-1:0] wr_src_in;
  input wire [MOD_PORTS-1:0] wr_map;
  input wire [BANK_W-1:0] wr_data;
  input wire sel_vld;
  input wire [LOC_W-1:0] sel_loc;
  output wire [LOCS-1:0] nonempty;
  output wire [LOCS*COUNT_W-1:0] wait_count;
  output wire [CLASSES*MOD_PORTS-1:0] mc_head_map;
  output wire [IN_W-1:0] rd_src_in;
  output wire [MOD_PORTS-1:0] rd_map;
  output wire [BANK_W-1:0] rd_data;
  output wire overflow;

  reg  [     LOCS*COUNT_W-1:0] wait_reg;
  reg  [     LOCS*COUNT_W-1:0] wait_next;
  reg  [             LOCS-1:0] nonempty_reg;
  reg  [             LOCS-1:0] nonempty_next;
  reg  [   LOCS*CM_ADDR_W-1:0] head_reg;
  reg  [   LOCS*CM_ADDR_W-1:0] head_next;
  reg  [   LOCS*CM_ADDR_W-1:0] tail_reg;
  reg  [   LOCS*CM_ADDR_W-1:0] tail_next;
  reg  [             LOCS-1:0] empty_reg;
  reg  [             LOCS-1:0] empty_next;
  reg  [CLASSES*MOD_PORTS-1:0] map_reg;
  reg  [CLASSES*MOD_PORTS-1:0] map_next;
  reg  [          COUNT_W-1:0] fresh_reg;
  reg  [          COUNT_W-1:0] fresh_next;

  reg                          rd_vld_reg;
  reg  [        CM_ADDR_W-1:0] rd_addr_reg;
  reg  [            LOC_W-1:0] rd_loc_reg;
  reg  [        MOD_PORTS-1:0] rd_map_reg;
  reg                          fwd_reg;
  reg  [           NEXT_W-1:0] fwd_data_reg;

  wire [        CM_ADDR_W-1:0] free_head;
  wire                         free_empty;
  wire                         free_full;
  wire [          COUNT_W-1:0] free_count;
  wire [           NEXT_W-1:0] next_rd_data;

  // free address, never-used ones first
  wire                         fresh_left = fresh_reg != DEPTH_COUNT;
  wire [        CM_ADDR_W-1:0] alloc_addr = fresh_left ? fresh_reg[CM_ADDR_W-1:0] : free_head;
  wire                         has_free = fresh_left || !free_empty;
  wire                         do_write = wr_vld && !read_cycle && has_free;
  wire                         do_sel = sel_vld && !read_cycle;
  wire                         do_read = rd_vld_reg && read_cycle;

  // enqueue links the new cell behind the tail unless the location is empty
  wire                         wr_empty = empty_reg[wr_loc];
  wire [        CM_ADDR_W-1:0] wr_tail = tail_reg[wr_loc*CM_ADDR_W+:CM_ADDR_W];
  wire                         link_we = do_write && !wr_empty;
  wire [           NEXT_W-1:0] link_data = {wr_map, alloc_addr};

  wire [        CM_ADDR_W-1:0] sel_head = head_reg[sel_loc*CM_ADDR_W+:CM_ADDR_W];

  // successor of the cell being read, forwarded when it was linked in the
  // same cycle as the lookup
  wire [           NEXT_W-1:0] successor = fwd_reg ? fwd_data_reg : next_rd_data;
  wire [        CM_ADDR_W-1:0] rd_tail = tail_reg[rd_loc_reg*CM_ADDR_W+:CM_ADDR_W];
  wire                         rd_last = rd_addr_reg == rd_tail;
  wire                         rd_mc = rd_loc_reg >= MC_BASE;
  wire [            LOC_W-1:0] rd_mc_class = rd_loc_reg - MC_BASE;

  wire [            LOC_W-1:0] wr_mc_class = wr_loc - MC_BASE;
  wire [            LOC_W-1:0] sel_mc_class = sel_loc - MC_BASE;

  always @* begin
    wait_next  = wait_reg;
    head_next  = head_reg;
    tail_next  = tail_reg;
    empty_next = empty_reg;
    map_next   = map_reg;
    fresh_next = fresh_reg;

    // write cycle, enqueue
    if (do_write) begin
      wait_next[wr_loc*COUNT_W+:COUNT_W] = wait_next[wr_loc*COUNT_W+:COUNT_W] + ONE;
      tail_next[wr_loc*CM_ADDR_W+:CM_ADDR_W] = alloc_addr;
      if (wr_empty) begin
        head_next[wr_loc*CM_ADDR_W+:CM_ADDR_W] = alloc_addr;
        empty_next[wr_loc] = 1'b0;
        if (wr_loc >= MC_BASE) begin
          map_next[wr_mc_class*MOD_PORTS+:MOD_PORTS] = wr_map;
        end
      end
      if (fresh_left) begin
        fresh_next = fresh_reg + ONE;
      end
    end

    // write cycle, the scheduler's pick leaves the waiting count
    if (do_sel) begin
      wait_next[sel_loc*COUNT_W+:COUNT_W] = wait_next[sel_loc*COUNT_W+:COUNT_W] - ONE;
    end

    // read cycle, unlink the head
    if (do_read) begin
      head_next[rd_loc_reg*CM_ADDR_W+:CM_ADDR_W] = successor[CM_ADDR_W-1:0];
      if (rd_last) begin
        empty_next[rd_loc_reg] = 1'b1;
      end
      if (rd_mc) begin
        map_next[rd_mc_class*MOD_PORTS+:MOD_PORTS] = successor[CM_ADDR_W+:MOD_PORTS];
      end
    end
  end

  integer loc;
  always @* begin
    for (loc = 0; loc < LOCS; loc = loc + 1) begin
      nonempty_next[loc] = wait_next[loc*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wait_reg     <= {(LOCS * COUNT_W) {1'b0}};
      nonempty_reg <= {LOCS{1'b0}};
      head_reg     <= {(LOCS * CM_ADDR_W) {1'b0}};
      tail_reg     <= {(LOCS * CM_ADDR_W) {1'b0}};
      empty_reg    <= {LOCS{1'b1}};
      map_reg      <= {(CLASSES * MOD_PORTS) {1'b0}};
      fresh_reg    <= {COUNT_W{1'b0}};
      rd_vld_reg   <= 1'b0;
    end else begin
      wait_reg     <= wait_next;
      nonempty_reg <= nonempty_next;
      head_reg     <= head_next;
      tail_reg     <= tail_next;
      empty_reg    <= empty_next;
      map_reg      <= map_next;
      fresh_reg    <= fresh_next;
      rd_vld_reg   <= do_sel;
    end
  end

  always @(posedge clk) begin
    if (do_sel) begin
      rd_addr_reg <= sel_head;
      rd_loc_reg <= sel_loc;
      rd_map_reg   <= (sel_loc >= MC_BASE) ? map_reg[sel_mc_class*MOD_PORTS+:MOD_PORTS] :
          {MOD_PORTS{1'b0}};
      fwd_reg <= link_we && (wr_tail == sel_head);
      fwd_data_reg <= link_data;
    end
  end

  // cell store, one write or one read per cycle
  flo_ram_sp #(
      .WIDTH(BANK_W),
      .DEPTH(CM_DEPTH)
  ) cell_ram (
      .clk  (clk),
      .en   (do_write || do_read),
      .we   (!read_cycle),
      .addr (read_cycle ? rd_addr_reg : alloc_addr),
      .wdata(wr_data),
      .rdata(rd_data)
  );

  flo_ram_1r1w #(
      .WIDTH(NEXT_W),
      .DEPTH(CM_DEPTH)
  ) next_ram (
      .clk    (clk),
      .wr_en  (link_we),
      .wr_addr(wr_tail),
      .wr_data(link_data),
      .rd_en  (do_sel),
      .rd_addr(sel_head),
      .rd_data(next_rd_data)
  );

  flo_ram_1r1w #(
      .WIDTH(IN_W),
      .DEPTH(CM_DEPTH)
  ) src_ram (
      .clk    (clk),
      .wr_en  (do_write),
      .wr_addr(alloc_addr),
      .wr_data(wr_src_in),
      .rd_en  (do_sel),
      .rd_addr(sel_head),
      .rd_data(rd_src_in)
  );

  // recycled addresses
  flo_fifo #(
      .WIDTH(CM_ADDR_W),
      .DEPTH(CM_DEPTH)
  ) free_fifo (
      .clk      (clk),
      .rst      (rst),
      .push     (do_read),
      .push_data(rd_addr_reg),
      .pop      (do_write && !fresh_left),
      .pop_data (free_head),
      .empty    (free_empty),
      .full     (free_full),
      .count    (free_count)
  );

  // the multicast head map a pick sees, ahead of the unlink in progress
  genvar class_index;
  generate
    for (class_index = 0; class_index < CLASSES; class_index = class_index + 1) begin : g_map
      wire unlinking = do_read && rd_mc && (rd_mc_class == class_index);
      assign mc_head_map[class_index*MOD_PORTS+:MOD_PORTS] = unlinking ?
          successor[CM_ADDR_W+:MOD_PORTS] : map_reg[class_index*MOD_PORTS+:MOD_PORTS];
    end
  endgenerate

  assign nonempty = nonempty_reg;
  assign wait_count = wait_reg;
  assign rd_map = rd_map_reg;
  assign overflow = wr_vld && !read_cycle && !has_free;

  wire unused_bits = &{free_full, free_count};

endmodule
