module flo_regs (
    clk,
    rst,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    irq,
    auto_fence,
    im_loc_cap,
    im_class_cap,
    cm_loc_cap,
    cm_class_cap,
    om_loc_cap,
    om_class_cap,
    quantum,
    fence_req,
    fence_status,
    draining,
    fence_auto,
    flush_req,
    flush_empty,
    commit_vld,
    commit_index,
    commit_map,
    commit_invalidate,
    err_vld,
    err_cause,
    err_port,
    err_class,
    fatal,
    move,
    stats_rd_en,
    stats_wr_en,
    stats_addr,
    stats_rd_data
);

  parameter MOD_PORTS = 8;
  parameter CENTERS = 8;
  parameter MODULES = 8;
  parameter CLASSES = 4;
  parameter GROUPS = 1024;
  parameter ERR_SOURCES = 4;

  `include "flo_defs.vh"

  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam ERR_CAUSE_W = 4;
  localparam ERR_PORT_W = 6;
  localparam ERR_CLASS_W = 2;
  localparam FATAL_W = 3;
  localparam RECORD_W = ERR_CAUSE_W + ERR_CLASS_W + ERR_PORT_W;
  localparam TREE = (ERR_SOURCES > 1) ? (1 << $clog2(ERR_SOURCES)) : 2;
  localparam INT_W = 8;
  localparam STATS_ADDR_W = 12;
  localparam WIDE_PORTS = 64;
  localparam MAX_CLASSES = 4;
  localparam MOVE_SUM_W = $clog2(MODULES + 1);

  // register offsets
  localparam [15:0] ADDR_ID = 16'h0000;
  localparam [15:0] ADDR_VERSION = 16'h0004;
  localparam [15:0] ADDR_CONFIG = 16'h0008;
  localparam [15:0] ADDR_GROUP_COUNT = 16'h000C;
  localparam [15:0] ADDR_CTRL = 16'h0010;
  localparam [15:0] ADDR_INT_RAW = 16'h0020;
  localparam [15:0] ADDR_INT_ENABLE = 16'h0024;
  localparam [15:0] ADDR_INT_STATUS = 16'h0028;
  localparam [15:0] ADDR_ERR_LOG = 16'h0030;
  localparam [15:0] ADDR_FATAL_STATUS = 16'h0040;
  localparam [15:0] ADDR_IM_LOC_CAP = 16'h0100;
  localparam [15:0] ADDR_CM_LOC_CAP = 16'h0120;
  localparam [15:0] ADDR_OM_LOC_CAP = 16'h0140;
  localparam [15:0] ADDR_FENCE_REQ = 16'h0200;
  localparam [15:0] ADDR_FENCE_STATUS = 16'h0204;
  localparam [15:0] ADDR_DRAINING = 16'h0208;
  localparam [15:0] ADDR_FENCE_AUTO = 16'h020C;
  localparam [15:0] ADDR_FLUSH_REQ_LO = 16'h0210;
  localparam [15:0] ADDR_FLUSH_REQ_HI = 16'h0214;
  localparam [15:0] ADDR_FLUSH_EMPTY_LO = 16'h0218;
  localparam [15:0] ADDR_FLUSH_EMPTY_HI = 16'h021C;
  localparam [15:0] ADDR_MOVE_COUNT = 16'h0220;
  localparam [15:0] ADDR_GROUP_INDEX = 16'h0400;
  localparam [15:0] ADDR_GROUP_MAP_LO = 16'h0404;
  localparam [15:0] ADDR_GROUP_MAP_HI = 16'h0408;
  localparam [15:0] ADDR_GROUP_CMD = 16'h040C;

  // per-class blocks, four words each, selected by paddr[15:4]
  localparam [11:0] BLOCK_IM_CLASS_CAP = 12'h011;
  localparam [11:0] BLOCK_CM_CLASS_CAP = 12'h013;
  localparam [11:0] BLOCK_OM_CLASS_CAP = 12'h015;
  localparam [11:0] BLOCK_QUANTUM = 12'h018;

  // counter windows
  localparam [15:0] CELL_BASE = 16'h1000;
  localparam [15:0] CELL_END = 16'h3000;
  localparam [15:0] PORT_BASE = 16'h3000;
  localparam [15:0] PORT_END = 16'h3200;
  localparam [15:0] HIST_BASE = 16'h3400;
  localparam [15:0] HIST_END = 16'h3500;
  localparam CELL_COUNTERS = 7;

  localparam [31:0] ID_VALUE = 32'h464C5346;
  localparam [31:0] VERSION_VALUE = 32'h00010000;
  localparam integer CONFIG_N = MOD_PORTS;
  localparam integer CONFIG_M = CENTERS;
  localparam integer CONFIG_R = MODULES;
  localparam integer CONFIG_C = CLASSES;
  localparam integer GROUP_COUNT_INT = GROUPS;
  localparam [31:0] CONFIG_VALUE = {CONFIG_C[7:0], CONFIG_R[7:0], CONFIG_M[7:0], CONFIG_N[7:0]};
  localparam [31:0] GROUP_COUNT_VALUE = GROUP_COUNT_INT[31:0];

  localparam [CAP_W-1:0] IM_LOC_RESET = IM_LOC_CAP_RESET;
  localparam [CAP_W-1:0] CM_LOC_RESET = CM_LOC_CAP_RESET;
  localparam [CAP_W-1:0] OM_LOC_RESET = OM_LOC_CAP_RESET;
  localparam [CAP_W-1:0] IM_SHARE = IM_CLASS_SHARE;
  localparam [CAP_W-1:0] CM_SHARE = CM_CLASS_SHARE;
  localparam [CAP_W-1:0] OM_SHARE = OM_CLASS_SHARE;
  localparam [QUANTUM_W-1:0] QUANTUM_INIT = QUANTUM_RESET;

  // int_raw bits
  localparam INT_FATAL = 5;
  localparam INT_FENCE_DONE = 6;
  localparam INT_FLUSH_DONE = 7;

  // err_log fields
  localparam LOG_VALID_BIT = 31;
  localparam LOG_CAUSE_LSB = 16;
  localparam LOG_CLASS_LSB = 12;
  localparam LOG_PORT_LSB = 0;

  // cause codes that are fatal
  localparam [ERR_CAUSE_W-1:0] CAUSE_CTL_DOUBLE = 4'd6;
  localparam [ERR_CAUSE_W-1:0] CAUSE_COUNT_RANGE = 4'd7;
  localparam [ERR_CAUSE_W-1:0] CAUSE_TAG_OVERFLOW = 4'd8;

  localparam [31:0] CMD_COMMIT = 32'd1;
  localparam [31:0] CMD_INVALIDATE = 32'd2;

  input clk;
  input rst;
  input s_apb_psel;
  input s_apb_penable;
  input s_apb_pwrite;
  input [15:0] s_apb_paddr;
  input [31:0] s_apb_pwdata;
  input [3:0] s_apb_pstrb;
  // pprot carries no meaning for this block
  /* verilator lint_off UNUSEDSIGNAL */
  input [2:0] s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output [31:0] s_apb_prdata;
  output s_apb_pready;
  output s_apb_pslverr;
  output irq;
  output auto_fence;
  output [CAP_W-1:0] im_loc_cap;
  output [CLASSES*CAP_W-1:0] im_class_cap;
  output [CAP_W-1:0] cm_loc_cap;
  output [CLASSES*CAP_W-1:0] cm_class_cap;
  output [CAP_W-1:0] om_loc_cap;
  output [CLASSES*CAP_W-1:0] om_class_cap;
  output [CLASSES*QUANTUM_W-1:0] quantum;
  output [CENTERS-1:0] fence_req;
  input [CENTERS-1:0] fence_status;
  input [CENTERS-1:0] draining;
  input [CENTERS-1:0] fence_auto;
  output [PORTS-1:0] flush_req;
  input [PORTS-1:0] flush_empty;
  output commit_vld;
  output [GROUP_W-1:0] commit_index;
  output [PORTS-1:0] commit_map;
  output commit_invalidate;
  input [ERR_SOURCES-1:0] err_vld;
  input [ERR_SOURCES*ERR_CAUSE_W-1:0] err_cause;
  input [ERR_SOURCES*ERR_PORT_W-1:0] err_port;
  input [ERR_SOURCES*ERR_CLASS_W-1:0] err_class;
  input [FATAL_W-1:0] fatal;
  input [MODULES-1:0] move;
  output stats_rd_en;
  output stats_wr_en;
  output [STATS_ADDR_W-1:0] stats_addr;
  input [31:0] stats_rd_data;

  reg                                 ctrl_auto_fence_reg;
  reg     [                INT_W-1:0] int_raw_reg;
  reg     [                INT_W-1:0] int_raw_next;
  reg     [                INT_W-1:0] int_enable_reg;
  reg                                 irq_reg;
  reg     [                     31:0] err_log_reg;
  reg     [                     31:0] err_log_next;
  reg     [              FATAL_W-1:0] fatal_status_reg;
  reg     [              FATAL_W-1:0] fatal_status_next;
  reg     [                CAP_W-1:0] im_loc_cap_reg;
  reg     [                CAP_W-1:0] cm_loc_cap_reg;
  reg     [                CAP_W-1:0] om_loc_cap_reg;
  reg     [              CENTERS-1:0] fence_req_reg;
  reg     [              CENTERS-1:0] fence_status_reg;
  reg     [              CENTERS-1:0] draining_reg;
  reg     [              CENTERS-1:0] fence_auto_reg;
  reg     [                PORTS-1:0] flush_req_reg;
  reg     [                PORTS-1:0] flush_empty_reg;
  reg     [                PORTS-1:0] flush_done_reg;
  reg     [              GROUP_W-1:0] group_index_reg;
  reg     [                PORTS-1:0] group_map_reg;
  reg                                 commit_vld_reg;
  reg     [              GROUP_W-1:0] commit_index_reg;
  reg     [                PORTS-1:0] commit_map_reg;
  reg                                 commit_invalidate_reg;
  reg     [              MODULES-1:0] move_reg;
  reg     [                     31:0] move_count_reg;
  reg     [           MOVE_SUM_W-1:0] move_sum;

  reg     [                     31:0] rd_value;
  reg                                 rd_mapped;
  reg     [           WIDE_PORTS-1:0] flush_req_wide;
  reg     [           WIDE_PORTS-1:0] flush_empty_wide;
  reg     [           WIDE_PORTS-1:0] group_map_wide;
  reg     [                PORTS-1:0] flush_req_write;
  reg     [                PORTS-1:0] group_map_write;
  reg     [                INT_W-1:0] int_set;
  reg     [              FATAL_W-1:0] fatal_set;
  reg                                 err_found;
  reg     [                     31:0] err_record;

  wire                                setup;
  wire                                access;
  wire                                wr;
  wire                                rd;
  wire    [                     15:0] addr;
  wire    [                     31:0] strobe_mask;
  wire    [                     31:0] write_ones;
  wire                                aligned;
  wire    [                     11:0] block;
  wire    [                      1:0] block_class;
  wire                                block_class_ok;
  // only the index fields of a window offset are decoded
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [                     15:0] cell_offset;
  wire    [                     15:0] port_offset;
  wire    [                     15:0] hist_offset;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                in_cell;
  wire                                in_port;
  wire                                in_hist;
  wire                                cell_port_ok;
  wire                                cell_class_ok;
  wire                                cell_hit;
  wire                                port_hit;
  wire                                hist_hit;
  wire                                counter_mapped;
  wire    [              CENTERS-1:0] fence_rise;
  wire    [                PORTS-1:0] flush_done_now;
  wire    [                PORTS-1:0] flush_done_rise;
  wire    [    MAX_CLASSES*CAP_W-1:0] im_class_cap_slot;
  wire    [    MAX_CLASSES*CAP_W-1:0] cm_class_cap_slot;
  wire    [    MAX_CLASSES*CAP_W-1:0] om_class_cap_slot;
  wire    [MAX_CLASSES*QUANTUM_W-1:0] quantum_slot;
  integer                             source;
  integer                             node;
  integer                             level;
  reg                                 pick_vld              [0:TREE-1];
  reg     [             RECORD_W-1:0] pick_record           [0:TREE-1];
  integer                             port;

  function class_present;
    input [1:0] index;
    begin
      class_present = ({30'd0, index} < CLASSES);
    end
  endfunction

  function port_present;
    input [5:0] index;
    begin
      port_present = ({26'd0, index} < PORTS);
    end
  endfunction

  // apb phases
  assign setup = s_apb_psel && !s_apb_penable;
  assign access = s_apb_psel && s_apb_penable;
  assign wr = access && s_apb_pwrite;
  assign rd = access && !s_apb_pwrite;
  assign addr = s_apb_paddr;
  assign aligned = (addr[1:0] == 2'b00);
  assign strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  assign write_ones = s_apb_pwdata & strobe_mask;

  // address decode
  assign block = addr[15:4];
  assign block_class = addr[3:2];
  assign block_class_ok = aligned && class_present(block_class);

  assign cell_offset = addr - CELL_BASE;
  assign port_offset = addr - PORT_BASE;
  assign hist_offset = addr - HIST_BASE;
  assign in_cell = (addr >= CELL_BASE) && (addr < CELL_END);
  assign in_port = (addr >= PORT_BASE) && (addr < PORT_END);
  assign in_hist = (addr >= HIST_BASE) && (addr < HIST_END);
  assign cell_port_ok = port_present(cell_offset[12:7]);
  assign cell_class_ok = class_present(cell_offset[6:5]);
  assign cell_hit = in_cell && cell_port_ok && cell_class_ok && (cell_offset[4:2] < CELL_COUNTERS);
  assign port_hit = in_port && port_present(port_offset[8:3]);
  assign hist_hit = in_hist && class_present(hist_offset[7:6]);
  assign counter_mapped = aligned && (cell_hit || port_hit || hist_hit);

  // counters read in the setup phase, so data is ready in the access phase
  assign stats_rd_en = setup && !s_apb_pwrite && counter_mapped;
  assign stats_wr_en = wr && counter_mapped;
  assign stats_addr = addr[13:2];

  // wide views of per-port registers
  always @* begin
    flush_req_wide = {WIDE_PORTS{1'b0}};
    flush_req_wide[PORTS-1:0] = flush_req_reg;
    flush_empty_wide = {WIDE_PORTS{1'b1}};
    flush_empty_wide[PORTS-1:0] = flush_empty_reg;
    group_map_wide = {WIDE_PORTS{1'b0}};
    group_map_wide[PORTS-1:0] = group_map_reg;
  end

  // read mux
  always @* begin
    rd_value  = 32'd0;
    rd_mapped = 1'b1;
    case (addr)
      ADDR_ID: rd_value = ID_VALUE;
      ADDR_VERSION: rd_value = VERSION_VALUE;
      ADDR_CONFIG: rd_value = CONFIG_VALUE;
      ADDR_GROUP_COUNT: rd_value = GROUP_COUNT_VALUE;
      ADDR_CTRL: rd_value[0] = ctrl_auto_fence_reg;
      ADDR_INT_RAW: rd_value[INT_W-1:0] = int_raw_reg;
      ADDR_INT_ENABLE: rd_value[INT_W-1:0] = int_enable_reg;
      ADDR_INT_STATUS: rd_value[INT_W-1:0] = int_raw_reg & int_enable_reg;
      ADDR_ERR_LOG: rd_value = err_log_reg;
      ADDR_FATAL_STATUS: rd_value[FATAL_W-1:0] = fatal_status_reg;
      ADDR_IM_LOC_CAP: rd_value[CAP_W-1:0] = im_loc_cap_reg;
      ADDR_CM_LOC_CAP: rd_value[CAP_W-1:0] = cm_loc_cap_reg;
      ADDR_OM_LOC_CAP: rd_value[CAP_W-1:0] = om_loc_cap_reg;
      ADDR_FENCE_REQ: rd_value[CENTERS-1:0] = fence_req_reg;
      ADDR_FENCE_STATUS: rd_value[CENTERS-1:0] = fence_status_reg;
      ADDR_DRAINING: rd_value[CENTERS-1:0] = draining_reg;
      ADDR_FENCE_AUTO: rd_value[CENTERS-1:0] = fence_auto_reg;
      ADDR_FLUSH_REQ_LO: rd_value = flush_req_wide[31:0];
      ADDR_FLUSH_REQ_HI: rd_value = flush_req_wide[63:32];
      ADDR_FLUSH_EMPTY_LO: rd_value = flush_empty_wide[31:0];
      ADDR_FLUSH_EMPTY_HI: rd_value = flush_empty_wide[63:32];
      ADDR_MOVE_COUNT: rd_value = move_count_reg;
      ADDR_GROUP_INDEX: rd_value[GROUP_W-1:0] = group_index_reg;
      ADDR_GROUP_MAP_LO: rd_value = group_map_wide[31:0];
      ADDR_GROUP_MAP_HI: rd_value = group_map_wide[63:32];
      ADDR_GROUP_CMD: rd_value = 32'd0;
      default: begin
        rd_mapped = 1'b0;
        if (block_class_ok) begin
          case (block)
            BLOCK_IM_CLASS_CAP: begin
              rd_value[CAP_W-1:0] = im_class_cap_slot[block_class*CAP_W+:CAP_W];
              rd_mapped = 1'b1;
            end
            BLOCK_CM_CLASS_CAP: begin
              rd_value[CAP_W-1:0] = cm_class_cap_slot[block_class*CAP_W+:CAP_W];
              rd_mapped = 1'b1;
            end
            BLOCK_OM_CLASS_CAP: begin
              rd_value[CAP_W-1:0] = om_class_cap_slot[block_class*CAP_W+:CAP_W];
              rd_mapped = 1'b1;
            end
            BLOCK_QUANTUM: begin
              rd_value[QUANTUM_W-1:0] = quantum_slot[block_class*QUANTUM_W+:QUANTUM_W];
              rd_mapped = 1'b1;
            end
            default: rd_mapped = 1'b0;
          endcase
        end
        if (counter_mapped) begin
          rd_value  = stats_rd_data;
          rd_mapped = 1'b1;
        end
      end
    endcase
  end

  assign s_apb_pready  = !rst;
  assign s_apb_pslverr = access && !rd_mapped;
  assign s_apb_prdata  = (rd && rd_mapped) ? rd_value : 32'd0;

  // error causes from every source
  always @* begin
    int_set   = {INT_W{1'b0}};
    fatal_set = fatal;
    for (source = 0; source < ERR_SOURCES; source = source + 1) begin
      if (err_vld[source]) begin
        case (err_cause[source*ERR_CAUSE_W+:ERR_CAUSE_W])
          4'd1: int_set[0] = 1'b1;
          4'd2: int_set[1] = 1'b1;
          4'd3: int_set[2] = 1'b1;
          4'd4: int_set[3] = 1'b1;
          4'd5: int_set[4] = 1'b1;
          CAUSE_CTL_DOUBLE: fatal_set[0] = 1'b1;
          CAUSE_COUNT_RANGE: fatal_set[1] = 1'b1;
          CAUSE_TAG_OVERFLOW: fatal_set[2] = 1'b1;
          default: ;
        endcase
      end
    end
    int_set[INT_FATAL] = |fatal_set;
    int_set[INT_FENCE_DONE] = |fence_rise;
    int_set[INT_FLUSH_DONE] = |flush_done_rise;
  end

  // first error by a tree of pairwise picks, the lower index winning, so the
  // depth grows with the log of the source count
  always @* begin
    for (node = 0; node < TREE; node = node + 1) begin
      pick_vld[node] = 1'b0;
      pick_record[node] = {RECORD_W{1'b0}};
    end
    for (node = 0; node < ERR_SOURCES; node = node + 1) begin
      pick_vld[node] = err_vld[node];
      pick_record[node] = {
        err_cause[node*ERR_CAUSE_W+:ERR_CAUSE_W],
        err_class[node*ERR_CLASS_W+:ERR_CLASS_W],
        err_port[node*ERR_PORT_W+:ERR_PORT_W]
      };
    end
    for (level = TREE / 2; level >= 1; level = level / 2) begin
      for (node = 0; node < level; node = node + 1) begin
        pick_record[node] = pick_vld[2*node] ? pick_record[2*node] : pick_record[2*node+1];
        pick_vld[node] = pick_vld[2*node] || pick_vld[2*node+1];
      end
    end
    err_found = pick_vld[0];
    err_record = 32'd0;
    err_record[LOG_VALID_BIT] = 1'b1;
    err_record[LOG_CAUSE_LSB+:ERR_CAUSE_W] = pick_record[0][ERR_CLASS_W+ERR_PORT_W+:ERR_CAUSE_W];
    err_record[LOG_CLASS_LSB+:ERR_CLASS_W] = pick_record[0][ERR_PORT_W+:ERR_CLASS_W];
    err_record[LOG_PORT_LSB+:ERR_PORT_W] = pick_record[0][ERR_PORT_W-1:0];
  end

  // status edges, seen by software together with the status registers
  assign fence_rise = fence_status & ~fence_status_reg;
  assign flush_done_now = flush_req_reg & flush_empty;
  assign flush_done_rise = flush_done_now & ~flush_done_reg;

  // sticky status, an event in the clearing cycle wins
  always @* begin
    int_raw_next = int_raw_reg;
    fatal_status_next = fatal_status_reg;
    err_log_next = err_log_reg;
    if (wr && addr == ADDR_INT_RAW) begin
      int_raw_next = int_raw_reg & ~write_ones[INT_W-1:0];
    end
    if (wr && addr == ADDR_FATAL_STATUS) begin
      fatal_status_next = fatal_status_reg & ~write_ones[FATAL_W-1:0];
    end
    if (wr && addr == ADDR_ERR_LOG) begin
      err_log_next = 32'd0;
    end
    int_raw_next = int_raw_next | int_set;
    fatal_status_next = fatal_status_next | fatal_set;
    if (err_found && !err_log_next[LOG_VALID_BIT]) begin
      err_log_next = err_record;
    end
  end

  // per-port writes, ports 32 and up in the high word
  always @* begin
    flush_req_write = flush_req_reg;
    group_map_write = group_map_reg;
    for (port = 0; port < PORTS; port = port + 1) begin
      if (wr && s_apb_pstrb[(port%32)/8]) begin
        if (addr == ((port < 32) ? ADDR_FLUSH_REQ_LO : ADDR_FLUSH_REQ_HI)) begin
          flush_req_write[port] = s_apb_pwdata[port%32];
        end
        if (addr == ((port < 32) ? ADDR_GROUP_MAP_LO : ADDR_GROUP_MAP_HI)) begin
          group_map_write[port] = s_apb_pwdata[port%32];
        end
      end
    end
  end

  // moves started by all dispatchers, one cycle after the pulses
  integer mover;
  always @* begin
    move_sum = {MOVE_SUM_W{1'b0}};
    for (mover = 0; mover < MODULES; mover = mover + 1) begin
      move_sum = move_sum + {{(MOVE_SUM_W - 1) {1'b0}}, move_reg[mover]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      move_reg       <= {MODULES{1'b0}};
      move_count_reg <= 32'd0;
    end else begin
      move_reg       <= move;
      move_count_reg <= move_count_reg + {{(32 - MOVE_SUM_W) {1'b0}}, move_sum};
    end
  end

  // control and status registers
  always @(posedge clk) begin
    if (rst) begin
      ctrl_auto_fence_reg <= 1'b0;
      int_raw_reg <= {INT_W{1'b0}};
      int_enable_reg <= {INT_W{1'b0}};
      irq_reg <= 1'b0;
      err_log_reg <= 32'd0;
      fatal_status_reg <= {FATAL_W{1'b0}};
      im_loc_cap_reg <= IM_LOC_RESET;
      cm_loc_cap_reg <= CM_LOC_RESET;
      om_loc_cap_reg <= OM_LOC_RESET;
      fence_req_reg <= {CENTERS{1'b0}};
      fence_status_reg <= {CENTERS{1'b0}};
      draining_reg <= {CENTERS{1'b0}};
      fence_auto_reg <= {CENTERS{1'b0}};
      flush_req_reg <= {PORTS{1'b0}};
      flush_empty_reg <= {PORTS{1'b1}};
      flush_done_reg <= {PORTS{1'b0}};
      group_index_reg <= {GROUP_W{1'b0}};
      group_map_reg <= {PORTS{1'b0}};
      commit_vld_reg <= 1'b0;
      commit_index_reg <= {GROUP_W{1'b0}};
      commit_map_reg <= {PORTS{1'b0}};
      commit_invalidate_reg <= 1'b0;
    end else begin
      int_raw_reg <= int_raw_next;
      fatal_status_reg <= fatal_status_next;
      err_log_reg <= err_log_next;
      irq_reg <= |(int_raw_reg & int_enable_reg);
      fence_status_reg <= fence_status;
      draining_reg <= draining;
      flush_empty_reg <= flush_empty;
      flush_done_reg <= flush_done_now;
      flush_req_reg <= flush_req_write;
      group_map_reg <= group_map_write;

      if (wr && addr == ADDR_CTRL && s_apb_pstrb[0]) begin
        ctrl_auto_fence_reg <= s_apb_pwdata[0];
      end
      if (wr && addr == ADDR_INT_ENABLE) begin
        int_enable_reg <= (int_enable_reg & ~strobe_mask[INT_W-1:0])
            | (s_apb_pwdata[INT_W-1:0] & strobe_mask[INT_W-1:0]);
      end
      if (wr && addr == ADDR_IM_LOC_CAP) begin
        im_loc_cap_reg <= (im_loc_cap_reg & ~strobe_mask[CAP_W-1:0])
            | (s_apb_pwdata[CAP_W-1:0] & strobe_mask[CAP_W-1:0]);
      end
      if (wr && addr == ADDR_CM_LOC_CAP) begin
        cm_loc_cap_reg <= (cm_loc_cap_reg & ~strobe_mask[CAP_W-1:0])
            | (s_apb_pwdata[CAP_W-1:0] & strobe_mask[CAP_W-1:0]);
      end
      if (wr && addr == ADDR_OM_LOC_CAP) begin
        om_loc_cap_reg <= (om_loc_cap_reg & ~strobe_mask[CAP_W-1:0])
            | (s_apb_pwdata[CAP_W-1:0] & strobe_mask[CAP_W-1:0]);
      end
      // a hardware fence wins over a write of 0 in the same cycle
      if (wr && addr == ADDR_FENCE_REQ) begin
        fence_req_reg <= (fence_req_reg & ~strobe_mask[CENTERS-1:0])
            | (s_apb_pwdata[CENTERS-1:0] & strobe_mask[CENTERS-1:0]) | fence_auto;
      end else begin
        fence_req_reg <= fence_req_reg | fence_auto;
      end
      if (wr && addr == ADDR_FENCE_AUTO) begin
        fence_auto_reg <= (fence_auto_reg & ~write_ones[CENTERS-1:0]) | fence_auto;
      end else begin
        fence_auto_reg <= fence_auto_reg | fence_auto;
      end
      if (wr && addr == ADDR_GROUP_INDEX) begin
        group_index_reg <= (group_index_reg & ~strobe_mask[GROUP_W-1:0])
            | (s_apb_pwdata[GROUP_W-1:0] & strobe_mask[GROUP_W-1:0]);
      end

      // group commit, one cycle after the command write
      commit_vld_reg <= 1'b0;
      commit_invalidate_reg <= 1'b0;
      if (wr && addr == ADDR_GROUP_CMD && (write_ones == CMD_COMMIT || write_ones == CMD_INVALIDATE))
      begin
        commit_vld_reg <= 1'b1;
        commit_invalidate_reg <= (write_ones == CMD_INVALIDATE);
        commit_index_reg <= group_index_reg;
        commit_map_reg <= group_map_reg;
      end
    end
  end

  function [CAP_W-1:0] clamp;
    input [CAP_W-1:0] value;
    input [CAP_W-1:0] limit;
    begin
      clamp = (value > limit) ? limit : value;
    end
  endfunction

  // per-class registers, padded to four slots for the read mux
  genvar class_index;
  generate
    for (class_index = 0; class_index < MAX_CLASSES; class_index = class_index + 1) begin : g_class
      if (class_index < CLASSES) begin : g_present
        localparam [1:0] SLOT = class_index;
        reg  [    CAP_W-1:0] im_cap_reg;
        reg  [    CAP_W-1:0] cm_cap_reg;
        reg  [    CAP_W-1:0] om_cap_reg;
        reg  [QUANTUM_W-1:0] quantum_value_reg;
        wire                 slot_hit;

        assign slot_hit = wr && aligned && (block_class == SLOT);

        always @(posedge clk) begin
          if (rst) begin
            im_cap_reg <= IM_SHARE;
            cm_cap_reg <= CM_SHARE;
            om_cap_reg <= OM_SHARE;
            quantum_value_reg <= (class_index == 0) ? {QUANTUM_W{1'b0}} : QUANTUM_INIT;
          end else begin
            if (slot_hit && block == BLOCK_IM_CLASS_CAP) begin
              im_cap_reg <= (im_cap_reg & ~strobe_mask[CAP_W-1:0])
                  | (s_apb_pwdata[CAP_W-1:0] & strobe_mask[CAP_W-1:0]);
            end
            if (slot_hit && block == BLOCK_CM_CLASS_CAP) begin
              cm_cap_reg <= (cm_cap_reg & ~strobe_mask[CAP_W-1:0])
                  | (s_apb_pwdata[CAP_W-1:0] & strobe_mask[CAP_W-1:0]);
            end
            if (slot_hit && block == BLOCK_OM_CLASS_CAP) begin
              om_cap_reg <= (om_cap_reg & ~strobe_mask[CAP_W-1:0])
                  | (s_apb_pwdata[CAP_W-1:0] & strobe_mask[CAP_W-1:0]);
            end
            // class 0 is served at strict priority and has no quantum
            if (slot_hit && block == BLOCK_QUANTUM && class_index != 0) begin
              quantum_value_reg <= (quantum_value_reg & ~strobe_mask[QUANTUM_W-1:0])
                  | (s_apb_pwdata[QUANTUM_W-1:0] & strobe_mask[QUANTUM_W-1:0]);
            end
          end
        end

        assign im_class_cap_slot[class_index*CAP_W+:CAP_W] = im_cap_reg;
        assign cm_class_cap_slot[class_index*CAP_W+:CAP_W] = cm_cap_reg;
        assign om_class_cap_slot[class_index*CAP_W+:CAP_W] = om_cap_reg;
        assign quantum_slot[class_index*QUANTUM_W+:QUANTUM_W] = quantum_value_reg;
        assign im_class_cap[class_index*CAP_W+:CAP_W] = clamp(im_cap_reg, IM_SHARE);
        assign cm_class_cap[class_index*CAP_W+:CAP_W] = clamp(cm_cap_reg, CM_SHARE);
        assign om_class_cap[class_index*CAP_W+:CAP_W] = clamp(om_cap_reg, OM_SHARE);
        assign quantum[class_index*QUANTUM_W+:QUANTUM_W] = quantum_value_reg;
      end else begin : g_absent
        assign im_class_cap_slot[class_index*CAP_W+:CAP_W] = {CAP_W{1'b0}};
        assign cm_class_cap_slot[class_index*CAP_W+:CAP_W] = {CAP_W{1'b0}};
        assign om_class_cap_slot[class_index*CAP_W+:CAP_W] = {CAP_W{1'b0}};
        assign quantum_slot[class_index*QUANTUM_W+:QUANTUM_W] = {QUANTUM_W{1'b0}};
      end
    end
  endgenerate

  assign im_loc_cap = clamp(im_loc_cap_reg, IM_SHARE);
  assign cm_loc_cap = clamp(cm_loc_cap_reg, CM_SHARE);
  assign om_loc_cap = clamp(om_loc_cap_reg, OM_SHARE);
  assign auto_fence = ctrl_auto_fence_reg;
  assign fence_req = fence_req_reg;
  assign flush_req = flush_req_reg;
  assign commit_vld = commit_vld_reg;
  assign commit_index = commit_index_reg;
  assign commit_map = commit_map_reg;
  assign commit_invalidate = commit_invalidate_reg;

  // irq is held low through the first reset cycle as well
  assign irq = irq_reg && !rst;

endmodule
