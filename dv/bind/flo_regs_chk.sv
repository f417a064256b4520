module flo_regs_chk #(
    parameter int INT_W   = 8,
    parameter int CENTERS = 8
) (
    input logic               clk,
    input logic               rst,
    input logic               s_apb_psel,
    input logic               s_apb_penable,
    input logic               s_apb_pwrite,
    input logic [       15:0] s_apb_paddr,
    input logic [       31:0] s_apb_pwdata,
    input logic [        3:0] s_apb_pstrb,
    input logic [       31:0] s_apb_prdata,
    input logic               s_apb_pready,
    input logic               s_apb_pslverr,
    input logic               irq,
    input logic [  INT_W-1:0] int_raw_reg,
    input logic [  INT_W-1:0] int_enable_reg,
    input logic               commit_vld,
    input logic               stats_rd_en,
    input logic               stats_wr_en,
    input logic [CENTERS-1:0] fence_auto,
    input logic [CENTERS-1:0] fence_req_reg,
    input logic [CENTERS-1:0] fence_auto_reg
);

  logic setup;
  logic access;

  logic [52:0] request;
  logic [52:0] request_q;
  logic status_q;
  logic out_of_reset_q;

  assign setup   = s_apb_psel && !s_apb_penable;
  assign access  = s_apb_psel && s_apb_penable;
  assign request = {s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb};

  always_ff @(posedge clk) begin
    request_q <= request;
    status_q <= |(int_raw_reg & int_enable_reg);
    out_of_reset_q <= !rst;
  end

  default clocking cb @(posedge clk);
  endclocking

  // reset
  pready_low_in_reset :
  assert property (rst |-> !s_apb_pready)
  else $error("flo_regs: pready high during reset");

  irq_low_in_reset :
  assert property (rst |-> !irq)
  else $error("flo_regs: irq high during reset");

  // requester side of the protocol
  setup_then_access :
  assert property (disable iff (rst) setup |=> access)
  else $error("flo_regs: setup phase not followed by an access phase");

  access_after_setup :
  assert property (disable iff (rst) access |-> $past(setup))
  else $error("flo_regs: access phase without a setup phase");

  request_stable :
  assert property (disable iff (rst) access |-> request == request_q)
  else $error("flo_regs: request changed between setup and access");

  read_strobes_low :
  assert property (disable iff (rst) s_apb_psel && !s_apb_pwrite |-> s_apb_pstrb == 4'b0000)
  else $error("flo_regs: pstrb set on a read");

  // completer side
  no_wait_states :
  assert property (disable iff (rst) access |-> s_apb_pready)
  else $error("flo_regs: wait state inserted");

  slverr_only_in_access :
  assert property (disable iff (rst) s_apb_pslverr |-> access)
  else $error("flo_regs: pslverr outside an access phase");

  prdata_zero_outside_reads :
  assert property (disable iff (rst) !(access && !s_apb_pwrite) |-> s_apb_prdata == 32'd0)
  else $error("flo_regs: prdata driven outside a read");

  // interrupt and side outputs
  irq_follows_status :
  assert property (disable iff (rst) out_of_reset_q |-> irq == status_q)
  else $error("flo_regs: irq does not follow INT_STATUS");

  commit_one_cycle :
  assert property (disable iff (rst) commit_vld |=> !commit_vld)
  else $error("flo_regs: commit longer than one cycle");

  commit_after_write :
  assert property (disable iff (rst) commit_vld |-> $past(access && s_apb_pwrite))
  else $error("flo_regs: commit without a write");

  stats_read_in_setup :
  assert property (disable iff (rst) stats_rd_en |-> setup && !s_apb_pwrite)
  else $error("flo_regs: counter read outside a setup phase");

  stats_write_in_access :
  assert property (disable iff (rst) stats_wr_en |-> access && s_apb_pwrite)
  else $error("flo_regs: counter clear outside a write");

  // a hardware fence lands in both registers, whatever software writes
  hardware_fence_lands :
  assert property (disable iff (rst) fence_auto != '0 |=> (fence_req_reg & $past(
      fence_auto
  )) == $past(
      fence_auto
  ) && (fence_auto_reg & $past(
      fence_auto
  )) == $past(
      fence_auto
  ))
  else $error("flo_regs: hardware fence lost");

endmodule

bind flo_regs flo_regs_chk #(
    .INT_W  (INT_W),
    .CENTERS(CENTERS)
) regs_chk (
    .clk           (clk),
    .rst           (rst),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_pstrb   (s_apb_pstrb),
    .s_apb_prdata  (s_apb_prdata),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .irq           (irq),
    .int_raw_reg   (int_raw_reg),
    .int_enable_reg(int_enable_reg),
    .commit_vld    (commit_vld),
    .stats_rd_en   (stats_rd_en),
    .stats_wr_en   (stats_wr_en),
    .fence_auto    (fence_auto),
    .fence_req_reg (fence_req_reg),
    .fence_auto_reg(fence_auto_reg)
);
