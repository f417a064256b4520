module flo_im_buf_chk #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS = 8,
    parameter int MODULES = 8,
    parameter int CLASSES = 4,
    localparam int QUEUE_BITS = $clog2(MOD_PORTS * MODULES * CLASSES + CLASSES),
    localparam int CM_BITS = (CENTERS > 1) ? $clog2(CENTERS) : 1
) (
    input logic                            clk,
    input logic                            rst,
    input logic                            phase,
    input logic [           MOD_PORTS-1:0] cell_vld,
    input logic [           MOD_PORTS-1:0] enq_vld,
    input logic [MOD_PORTS*QUEUE_BITS-1:0] enq_queue,
    input logic [           MOD_PORTS-1:0] gnt_vld,
    input logic [MOD_PORTS*QUEUE_BITS-1:0] gnt_queue,
    input logic [   MOD_PORTS*CM_BITS-1:0] gnt_link,
    input logic [             CENTERS-1:0] link_vld,
    input logic [             CENTERS-1:0] link_sop
);

  `include "flo_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst);

  // grants
  grant_in_write_cycle :
  assert property (|gnt_vld |-> phase == PHASE_WRITE)
  else $error("flo_im_buf: grant in a read cycle");

  cell_in_write_cycle :
  assert property (|cell_vld |-> phase == PHASE_WRITE)
  else $error("flo_im_buf: cell_vld in a read cycle");

  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_pair
    for (genvar b = a + 1; b < MOD_PORTS; b++) begin : g_other
      one_grant_per_link :
      assert property (gnt_vld[a] && gnt_vld[b]
          |-> gnt_link[a*CM_W+:CM_W] != gnt_link[b*CM_W+:CM_W])
      else $error("flo_im_buf: banks %0d and %0d granted one link", a, b);
    end
  end

  // link beats
  for (genvar j = 0; j < CENTERS; j++) begin : g_link
    first_then_second :
    assert property (link_sop[j] |-> link_vld[j] ##1 (link_vld[j] && !link_sop[j]))
    else $error("flo_im_buf: link %0d first beat without its second", j);

    second_after_first :
    assert property (link_vld[j] && !link_sop[j] |-> $past(link_sop[j]))
    else $error("flo_im_buf: link %0d second beat without a first", j);
  end

  // per bank
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_bank_chk
    localparam int COUNT_W = $clog2(IM_CLASS_SHARE + 2);
    int unsigned ungranted[QUEUES];
    int unsigned count_sum;
    int unsigned nonzero;
    int unsigned class_sum;
    int unsigned free_total;
    int unsigned pending;
    logic [QUEUE_W-1:0] gq;
    logic [QUEUE_W-1:0] eq;

    assign gq = gnt_queue[a*QUEUE_W+:QUEUE_W];
    assign eq = enq_queue[a*QUEUE_W+:QUEUE_W];

    always_ff @(posedge clk) begin
      if (rst) begin
        for (int q = 0; q < QUEUES; q++) ungranted[q] <= 0;
      end else begin
        for (int q = 0; q < QUEUES; q++) begin
          ungranted[q] <= ungranted[q] + ((enq_vld[a] && int'(eq) == q) ? 1 : 0)
              - ((gnt_vld[a] && int'(gq) == q) ? 1 : 0);
        end
      end
    end

    always_comb begin
      count_sum = 0;
      nonzero   = 0;
      for (int q = 0; q < QUEUES; q++) begin
        count_sum += int'(g_bank[a].adm.count_reg[q]);
        nonzero += (g_bank[a].adm.count_reg[q] != 0) ? 1 : 0;
      end
      class_sum = 0;
      for (int p = 0; p < CLASSES; p++) class_sum += int'(g_bank[a].adm.class_used_reg[p]);
      free_total = IM_DEPTH - int'(g_bank[a].store.fresh_reg) + int'(g_bank[a].store.free_count_reg);
      pending = int'(g_bank[a].store.pend_count);
    end

    no_grant_to_empty_queue :
    assert property (gnt_vld[a] |-> ungranted[gq] != 0)
    else $error("flo_im_buf: bank %0d grant to queue %0d with no cell", a, gq);

    pool_matches_counts :
    assert property (count_sum == nonzero + int'(g_bank[a].adm.pool_used_reg))
    else $error("flo_im_buf: bank %0d pool use disagrees with occupancy", a);

    classes_match_pool :
    assert property (class_sum == int'(g_bank[a].adm.pool_used_reg))
    else $error("flo_im_buf: bank %0d class use disagrees with pool use", a);

    pool_in_range :
    assert property (int'(g_bank[a].adm.pool_used_reg) <= IM_POOL)
    else $error("flo_im_buf: bank %0d pool over capacity", a);

    cells_plus_free_is_depth :
    assert property (count_sum - pending + free_total == IM_DEPTH)
    else $error("flo_im_buf: bank %0d stored %0d free %0d", a, count_sum - pending, free_total);

    free_list_not_empty :
    assert property (g_bank[a].store.enq |-> !g_bank[a].store.no_address)
    else $error("flo_im_buf: bank %0d free list underflow", a);

    recycled_entry_settled :
    assert property (g_bank[a].store.enq && !g_bank[a].store.use_fresh |-> !$past(
        g_bank[a].store.free_push && g_bank[a].store.free_count_reg == 0
    ))
    else $error("flo_im_buf: bank %0d took an address pushed in the previous cycle", a);

    for (genvar q = 0; q < QUEUES; q++) begin : g_loc
      count_within_cap :
      assert property (g_bank[a].adm.count_reg[q] <= 1 + IM_CLASS_SHARE)
      else $error("flo_im_buf: bank %0d location %0d over its cap", a, q);

      charge_within_cap :
      assert property (g_bank[a].adm.admit && g_bank[a].adm.adm_queue == q
          && g_bank[a].adm.count_reg[q] != 0
          |-> int'(g_bank[a].adm.count_reg[q]) <= int'(g_bank[a].adm.loc_cap_eff))
      else $error("flo_im_buf: bank %0d location %0d charged past LOC_CAP", a, q);
    end
  end

endmodule

bind flo_im_buf flo_im_buf_chk #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) im_buf_chk (
    .clk      (clk),
    .rst      (rst),
    .phase    (phase_reg),
    .cell_vld (cell_vld),
    .enq_vld  (enq_vld),
    .enq_queue(enq_queue),
    .gnt_vld  (gnt_vld),
    .gnt_queue(gnt_queue),
    .gnt_link (gnt_link),
    .link_vld (link_vld),
    .link_sop (link_sop)
);
