module flo_ingress_chk #(
    parameter int MOD_PORTS = 8
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 phase,
    input logic [MOD_PORTS-1:0] s_axis_tready,
    input logic [MOD_PORTS-1:0] adm_vld,
    input logic [MOD_PORTS-1:0] adm_ok,
    input logic [MOD_PORTS-1:0] cell_vld,
    input logic [MOD_PORTS-1:0] evt_hdr_err,
    input logic [MOD_PORTS-1:0] evt_frm_err,
    input logic [MOD_PORTS-1:0] evt_room_drop,
    input logic [MOD_PORTS-1:0] evt_cell_in,
    input logic [MOD_PORTS-1:0] look_vld,
    input logic [MOD_PORTS-1:0] read_pend
);

  localparam logic PHASE_WRITE = 1'b0;

  logic [MOD_PORTS-1:0] wait_q;
  logic [MOD_PORTS-1:0] held_q;
  logic [MOD_PORTS-1:0] admit;

  // admitted cells not yet handed over
  assign admit = wait_q & adm_ok;

  always_ff @(posedge clk) begin
    if (rst) begin
      wait_q <= '0;
      held_q <= '0;
    end else begin
      wait_q <= adm_vld;
      held_q <= (held_q | admit) & ~cell_vld;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  ready_low_in_reset :
  assert property (rst |-> s_axis_tready == '0)
  else $error("flo_ingress: tready high in reset");

  ready_low_after_reset :
  assert property (rst ##1 !rst |-> s_axis_tready == '0)
  else $error("flo_ingress: tready high in the first cycle after reset");

  ready_high :
  assert property (!rst ##1 !rst |-> s_axis_tready == '1)
  else $error("flo_ingress: tready low out of reset");

  generate
    for (genvar a = 0; a < MOD_PORTS; a++) begin : g_port
      cell_in_write_cycle :
      assert property (disable iff (rst) cell_vld[a] |-> phase == PHASE_WRITE)
      else $error("flo_ingress: port %0d cell_vld in a read cycle", a);

      adm_answered :
      assert property (disable iff (rst) adm_vld[a] |=> !$isunknown(adm_ok[a]))
      else $error("flo_ingress: port %0d adm_ok unknown after adm_vld", a);

      adm_spaced :
      assert property (disable iff (rst) adm_vld[a] |=> !adm_vld[a])
      else $error("flo_ingress: port %0d adm_vld in consecutive cycles", a);

      cell_admitted :
      assert property (disable iff (rst) cell_vld[a] |-> held_q[a] || admit[a])
      else $error("flo_ingress: port %0d cell_vld without admission", a);

      one_cell_held :
      assert property (disable iff (rst) admit[a] |-> !held_q[a])
      else $error("flo_ingress: port %0d admitted a cell before the last was handed over", a);

      adm_after_cell :
      assert property (disable iff (rst) adm_vld[a] |-> !held_q[a] || cell_vld[a])
      else $error("flo_ingress: port %0d adm_vld before the admitted cell was handed over", a);

      read_slot_free :
      assert property (disable iff (rst) !(look_vld[a] && read_pend[a]))
      else $error("flo_ingress: port %0d group lookup while a read is deferred", a);

      one_event :
      assert property (disable iff (rst) $onehot0(
          {evt_hdr_err[a], evt_frm_err[a], evt_room_drop[a], evt_cell_in[a]}
      ))
      else $error("flo_ingress: port %0d reports two events in one cycle", a);
    end
  endgenerate

endmodule

bind flo_ingress flo_ingress_chk #(
    .MOD_PORTS(MOD_PORTS)
) ingress_chk (
    .clk          (clk),
    .rst          (rst),
    .phase        (phase_reg),
    .s_axis_tready(s_axis_tready),
    .adm_vld      (adm_vld),
    .adm_ok       (adm_ok),
    .cell_vld     (cell_vld),
    .evt_hdr_err  (evt_hdr_err),
    .evt_frm_err  (evt_frm_err),
    .evt_room_drop(evt_room_drop),
    .evt_cell_in  (evt_cell_in),
    .look_vld     (look_vld),
    .read_pend    (group.pend_reg)
);
