module fv_credit #(
    parameter int SOURCES = 2,
    parameter int ENTRIES = 2,
    parameter int DESTS = 2,
    parameter int PAYLOAD_W = 12,
    parameter int LATENCY = 2
) (
    input logic clk,
    input logic [SOURCES*ENTRIES-1:0] s_ret_vld,
    input logic [SOURCES*ENTRIES*$clog2(DESTS)-1:0] s_ret_dst,
    input logic [SOURCES*ENTRIES*PAYLOAD_W-1:0] s_ret_payload
);

  localparam int TOTAL = SOURCES * ENTRIES;
  localparam int DST_W = $clog2(DESTS);

  logic rst = 1'b1;
  always_ff @(posedge clk) rst <= 1'b0;

  logic [DESTS*TOTAL-1:0] m_ret_vld;
  logic [DESTS*TOTAL*PAYLOAD_W-1:0] m_ret_payload;

  flo_credit #(
      .SOURCES  (SOURCES),
      .ENTRIES  (ENTRIES),
      .DESTS    (DESTS),
      .PAYLOAD_W(PAYLOAD_W),
      .LATENCY  (LATENCY)
  ) u_credit (
      .clk          (clk),
      .rst          (rst),
      .s_ret_vld    (s_ret_vld),
      .s_ret_dst    (s_ret_dst),
      .s_ret_payload(s_ret_payload),
      .m_ret_vld    (m_ret_vld),
      .m_ret_payload(m_ret_payload)
  );

  // each return, delayed by the stated latency
  logic [LATENCY:0][TOTAL-1:0] vld_line;
  logic [LATENCY:0][TOTAL*DST_W-1:0] dst_line;
  logic [LATENCY:0][TOTAL*PAYLOAD_W-1:0] payload_line;

  assign vld_line[0] = rst ? '0 : s_ret_vld;
  assign dst_line[0] = s_ret_dst;
  assign payload_line[0] = s_ret_payload;

  always_ff @(posedge clk) begin
    for (int s = 1; s <= LATENCY; s++) begin
      vld_line[s] <= rst ? '0 : vld_line[s-1];
      dst_line[s] <= dst_line[s-1];
      payload_line[s] <= payload_line[s-1];
    end
  end

  // exactly one delivery, at its own destination, with its own payload
  for (genvar d = 0; d < DESTS; d++) begin : g_dest
    for (genvar e = 0; e < TOTAL; e++) begin : g_entry
      wire due = vld_line[LATENCY][e] && dst_line[LATENCY][e*DST_W+:DST_W] == d;
      always_comb begin
        if (!rst) begin
          a_delivered : assert (m_ret_vld[d*TOTAL+e] == due);
          a_payload : assert (!due || m_ret_payload[(d*TOTAL+e)*PAYLOAD_W+:PAYLOAD_W]
              == payload_line[LATENCY][e*PAYLOAD_W+:PAYLOAD_W]);
        end
      end
    end
  end

endmodule
