module fv_top_order #(
    parameter int MOD_PORTS = 2,
    parameter int CENTERS   = 2,
    parameter int MODULES   = 2,
    parameter int CLASSES   = 2
) (
    input logic clk,
    input logic [MOD_PORTS*MODULES-1:0] s_axis_tvalid,
    input logic [MOD_PORTS*MODULES*512-1:0] s_axis_tdata,
    input logic [MOD_PORTS*MODULES-1:0] s_axis_tlast,
    input logic [MOD_PORTS*MODULES-1:0] m_axis_tready,
    input logic [5:0] source_choice,
    input logic [5:0] dest_choice,
    input logic [1:0] class_choice
);

  `include "flo_defs.vh"

  localparam int TAG_BIT = 64;
  localparam int SEQ_BIT = 65;

  logic rst = 1'b1;
  always_ff @(posedge clk) rst <= 1'b0;

  // the watched flow is chosen in reset and held
  logic [5:0] source;
  logic [5:0] dest;
  logic [1:0] cls;
  always_ff @(posedge clk) begin
    if (rst) begin
      source <= source_choice;
      dest   <= dest_choice;
      cls    <= class_choice;
    end
  end

  logic [PORTS-1:0] s_axis_tready;
  logic [PORTS-1:0] m_axis_tvalid;
  logic [PORTS*512-1:0] m_axis_tdata;
  logic [PORTS-1:0] m_axis_tlast;

  flo_top #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES),
      .GROUPS   (2)
  ) u_top (
      .clk          (clk),
      .rst          (rst),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .avail_uc     (),
      .avail_mc     (),
      .avail_pool   (),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .pause        ('0),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  ('0),
      .s_apb_pwdata ('0),
      .s_apb_pstrb  ('0),
      .s_apb_pprot  ('0),
      .s_apb_prdata (),
      .s_apb_pready (),
      .s_apb_pslverr(),
      .irq          ()
  );

  // first beats on every input and output
  logic [PORTS-1:0] in_first;
  logic [PORTS-1:0] out_first;
  always_ff @(posedge clk) begin
    if (rst) begin
      in_first  <= '1;
      out_first <= '1;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (s_axis_tvalid[p] && s_axis_tready[p]) in_first[p] <= s_axis_tlast[p];
        if (m_axis_tvalid[p] && m_axis_tready[p]) out_first[p] <= m_axis_tlast[p];
      end
    end
  end

  // Two cells of the flow carry the tag, the first with the sequence bit
  // clear and the second with it set. Every other cell has the tag clear.
  logic [1:0] tagged_in;
  logic [PORTS-1:0] head_in;
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      head_in[p] = s_axis_tvalid[p] && s_axis_tready[p] && in_first[p];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) tagged_in <= '0;
    else if (head_in[source] && s_axis_tdata[source*512+TAG_BIT]) tagged_in <= tagged_in + 2'd1;
  end

  always_comb begin
    assume (source < PORTS && dest < PORTS && cls < CLASSES);
    if (rst) assume (s_axis_tvalid == '0);
    for (int p = 0; p < PORTS; p++) begin
      automatic logic [511:0] beat = s_axis_tdata[p*512+:512];
      if (s_axis_tvalid[p] && in_first[p] && beat[TAG_BIT]) begin
        assume (p == source && tagged_in < 2);
        assume (beat[SEQ_BIT] == tagged_in[0]);
        assume (beat[HDR_DEST_LSB+:HDR_DEST_W] == dest && !beat[HDR_MC_BIT]);
        assume (beat[HDR_CLASS_LSB+:HDR_CLASS_W] == cls);
      end
    end
  end

  // tagged cells leave the watched output in order, each once
  logic [1:0] tagged_out;
  logic [PORTS-1:0] head_out;
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      head_out[p] = m_axis_tvalid[p] && m_axis_tready[p] && out_first[p]
          && m_axis_tdata[p*512+TAG_BIT];
    end
  end

  always_ff @(posedge clk) begin
    if (rst) tagged_out <= '0;
    else if (head_out[dest]) tagged_out[m_axis_tdata[dest*512+SEQ_BIT]] <= 1'b1;
  end

  always_comb begin
    if (!rst) begin
      a_dest : assert ((head_out & ~(PORTS'(1) << dest)) == '0);
      if (head_out[dest]) begin
        a_once : assert (!tagged_out[m_axis_tdata[dest*512+SEQ_BIT]]);
        a_order : assert (m_axis_tdata[dest*512+SEQ_BIT] || !tagged_out[1]);
      end
      c_first : cover (tagged_out[0]);
      c_both : cover (tagged_out == 2'b11);
    end
  end

endmodule
