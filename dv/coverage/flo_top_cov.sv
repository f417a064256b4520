module flo_top_cov #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS = 8,
    parameter int MODULES = 8,
    parameter int CLASSES = 4,
    parameter int CLASS_BITS = (CLASSES > 1) ? $clog2(CLASSES) : 1
) (
    input logic clk,
    input logic rst,
    input logic [MOD_PORTS*MODULES-1:0] s_axis_tvalid,
    input logic [MOD_PORTS*MODULES*512-1:0] s_axis_tdata,
    input logic [MOD_PORTS*MODULES-1:0] s_axis_tlast,
    input logic [MOD_PORTS*MODULES*MOD_PORTS*MODULES*CLASSES-1:0] avail_uc,
    input logic [MOD_PORTS*MODULES-1:0] m_axis_tvalid,
    input logic [MOD_PORTS*MODULES-1:0] m_axis_tready,
    input logic [MOD_PORTS*MODULES-1:0] m_axis_tlast,
    input logic [MOD_PORTS*MODULES*CLASSES-1:0] pause,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic s_apb_pslverr,
    input logic irq,
    input logic [MOD_PORTS*MODULES-1:0] in_hdr_err,
    input logic [MOD_PORTS*MODULES-1:0] in_frm_err,
    input logic [MOD_PORTS*MODULES-1:0] in_room_drop,
    input logic [MOD_PORTS*MODULES-1:0] out_cell,
    input logic [MOD_PORTS*MODULES*CLASS_BITS-1:0] out_class,
    input logic [MOD_PORTS*MODULES*LATENCY_W-1:0] out_latency,
    input logic [MOD_PORTS*MODULES-1:0] out_flush,
    input logic [MOD_PORTS*MODULES-1:0] out_poison,
    input logic ecc_single,
    input logic ecc_double,
    input logic [CENTERS-1:0] fence_req,
    input logic [CENTERS-1:0] fence_status,
    input logic [CENTERS-1:0] draining,
    input logic [MOD_PORTS*MODULES-1:0] flush_req,
    input logic commit_vld
);

  `include "flo_defs.vh"

  localparam logic [15:0] ZERO_LOAD_LIMIT = 16'd32;
  localparam logic [15:0] LOADED_LIMIT = 16'd96;

  // per-port terms
  logic after_reset;
  logic [2:0] settle;
  logic [PORTS-1:0] header_beat;
  logic [PORTS-1:0] mc_header;
  logic [PORTS-1:0] class0_out;
  logic [PORTS-1:0] class0_fast;
  logic [PORTS-1:0] class0_loaded;
  logic [PORTS-1:0] bulk_out;
  logic [PORTS-1:0] port_paused;
  logic [PORTS-1:0] source_held;
  logic [PORTS-1:0] stall_first;
  logic [PORTS-1:0] stall_second;

  always_ff @(posedge clk) begin
    after_reset <= rst;
    if (rst) settle <= '0;
    else if (settle != '1) settle <= settle + 1'b1;
  end

  for (genvar g = 0; g < PORTS; g++) begin : g_port
    logic open_reg;
    logic [LATENCY_W-1:0] latency;

    always_ff @(posedge clk) begin
      if (rst) open_reg <= 1'b0;
      else if (s_axis_tvalid[g]) open_reg <= !s_axis_tlast[g];
    end

    assign latency = out_latency[g*LATENCY_W+:LATENCY_W];
    assign header_beat[g] = s_axis_tvalid[g] && !open_reg;
    assign mc_header[g] = header_beat[g] && s_axis_tdata[g*512+HDR_MC_BIT];
    assign class0_out[g] = out_cell[g] && out_class[g*CLASS_BITS+:CLASS_BITS] == '0;
    assign class0_fast[g] = class0_out[g] && latency <= ZERO_LOAD_LIMIT;
    assign class0_loaded[g] = class0_out[g] && latency > ZERO_LOAD_LIMIT && latency <= LOADED_LIMIT;
    assign bulk_out[g] = out_cell[g] && out_class[g*CLASS_BITS+:CLASS_BITS] != '0;
    assign port_paused[g] = |pause[g*CLASSES+:CLASSES];
    // source g has no room left for a pair that is paused
    assign source_held[g] = |(~avail_uc[g*PORTS*CLASSES+:PORTS*CLASSES] & pause);
    assign stall_first[g] = m_axis_tvalid[g] && !m_axis_tready[g] && !m_axis_tlast[g];
    assign stall_second[g] = m_axis_tvalid[g] && !m_axis_tready[g] && m_axis_tlast[g];
  end

  default clocking @(posedge clk);
  endclocking

  // registers
  c_regs_write :
  cover property (disable iff (rst) s_apb_psel && s_apb_penable && s_apb_pwrite);
  c_regs_read :
  cover property (disable iff (rst) s_apb_psel && s_apb_penable && !s_apb_pwrite);
  c_regs_error :
  cover property (disable iff (rst) s_apb_psel && s_apb_penable && s_apb_pslverr);
  c_irq :
  cover property (disable iff (rst) irq);

  // latency and load
  c_class0_fast :
  cover property (disable iff (rst) |class0_fast);
  c_class0_loaded :
  cover property (disable iff (rst) |class0_loaded);
  c_class0_beside_bulk :
  cover property (disable iff (rst) |class0_out && |bulk_out);
  c_every_input_busy :
  cover property (disable iff (rst) &s_axis_tvalid);
  c_every_output_busy :
  cover property (disable iff (rst) &m_axis_tvalid);

  // pause
  c_pause_with_traffic :
  cover property (disable iff (rst) |(port_paused & out_cell));
  c_pause_at_pool_cap :
  cover property (disable iff (rst) settle == '1 && |source_held);

  // errors
  c_header_error :
  cover property (disable iff (rst) |in_hdr_err);
  c_framing_error :
  cover property (disable iff (rst) |in_frm_err);
  c_room_drop :
  cover property (disable iff (rst) |in_room_drop);
  c_ecc_single :
  cover property (disable iff (rst) ecc_single);
  c_ecc_double :
  cover property (disable iff (rst) ecc_double);
  c_poison_drop :
  cover property (disable iff (rst) |out_poison);

  // reset
  c_reset_under_traffic :
  cover property (rst && |s_axis_tvalid);
  c_reset_mid_cell :
  cover property (after_reset && !rst && |(s_axis_tvalid & s_axis_tlast));
  c_first_cycle_cell :
  cover property (after_reset && !rst && |s_axis_tvalid);
  c_first_cycle_access :
  cover property (after_reset && !rst && s_apb_psel);

  // backpressure
  c_stall_first_beat :
  cover property (disable iff (rst) |stall_first);
  c_stall_second_beat :
  cover property (disable iff (rst) |stall_second);

  // multicast
  c_multicast :
  cover property (disable iff (rst) |mc_header);
  c_multicast_paused :
  cover property (disable iff (rst) |mc_header && |pause);
  c_multicast_commit :
  cover property (disable iff (rst) |mc_header && commit_vld);

  // fence
  c_fenced :
  cover property (disable iff (rst) |fence_status);
  c_fence_paused :
  cover property (disable iff (rst) |draining && |pause);
  c_fence_second :
  cover property (disable iff (rst) |(fence_req & ~fence_status) && |fence_status);

  // flush
  c_flush_drop :
  cover property (disable iff (rst) |out_flush);
  c_flush_paused :
  cover property (disable iff (rst) |(flush_req & port_paused));
  c_flush_stalled :
  cover property (disable iff (rst) |(flush_req & stall_second));

endmodule

// an unknown name in the connections below would bind a new, undriven net
`default_nettype none
bind flo_top flo_top_cov #(
    .MOD_PORTS(MOD_PORTS),
    .CENTERS  (CENTERS),
    .MODULES  (MODULES),
    .CLASSES  (CLASSES)
) top_cov (
    .clk           (clk),
    .rst           (rst),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tlast  (s_axis_tlast),
    .avail_uc      (avail_uc),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tlast  (m_axis_tlast),
    .pause         (pause),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_pslverr (s_apb_pslverr),
    .irq           (irq),
    .in_hdr_err    (in_hdr_err),
    .in_frm_err    (in_frm_err),
    .in_room_drop  (in_room_drop),
    .out_cell      (out_cell),
    .out_class     (out_class),
    .out_latency   (out_latency),
    .out_flush     (out_flush),
    .out_poison    (out_poison),
    .ecc_single    (|bank_ecc_single || |report_single),
    .ecc_double    (|bank_ecc_double || |report_double),
    .fence_req     (fence_req),
    .fence_status  (fence_status),
    .draining      (draining),
    .flush_req     (flush_req),
    .commit_vld    (commit_vld)
);
`default_nettype wire
