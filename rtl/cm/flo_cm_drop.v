module flo_cm_drop #(
    parameter MOD_PORTS = 8,
    parameter CENTERS   = 8,
    parameter MODULES   = 8,
    parameter CLASSES   = 4
) (
    clk,
    rst,
    pick_vld,
    pick_bank,
    pick_slot,
    pick_class,
    pick_members,
    bank_src_in,
    s_ret_vld,
    s_ret_payload,
    notice,
    m_ret_vld,
    m_ret_payload,
    drop_vld,
    drop_port,
    drop_class
);

  `include "flo_defs.vh"

  // Stage k of the log holds the pick of k + 1 cycles ago, and a drop notice
  // from the output module comes back with stage NOTICE_TAP.
  localparam NOTICE_TAP = 5;
  localparam SLOT_W = $clog2(MOD_PORTS + 1);
  localparam integer MC_SLOT_INT = MOD_PORTS;
  localparam [SLOT_W-1:0] MC_SLOT = MC_SLOT_INT[SLOT_W-1:0];
  localparam ENTRY_W = MOD_PORTS + 1 + CLASS_W + MOD_W;
  localparam E_MC = MOD_PORTS;
  localparam E_CLASS = E_MC + 1;
  localparam E_BANK = E_CLASS + CLASS_W;

  input wire clk;
  input wire rst;
  input wire pick_vld;
  input wire [MOD_W-1:0] pick_bank;
  input wire [SLOT_W-1:0] pick_slot;
  input wire [CLASS_W-1:0] pick_class;
  input wire [MOD_PORTS-1:0] pick_members;
  input wire [MODULES*IN_W-1:0] bank_src_in;
  input wire [MOD_PORTS-1:0] s_ret_vld;
  input wire [MOD_PORTS*RET_OC_W-1:0] s_ret_payload;
  input wire notice;
  output wire [MOD_PORTS-1:0] m_ret_vld;
  output wire [MOD_PORTS*RET_OC_W-1:0] m_ret_payload;
  output wire drop_vld;
  output wire [PORT_W-1:0] drop_port;
  output wire [CLASS_W-1:0] drop_class;

  // log of the picks of this output
  reg [ENTRY_W-1:0] log_reg[0:NOTICE_TAP];
  reg [ENTRY_W-1:0] entry;
  reg [IN_W-1:0] src_in_reg;
  reg [ENTRY_W-1:0] pend_reg;
  reg pend_vld_reg;
  reg drop_reg;
  reg [PORT_W-1:0] drop_port_reg;
  reg [CLASS_W-1:0] drop_class_reg;
  integer stage;
  integer port;

  always @* begin
    entry = {ENTRY_W{1'b0}};
    if (pick_vld) begin
      for (port = 0; port < MOD_PORTS; port = port + 1) begin
        entry[port] = (pick_slot == MC_SLOT) ? pick_members[port] : (pick_slot == port[SLOT_W-1:0]);
      end
      entry[E_MC] = pick_slot == MC_SLOT;
      entry[E_CLASS+:CLASS_W] = pick_class;
      entry[E_BANK+:MOD_W] = pick_bank;
    end
  end

  wire [ENTRY_W-1:0] due = log_reg[NOTICE_TAP];
  wire reverse = notice && (due[0+:MOD_PORTS] != {MOD_PORTS{1'b0}});
  wire clash = |(s_ret_vld & due[0+:MOD_PORTS]);

  always @(posedge clk) begin
    if (rst) begin
      for (stage = 0; stage <= NOTICE_TAP; stage = stage + 1) begin
        log_reg[stage] <= {ENTRY_W{1'b0}};
      end
      pend_vld_reg <= 1'b0;
      drop_reg <= 1'b0;
    end else begin
      log_reg[0] <= entry;
      for (stage = 1; stage <= NOTICE_TAP; stage = stage + 1) begin
        log_reg[stage] <= log_reg[stage-1];
      end
      pend_vld_reg <= reverse && clash;
      drop_reg <= reverse;
    end
  end

  // source input of the cell, read with the bank one cycle after the pick
  wire [MOD_W-1:0] first_bank = log_reg[0][E_BANK+:MOD_W];

  always @(posedge clk) begin
    src_in_reg <= bank_src_in[first_bank*IN_W+:IN_W];
  end

  // source input beside the log, src_in_reg standing with stage 1
  reg [IN_W-1:0] src_log_reg[2:NOTICE_TAP];
  integer src_stage;
  always @(posedge clk) begin
    src_log_reg[2] <= src_in_reg;
    for (src_stage = 3; src_stage <= NOTICE_TAP; src_stage = src_stage + 1) begin
      src_log_reg[src_stage] <= src_log_reg[src_stage-1];
    end
  end

  wire [31:0] due_port = due[E_BANK+:MOD_W] * MOD_PORTS
      + {{(32 - IN_W) {1'b0}}, src_log_reg[NOTICE_TAP]};

  always @(posedge clk) begin
    if (reverse) begin
      pend_reg <= due;
      drop_port_reg <= due_port[PORT_W-1:0];
      drop_class_reg <= due[E_CLASS+:CLASS_W];
    end
  end

  // a reversal takes the lanes of its ports in a cycle with no return on them
  wire [ENTRY_W-1:0] inject = pend_vld_reg ? pend_reg : due;
  wire inject_vld = pend_vld_reg || (reverse && !clash);
  reg [RET_OC_W-1:0] payload;

  always @* begin
    payload = {RET_OC_W{1'b0}};
    payload[RET_OC_MC_BIT] = inject[E_MC];
    payload[RET_OC_CLASS_LSB+:CLASS_W] = inject[E_CLASS+:CLASS_W];
  end

  genvar om_port;
  generate
    for (om_port = 0; om_port < MOD_PORTS; om_port = om_port + 1) begin : g_port
      assign m_ret_vld[om_port] = s_ret_vld[om_port] || (inject_vld && inject[om_port]);
      assign m_ret_payload[om_port*RET_OC_W+:RET_OC_W] = s_ret_vld[om_port] ?
          s_ret_payload[om_port*RET_OC_W+:RET_OC_W] : payload;
    end
  endgenerate

  assign drop_vld   = drop_reg;
  assign drop_port  = drop_port_reg;
  assign drop_class = drop_class_reg;

  wire unused_bits = &{1'b0, due_port[31:PORT_W]};

endmodule
