module fv_cm_bank #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS = 2,
    parameter int MODULES = 2,
    parameter int CLASSES = 2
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

  // cells stored per location, from writes and reads
  logic [LOCS-1:0][COUNT_W-1:0] stored;
  logic [COUNT_W-1:0] total;
  wire do_write = wr_vld && !read_cycle;
  wire do_read = u_bank.rd_vld_reg && read_cycle;
  wire [LOC_W-1:0] read_loc = u_bank.rd_loc_reg;
  wire [CM_ADDR_W-1:0] read_addr = u_bank.rd_addr_reg;
  wire [CM_ADDR_W-1:0] write_addr = u_bank.alloc_addr;

  always_comb begin
    total = '0;
    for (int l = 0; l < LOCS; l++) total += stored[l];
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LOCS; l++) begin
      if (rst) stored[l] <= '0;
      else stored[l] <= stored[l] + (do_write && wr_loc == l) - (do_read && read_loc == l);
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

endmodule
