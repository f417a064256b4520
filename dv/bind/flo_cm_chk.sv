module flo_cm_chk #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic               clk,
    input logic               rst,
    input logic               read_cycle,
    input logic [MODULES-1:0] s_link_vld,
    input logic [MODULES-1:0] s_link_sop,
    input logic [MODULES-1:0] m_link_vld,
    input logic [MODULES-1:0] m_link_sop,
    input logic [MODULES-1:0] m_ret_vld,
    input logic               fatal_range
);

  // beat history kept in flops so that both simulators agree
  logic [MODULES-1:0] in_first_reg;
  logic [MODULES-1:0] out_first_reg;
  logic [MODULES-1:0] ret_reg;
  logic [MODULES-1:0] ret_late_reg;
  always_ff @(posedge clk) begin
    if (rst) begin
      in_first_reg <= '0;
      out_first_reg <= '0;
      ret_reg <= '0;
      ret_late_reg <= '0;
    end else begin
      in_first_reg <= s_link_vld & s_link_sop;
      out_first_reg <= m_link_vld & m_link_sop;
      ret_reg <= m_ret_vld;
      ret_late_reg <= ret_reg;
    end
  end

  for (genvar link = 0; link < MODULES; link++) begin : g_link
    a_in_first_read :
    assert property (@(posedge clk) disable iff (rst)
        s_link_vld[link] && s_link_sop[link] |-> read_cycle);

    a_in_paired :
    assert property (@(posedge clk) disable iff (rst)
        in_first_reg[link] == (s_link_vld[link] && !s_link_sop[link]));

    a_out_first_read :
    assert property (@(posedge clk) disable iff (rst)
        m_link_vld[link] && m_link_sop[link] |-> read_cycle);

    a_out_paired :
    assert property (@(posedge clk) disable iff (rst)
        out_first_reg[link] == (m_link_vld[link] && !m_link_sop[link]));

    a_return_read :
    assert property (@(posedge clk) disable iff (rst) m_ret_vld[link] |-> read_cycle);

    a_return_leads_cell :
    assert property (@(posedge clk) disable iff (rst)
        ret_late_reg[link] == (m_link_vld[link] && m_link_sop[link]));
  end

  a_no_fatal_range :
  assert property (@(posedge clk) disable iff (rst) !fatal_range);

endmodule

bind flo_cm flo_cm_chk #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_cm_chk (
    .clk        (clk),
    .rst        (rst),
    .read_cycle (read_cycle),
    .s_link_vld (s_link_vld),
    .s_link_sop (s_link_sop),
    .m_link_vld (m_link_vld),
    .m_link_sop (m_link_sop),
    .m_ret_vld  (m_ret_vld),
    .fatal_range(fatal_range)
);
