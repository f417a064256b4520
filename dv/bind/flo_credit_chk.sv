module flo_credit_chk #(
    parameter SOURCES   = 8,
    parameter ENTRIES   = 8,
    parameter DESTS     = 8,
    parameter PAYLOAD_W = 12,
    parameter LATENCY   = 2
) (
    input logic                                                         clk,
    input logic                                                         rst,
    input logic [                                  SOURCES*ENTRIES-1:0] s_ret_vld,
    input logic [SOURCES*ENTRIES*((DESTS > 1) ? $clog2(DESTS) : 1)-1:0] s_ret_dst,
    input logic [                        SOURCES*ENTRIES*PAYLOAD_W-1:0] s_ret_payload,
    input logic [                            DESTS*SOURCES*ENTRIES-1:0] m_ret_vld,
    input logic [                  DESTS*SOURCES*ENTRIES*PAYLOAD_W-1:0] m_ret_payload
);

  localparam int DST_W = (DESTS > 1) ? $clog2(DESTS) : 1;
  localparam int TOTAL = SOURCES * ENTRIES;

  // cycles since reset, saturating at the latency
  int unsigned settled;
  always_ff @(posedge clk) begin
    if (rst) settled <= 0;
    else if (settled < LATENCY) settled <= settled + 1;
  end

  // inputs delayed by the latency, kept in flops so both simulators agree
  logic [TOTAL-1:0] vld_delay[LATENCY];
  logic [TOTAL*DST_W-1:0] dst_delay[LATENCY];
  logic [TOTAL*PAYLOAD_W-1:0] payload_delay[LATENCY];
  always_ff @(posedge clk) begin
    vld_delay[0] <= s_ret_vld;
    dst_delay[0] <= s_ret_dst;
    payload_delay[0] <= s_ret_payload;
    for (int stage = 1; stage < LATENCY; stage++) begin
      vld_delay[stage] <= vld_delay[stage-1];
      dst_delay[stage] <= dst_delay[stage-1];
      payload_delay[stage] <= payload_delay[stage-1];
    end
  end

  // one assertion a destination over a vector of per-entry matches, to keep
  // the number of assertion threads small at full size
  for (genvar dest = 0; dest < DESTS; dest++) begin : g_dest
    logic [TOTAL-1:0] vld_ok;
    logic [TOTAL-1:0] payload_ok;
    logic [TOTAL-1:0] quiet_ok;

    for (genvar entry = 0; entry < TOTAL; entry++) begin : g_entry
      wire hit = vld_delay[LATENCY-1][entry] && (dst_delay[LATENCY-1][entry*DST_W+:DST_W] == dest);
      wire out_vld = m_ret_vld[dest*TOTAL+entry];
      wire [PAYLOAD_W-1:0] out_payload = m_ret_payload[(dest*TOTAL+entry)*PAYLOAD_W+:PAYLOAD_W];
      wire [PAYLOAD_W-1:0] sent_payload = payload_delay[LATENCY-1][entry*PAYLOAD_W+:PAYLOAD_W];

      assign vld_ok[entry] = settled < LATENCY || out_vld == hit;
      assign payload_ok[entry] = settled < LATENCY || !out_vld || out_payload == sent_payload;
      assign quiet_ok[entry] = settled >= LATENCY || !out_vld;
    end

    a_vld_delay :
    assert property (@(posedge clk) disable iff (rst) &vld_ok)
    else $error("returns to %0d, mismatch map %h", dest, ~$sampled(vld_ok));

    a_payload_delay :
    assert property (@(posedge clk) disable iff (rst) &payload_ok)
    else $error("return payloads to %0d, mismatch map %h", dest, ~$sampled(payload_ok));

    a_quiet_after_reset :
    assert property (@(posedge clk) disable iff (rst) &quiet_ok)
    else $error("returns to %0d after reset, map %h", dest, ~$sampled(quiet_ok));
  end

  logic [TOTAL-1:0] range_ok;

  for (genvar entry = 0; entry < TOTAL; entry++) begin : g_range
    assign range_ok[entry] = !s_ret_vld[entry] || s_ret_dst[entry*DST_W+:DST_W] < DESTS;
  end

  a_dst_range :
  assert property (@(posedge clk) disable iff (rst) &range_ok)
  else $error("return destinations out of range, map %h", ~$sampled(range_ok));

endmodule

bind flo_credit flo_credit_chk #(
    .SOURCES  (SOURCES),
    .ENTRIES  (ENTRIES),
    .DESTS    (DESTS),
    .PAYLOAD_W(PAYLOAD_W),
    .LATENCY  (LATENCY)
) u_flo_credit_chk (
    .clk          (clk),
    .rst          (rst),
    .s_ret_vld    (s_ret_vld),
    .s_ret_dst    (s_ret_dst),
    .s_ret_payload(s_ret_payload),
    .m_ret_vld    (m_ret_vld),
    .m_ret_payload(m_ret_payload)
);
