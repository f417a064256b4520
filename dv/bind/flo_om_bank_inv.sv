module flo_om_bank_inv #(
    parameter int MOD_PORTS  = 8,
    parameter int CENTERS    = 8,
    parameter int MODULES    = 8,
    parameter int CLASSES    = 4,
    parameter int ADDR_BITS  = 5,
    parameter int CLASS_BITS = 2,
    parameter int DEPTH      = 32,
    parameter int COUNT_BITS = 6,
    parameter int TAG_BITS   = 16
) (
    input logic clk,
    input logic rst,
    input logic [CENTERS*MOD_PORTS-1:0] bank_free,
    input logic [CENTERS*MOD_PORTS-1:0] bank_we,
    input logic [CENTERS*MOD_PORTS*ADDR_BITS-1:0] bank_wr_addr,
    input logic [MOD_PORTS*ADDR_BITS-1:0] req_addr,
    input logic [CENTERS*CLASS_BITS-1:0] link_class,
    input logic phase,
    input logic [CENTERS*MOD_PORTS*DEPTH-1:0] bank_used,
    input logic [CENTERS*MOD_PORTS-1:0] bank_full,
    input logic [MOD_PORTS*CLASSES*COUNT_BITS-1:0] tag_count,
    input logic [MOD_PORTS*CLASSES*TAG_BITS-1:0] tag_head,
    input logic [MOD_PORTS*CLASSES*CENTERS-1:0] push_vld
);

  `include "flo_defs.vh"

  localparam int BANKS = CENTERS * MOD_PORTS;
  localparam int QUEUES_OUT = MOD_PORTS * CLASSES;

  // (link, address) of the stored cells of each (port, class), oldest first,
  // lower links first within a cycle
  int cells[QUEUES_OUT][$];
  logic [BANKS-1:0][OM_DEPTH-1:0] in_use;
  logic reuse;
  logic double_free;
  logic out_of_order;
  logic [MOD_PORTS-1:0][CLASS_W-1:0] req_class;
  logic [MOD_PORTS-1:0] req_vld;
  logic state_bad;

  localparam int TAG_COUNT_W = COUNT_BITS;
  localparam int TAG_W = TAG_BITS;

  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_request
    assign req_class[a] = g_port[a].req_class_reg;
    assign req_vld[a]   = g_port[a].req_vld_reg;
  end

  // bank maps, free addresses and tag FIFOs against the stored cells, the
  // twins of the induction invariants of the proof, checked before this
  // cycle's update: cells of a (port, class) are popped and awaiting release,
  // then queued as tags, then written with their tag push pending
  function automatic logic state_ok();
    state_ok = bank_used == in_use;
    if (phase == PHASE_WRITE) begin
      for (int b = 0; b < BANKS; b++) begin
        automatic int addr = bank_wr_addr[b*OM_ADDR_W+:OM_ADDR_W];
        if (bank_full[b] != (&in_use[b])) state_ok = 1'b0;
        if (!bank_full[b] && in_use[b][addr]) state_ok = 1'b0;
      end
    end
    for (int q = 0; q < QUEUES_OUT; q++) begin
      automatic int a = q / CLASSES;
      automatic int releasing = req_vld[a] && (req_class[a] == q % CLASSES);
      automatic int pushing = 0;
      automatic int count = tag_count[q*TAG_COUNT_W+:TAG_COUNT_W];
      automatic logic [TAG_W-1:0] head = tag_head[q*TAG_W+:TAG_W];
      for (int j = 0; j < CENTERS; j++) pushing += push_vld[q*CENTERS+j];
      if (count != cells[q].size() - pushing - releasing) state_ok = 1'b0;
      else if (count != 0 && cells[q][releasing] != head[CM_W-1:0] * OM_DEPTH
          + head[CM_W+:OM_ADDR_W])
        state_ok = 1'b0;
    end
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      foreach (cells[q]) cells[q].delete();
      in_use <= '0;
      reuse <= 1'b0;
      double_free <= 1'b0;
      out_of_order <= 1'b0;
      state_bad <= 1'b0;
    end else begin
      automatic logic [BANKS-1:0][OM_DEPTH-1:0] used = in_use;
      if (!state_ok()) state_bad <= 1'b1;
      for (int a = 0; a < MOD_PORTS; a++) begin
        for (int j = 0; j < CENTERS; j++) begin
          automatic int b = j * MOD_PORTS + a;
          if (bank_free[b]) begin
            automatic int addr = req_addr[a*OM_ADDR_W+:OM_ADDR_W];
            automatic int q = a * CLASSES + req_class[a];
            if (!used[b][addr]) double_free <= 1'b1;
            if (cells[q].size() == 0 || cells[q][0] != j * OM_DEPTH + addr) out_of_order <= 1'b1;
            if (cells[q].size() != 0) void'(cells[q].pop_front());
            used[b][addr] = 1'b0;
          end
        end
      end
      for (int j = 0; j < CENTERS; j++) begin
        for (int a = 0; a < MOD_PORTS; a++) begin
          automatic int b = j * MOD_PORTS + a;
          if (bank_we[b]) begin
            automatic int addr = bank_wr_addr[b*OM_ADDR_W+:OM_ADDR_W];
            automatic int q = a * CLASSES + link_class[j*CLASS_W+:CLASS_W];
            if (used[b][addr]) reuse <= 1'b1;
            cells[q].push_back(j * OM_DEPTH + addr);
            used[b][addr] = 1'b1;
          end
        end
      end
      in_use <= used;
    end
  end

  // every stored cell is released once, oldest first within its (port,
  // class), and its address is not handed out while it is stored
  a_release_order :
  assert property (@(posedge clk) disable iff (rst) !out_of_order);

  a_release_once :
  assert property (@(posedge clk) disable iff (rst) !double_free);

  a_no_reuse :
  assert property (@(posedge clk) disable iff (rst) !reuse);

  a_bank_state :
  assert property (@(posedge clk) disable iff (rst) !state_bad);

endmodule

bind flo_om flo_om_bank_inv #(
    .MOD_PORTS (MOD_PORTS),
    .CENTERS   (CENTERS),
    .MODULES   (MODULES),
    .CLASSES   (CLASSES),
    .ADDR_BITS (OM_ADDR_W),
    .CLASS_BITS(CLASS_W),
    .DEPTH     (OM_DEPTH),
    .COUNT_BITS(TAG_COUNT_W),
    .TAG_BITS  (TAG_W)
) u_flo_om_bank_inv (
    .clk         (clk),
    .rst         (rst),
    .bank_free   (bank_free),
    .bank_we     (bank_we),
    .bank_wr_addr(bank_wr_addr),
    .req_addr    (req_addr),
    .link_class  (link_class),
    .phase       (phase_reg),
    .bank_used   (bank_used),
    .bank_full   (bank_full),
    .tag_count   (tag_count),
    .tag_head    (tag_head),
    .push_vld    (push_vld_reg)
);
