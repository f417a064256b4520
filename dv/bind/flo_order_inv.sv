module flo_order_inv #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    input logic clk,
    input logic rst,
    input logic [MOD_PORTS*MODULES-1:0] s_axis_tvalid,
    input logic [MOD_PORTS*MODULES-1:0] s_axis_tready,
    input logic [MOD_PORTS*MODULES*512-1:0] s_axis_tdata,
    input logic [MOD_PORTS*MODULES-1:0] s_axis_tlast,
    input logic [MOD_PORTS*MODULES-1:0] m_axis_tvalid,
    input logic [MOD_PORTS*MODULES-1:0] m_axis_tready,
    input logic [MOD_PORTS*MODULES*512-1:0] m_axis_tdata,
    input logic [MOD_PORTS*MODULES-1:0] m_axis_tlast
);

  `include "flo_defs.vh"

  localparam int TAG_LSB = 64;

  // Every unicast cell that enters is kept per (source, destination, class)
  // by the second word of its first beat, which fv_top_order reduces to a
  // tag. A cell that leaves must be one that entered after every cell of its
  // flow that left before it, so cells dropped on the way are skipped.
  logic [63:0] entered[int][$];
  logic [PORTS-1:0] in_first;
  logic [PORTS-1:0] out_first;
  logic unmatched;
  int unmatched_key;

  function automatic int flow_key(int source, int dest, int cls);
    return (source * PORTS + dest) * CLASSES + cls;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      entered.delete();
      in_first <= '1;
      out_first <= '1;
      unmatched <= 1'b0;
    end else begin
      unmatched <= 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (s_axis_tvalid[p] && s_axis_tready[p]) begin
          automatic logic [511:0] beat = s_axis_tdata[p*512+:512];
          in_first[p] <= s_axis_tlast[p];
          if (in_first[p] && !s_axis_tlast[p] && !beat[HDR_MC_BIT]
              && beat[HDR_DEST_LSB+:HDR_DEST_W] < PORTS && beat[HDR_CLASS_LSB+:HDR_CLASS_W] < CLASSES)
            entered[flow_key(p, beat[HDR_DEST_LSB+:HDR_DEST_W], beat[HDR_CLASS_LSB+:HDR_CLASS_W])]
                .push_back(beat[TAG_LSB+:64]);
        end
      end
      for (int d = 0; d < PORTS; d++) begin
        if (m_axis_tvalid[d] && m_axis_tready[d]) begin
          automatic logic [511:0] beat = m_axis_tdata[d*512+:512];
          out_first[d] <= m_axis_tlast[d];
          if (out_first[d] && !beat[HDR_MC_BIT]) begin
            automatic int key = flow_key(beat[HDR_SRC_LSB+:HDR_SRC_W], d, beat[HDR_CLASS_LSB+:HDR_CLASS_W]);
            automatic logic found = 1'b0;
            while (!found && entered.exists(key) && entered[key].size() != 0) begin
              found = entered[key].pop_front() == beat[TAG_LSB+:64];
            end
            if (!found) begin
              unmatched <= 1'b1;
              unmatched_key <= key;
            end
          end
        end
      end
    end
  end

  a_flow_order :
  assert property (@(posedge clk) disable iff (rst) !unmatched)
  else
    $error(
        "flo_order_inv: a cell of source %0d, destination %0d, class %0d left out of order or was never sent",
        unmatched_key / CLASSES / PORTS,
        unmatched_key / CLASSES % PORTS,
        unmatched_key % CLASSES
    );

endmodule

bind flo_top flo_order_inv #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) u_flo_order_inv (
    .clk(clk),
    .rst(rst),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tlast(s_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast)
);
