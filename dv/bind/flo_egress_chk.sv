module flo_egress_chk #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS   = 8,
    parameter int MODULES   = 8,
    parameter int CLASSES   = 4
) (
    clk,
    rst,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    pause,
    rd_vld,
    cell_load,
    cell_discard,
    cell_poison
);

  `include "flo_defs.vh"

  input logic clk;
  input logic rst;
  input logic [MOD_PORTS-1:0] m_axis_tvalid;
  input logic [MOD_PORTS-1:0] m_axis_tready;
  input logic [MOD_PORTS*BEAT_BITS-1:0] m_axis_tdata;
  input logic [MOD_PORTS-1:0] m_axis_tlast;
  input logic [MOD_PORTS*CLASSES-1:0] pause;
  input logic [MOD_PORTS-1:0] rd_vld;
  input logic [MOD_PORTS-1:0] cell_load;
  input logic [MOD_PORTS-1:0] cell_discard;
  input logic [MOD_PORTS-1:0] cell_poison;

  assert property (@(posedge clk) rst |-> (m_axis_tvalid == '0))
  else $error("egress: tvalid during reset");

  generate
    for (genvar port = 0; port < MOD_PORTS; port++) begin : g_port
      logic       last_expected;
      logic       new_cell;
      logic       first_stalled;
      logic [1:0] cell_class;
      int         staged;

      assert property (@(posedge clk) disable iff (rst)
        (m_axis_tvalid[port] && !m_axis_tready[port]) |=>
          (m_axis_tvalid[port] && $stable(
          m_axis_tdata[port*BEAT_BITS+:BEAT_BITS]
      ) && $stable(
          m_axis_tlast[port]
      )))
      else $error("egress port %0d: beat changed before it was accepted", port);

      // beats alternate between first and last
      always @(posedge clk) begin
        if (rst) begin
          last_expected <= 1'b0;
        end else if (m_axis_tvalid[port] && m_axis_tready[port]) begin
          last_expected <= !last_expected;
        end
      end

      assert property (@(posedge clk) disable iff (rst)
        m_axis_tvalid[port] |-> (m_axis_tlast[port] == last_expected))
      else $error("egress port %0d: tlast out of step", port);

      // cells waiting between the read data and the output register
      always @(posedge clk) begin
        if (rst) begin
          staged <= 0;
        end else begin
          staged <= staged + int'(rd_vld[port]) - int'(cell_load[port] || cell_discard[port]);
        end
      end

      assert property (@(posedge clk) disable iff (rst)
        (staged + int'(rd_vld[port]) - int'(cell_load[port] || cell_discard[port])) <= 2)
      else $error("egress port %0d: output buffer overflow", port);

      assert property (@(posedge clk) disable iff (rst)
        (cell_load[port] || cell_discard[port]) |-> ((staged + int'(rd_vld[port])) > 0))
      else $error("egress port %0d: cell taken from an empty buffer", port);

      assert property (@(posedge clk) disable iff (rst) cell_load[port] |-> !cell_poison[port])
      else $error("egress port %0d: poisoned cell loaded for sending", port);

      // the class of an offered cell is read from its header
      assign cell_class = m_axis_tdata[port*BEAT_BITS+HDR_CLASS_LSB+:2];
      always @(posedge clk) begin
        first_stalled <= !rst && m_axis_tvalid[port] && !m_axis_tlast[port] && !m_axis_tready[port];
      end

      assign new_cell = m_axis_tvalid[port] && !m_axis_tlast[port] && !first_stalled;

      for (genvar class_id = 0; class_id < CLASSES; class_id++) begin : g_class
        int paused_for;
        int begun;

        always @(posedge clk) begin
          if (rst || !pause[port*CLASSES+class_id]) begin
            paused_for <= 0;
            begun      <= 0;
          end else begin
            if (paused_for < PAUSE_LAG) paused_for <= paused_for + 1;
            if (paused_for == PAUSE_LAG - 1) begin
              begun <= int'(m_axis_tvalid[port] && !m_axis_tlast[port] && (cell_class == class_id));
            end else if (paused_for >= PAUSE_LAG) begin
              begun <= begun + int'(new_cell && (cell_class == class_id));
            end
          end
        end

        assert property (@(posedge clk) disable iff (rst) begun <= PAUSE_SLACK)
        else
          $error("egress port %0d class %0d: %0d cells began under pause", port, class_id, begun);
      end
    end
  endgenerate

endmodule

bind flo_egress flo_egress_chk #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) chk (
    .clk          (clk),
    .rst          (rst),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .pause        (pause),
    .rd_vld       (rd_vld),
    .cell_load    (cell_load),
    .cell_discard (cell_discard),
    .cell_poison  (cell_poison)
);
