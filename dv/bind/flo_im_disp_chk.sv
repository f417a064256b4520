module flo_im_disp_chk #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4
) (
    input logic clk,
    input logic rst
);

  `include "flo_defs.vh"

  localparam BANK_LOCS = (MOD_PORTS + 1) * CLASSES;
  localparam USED_MAX = CM_CLASS_SHARE + 1;

  // grants: write cycles only, one per link
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_bank
    a_write_cycle :
    assert property (@(posedge clk) disable iff (rst) $rose(
        flo_im_disp.gnt_vld[a]
    ) |-> flo_im_disp.phase_reg == PHASE_WRITE);

    a_pulse :
    assert property (@(posedge clk) disable iff (rst) flo_im_disp.gnt_vld[a]
        |=> !flo_im_disp.gnt_vld[a]);

    // the stage-a enables of this matching are in en_c_reg until the grant leaves
    a_enabled :
    assert property (@(posedge clk) disable iff (rst) flo_im_disp.gnt_vld[a]
        |-> flo_im_disp.en_c_reg[flo_im_disp.gnt_link[a*CM_W+:CM_W]]);

    // one center module per queue
    a_one_cm :
    assert property (@(posedge clk) disable iff (rst) flo_im_disp.take_vld[a]
        && !flo_im_disp.q_free[a*QUEUES+flo_im_disp.take_queue[a*QUEUE_W+:QUEUE_W]]
        |-> flo_im_disp.q_pin[(a*QUEUES+flo_im_disp.take_queue[a*QUEUE_W+:QUEUE_W])*CENTERS
        +flo_im_disp.take_link[a*CM_W+:CM_W]]);

    // only a queue with a cell not yet granted
    a_nonempty :
    assert property (@(posedge clk) disable iff (rst) flo_im_disp.take_vld[a]
        |-> flo_im_disp.q_nonempty[a*QUEUES+flo_im_disp.take_queue[a*QUEUE_W+:QUEUE_W]]);

    for (genvar b = a + 1; b < MOD_PORTS; b++) begin : g_other
      a_one_per_link :
      assert property (@(posedge clk) disable iff (rst)
          !(flo_im_disp.gnt_vld[a] && flo_im_disp.gnt_vld[b]
          && flo_im_disp.gnt_link[a*CM_W+:CM_W] == flo_im_disp.gnt_link[b*CM_W+:CM_W]));
    end
  end

  // counters stay in range, in-flight counts never go negative
  a_no_fatal :
  assert property (@(posedge clk) disable iff (rst)
      !flo_im_disp.queue_fatal && !flo_im_disp.credit_fatal);

  // idle only with nothing charged at the center module
  for (genvar j = 0; j < CENTERS; j++) begin : g_idle
    a_idle :
    assert property (@(posedge clk) disable iff (rst) flo_im_disp.cm_idle[j]
        |-> flo_im_disp.load_zero[j] && !flo_im_disp.cm_enable[j]);
  end

  // credit counters follow charges minus returns and stay within capacity
  for (genvar j = 0; j < CENTERS; j++) begin : g_cm
    for (genvar o = 0; o < MODULES; o++) begin : g_om
      localparam int ENTRY = j * MODULES + o;
      for (genvar l = 0; l < BANK_LOCS; l++) begin : g_loc
        localparam int LOC_CLASS = l % CLASSES;
        localparam int LOC_PORT = l / CLASSES;
        localparam bit LOC_MC = LOC_PORT == MOD_PORTS;
        int shadow;
        logic charge;
        logic give_back;
        logic [RET_CI_W-1:0] word;

        assign word = flo_im_disp.ret_payload[ENTRY*RET_CI_W+:RET_CI_W];
        assign charge = flo_im_disp.charge_vld[j] && flo_im_disp.charge_om[ENTRY]
            && flo_im_disp.charge_mc[j] == LOC_MC
            && flo_im_disp.charge_class[j*CLASS_W+:CLASS_W] == LOC_CLASS
            && (LOC_MC || flo_im_disp.charge_port[j*IN_W+:IN_W] == LOC_PORT);
        assign give_back = flo_im_disp.ret_vld[ENTRY] && word[RET_CI_MC_BIT] == LOC_MC
            && word[RET_CI_CLASS_LSB+:CLASS_W] == LOC_CLASS
            && (LOC_MC || word[RET_CI_DEST_LSB+:6] == o * MOD_PORTS + LOC_PORT);

        always @(posedge clk) begin
          if (rst) shadow <= 0;
          else shadow <= shadow + charge - give_back;
        end

        a_count :
        assert property (@(posedge clk) disable iff (rst)
            flo_im_disp.u_credit.g_cm[j].g_om[o].g_loc[l].used_reg == shadow);

        a_capacity :
        assert property (@(posedge clk) disable iff (rst) shadow <= USED_MAX && shadow >= 0);

        // a charge needs room: the reserved cell, or a pool cell within the caps
        a_credit :
        assert property (@(posedge clk) disable iff (rst) charge && !give_back
            |-> flo_im_disp.u_credit.g_cm[j].g_om[o].g_loc[l].used_reg == 0
            || flo_im_disp.u_credit.g_cm[j].g_om[o].g_loc[l].used_reg
            <= flo_im_disp.u_credit.loc_cap);
      end
    end
  end

  // member-set fifo of each multicast queue, kept in flops beside the queue
  // table, with the checks that its flo_fifo had
  localparam int OMSET_DEPTH = IM_CLASS_SHARE + 1;
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_omset_bank
    for (genvar p = 0; p < CLASSES; p++) begin : g_omset
      wire push = flo_im_disp.u_queue.g_bank[a].g_omset[p].push;
      wire pop = flo_im_disp.u_queue.g_bank[a].g_omset[p].pop;
      int  count;

      always @(posedge clk) begin
        if (rst) count <= 0;
        else count <= count + int'(push) - int'(pop);
      end

      a_omset_push :
      assert property (@(posedge clk) disable iff (rst) push && count == OMSET_DEPTH |-> pop);

      a_omset_pop :
      assert property (@(posedge clk) disable iff (rst) !(pop && count == 0));

      a_omset_count :
      assert property (@(posedge clk) disable iff (rst) count >= 0 && count <= OMSET_DEPTH);
    end
  end

endmodule

bind flo_im_disp flo_im_disp_chk #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_im_disp_chk (
    .clk(clk),
    .rst(rst)
);
