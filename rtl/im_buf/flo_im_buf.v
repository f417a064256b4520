module flo_im_buf (
    clk,
    rst,
    module_id,
    loc_cap,
    class_cap,
    adm_vld,
    adm_queue,
    adm_ok,
    cell_vld,
    cell_keep,
    cell_data,
    cell_ctl,
    avail_uc,
    avail_mc,
    avail_pool,
    enq_vld,
    enq_queue,
    enq_omset,
    gnt_vld,
    gnt_queue,
    gnt_link,
    link_vld,
    link_sop,
    link_data,
    link_ctl,
    ecc_sbe_vld,
    ecc_dbe_vld,
    ecc_port,
    ecc_class,
    drop_link,
    fatal_ctl,
    fatal_range
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;
  parameter UPSTREAM_LAG = 2;

  `include "flo_defs.vh"

  input clk;
  input rst;
  input [MOD_W-1:0] module_id;
  input [CAP_W-1:0] loc_cap;
  input [CLASSES*CAP_W-1:0] class_cap;
  input [MOD_PORTS-1:0] adm_vld;
  input [MOD_PORTS*QUEUE_W-1:0] adm_queue;
  output [MOD_PORTS-1:0] adm_ok;
  input [MOD_PORTS-1:0] cell_vld;
  input [MOD_PORTS-1:0] cell_keep;
  input [MOD_PORTS*CELL_CODE_BITS-1:0] cell_data;
  input [MOD_PORTS*CTL_CODE_BITS-1:0] cell_ctl;
  output [MOD_PORTS*UC_QUEUES-1:0] avail_uc;
  output [MOD_PORTS*CLASSES-1:0] avail_mc;
  output [MOD_PORTS*CLASSES-1:0] avail_pool;
  output [MOD_PORTS-1:0] enq_vld;
  output [MOD_PORTS*QUEUE_W-1:0] enq_queue;
  output [MOD_PORTS*MODULES-1:0] enq_omset;
  input [MOD_PORTS-1:0] gnt_vld;
  input [MOD_PORTS*QUEUE_W-1:0] gnt_queue;
  input [MOD_PORTS*CM_W-1:0] gnt_link;
  output [CENTERS-1:0] link_vld;
  output [CENTERS-1:0] link_sop;
  output [CENTERS*LINK_BITS-1:0] link_data;
  output [CENTERS*CTL_CODE_BITS-1:0] link_ctl;
  output [MOD_PORTS-1:0] ecc_sbe_vld;
  output [MOD_PORTS-1:0] ecc_dbe_vld;
  output [MOD_PORTS*PORT_W-1:0] ecc_port;
  output [MOD_PORTS*CLASS_W-1:0] ecc_class;
  output [CENTERS-1:0] drop_link;
  output fatal_ctl;
  output fatal_range;

  reg                                 phase_reg;

  // per bank
  wire [               MOD_PORTS-1:0] admit_vld;
  wire [               MOD_PORTS-1:0] rel_vld;
  wire [       MOD_PORTS*QUEUE_W-1:0] rel_queue;
  wire [               MOD_PORTS-1:0] out_vld;
  wire [       MOD_PORTS*QUEUE_W-1:0] out_queue;
  wire [MOD_PORTS*CELL_CODE_BITS-1:0] raw_cell;
  wire [ MOD_PORTS*CTL_CODE_BITS-1:0] raw_ctl;
  wire [MOD_PORTS*CELL_CODE_BITS-1:0] fixed_cell;
  wire [ MOD_PORTS*CTL_CODE_BITS-1:0] fixed_ctl;
  wire [       MOD_PORTS*CLASS_W-1:0] out_class;
  wire [               MOD_PORTS-1:0] any_single;
  wire [               MOD_PORTS-1:0] data_double;
  wire [               MOD_PORTS-1:0] read_ctl_double;
  wire [               MOD_PORTS-1:0] write_ctl_double;
  wire [               MOD_PORTS-1:0] adm_range_err;
  wire [               MOD_PORTS-1:0] store_range_err;

  // link pipeline
  reg  [               MOD_PORTS-1:0] pipe_vld_reg;
  reg  [          MOD_PORTS*CM_W-1:0] pipe_link_reg;
  reg  [       CENTERS*MOD_PORTS-1:0] select_reg;
  reg  [                 CENTERS-1:0] link_vld_reg;
  reg  [                 CENTERS-1:0] link_sop_reg;
  reg  [                 CENTERS-1:0] drop_link_reg;
  reg  [       CENTERS*LINK_BITS-1:0] link_data_reg;
  reg  [       CENTERS*LINK_BITS-1:0] link_hold_reg;
  reg  [   CENTERS*CTL_CODE_BITS-1:0] link_ctl_reg;

  // events
  reg  [               MOD_PORTS-1:0] ecc_sbe_reg;
  reg  [               MOD_PORTS-1:0] ecc_dbe_reg;
  reg  [       MOD_PORTS*CLASS_W-1:0] ecc_class_reg;
  reg                                 fatal_ctl_reg;
  reg                                 fatal_range_reg;

  wire                                write_cycle;
  wire                                read_cycle;
  wire [                        31:0] first_port;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PHASE_WRITE;
    end else begin
      phase_reg <= ~phase_reg;
    end
  end

  assign write_cycle = phase_reg == PHASE_WRITE;
  assign read_cycle  = phase_reg == PHASE_READ;
  assign first_port  = {{(32 - MOD_W) {1'b0}}, module_id} * MOD_PORTS;

  genvar a;
  genvar j;
  generate
    for (a = 0; a < MOD_PORTS; a = a + 1) begin : g_bank
      wire [31:0] port_wide = first_port + a;

      flo_im_adm #(
          .MOD_PORTS   (MOD_PORTS),
          .CENTERS     (CENTERS),
          .MODULES     (MODULES),
          .CLASSES     (CLASSES),
          .UPSTREAM_LAG(UPSTREAM_LAG)
      ) adm (
          .clk       (clk),
          .rst       (rst),
          .loc_cap   (loc_cap),
          .class_cap (class_cap),
          .adm_vld   (adm_vld[a]),
          .adm_queue (adm_queue[a*QUEUE_W+:QUEUE_W]),
          .adm_ok    (adm_ok[a]),
          .admit_vld (admit_vld[a]),
          .rel_vld   (rel_vld[a]),
          .rel_queue (rel_queue[a*QUEUE_W+:QUEUE_W]),
          .avail_uc  (avail_uc[a*UC_QUEUES+:UC_QUEUES]),
          .avail_mc  (avail_mc[a*CLASSES+:CLASSES]),
          .avail_pool(avail_pool[a*CLASSES+:CLASSES]),
          .range_err (adm_range_err[a])
      );

      flo_im_store #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES)
      ) store (
          .clk        (clk),
          .rst        (rst),
          .phase      (phase_reg),
          .admit_vld  (admit_vld[a]),
          .admit_queue(adm_queue[a*QUEUE_W+:QUEUE_W]),
          .cell_vld   (cell_vld[a]),
          .cell_keep  (cell_keep[a]),
          .cell_data  (cell_data[a*CELL_CODE_BITS+:CELL_CODE_BITS]),
          .cell_ctl   (cell_ctl[a*CTL_CODE_BITS+:CTL_CODE_BITS]),
          .rel_vld    (rel_vld[a]),
          .rel_queue  (rel_queue[a*QUEUE_W+:QUEUE_W]),
          .enq_vld    (enq_vld[a]),
          .enq_queue  (enq_queue[a*QUEUE_W+:QUEUE_W]),
          .enq_omset  (enq_omset[a*MODULES+:MODULES]),
          .gnt_vld    (gnt_vld[a]),
          .gnt_queue  (gnt_queue[a*QUEUE_W+:QUEUE_W]),
          .out_vld    (out_vld[a]),
          .out_queue  (out_queue[a*QUEUE_W+:QUEUE_W]),
          .out_cell   (raw_cell[a*CELL_CODE_BITS+:CELL_CODE_BITS]),
          .out_ctl    (raw_ctl[a*CTL_CODE_BITS+:CTL_CODE_BITS]),
          .ctl_double (write_ctl_double[a]),
          .range_err  (store_range_err[a])
      );

      flo_im_check #(
          .MOD_PORTS(MOD_PORTS),
          .CENTERS  (CENTERS),
          .MODULES  (MODULES),
          .CLASSES  (CLASSES),
          .BANK     (a)
      ) check (
          .module_id  (module_id),
          .in_queue   (out_queue[a*QUEUE_W+:QUEUE_W]),
          .in_cell    (raw_cell[a*CELL_CODE_BITS+:CELL_CODE_BITS]),
          .in_ctl     (raw_ctl[a*CTL_CODE_BITS+:CTL_CODE_BITS]),
          .out_cell   (fixed_cell[a*CELL_CODE_BITS+:CELL_CODE_BITS]),
          .out_ctl    (fixed_ctl[a*CTL_CODE_BITS+:CTL_CODE_BITS]),
          .out_class  (out_class[a*CLASS_W+:CLASS_W]),
          .any_single (any_single[a]),
          .data_double(data_double[a]),
          .ctl_double (read_ctl_double[a])
      );

      assign ecc_port[a*PORT_W+:PORT_W] = port_wide[PORT_W-1:0];

      wire unused_port = &{1'b0, port_wide[31:PORT_W]};
    end
  endgenerate

  // grant to link, two cycles ahead of the first beat
  integer i;
  integer k;
  always @(posedge clk) begin
    if (rst) begin
      pipe_vld_reg <= {MOD_PORTS{1'b0}};
      pipe_link_reg <= {(MOD_PORTS * CM_W) {1'b0}};
      select_reg <= {(CENTERS * MOD_PORTS) {1'b0}};
    end else begin
      pipe_vld_reg <= write_cycle ? gnt_vld : {MOD_PORTS{1'b0}};
      if (write_cycle) begin
        pipe_link_reg <= gnt_link;
      end
      for (i = 0; i < CENTERS; i = i + 1) begin
        for (k = 0; k < MOD_PORTS; k = k + 1) begin
          select_reg[i*MOD_PORTS+k] <= read_cycle && pipe_vld_reg[k]
              && (pipe_link_reg[k*CM_W+:CM_W] == i[CM_W-1:0]);
        end
      end
    end
  end

  // link registers
  generate
    for (j = 0; j < CENTERS; j = j + 1) begin : g_link
      reg [LINK_BITS-1:0] first_beat;
      reg [LINK_BITS-1:0] second_beat;
      reg [CTL_CODE_BITS-1:0] ctl;
      // a cell whose control word was lost in the bank leaves its slot empty
      wire [MOD_PORTS-1:0] select = select_reg[j*MOD_PORTS+:MOD_PORTS] & ~read_ctl_double;
      wire drop = |(select_reg[j*MOD_PORTS+:MOD_PORTS] & read_ctl_double);
      integer src;

      always @* begin
        first_beat = {LINK_BITS{1'b0}};
        second_beat = {LINK_BITS{1'b0}};
        ctl = {CTL_CODE_BITS{1'b0}};
        for (src = 0; src < MOD_PORTS; src = src + 1) begin
          if (select[src]) begin
            first_beat = first_beat | fixed_cell[src*CELL_CODE_BITS+:LINK_BITS];
            second_beat = second_beat | fixed_cell[src*CELL_CODE_BITS+LINK_BITS+:LINK_BITS];
            ctl = ctl | fixed_ctl[src*CTL_CODE_BITS+:CTL_CODE_BITS];
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          drop_link_reg[j] <= 1'b0;
        end else begin
          drop_link_reg[j] <= drop;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          link_vld_reg[j] <= 1'b0;
          link_sop_reg[j] <= 1'b0;
        end else if (write_cycle) begin
          link_vld_reg[j] <= |select;
          link_sop_reg[j] <= |select;
        end else begin
          link_vld_reg[j] <= link_sop_reg[j];
          link_sop_reg[j] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (write_cycle) begin
          link_data_reg[j*LINK_BITS+:LINK_BITS] <= first_beat;
          link_hold_reg[j*LINK_BITS+:LINK_BITS] <= second_beat;
          link_ctl_reg[j*CTL_CODE_BITS+:CTL_CODE_BITS] <= ctl;
        end else begin
          link_data_reg[j*LINK_BITS+:LINK_BITS] <= link_hold_reg[j*LINK_BITS+:LINK_BITS];
        end
      end
    end
  endgenerate

  // error events
  always @(posedge clk) begin
    if (rst) begin
      ecc_sbe_reg <= {MOD_PORTS{1'b0}};
      ecc_dbe_reg <= {MOD_PORTS{1'b0}};
      ecc_class_reg <= {(MOD_PORTS * CLASS_W) {1'b0}};
      fatal_ctl_reg <= 1'b0;
      fatal_range_reg <= 1'b0;
    end else begin
      ecc_sbe_reg <= out_vld & any_single;
      ecc_dbe_reg <= out_vld & (data_double | read_ctl_double);
      ecc_class_reg <= out_class;
      fatal_ctl_reg <= |write_ctl_double;
      fatal_range_reg <= (|adm_range_err) || (|store_range_err);
    end
  end

  assign link_vld = link_vld_reg;
  assign link_sop = link_sop_reg;
  assign link_data = link_data_reg;
  assign link_ctl = link_ctl_reg;
  assign ecc_sbe_vld = ecc_sbe_reg;
  assign ecc_dbe_vld = ecc_dbe_reg;
  assign ecc_class = ecc_class_reg;
  assign drop_link = drop_link_reg;
  assign fatal_ctl = fatal_ctl_reg;
  assign fatal_range = fatal_range_reg;

endmodule
