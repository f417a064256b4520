module flo_credit #(
    parameter SOURCES   = 8,
    parameter ENTRIES   = 8,
    parameter DESTS     = 8,
    parameter PAYLOAD_W = 12,
    parameter LATENCY   = 2
) (
    input  wire                                                         clk,
    input  wire                                                         rst,
    input  wire [                                  SOURCES*ENTRIES-1:0] s_ret_vld,
    input  wire [SOURCES*ENTRIES*((DESTS > 1) ? $clog2(DESTS) : 1)-1:0] s_ret_dst,
    input  wire [                        SOURCES*ENTRIES*PAYLOAD_W-1:0] s_ret_payload,
    output wire [                            DESTS*SOURCES*ENTRIES-1:0] m_ret_vld,
    output wire [                  DESTS*SOURCES*ENTRIES*PAYLOAD_W-1:0] m_ret_payload
);

  localparam DST_W = (DESTS > 1) ? $clog2(DESTS) : 1;
  localparam TOTAL = SOURCES * ENTRIES;
  localparam SHARED = LATENCY - 1;

  // shared stages carry the destination index, the last stage decodes it
  wire [TOTAL-1:0] last_vld;
  wire [TOTAL*DST_W-1:0] last_dst;
  wire [TOTAL*PAYLOAD_W-1:0] last_payload;

  genvar stage;
  genvar dest;
  genvar entry;
  generate
    if (SHARED > 0) begin : g_shared
      reg [TOTAL-1:0] vld_reg[0:SHARED-1];
      reg [TOTAL*DST_W-1:0] dst_reg[0:SHARED-1];
      reg [TOTAL*PAYLOAD_W-1:0] payload_reg[0:SHARED-1];

      for (stage = 0; stage < SHARED; stage = stage + 1) begin : g_stage
        if (stage == 0) begin : g_first
          always @(posedge clk) begin
            if (rst) begin
              vld_reg[stage] <= {TOTAL{1'b0}};
            end else begin
              vld_reg[stage] <= s_ret_vld;
            end
            dst_reg[stage]     <= s_ret_dst;
            payload_reg[stage] <= s_ret_payload;
          end
        end else begin : g_later
          always @(posedge clk) begin
            if (rst) begin
              vld_reg[stage] <= {TOTAL{1'b0}};
            end else begin
              vld_reg[stage] <= vld_reg[stage-1];
            end
            dst_reg[stage]     <= dst_reg[stage-1];
            payload_reg[stage] <= payload_reg[stage-1];
          end
        end
      end

      assign last_vld     = vld_reg[SHARED-1];
      assign last_dst     = dst_reg[SHARED-1];
      assign last_payload = payload_reg[SHARED-1];
    end else begin : g_direct
      assign last_vld     = s_ret_vld;
      assign last_dst     = s_ret_dst;
      assign last_payload = s_ret_payload;
    end

    // one output register per destination
    for (dest = 0; dest < DESTS; dest = dest + 1) begin : g_dest
      reg [TOTAL-1:0] vld_reg;
      reg [TOTAL*PAYLOAD_W-1:0] payload_reg;
      wire [TOTAL-1:0] hit;

      // a lane not addressed to this destination carries zero, so a coded lane
      // stands alone without its valid bit
      for (entry = 0; entry < TOTAL; entry = entry + 1) begin : g_entry
        assign hit[entry] = last_vld[entry] && (last_dst[entry*DST_W+:DST_W] == dest);

        always @(posedge clk) begin
          if (rst) begin
            payload_reg[entry*PAYLOAD_W+:PAYLOAD_W] <= {PAYLOAD_W{1'b0}};
          end else begin
            payload_reg[entry*PAYLOAD_W+:PAYLOAD_W] <= hit[entry] ?
                last_payload[entry*PAYLOAD_W+:PAYLOAD_W] : {PAYLOAD_W{1'b0}};
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          vld_reg <= {TOTAL{1'b0}};
        end else begin
          vld_reg <= hit;
        end
      end

      assign m_ret_vld[dest*TOTAL+:TOTAL] = vld_reg;
      assign m_ret_payload[dest*TOTAL*PAYLOAD_W+:TOTAL*PAYLOAD_W] = payload_reg;
    end
  endgenerate

endmodule
