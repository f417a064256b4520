module tb_flo_regs #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS = 8,
    parameter int MODULES = 8,
    parameter int CLASSES = 4,
    parameter int GROUPS = 1024,
    parameter int ERR_SOURCES = 4,
    parameter string NAME = "tb_flo_regs"
);

  `include "flo_defs.vh"

  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int INT_W = 8;
  localparam int FATAL_W = 3;
  localparam int RANDOM_CYCLES = 20000;

  // register map, as software sees it
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] VERSION = 16'h0004;
  localparam logic [15:0] CONFIG = 16'h0008;
  localparam logic [15:0] GROUP_COUNT = 16'h000C;
  localparam logic [15:0] CTRL = 16'h0010;
  localparam logic [15:0] INT_RAW = 16'h0020;
  localparam logic [15:0] INT_ENABLE = 16'h0024;
  localparam logic [15:0] INT_STATUS = 16'h0028;
  localparam logic [15:0] ERR_LOG = 16'h0030;
  localparam logic [15:0] FATAL_STATUS = 16'h0040;
  localparam logic [15:0] IM_LOC_CAP = 16'h0100;
  localparam logic [15:0] IM_CLASS_CAP = 16'h0110;
  localparam logic [15:0] CM_LOC_CAP = 16'h0120;
  localparam logic [15:0] CM_CLASS_CAP = 16'h0130;
  localparam logic [15:0] OM_LOC_CAP = 16'h0140;
  localparam logic [15:0] OM_CLASS_CAP = 16'h0150;
  localparam logic [15:0] QUANTUM = 16'h0180;
  localparam logic [15:0] FENCE_REQ = 16'h0200;
  localparam logic [15:0] FENCE_STATUS = 16'h0204;
  localparam logic [15:0] DRAINING = 16'h0208;
  localparam logic [15:0] FENCE_AUTO = 16'h020C;
  localparam logic [15:0] FLUSH_REQ_LO = 16'h0210;
  localparam logic [15:0] FLUSH_REQ_HI = 16'h0214;
  localparam logic [15:0] FLUSH_EMPTY_LO = 16'h0218;
  localparam logic [15:0] FLUSH_EMPTY_HI = 16'h021C;
  localparam logic [15:0] MOVE_COUNT = 16'h0220;
  localparam logic [15:0] GROUP_INDEX = 16'h0400;
  localparam logic [15:0] GROUP_MAP_LO = 16'h0404;
  localparam logic [15:0] GROUP_MAP_HI = 16'h0408;
  localparam logic [15:0] GROUP_CMD = 16'h040C;

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic s_apb_psel = 1'b0;
  logic s_apb_penable = 1'b0;
  logic s_apb_pwrite = 1'b0;
  logic [15:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [3:0] s_apb_pstrb = '0;
  logic [2:0] s_apb_pprot = '0;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire irq;
  wire auto_fence;
  wire [CAP_W-1:0] im_loc_cap;
  wire [CLASSES*CAP_W-1:0] im_class_cap;
  wire [CAP_W-1:0] cm_loc_cap;
  wire [CLASSES*CAP_W-1:0] cm_class_cap;
  wire [CAP_W-1:0] om_loc_cap;
  wire [CLASSES*CAP_W-1:0] om_class_cap;
  wire [CLASSES*QUANTUM_W-1:0] quantum;
  wire [CENTERS-1:0] fence_req;
  logic [CENTERS-1:0] fence_status = '0;
  logic [CENTERS-1:0] draining = '0;
  logic [CENTERS-1:0] fence_auto = '0;
  wire [PORTS-1:0] flush_req;
  logic [PORTS-1:0] flush_empty = '1;
  wire commit_vld;
  wire [GROUP_W-1:0] commit_index;
  wire [PORTS-1:0] commit_map;
  wire commit_invalidate;
  logic [ERR_SOURCES-1:0] err_vld = '0;
  logic [ERR_SOURCES*4-1:0] err_cause = '0;
  logic [ERR_SOURCES*6-1:0] err_port = '0;
  logic [ERR_SOURCES*2-1:0] err_class = '0;
  logic [FATAL_W-1:0] fatal = '0;
  logic [MODULES-1:0] move = '0;
  wire stats_rd_en;
  wire stats_wr_en;
  wire [11:0] stats_addr;
  logic [31:0] stats_rd_data;

  flo_regs #(
      .MOD_PORTS  (MOD_PORTS),
      .CENTERS    (CENTERS),
      .MODULES    (MODULES),
      .CLASSES    (CLASSES),
      .GROUPS     (GROUPS),
      .ERR_SOURCES(ERR_SOURCES)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq              (irq),
      .auto_fence       (auto_fence),
      .im_loc_cap       (im_loc_cap),
      .im_class_cap     (im_class_cap),
      .cm_loc_cap       (cm_loc_cap),
      .cm_class_cap     (cm_class_cap),
      .om_loc_cap       (om_loc_cap),
      .om_class_cap     (om_class_cap),
      .quantum          (quantum),
      .fence_req        (fence_req),
      .fence_status     (fence_status),
      .draining         (draining),
      .fence_auto       (fence_auto),
      .flush_req        (flush_req),
      .flush_empty      (flush_empty),
      .commit_vld       (commit_vld),
      .commit_index     (commit_index),
      .commit_map       (commit_map),
      .commit_invalidate(commit_invalidate),
      .err_vld          (err_vld),
      .err_cause        (err_cause),
      .err_port         (err_port),
      .err_class        (err_class),
      .fatal            (fatal),
      .move             (move),
      .stats_rd_en      (stats_rd_en),
      .stats_wr_en      (stats_wr_en),
      .stats_addr       (stats_addr),
      .stats_rd_data    (stats_rd_data)
  );

  always #5 clk = ~clk;

  // counter stand-in, one cycle of read latency
  function automatic logic [31:0] stats_value(logic [11:0] word);
    return {word, 8'hA5, ~word};
  endfunction

  always_ff @(posedge clk) begin
    if (stats_rd_en) begin
      stats_rd_data <= stats_value(stats_addr);
    end
  end

  // register model
  logic               m_ctrl;
  logic [        7:0] m_int_raw;
  logic [        7:0] m_int_enable;
  logic               m_irq;
  logic [       31:0] m_err_log;
  logic [        2:0] m_fatal;
  logic [        8:0] m_im_loc;
  logic [        8:0] m_cm_loc;
  logic [        8:0] m_om_loc;
  logic [        8:0] m_im_class          [CLASSES];
  logic [        8:0] m_cm_class          [CLASSES];
  logic [        8:0] m_om_class          [CLASSES];
  logic [       11:0] m_quantum           [CLASSES];
  logic [CENTERS-1:0] m_fence_req;
  logic [CENTERS-1:0] m_fence_status;
  logic [CENTERS-1:0] m_draining;
  logic [CENTERS-1:0] m_fence_auto;
  logic [       63:0] m_flush_req;
  logic [       63:0] m_flush_empty;
  logic [       63:0] m_flush_done;
  logic [GROUP_W-1:0] m_group_index;
  logic [       63:0] m_group_map;
  logic               m_commit;
  logic               m_commit_invalidate;
  logic [GROUP_W-1:0] m_commit_index;
  logic [       63:0] m_commit_map;
  logic [       31:0] m_move_count;
  int                 m_move_pending;

  int                 errors = 0;
  int                 checks = 0;
  int                 slverr_seen = 0;
  int                 w1c_races = 0;
  int                 log_races = 0;
  int                 commits_seen = 0;
  int                 auto_races = 0;
  int                 moves_seen = 0;
  int                 move_wraps = 0;

  function automatic logic [63:0] port_mask();
    logic [63:0] mask = '0;
    for (int g = 0; g < PORTS; g++) mask[g] = 1'b1;
    return mask;
  endfunction

  function automatic logic [31:0] byte_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    return (old & ~byte_mask(strb)) | (data & byte_mask(strb));
  endfunction

  task automatic model_reset();
    m_ctrl = 0;
    m_int_raw = 0;
    m_int_enable = 0;
    m_irq = 0;
    m_err_log = 0;
    m_fatal = 0;
    m_im_loc = 16;
    m_cm_loc = 9;
    m_om_loc = 6;
    for (int p = 0; p < CLASSES; p++) begin
      m_im_class[p] = 64;
      m_cm_class[p] = 9;
      m_om_class[p] = 6;
      m_quantum[p]  = (p == 0) ? 0 : 256;
    end
    m_fence_req = 0;
    m_fence_status = 0;
    m_draining = 0;
    m_fence_auto = 0;
    m_flush_req = 0;
    m_flush_empty = '1;
    m_flush_done = 0;
    m_group_index = 0;
    m_group_map = 0;
    m_commit = 0;
    m_commit_invalidate = 0;
    m_commit_index = 0;
    m_commit_map = 0;
    m_move_count = 0;
    m_move_pending = 0;
  endtask

  // counter window decode: -1 when unmapped
  function automatic bit counter_address(logic [15:0] addr);
    int offset;
    if (addr[1:0] != 0) return 0;
    if (addr >= 16'h1000 && addr < 16'h3000) begin
      offset = addr - 16'h1000;
      return (offset / 32) / 4 < PORTS && (offset / 32) % 4 < CLASSES && (offset % 32) / 4 < 7;
    end
    if (addr >= 16'h3000 && addr < 16'h3200) return (addr - 16'h3000) / 8 < PORTS;
    if (addr >= 16'h3400 && addr < 16'h3500) return (addr - 16'h3400) / 64 < CLASSES;
    return 0;
  endfunction

  function automatic bit class_block(logic [15:0] addr, logic [15:0] base, output int p);
    p = (addr - base) / 4;
    return addr >= base && addr < base + 16 && addr[1:0] == 0 && p < CLASSES;
  endfunction

  function automatic bit model_read(logic [15:0] addr, output logic [31:0] value);
    int p;
    value = 0;
    case (addr)
      ID: value = 32'h464C5346;
      VERSION: value = 32'h00010000;
      CONFIG: value = {8'(CLASSES), 8'(MODULES), 8'(CENTERS), 8'(MOD_PORTS)};
      GROUP_COUNT: value = GROUPS;
      CTRL: value = {31'd0, m_ctrl};
      INT_RAW: value = {24'd0, m_int_raw};
      INT_ENABLE: value = {24'd0, m_int_enable};
      INT_STATUS: value = {24'd0, m_int_raw & m_int_enable};
      ERR_LOG: value = m_err_log;
      FATAL_STATUS: value = {29'd0, m_fatal};
      IM_LOC_CAP: value = {23'd0, m_im_loc};
      CM_LOC_CAP: value = {23'd0, m_cm_loc};
      OM_LOC_CAP: value = {23'd0, m_om_loc};
      FENCE_REQ: value = 32'(m_fence_req);
      FENCE_STATUS: value = 32'(m_fence_status);
      DRAINING: value = 32'(m_draining);
      FENCE_AUTO: value = 32'(m_fence_auto);
      FLUSH_REQ_LO: value = m_flush_req[31:0];
      FLUSH_REQ_HI: value = m_flush_req[63:32];
      FLUSH_EMPTY_LO: value = m_flush_empty[31:0];
      FLUSH_EMPTY_HI: value = m_flush_empty[63:32];
      MOVE_COUNT: value = m_move_count;
      GROUP_INDEX: value = 32'(m_group_index);
      GROUP_MAP_LO: value = m_group_map[31:0];
      GROUP_MAP_HI: value = m_group_map[63:32];
      GROUP_CMD: value = 0;
      default: begin
        if (class_block(addr, IM_CLASS_CAP, p)) value = 32'(m_im_class[p]);
        else if (class_block(addr, CM_CLASS_CAP, p)) value = 32'(m_cm_class[p]);
        else if (class_block(addr, OM_CLASS_CAP, p)) value = 32'(m_om_class[p]);
        else if (class_block(addr, QUANTUM, p)) value = 32'(m_quantum[p]);
        else if (counter_address(addr)) value = stats_value(addr[13:2]);
        else return 0;
      end
    endcase
    return 1;
  endfunction

  // one clock edge of the model, from the inputs of the ending cycle
  task automatic model_step();
    logic [31:0] ones;
    logic [63:0] ports = port_mask();
    logic [ 7:0] int_set = 0;
    logic [ 2:0] fatal_set = fatal;
    logic [63:0] done_now;
    logic [63:0] empty_wide;
    bit          access = s_apb_psel && s_apb_penable;
    bit          write = access && s_apb_pwrite;
    logic [15:0] addr = s_apb_paddr;
    int          p;
    bit          log_found = 0;
    logic [31:0] log_record = 0;

    ones = s_apb_pwdata & byte_mask(s_apb_pstrb);
    m_irq = |(m_int_raw & m_int_enable);
    m_move_count += 32'(m_move_pending);
    m_move_pending = $countones(move);
    moves_seen += m_move_pending;
    m_commit = 0;
    m_commit_invalidate = 0;

    // events of this cycle
    for (int source = ERR_SOURCES - 1; source >= 0; source--) begin
      if (err_vld[source]) begin
        case (err_cause[source*4+:4])
          1: int_set[0] = 1;
          2: int_set[1] = 1;
          3: int_set[2] = 1;
          4: int_set[3] = 1;
          5: int_set[4] = 1;
          6: fatal_set[0] = 1;
          7: fatal_set[1] = 1;
          8: fatal_set[2] = 1;
          default: ;
        endcase
        log_found = 1;
        log_record = {
          1'b1,
          11'd0,
          err_cause[source*4+:4],
          2'd0,
          err_class[source*2+:2],
          6'd0,
          err_port[source*6+:6]
        };
      end
    end
    int_set[5] = |fatal_set;
    int_set[6] = |(fence_status & ~m_fence_status);
    empty_wide = '1;
    empty_wide[PORTS-1:0] = flush_empty;
    done_now = m_flush_req & empty_wide & port_mask();
    int_set[7] = |(done_now & ~m_flush_done);
    m_flush_done = done_now;

    // writes
    if (write) begin
      case (addr)
        CTRL: if (s_apb_pstrb[0]) m_ctrl = s_apb_pwdata[0];
        INT_RAW: m_int_raw = m_int_raw & ~ones[7:0];
        INT_ENABLE: m_int_enable = 8'(merge(32'(m_int_enable), s_apb_pwdata, s_apb_pstrb));
        ERR_LOG: m_err_log = 0;
        FATAL_STATUS: m_fatal = m_fatal & ~ones[2:0];
        IM_LOC_CAP: m_im_loc = 9'(merge(32'(m_im_loc), s_apb_pwdata, s_apb_pstrb));
        CM_LOC_CAP: m_cm_loc = 9'(merge(32'(m_cm_loc), s_apb_pwdata, s_apb_pstrb));
        OM_LOC_CAP: m_om_loc = 9'(merge(32'(m_om_loc), s_apb_pwdata, s_apb_pstrb));
        FENCE_REQ: m_fence_req = CENTERS'(merge(32'(m_fence_req), s_apb_pwdata, s_apb_pstrb));
        FENCE_AUTO: m_fence_auto = m_fence_auto & ~CENTERS'(ones);
        FLUSH_REQ_LO:
        m_flush_req[31:0] = merge(m_flush_req[31:0], s_apb_pwdata, s_apb_pstrb) & ports[31:0];
        FLUSH_REQ_HI:
        m_flush_req[63:32] = merge(m_flush_req[63:32], s_apb_pwdata, s_apb_pstrb) & ports[63:32];
        GROUP_INDEX: m_group_index = GROUP_W'(merge(32'(m_group_index), s_apb_pwdata, s_apb_pstrb));
        GROUP_MAP_LO:
        m_group_map[31:0] = merge(m_group_map[31:0], s_apb_pwdata, s_apb_pstrb) & ports[31:0];
        GROUP_MAP_HI:
        m_group_map[63:32] = merge(m_group_map[63:32], s_apb_pwdata, s_apb_pstrb) & ports[63:32];
        GROUP_CMD:
        if (ones == 1 || ones == 2) begin
          m_commit = 1;
          m_commit_invalidate = (ones == 2);
          m_commit_index = m_group_index;
          m_commit_map = m_group_map;
        end
        default: begin
          if (class_block(addr, IM_CLASS_CAP, p))
            m_im_class[p] = 9'(merge(32'(m_im_class[p]), s_apb_pwdata, s_apb_pstrb));
          else if (class_block(addr, CM_CLASS_CAP, p))
            m_cm_class[p] = 9'(merge(32'(m_cm_class[p]), s_apb_pwdata, s_apb_pstrb));
          else if (class_block(addr, OM_CLASS_CAP, p))
            m_om_class[p] = 9'(merge(32'(m_om_class[p]), s_apb_pwdata, s_apb_pstrb));
          else if (class_block(addr, QUANTUM, p) && p != 0)
            m_quantum[p] = 12'(merge(32'(m_quantum[p]), s_apb_pwdata, s_apb_pstrb));
        end
      endcase
    end

    m_int_raw = m_int_raw | int_set;
    m_fatal = m_fatal | fatal_set;
    m_fence_req = m_fence_req | fence_auto;
    m_fence_auto = m_fence_auto | fence_auto;
    if (log_found && !m_err_log[31]) m_err_log = log_record;
    m_fence_status = fence_status;
    m_draining = draining;
    m_flush_empty = empty_wide;
  endtask

  task automatic fail(string what);
    errors++;
    $error("%s at %0t", what, $time);
  endtask

  function automatic logic [8:0] clamp(logic [8:0] value, int limit);
    return (value > limit) ? 9'(limit) : value;
  endfunction

  // outputs checked in every cycle, just before the edge
  task automatic compare();
    logic [31:0] expect_data;
    bit mapped;
    bit access = s_apb_psel && s_apb_penable;
    bit setup = s_apb_psel && !s_apb_penable;
    checks++;
    if (rst) begin
      if (s_apb_pready !== 1'b0) fail("pready high in reset");
      if (irq !== 1'b0) fail("irq high in reset");
      return;
    end
    if (s_apb_pready !== 1'b1) fail("pready low out of reset");
    mapped = model_read(s_apb_paddr, expect_data);
    if (access) begin
      if (s_apb_pslverr !== !mapped) begin
        fail($sformatf("pslverr %b at 0x%04h", s_apb_pslverr, s_apb_paddr));
      end
      if (!s_apb_pwrite && s_apb_prdata !== (mapped ? expect_data : 32'd0)) begin
        fail($sformatf(
             "read 0x%04h gave 0x%08h, model 0x%08h", s_apb_paddr, s_apb_prdata, expect_data));
      end
      if (!mapped) slverr_seen++;
    end
    if (stats_rd_en !== (setup && !s_apb_pwrite && counter_address(s_apb_paddr))) begin
      fail("stats_rd_en");
    end
    if (stats_wr_en !== (access && s_apb_pwrite && counter_address(s_apb_paddr))) begin
      fail("stats_wr_en");
    end
    if ((stats_rd_en || stats_wr_en) && stats_addr !== s_apb_paddr[13:2]) fail("stats_addr");
    if (irq !== m_irq) fail($sformatf("irq %b, model %b", irq, m_irq));
    if (auto_fence !== m_ctrl) fail("auto_fence");
    if (im_loc_cap !== clamp(m_im_loc, IM_CLASS_SHARE)) fail("im_loc_cap");
    if (cm_loc_cap !== clamp(m_cm_loc, CM_CLASS_SHARE)) fail("cm_loc_cap");
    if (om_loc_cap !== clamp(m_om_loc, OM_CLASS_SHARE)) fail("om_loc_cap");
    for (int p = 0; p < CLASSES; p++) begin
      if (im_class_cap[p*CAP_W+:CAP_W] !== clamp(m_im_class[p], IM_CLASS_SHARE))
        fail("im_class_cap");
      if (cm_class_cap[p*CAP_W+:CAP_W] !== clamp(m_cm_class[p], CM_CLASS_SHARE))
        fail("cm_class_cap");
      if (om_class_cap[p*CAP_W+:CAP_W] !== clamp(m_om_class[p], OM_CLASS_SHARE))
        fail("om_class_cap");
      if (quantum[p*QUANTUM_W+:QUANTUM_W] !== m_quantum[p]) fail("quantum");
    end
    if (fence_req !== m_fence_req) fail("fence_req");
    if (flush_req !== m_flush_req[PORTS-1:0]) fail("flush_req");
    if (commit_vld !== m_commit) fail("commit_vld");
    if (m_commit) begin
      commits_seen++;
      if (commit_index !== m_commit_index) fail("commit_index");
      if (commit_map !== m_commit_map[PORTS-1:0]) fail("commit_map");
      if (commit_invalidate !== m_commit_invalidate) fail("commit_invalidate");
    end
  endtask

  // compare before each edge, then step the model on it
  always @(negedge clk) begin
    #4;
    compare();
  end

  always @(posedge clk) begin
    if (rst) model_reset();
    else model_step();
  end

  // bus driver, changes inputs just after an edge
  task automatic cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic apb(input logic [15:0] addr, input bit write, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    s_apb_psel = 1;
    s_apb_penable = 0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = write ? data : $urandom;
    s_apb_pstrb = write ? strb : 4'b0000;
    cycle();
    s_apb_penable = 1;
    #3;
    rdata  = s_apb_prdata;
    slverr = s_apb_pslverr;
    cycle();
    s_apb_psel = 0;
    s_apb_penable = 0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit slverr;
    apb(addr, 1, data, strb, rdata, slverr);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] rdata);
    bit slverr;
    apb(addr, 0, 0, 0, rdata, slverr);
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value, string what);
    logic [31:0] rdata;
    read(addr, rdata);
    if (rdata !== value) fail($sformatf("%s: read 0x%08h, expected 0x%08h", what, rdata, value));
  endtask

  task automatic apply_reset(int cycles);
    rst = 1;
    repeat (cycles) cycle();
    rst = 0;
  endtask

  // every address the map defines, and neighbours that it does not
  function automatic logic [15:0] pick_address();
    int choice = $urandom_range(0, 99);
    logic [15:0] fixed[] = '{
        ID,
        VERSION,
        CONFIG,
        GROUP_COUNT,
        CTRL,
        INT_RAW,
        INT_ENABLE,
        INT_STATUS,
        ERR_LOG,
        FATAL_STATUS,
        IM_LOC_CAP,
        CM_LOC_CAP,
        OM_LOC_CAP,
        FENCE_REQ,
        FENCE_STATUS,
        DRAINING,
        FENCE_AUTO,
        FLUSH_REQ_LO,
        FLUSH_REQ_HI,
        FLUSH_EMPTY_LO,
        FLUSH_EMPTY_HI,
        MOVE_COUNT,
        GROUP_INDEX,
        GROUP_MAP_LO,
        GROUP_MAP_HI,
        GROUP_CMD
    };
    logic [15:0] blocks[] = '{IM_CLASS_CAP, CM_CLASS_CAP, OM_CLASS_CAP, QUANTUM};
    if (choice < 50) return fixed[$urandom_range(0, fixed.size()-1)];
    if (choice < 65) return blocks[$urandom_range(0, 3)] + 16'($urandom_range(0, 3) * 4);
    if (choice < 80) return 16'h1000 + 16'($urandom_range(0, 16'h27FF) & 16'hFFFC);
    if (choice < 90) return 16'($urandom_range(0, 16'h04FF) & 16'hFFFC);
    if (choice < 95) return 16'($urandom);
    return 16'($urandom_range(0, 16'h0440));
  endfunction

  task automatic random_events();
    err_vld = '0;
    fatal   = '0;
    if ($urandom_range(0, 9) == 0) begin
      for (int source = 0; source < ERR_SOURCES; source++) begin
        err_vld[source] = $urandom_range(0, 2) == 0;
        err_cause[source*4+:4] = 4'($urandom_range(1, 8));
        err_port[source*6+:6] = 6'($urandom);
        err_class[source*2+:2] = 2'($urandom);
      end
    end
    if ($urandom_range(0, 199) == 0) fatal = FATAL_W'(1 << $urandom_range(0, FATAL_W - 1));
    if ($urandom_range(0, 19) == 0) fence_status = CENTERS'($urandom);
    if ($urandom_range(0, 19) == 0) draining = CENTERS'($urandom);
    fence_auto = ($urandom_range(0, 49) == 0) ? CENTERS'(1 << $urandom_range(0, CENTERS - 1)) : '0;
    if ($urandom_range(0, 9) == 0) flush_empty = PORTS'({$urandom, $urandom});
    move = ($urandom_range(0, 3) == 0) ? MODULES'($urandom) : '0;
  endtask

  logic [31:0] value;
  bit slverr;
  int seed;
  logic [15:0] unmapped[] = '{
      16'h0001,
      16'h0014,
      16'h0044,
      16'h0104,
      16'h01C0,
      16'h0224,
      16'h0410,
      16'h101C,
      16'h3800,
      16'hFFFC,
      16'h3204
  };

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);

    // reset values, then an access whose setup is the first cycle after reset
    apply_reset(3);
    expect_read(ID, 32'h464C5346, "first access after reset");
    for (logic [15:0] addr = 0; addr < 16'h0500; addr += 4) begin
      read(addr, value);
    end
    expect_read(IM_LOC_CAP, 16, "IM_LOC_CAP reset");
    expect_read(QUANTUM, 0, "QUANTUM[0] reset");
    expect_read(FLUSH_EMPTY_HI, 32'hFFFFFFFF, "FLUSH_EMPTY_HI reset");

    // access types and byte strobes
    for (logic [15:0] addr = 0; addr < 16'h0500; addr += 4) begin
      if (addr != GROUP_CMD && addr != INT_RAW && addr != FATAL_STATUS && addr != ERR_LOG) begin
        write(addr, 32'hFFFFFFFF);
        read(addr, value);
        write(addr, $urandom, 4'($urandom));
        read(addr, value);
      end
    end
    write(QUANTUM, 32'h123);
    expect_read(QUANTUM, 0, "QUANTUM[0] ignores writes");
    write(IM_LOC_CAP, 32'h1FF);
    expect_read(IM_LOC_CAP, 32'h1FF, "cap keeps the written value");
    write(IM_LOC_CAP, 32'h0000_0005, 4'b0010);
    expect_read(IM_LOC_CAP, 32'h0FF, "only lane 1 written");
    write(IM_LOC_CAP, 32'h0000_0105, 4'b0001);
    expect_read(IM_LOC_CAP, 32'h005, "only lane 0 written");
    apply_reset(1);

    // unmapped addresses complete with an error and change nothing
    foreach (unmapped[i]) begin
      apb(unmapped[i], 1, 32'hFFFFFFFF, 4'hF, value, slverr);
      if (!slverr) fail($sformatf("write to 0x%04h without pslverr", unmapped[i]));
      apb(unmapped[i], 0, 0, 0, value, slverr);
      if (!slverr || value !== 0) fail($sformatf("read of 0x%04h", unmapped[i]));
    end
    if (CLASSES < 4) begin
      apb(IM_CLASS_CAP + 16'(CLASSES * 4), 0, 0, 0, value, slverr);
      if (!slverr) fail("class cap above CLASSES is mapped");
      apb(16'h1000 + 16'(CLASSES * 32), 0, 0, 0, value, slverr);
      if (!slverr) fail("counter of a class above CLASSES is mapped");
    end
    if (PORTS < 64) begin
      apb(16'h1000 + 16'(PORTS * 128), 0, 0, 0, value, slverr);
      if (!slverr) fail("counter of a port above PORTS is mapped");
    end
    for (logic [15:0] addr = 0; addr < 16'h0500; addr += 4) begin
      read(addr, value);
    end

    // counter window goes to the counters
    read(16'h1000, value);
    read(16'h1000 + 16'((PORTS - 1) * 128 + (CLASSES - 1) * 32 + 6 * 4), value);
    read(16'h3000 + 16'((PORTS - 1) * 8 + 4), value);
    read(16'h3400 + 16'((CLASSES - 1) * 64 + 15 * 4), value);
    write(16'h1004, 32'h0, 4'h0);

    // interrupt clear and an event in the same cycle
    write(INT_ENABLE, 32'hFF);
    err_vld[0] = 1;
    err_cause[3:0] = 1;
    cycle();
    err_vld[0] = 0;
    expect_read(INT_RAW, 32'h01, "header error sets INT_RAW");
    s_apb_psel   = 1;
    s_apb_pwrite = 1;
    s_apb_paddr  = INT_RAW;
    s_apb_pwdata = 32'h1;
    s_apb_pstrb  = 4'hF;
    cycle();
    s_apb_penable = 1;
    err_vld[0] = 1;
    cycle();
    err_vld[0] = 0;
    s_apb_psel = 0;
    s_apb_penable = 0;
    w1c_races++;
    expect_read(INT_RAW, 32'h01, "event in the clearing cycle");
    write(INT_RAW, 32'h1);
    expect_read(INT_RAW, 32'h00, "clear without an event");
    cycle();
    if (irq) fail("irq after the clear");

    // first error, lowest source first
    write(ERR_LOG, 0);
    for (int source = 0; source < ERR_SOURCES; source++) begin
      err_vld[source] = 1;
      err_cause[source*4+:4] = 4'(source + 2);
      err_port[source*6+:6] = 6'(source + 10);
      err_class[source*2+:2] = 2'(source);
    end
    cycle();
    err_vld = 0;
    expect_read(ERR_LOG, {1'b1, 11'd0, 4'd2, 2'd0, 2'd0, 6'd0, 6'd10}, "first error");
    err_vld[ERR_SOURCES-1] = 1;
    cycle();
    err_vld = 0;
    expect_read(ERR_LOG, {1'b1, 11'd0, 4'd2, 2'd0, 2'd0, 6'd0, 6'd10}, "later error ignored");

    // error log write and an error in the same cycle
    s_apb_psel   = 1;
    s_apb_pwrite = 1;
    s_apb_paddr  = ERR_LOG;
    s_apb_pwdata = 0;
    s_apb_pstrb  = 4'hF;
    cycle();
    s_apb_penable = 1;
    err_vld[ERR_SOURCES-1] = 1;
    cycle();
    err_vld = 0;
    s_apb_psel = 0;
    s_apb_penable = 0;
    log_races++;
    expect_read(
        ERR_LOG, {
        1'b1, 11'd0, 4'(ERR_SOURCES + 1), 2'd0, 2'(ERR_SOURCES - 1), 6'd0, 6'(ERR_SOURCES + 9)},
        "error in the clearing cycle");

    // fatal causes
    fatal = 3'b010;
    cycle();
    fatal = 0;
    expect_read(FATAL_STATUS, 32'h2, "fatal latched");
    write(FATAL_STATUS, 32'h2);
    expect_read(FATAL_STATUS, 32'h0, "fatal cleared");

    // hardware fence against a write of 0, and against a clear of FENCE_AUTO
    write(FENCE_REQ, 32'h0);
    write(FENCE_AUTO, 32'hFFFFFFFF);
    fence_auto = CENTERS'(1);
    cycle();
    fence_auto = '0;
    expect_read(FENCE_REQ, 32'h1, "hardware fence sets FENCE_REQ");
    expect_read(FENCE_AUTO, 32'h1, "hardware fence sets FENCE_AUTO");
    s_apb_psel   = 1;
    s_apb_pwrite = 1;
    s_apb_paddr  = FENCE_REQ;
    s_apb_pwdata = 0;
    s_apb_pstrb  = 4'hF;
    cycle();
    s_apb_penable = 1;
    fence_auto = CENTERS'(1 << (CENTERS - 1));
    cycle();
    fence_auto = '0;
    s_apb_psel = 0;
    s_apb_penable = 0;
    auto_races++;
    expect_read(FENCE_REQ, 32'(1 << (CENTERS - 1)), "hardware fence wins over the write of 0");
    s_apb_psel   = 1;
    s_apb_pwrite = 1;
    s_apb_paddr  = FENCE_AUTO;
    s_apb_pwdata = 32'hFFFFFFFF;
    s_apb_pstrb  = 4'hF;
    cycle();
    s_apb_penable = 1;
    fence_auto = CENTERS'(2);
    cycle();
    fence_auto = '0;
    s_apb_psel = 0;
    s_apb_penable = 0;
    auto_races++;
    expect_read(FENCE_AUTO, 32'h2, "hardware fence in the clearing cycle");
    expect_read(FENCE_REQ, 32'(1 << (CENTERS - 1)) | 32'h2, "FENCE_REQ after the clear");
    write(FENCE_REQ, 32'h0);
    write(FENCE_AUTO, 32'h2);
    expect_read(FENCE_AUTO, 32'h0, "FENCE_AUTO cleared");

    // fence and flush completion
    fence_status[CENTERS-1] = 1;
    cycle();
    expect_read(FENCE_STATUS, 32'(1 << (CENTERS - 1)), "FENCE_STATUS");
    write(INT_RAW, 32'hFF);
    flush_empty = '0;
    write(FLUSH_REQ_LO, 32'h1);
    flush_empty[0] = 1;
    cycle();
    expect_read(INT_RAW, 32'h80, "FLUSH_DONE");
    write(FLUSH_REQ_LO, 32'h0);

    // a move from every dispatcher in one cycle, then the wrap at 32 bits
    expect_read(MOVE_COUNT, 0, "MOVE_COUNT before any move");
    move = '1;
    cycle();
    move = '0;
    expect_read(MOVE_COUNT, 32'(MODULES), "moves of every dispatcher in one cycle");
    dut.move_count_reg = 32'hFFFF_FFFF;
    m_move_count = 32'hFFFF_FFFF;
    move = '1;
    cycle();
    move = '0;
    expect_read(MOVE_COUNT, 32'(MODULES - 1), "MOVE_COUNT wraps");
    move_wraps++;

    // group commit
    write(GROUP_INDEX, 32'(GROUPS - 1));
    write(GROUP_MAP_LO, 32'hDEADBEEF);
    write(GROUP_MAP_HI, 32'h01234567);
    write(GROUP_CMD, 32'h1);
    write(GROUP_CMD, 32'h2);
    write(GROUP_CMD, 32'h3);
    write(GROUP_CMD, 32'h1, 4'h0);
    repeat (2) cycle();
    if (commits_seen != 2) fail($sformatf("%0d commits for two commands", commits_seen));

    // random traffic with events, and a reset in the middle
    for (int step = 0; step < RANDOM_CYCLES / 3; step++) begin
      automatic bit is_write = $urandom_range(0, 1);
      automatic logic [15:0] addr = pick_address();
      automatic logic [31:0] data = $urandom;
      automatic logic [3:0] strb = 4'($urandom);
      if (step == RANDOM_CYCLES / 6) begin
        apply_reset(2);
      end
      if (addr == ERR_LOG && $urandom_range(0, 3) != 0) is_write = 0;
      if (addr == GROUP_CMD) data = $urandom_range(0, 3);
      random_events();
      s_apb_psel = 1;
      s_apb_penable = 0;
      s_apb_pwrite = is_write;
      s_apb_paddr = addr;
      s_apb_pwdata = data;
      s_apb_pstrb = is_write ? strb : 4'b0000;
      cycle();
      random_events();
      s_apb_penable = 1;
      cycle();
      random_events();
      s_apb_psel = $urandom_range(0, 1);
      s_apb_penable = 0;
      if (s_apb_psel) begin
        s_apb_pwrite = 0;
        s_apb_paddr  = pick_address();
        s_apb_pstrb  = 0;
        cycle();
        s_apb_penable = 1;
      end
      cycle();
      s_apb_psel = 0;
      s_apb_penable = 0;
    end
    err_vld = 0;
    fatal = 0;
    fence_auto = '0;
    repeat (3) cycle();

    if (slverr_seen == 0 || w1c_races == 0 || log_races == 0 || auto_races == 0 ||
        moves_seen == 0 || move_wraps == 0) begin
      fail("a directed case did not run");
    end
    $display("regs: %0d cycles checked, %0d errors, %0d commits, %0d error responses, %0d moves",
             checks, errors, commits_seen, slverr_seen, moves_seen);
    if (errors != 0) $fatal(1, "FAIL %s", NAME);
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
