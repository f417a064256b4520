module flo_top_chk #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic clk,
    input logic rst,
    input logic [MOD_PORTS*MODULES-1:0] s_axis_tready,
    input logic [MOD_PORTS*MODULES*MOD_PORTS*MODULES*CLASSES-1:0] avail_uc,
    input logic [MOD_PORTS*MODULES*CLASSES-1:0] avail_mc,
    input logic [MOD_PORTS*MODULES*CLASSES-1:0] avail_pool,
    input logic [MOD_PORTS*MODULES-1:0] m_axis_tvalid,
    input logic [MOD_PORTS*MODULES-1:0] m_axis_tready,
    input logic [MOD_PORTS*MODULES*512-1:0] m_axis_tdata,
    input logic [MOD_PORTS*MODULES-1:0] m_axis_tlast,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready,
    input logic s_apb_pslverr,
    input logic irq
);

  `include "flo_defs.vh"

  logic after_reset;
  logic [PORTS-1:0] second_beat;

  always_ff @(posedge clk) begin
    after_reset <= rst;
    if (rst) second_beat <= '0;
    else second_beat <= second_beat ^ (m_axis_tvalid & m_axis_tready);
  end

  // nothing completes a transfer in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      rst |-> (s_axis_tready == '0 && avail_uc == '0 && avail_mc == '0 && avail_pool == '0 &&
               m_axis_tvalid == '0 && !s_apb_pready && !irq));

  // first cycle after reset
  a_first_cycle_closed :
  assert property (@(posedge clk)
      !rst && after_reset |->
      (s_axis_tready == '0 && avail_uc == '0 && avail_mc == '0 && avail_pool == '0));

  // no backpressure on the inputs once running
  a_input_ready :
  assert property (@(posedge clk) disable iff (rst) !after_reset |-> &s_axis_tready);

  // control outputs are known
  a_known :
  assert property (@(posedge clk) disable iff (rst) !$isunknown(
      {s_axis_tready, avail_uc, avail_mc, avail_pool, m_axis_tvalid, s_apb_pready, s_apb_pslverr, irq}
  ));

  a_apb_no_wait :
  assert property (@(posedge clk) disable iff (rst) s_apb_psel && s_apb_penable |-> s_apb_pready);

  for (genvar g = 0; g < PORTS; g++) begin : g_port
    // a beat once offered holds until taken
    a_hold_valid :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tvalid[g] && !m_axis_tready[g] |=> m_axis_tvalid[g]);

    a_hold_beat :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tvalid[g] && !m_axis_tready[g] |=>
        $stable(
        m_axis_tdata[g*512+:512]
    ) && $stable(
        m_axis_tlast[g]
    ));

    a_beat_known :
    assert property (@(posedge clk) disable iff (rst) m_axis_tvalid[g] |-> !$isunknown(
        {m_axis_tdata[g*512+:512], m_axis_tlast[g]}
    ));

    // two beats a cell, tlast on the second
    a_tlast_framing :
    assert property (@(posedge clk) disable iff (rst)
        m_axis_tvalid[g] |-> m_axis_tlast[g] == second_beat[g]);

    c_stalled_beat :
    cover property (@(posedge clk) disable iff (rst)
        m_axis_tvalid[g] && !m_axis_tready[g] ##1 m_axis_tvalid[g] && m_axis_tready[g]);

    c_back_to_back :
    cover property (@(posedge clk) disable iff (rst)
        m_axis_tvalid[g] && m_axis_tready[g] && m_axis_tlast[g] ##1
        m_axis_tvalid[g] && m_axis_tready[g]);
  end

  c_irq :
  cover property (@(posedge clk) disable iff (rst) irq);

  c_pool_closed :
  cover property (@(posedge clk) disable iff (rst) !after_reset && avail_pool != '1);

endmodule

bind flo_top flo_top_chk #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_top_chk (
    .clk(clk),
    .rst(rst),
    .s_axis_tready(s_axis_tready),
    .avail_uc(avail_uc),
    .avail_mc(avail_mc),
    .avail_pool(avail_pool),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq(irq)
);
