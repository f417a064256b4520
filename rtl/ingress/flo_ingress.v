module flo_ingress (
    clk,
    rst,
    module_id,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    commit_vld,
    commit_index,
    commit_map,
    commit_invalidate,
    adm_vld,
    adm_queue,
    adm_ok,
    cell_vld,
    cell_keep,
    cell_data,
    cell_ctl,
    evt_hdr_err,
    evt_frm_err,
    evt_room_drop,
    evt_cell_in,
    evt_class
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;
  parameter GROUPS = 1024;

  `include "flo_defs.vh"

  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  input clk;
  input rst;
  input [MOD_W-1:0] module_id;
  input [MOD_PORTS-1:0] s_axis_tvalid;
  output [MOD_PORTS-1:0] s_axis_tready;
  input [MOD_PORTS*BEAT_BITS-1:0] s_axis_tdata;
  input [MOD_PORTS-1:0] s_axis_tlast;
  input commit_vld;
  input [GROUP_W-1:0] commit_index;
  input [PORTS-1:0] commit_map;
  input commit_invalidate;
  output [MOD_PORTS-1:0] adm_vld;
  output [MOD_PORTS*QUEUE_W-1:0] adm_queue;
  input [MOD_PORTS-1:0] adm_ok;
  output [MOD_PORTS-1:0] cell_vld;
  output [MOD_PORTS-1:0] cell_keep;
  output [MOD_PORTS*CELL_CODE_BITS-1:0] cell_data;
  output [MOD_PORTS*CTL_CODE_BITS-1:0] cell_ctl;
  output [MOD_PORTS-1:0] evt_hdr_err;
  output [MOD_PORTS-1:0] evt_frm_err;
  output [MOD_PORTS-1:0] evt_room_drop;
  output [MOD_PORTS-1:0] evt_cell_in;
  output [MOD_PORTS*CLASS_W-1:0] evt_class;

  reg                             ready_reg;
  reg                             phase_reg;
  reg  [             STAMP_W-1:0] stamp_reg;

  wire                            ready;
  wire [           MOD_PORTS-1:0] look_vld;
  wire [MOD_PORTS*HDR_DEST_W-1:0] look_index;
  wire [           MOD_PORTS-1:0] look_live;
  wire [           MOD_PORTS-1:0] map_vld;
  wire [ MOD_PORTS*CODE_BITS-1:0] map_code;

  // ready, slot phase and timestamp
  always @(posedge clk) begin
    if (rst) begin
      ready_reg <= 1'b0;
      phase_reg <= PHASE_WRITE;
      stamp_reg <= {STAMP_W{1'b0}};
    end else begin
      ready_reg <= 1'b1;
      phase_reg <= ~phase_reg;
      stamp_reg <= stamp_reg + 1'b1;
    end
  end

  // ready is gated by rst as well, to hold it low in the first reset cycle
  // before the register is reset
  assign ready = ready_reg && !rst;
  assign s_axis_tready = {MOD_PORTS{ready}};

  flo_ingress_group #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES),
      .GROUPS   (GROUPS)
  ) group (
      .clk              (clk),
      .rst              (rst),
      .phase            (phase_reg),
      .commit_vld       (commit_vld),
      .commit_index     (commit_index),
      .commit_map       (commit_map),
      .commit_invalidate(commit_invalidate),
      .look_vld         (look_vld),
      .look_index       (look_index),
      .look_live        (look_live),
      .map_vld          (map_vld),
      .map_code         (map_code)
  );

  genvar a;
  generate
    for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_port
      flo_ingress_port #(
          .MOD_PORTS (MOD_PORTS),
          .CENTERS   (CENTERS),
          .MODULES   (MODULES),
          .CLASSES   (CLASSES),
          .PORT_INDEX(a)
      ) port (
          .clk          (clk),
          .rst          (rst),
          .module_id    (module_id),
          .phase        (phase_reg),
          .stamp        (stamp_reg),
          .ready        (ready),
          .s_axis_tvalid(s_axis_tvalid[a]),
          .s_axis_tdata (s_axis_tdata[a*BEAT_BITS+:BEAT_BITS]),
          .s_axis_tlast (s_axis_tlast[a]),
          .look_vld     (look_vld[a]),
          .look_index   (look_index[a*HDR_DEST_W+:HDR_DEST_W]),
          .look_live    (look_live[a]),
          .map_vld      (map_vld[a]),
          .map_code     (map_code[a*CODE_BITS+:CODE_BITS]),
          .adm_vld      (adm_vld[a]),
          .adm_queue    (adm_queue[a*QUEUE_W+:QUEUE_W]),
          .adm_ok       (adm_ok[a]),
          .cell_vld     (cell_vld[a]),
          .cell_keep    (cell_keep[a]),
          .cell_data    (cell_data[a*CELL_CODE_BITS+:CELL_CODE_BITS]),
          .cell_ctl     (cell_ctl[a*CTL_CODE_BITS+:CTL_CODE_BITS]),
          .evt_hdr_err  (evt_hdr_err[a]),
          .evt_frm_err  (evt_frm_err[a]),
          .evt_room_drop(evt_room_drop[a]),
          .evt_cell_in  (evt_cell_in[a]),
          .evt_class    (evt_class[a*CLASS_W+:CLASS_W])
      );
    end
  endgenerate

endmodule
