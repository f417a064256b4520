module flo_om_chk #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    clk,
    rst,
    phase_reg,
    s_link_vld,
    s_link_sop,
    head_vld,
    deq_vld,
    deq_class,
    bank_we,
    bank_re,
    bank_free,
    bank_wr_addr,
    req_addr,
    bank_used,
    link_class,
    tag_count,
    loc_empty,
    fatal_count_range,
    fatal_tag_overflow
);

  `include "flo_defs.vh"

  localparam int BANKS = CENTERS * MOD_PORTS;
  localparam int TAG_COUNT_W = $clog2(CENTERS * (2 + OM_CLASS_SHARE) + 1);

  input logic clk;
  input logic rst;
  input logic phase_reg;
  input logic [CENTERS-1:0] s_link_vld;
  input logic [CENTERS-1:0] s_link_sop;
  input logic [MOD_PORTS*CLASSES-1:0] head_vld;
  input logic [MOD_PORTS-1:0] deq_vld;
  input logic [MOD_PORTS*CLASS_W-1:0] deq_class;
  input logic [BANKS-1:0] bank_we;
  input logic [BANKS-1:0] bank_re;
  input logic [BANKS-1:0] bank_free;
  input logic [BANKS*OM_ADDR_W-1:0] bank_wr_addr;
  input logic [MOD_PORTS*OM_ADDR_W-1:0] req_addr;
  input logic [BANKS*OM_DEPTH-1:0] bank_used;
  input logic [CENTERS*CLASS_W-1:0] link_class;
  input logic [MOD_PORTS*CLASSES*TAG_COUNT_W-1:0] tag_count;
  input logic [BANKS*CLASSES-1:0] loc_empty;
  input logic fatal_count_range;
  input logic fatal_tag_overflow;


  int bank_cells[BANKS];
  int loc_cells[BANKS][CLASSES];
  int queue_cells[MOD_PORTS][CLASSES];
  int cell_class[BANKS][OM_DEPTH];

  function automatic int ones(input logic [OM_DEPTH-1:0] bits);
    int total = 0;
    for (int index = 0; index < OM_DEPTH; index++) total += int'(bits[index]);
    return total;
  endfunction

  // the shadow occupancy is updated with blocking assignments because
  // several banks can change one queue in the same cycle
  always @(posedge clk) begin
    if (rst) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_cells[bank] = 0;
        for (int class_id = 0; class_id < CLASSES; class_id++) loc_cells[bank][class_id] = 0;
      end
      for (int port = 0; port < MOD_PORTS; port++) begin
        for (int class_id = 0; class_id < CLASSES; class_id++) queue_cells[port][class_id] = 0;
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        int port;
        int center;
        int class_id;
        int addr;
        port   = bank % MOD_PORTS;
        center = bank / MOD_PORTS;
        if (bank_we[bank]) begin
          class_id = int'(link_class[center*CLASS_W+:CLASS_W]);
          addr = int'(bank_wr_addr[bank*OM_ADDR_W+:OM_ADDR_W]);
          cell_class[bank][addr] = class_id;
          queue_cells[port][class_id]++;
          loc_cells[bank][class_id]++;
          bank_cells[bank]++;
        end
        if (bank_free[bank]) begin
          addr = int'(req_addr[port*OM_ADDR_W+:OM_ADDR_W]);
          queue_cells[port][cell_class[bank][addr]]--;
          loc_cells[bank][cell_class[bank][addr]]--;
          bank_cells[bank]--;
        end
      end
    end
  end

  // tag counts and bank contents agree in write cycles, once pushes and
  // frees of the previous slot have landed
  generate
    for (genvar port = 0; port < MOD_PORTS; port++) begin : g_port
      for (genvar class_id = 0; class_id < CLASSES; class_id++) begin : g_class
        localparam int QUEUE = port * CLASSES + class_id;

        assert property (@(posedge clk) disable iff (rst)
          (phase_reg == PHASE_WRITE) |->
            (int'(tag_count[QUEUE*TAG_COUNT_W+:TAG_COUNT_W]) == queue_cells[port][class_id]))
        else
          $error(
              "om port %0d class %0d: tag count %0d, cells in banks %0d",
              port,
              class_id,
              tag_count[QUEUE*TAG_COUNT_W+:TAG_COUNT_W],
              queue_cells[port][class_id]
          );
      end

      assert property (@(posedge clk) disable iff (rst)
        deq_vld[port] |-> (phase_reg == PHASE_WRITE))
      else $error("om port %0d: dequeue outside a write cycle", port);

      assert property (@(posedge clk) disable iff (rst)
        deq_vld[port] |-> head_vld[port*CLASSES+deq_class[port*CLASS_W+:CLASS_W]])
      else $error("om port %0d: dequeue from an empty tag fifo", port);
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assert property (@(posedge clk) disable iff (rst) (bank_cells[bank] + (OM_DEPTH - ones(
          bank_used[bank*OM_DEPTH+:OM_DEPTH]
      ))) == OM_DEPTH)
      else
        $error(
            "om bank %0d: occupancy %0d and free cells do not add up to the depth",
            bank,
            bank_cells[bank]
        );

      assert property (@(posedge clk) disable iff (rst)
        bank_we[bank] |-> (phase_reg == PHASE_WRITE))
      else $error("om bank %0d: write outside a write cycle", bank);

      assert property (@(posedge clk) disable iff (rst) bank_re[bank] |-> (phase_reg == PHASE_READ))
      else $error("om bank %0d: read outside a read cycle", bank);

      assert property (@(posedge clk) disable iff (rst)
        bank_free[bank] |-> (phase_reg == PHASE_READ))
      else $error("om bank %0d: free outside a read cycle", bank);

      // the repair of the center module's counts reads this report
      for (genvar class_id = 0; class_id < CLASSES; class_id++) begin : g_loc
        assert property (@(posedge clk) disable iff (rst)
          loc_empty[bank*CLASSES+class_id] == (loc_cells[bank][class_id] == 0))
        else
          $error(
              "om bank %0d class %0d: location empty %0b with %0d cells",
              bank,
              class_id,
              loc_empty[bank*CLASSES+class_id],
              loc_cells[bank][class_id]
          );
      end
    end

    for (genvar link = 0; link < CENTERS; link++) begin : g_link
      assert property (@(posedge clk) disable iff (rst)
        (s_link_vld[link] && s_link_sop[link]) |=> (s_link_vld[link] && !s_link_sop[link]))
      else $error("om link %0d: first beat not followed by a second", link);
    end
  endgenerate

  assert property (@(posedge clk) disable iff (rst) !fatal_tag_overflow)
  else $error("om: push into a full tag fifo");

  assert property (@(posedge clk) disable iff (rst) !fatal_count_range)
  else $error("om: write into a full bank");

endmodule

bind flo_om flo_om_chk #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) chk (
    .clk               (clk),
    .rst               (rst),
    .phase_reg         (phase_reg),
    .s_link_vld        (s_link_vld),
    .s_link_sop        (s_link_sop),
    .head_vld          (head_vld),
    .deq_vld           (deq_vld),
    .deq_class         (deq_class),
    .bank_we           (bank_we),
    .bank_re           (bank_re),
    .bank_free         (bank_free),
    .bank_wr_addr      (bank_wr_addr),
    .req_addr          (req_addr),
    .bank_used         (bank_used),
    .link_class        (link_class),
    .tag_count         (tag_count),
    .loc_empty         (loc_empty),
    .fatal_count_range (fatal_count_range),
    .fatal_tag_overflow(fatal_tag_overflow)
);
