module flo_tb #(
    parameter int MOD_PORTS = 8,
    parameter int CENTERS = 8,
    parameter int MODULES = 8,
    parameter int CLASSES = 4,
    parameter int GROUPS = 1024,
    parameter int UPSTREAM_LAG = 2,
    parameter bit LEVEL_LANES = 0
);
  import flo_tb_pkg::*;

  `include "flo_defs.vh"

  localparam int PAIRS = PORTS * CLASSES;
  localparam int UC_BITS = PORTS * PORTS * CLASSES;
  localparam int WATCHDOG = 20000;
  localparam int ZERO_LOAD_LIMIT = 32;
  localparam int LOADED_LIMIT = 96;
  localparam int OWED_AGE = 64;

  // register map
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_CONFIG = 16'h0008;
  localparam logic [15:0] REG_GROUP_COUNT = 16'h000C;
  localparam logic [15:0] REG_CTRL = 16'h0010;
  localparam logic [15:0] REG_INT_RAW = 16'h0020;
  localparam logic [15:0] REG_INT_ENABLE = 16'h0024;
  localparam logic [15:0] REG_INT_STATUS = 16'h0028;
  localparam logic [15:0] REG_ERR_LOG = 16'h0030;
  localparam logic [15:0] REG_IM_LOC_CAP = 16'h0100;
  localparam logic [15:0] REG_IM_CLASS_CAP = 16'h0110;
  localparam logic [15:0] REG_CM_LOC_CAP = 16'h0120;
  localparam logic [15:0] REG_OM_LOC_CAP = 16'h0140;
  localparam logic [15:0] REG_QUANTUM = 16'h0180;
  localparam logic [15:0] REG_FENCE_REQ = 16'h0200;
  localparam logic [15:0] REG_FENCE_STATUS = 16'h0204;
  localparam logic [15:0] REG_DRAINING = 16'h0208;
  localparam logic [15:0] REG_FLUSH_REQ_LO = 16'h0210;
  localparam logic [15:0] REG_FLUSH_REQ_HI = 16'h0214;
  localparam logic [15:0] REG_FLUSH_EMPTY_LO = 16'h0218;
  localparam logic [15:0] REG_FLUSH_EMPTY_HI = 16'h021C;
  localparam logic [15:0] REG_MOVE_COUNT = 16'h0220;
  localparam logic [15:0] REG_GROUP_INDEX = 16'h0400;
  localparam logic [15:0] REG_GROUP_MAP_LO = 16'h0404;
  localparam logic [15:0] REG_GROUP_MAP_HI = 16'h0408;
  localparam logic [15:0] REG_GROUP_CMD = 16'h040C;
  localparam logic [31:0] ID_VALUE = 32'h464C_5346;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // interrupt bits and error codes
  localparam int INT_HDR_ERR = 0;
  localparam int INT_FRAME_ERR = 1;
  localparam int INT_ROOM_DROP = 2;
  localparam int INT_FENCE_DONE = 6;
  localparam int INT_FLUSH_DONE = 7;
  localparam int CODE_HEADER = 1;
  localparam int CODE_FRAMING = 2;
  localparam int CODE_ROOM = 3;
  localparam int GROUP_COMMIT = 1;
  localparam int GROUP_INVALIDATE = 2;
  localparam int FENCE_TIMEOUT = 4000;
  localparam int FLUSH_TIMEOUT = 4000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [PORTS-1:0] s_axis_tvalid = '0;
  logic [PORTS-1:0] s_axis_tready;
  logic [PORTS*BEAT_BITS-1:0] s_axis_tdata = '0;
  logic [PORTS-1:0] s_axis_tlast = '0;
  logic [UC_BITS-1:0] avail_uc;
  logic [PAIRS-1:0] avail_mc;
  logic [PAIRS-1:0] avail_pool;
  logic [PORTS-1:0] m_axis_tvalid;
  logic [PORTS-1:0] m_axis_tready = '0;
  logic [PORTS*BEAT_BITS-1:0] m_axis_tdata;
  logic [PORTS-1:0] m_axis_tlast;
  logic [PAIRS-1:0] pause = '0;
  logic s_apb_psel = 1'b0;
  logic s_apb_penable = 1'b0;
  logic s_apb_pwrite = 1'b0;
  logic [15:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;
  logic [3:0] s_apb_pstrb = '0;
  logic [2:0] s_apb_pprot = '0;
  logic [31:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;
  logic irq;

  flo_top #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS(CENTERS),
      .MODULES(MODULES),
      .CLASSES(CLASSES),
      .GROUPS(GROUPS),
      .UPSTREAM_LAG(UPSTREAM_LAG)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tlast(s_axis_tlast),
      .avail_uc(avail_uc),
      .avail_mc(avail_mc),
      .avail_pool(avail_pool),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tlast(m_axis_tlast),
      .pause(pause),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  import "DPI-C" function void flo_model_step(
    input int cycle,
    input bit rst,
    input bit [PORTS-1:0] s_tready,
    input bit [UC_BITS-1:0] avail_uc,
    input bit [PAIRS-1:0] avail_mc,
    input bit [PAIRS-1:0] avail_pool,
    input bit [PORTS-1:0] m_tvalid,
    input bit [PORTS-1:0] m_tlast,
    input bit [PORTS-1:0] m_tready,
    input bit [PORTS*BEAT_BITS-1:0] m_tdata,
    input bit [PAIRS-1:0] pause,
    output bit [PORTS-1:0] s_tvalid,
    output bit [PORTS-1:0] s_tlast,
    output bit [PORTS*BEAT_BITS-1:0] s_tdata
  );

  string test_name;
  int seed;
  int cycles;
  int cycle;
  bit rst_request = 1'b1;
  bit failed;
  string fail_reason;
  flo_egress_tm tm;
  flo_random rng;
  longint progress_mark;
  int idle_cycles;
  int cycle_limit;
  int window_low;
  int window_high;
  int warm_plusarg = -1;
  real load_plusarg = -1.0;
  int fill_every;
  longint window_fabric[2];
  longint window_upstream[2];
  bit window_sampled[2];

  always #5 clk = ~clk;

  // per-cycle driver: reset, egress model, then upstream model once the outputs have settled
  initial begin
    bit [MAX_PORTS-1:0] ready;
    bit [MAX_PAIRS-1:0] pause_bits;
    bit [PORTS-1:0] tvalid;
    bit [PORTS-1:0] tlast;
    bit [PORTS*BEAT_BITS-1:0] tdata;
    longint mark;
    longint owed_cells;
    wait (tm != null);
    forever begin
      @(negedge clk);
      rst = rst_request;
      tm.next(cycle, ready, pause_bits);
      m_axis_tready = ready[PORTS-1:0];
      pause = pause_bits[PAIRS-1:0];
      #1;
      flo_model_step(cycle, rst, s_axis_tready, avail_uc, avail_mc, avail_pool, m_axis_tvalid,
                     m_axis_tlast, m_axis_tready, m_axis_tdata, pause, tvalid, tlast, tdata);
      s_axis_tvalid = tvalid;
      s_axis_tlast = tlast;
      s_axis_tdata = tdata;

      // window ends and fill trace
      for (int side = 0; side < 2; side++)
        if (cycle == (side ? window_high : window_low) - 1) sample_window(side);
      if (fill_every > 0 && cycle % fill_every == 0)
        $display("fill: cycle %0d inside_fabric=%0d owed_upstream=%0d offered=%0d", cycle,
                 count(COUNT_PENDING, 0), count(COUNT_BACKLOG, 0), offered_in_window());

      // watchdog
      mark = count(COUNT_ACCEPTED, 0) + count(COUNT_DELIVERED_TOTAL, 0);
      if (mark != progress_mark || rst || owed() == 0) begin
        progress_mark = mark;
        idle_cycles   = 0;
      end else begin
        idle_cycles++;
        if (idle_cycles == WATCHDOG) begin
          owed_cells = count(COUNT_PENDING, 0);
          check(0, $sformatf("no cell moved for %0d cycles, %0d owed", WATCHDOG, owed_cells));
          finish_test();
        end
      end
      if (cycle == cycle_limit) begin
        check(0, $sformatf("test still running after %0d cycles", cycle_limit));
        finish_test();
      end
      cycle++;
    end
  end

  // group table writes, passed to the model with the commit cycle, the cycle after the access
  logic [31:0] group_index_shadow;
  logic [63:0] group_map_shadow;

  function automatic logic [31:0] strobed(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  // the driver has already advanced the cycle count at the negedge, so the model's number of this cycle is one less
  always @(posedge clk) begin
    logic [31:0] command;
    if (rst) begin
      group_index_shadow <= '0;
      group_map_shadow   <= '0;
    end else if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite) begin
      case (s_apb_paddr)
        REG_GROUP_INDEX:
        group_index_shadow <= strobed(group_index_shadow, s_apb_pwdata, s_apb_pstrb);
        REG_GROUP_MAP_LO:
        group_map_shadow[31:0] <= strobed(group_map_shadow[31:0], s_apb_pwdata, s_apb_pstrb);
        REG_GROUP_MAP_HI:
        group_map_shadow[63:32] <= strobed(group_map_shadow[63:32], s_apb_pwdata, s_apb_pstrb);
        REG_GROUP_CMD: begin
          command = strobed(32'h0, s_apb_pwdata, s_apb_pstrb);
          if (command == GROUP_COMMIT)
            flo_model_group_commit(int'(group_index_shadow), 1, longint'(group_map_shadow),
                                   cycle);
          else if (command == GROUP_INVALIDATE)
            flo_model_group_commit(int'(group_index_shadow), 0, 0, cycle);
        end
        default: ;
      endcase
    end
  end

  // results

  function automatic longint count(count_e what, int index);
    return flo_model_count(what, index);
  endfunction

  // cells accepted and not yet delivered, and cells still upstream
  function automatic longint owed();
    return count(COUNT_PENDING, 0) + count(COUNT_BACKLOG, 0);
  endfunction

  // the check of a figure names its gate as RESULT line and field (uniform_throughput.ratio), and
  // the runner excuses a listed line only on the gates its row names
  function automatic void check(bit ok, string reason, string gate = "");
    if (!ok && !failed) begin
      failed = 1'b1;
      fail_reason = reason;
    end
    if (!ok && gate != "") $display("check failed at cycle %0d gate %s: %s", cycle, gate, reason);
    else if (!ok) $display("check failed at cycle %0d: %s", cycle, reason);
  endfunction

  task automatic finish_test();
    flo_model_report();
    $display("model errors: %0d", count(COUNT_ERRORS, 0));
    if (count(COUNT_ERRORS, 0) != 0) begin
      fail_reason = {
        $sformatf("%0d model errors, first: %s", count(COUNT_ERRORS, 0), flo_model_first_error()),
        failed ? {"; also ", fail_reason} : ""
      };
      failed = 1'b1;
    end
    if (failed) begin
      $display("FAIL %s: %s", test_name, fail_reason);
      $error("FAIL %s: %s", test_name, fail_reason);
    end else begin
      $display("PASS %s", test_name);
    end
    $finish;
  endtask

  // clock and reset helpers

  task automatic wait_cycles(int length);
    repeat (length) @(posedge clk);
  endtask

  // holds reset for the given cycles and returns at the end of the first cycle after it
  task automatic apply_reset(int length);
    @(posedge clk);
    rst_request = 1'b1;
    repeat (length) @(posedge clk);
    rst_request = 1'b0;
    @(posedge clk);
  endtask

  // waits until every accepted cell has left and the upstream is empty
  task automatic drain();
    flo_model_stop();
    flo_model_clear_traffic();
    tm.ready_always();
    tm.clear_pause();
    while (owed() != 0) begin
      @(posedge clk);
    end
    wait_cycles(200);
    flo_model_finish();
    check_counters();
  endtask

  // drain with a bound, for tests whose failures leave a cell owed for good
  task automatic drain_within(int limit);
    int start;
    flo_model_stop();
    flo_model_clear_traffic();
    tm.ready_always();
    tm.clear_pause();
    start = cycle;
    while (owed() != 0 && cycle - start < limit) @(posedge clk);
    check(owed() == 0, $sformatf("%0d cells still owed %0d cycles into the drain", owed(), limit));
    wait_cycles(200);
    flo_model_finish();
    check_counters();
  endtask

  task automatic expect_counter(input logic [15:0] addr, input longint expected, input string name);
    logic [31:0] data;
    apb_read(addr, data);
    check(data == expected, $sformatf("%s reads %0d, model %0d", name, data, expected));
  endtask

  // statistics counters against the model
  task automatic check_counters();
    if (!$test$plusargs("stats")) begin
      $display("statistics counters not checked, +stats turns the check on");
      return;
    end
    for (int g = 0; g < PORTS; g++) begin
      expect_counter(16'h3000 + 16'(g * 8), count(COUNT_HDR_ERR_PORT, g), $sformatf(
                     "HDR_ERR of port %0d", g));
      expect_counter(16'h3004 + 16'(g * 8), count(COUNT_FRAME_ERR_PORT, g), $sformatf(
                     "FRAME_ERR of port %0d", g));
      for (int p = 0; p < CLASSES; p++) begin
        logic [15:0] base = 16'h1000 + 16'((g * 4 + p) * 32);
        int pair = g * CLASSES + p;
        expect_counter(base, count(COUNT_CELLS_IN, pair), $sformatf("CELLS_IN of %0d.%0d", g, p));
        expect_counter(base + 4, count(COUNT_CELLS_OUT, pair), $sformatf(
                       "CELLS_OUT of %0d.%0d", g, p));
        expect_counter(base + 8, count(COUNT_DROP_ROOM, pair), $sformatf(
                       "DROP_ROOM of %0d.%0d", g, p));
      end
    end
  endtask

  // apb

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int waits = 0;
    @(negedge clk);
    s_apb_psel = 1'b1;
    s_apb_penable = 1'b0;
    s_apb_pwrite = write;
    s_apb_paddr = addr;
    s_apb_pwdata = wdata;
    s_apb_pstrb = write ? strb : 4'h0;
    @(negedge clk);
    s_apb_penable = 1'b1;
    @(posedge clk);
    while (s_apb_pready !== 1'b1) begin
      waits++;
      @(posedge clk);
      if (waits == 16) break;
    end
    check(waits == 0, $sformatf("apb access to 0x%04h took %0d wait states", addr, waits));
    rdata  = s_apb_prdata;
    slverr = s_apb_pslverr;
    @(negedge clk);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic slverr;
    apb_access(1'b1, addr, data, 4'hF, rdata, slverr);
    check(slverr === 1'b0, $sformatf("apb write to 0x%04h answered pslverr", addr));
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    logic slverr;
    apb_access(1'b0, addr, 32'h0, 4'h0, data, slverr);
    check(slverr === 1'b0, $sformatf("apb read of 0x%04h answered pslverr", addr));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] data;
    apb_read(addr, data);
    check((data & mask) === (value & mask), $sformatf(
          "%s: register 0x%04h reads 0x%08h, expected 0x%08h under mask 0x%08h",
          what,
          addr,
          data,
          value,
          mask
          ));
  endtask

  task automatic clear_errors();
    apb_write(REG_ERR_LOG, 32'h0);
    apb_write(REG_INT_RAW, 32'hFF);
    apb_write(REG_INT_ENABLE, 32'h7);
  endtask

  // one logged error: its ERR_LOG fields and INT_RAW bit, then clear both
  task automatic expect_error(input int code, input int port, input int cls, input int int_bit,
                              input string what);
    logic [31:0] log_value;
    logic [31:0] raw;
    apb_read(REG_ERR_LOG, log_value);
    apb_read(REG_INT_RAW, raw);
    $display("%s: ERR_LOG 0x%08h INT_RAW 0x%02h", what, log_value, raw[7:0]);
    check(log_value[31] === 1'b1, $sformatf("%s: ERR_LOG not valid", what));
    check(log_value[19:16] === 4'(code), $sformatf(
          "%s: ERR_LOG code %0d, expected %0d", what, log_value[19:16], code));
    check(log_value[5:0] === 6'(port), $sformatf(
          "%s: ERR_LOG port %0d, expected %0d", what, log_value[5:0], port));
    if (cls >= 0)
      check(log_value[13:12] === 2'(cls), $sformatf(
            "%s: ERR_LOG class %0d, expected %0d", what, log_value[13:12], cls));
    check(raw[int_bit] === 1'b1, $sformatf("%s: INT_RAW bit %0d not set", what, int_bit));
    check(irq === 1'b1, $sformatf("%s: irq low with INT_ENABLE set", what));
    for (int b = 0; b < 3; b++)
      if (b != int_bit)
        check(raw[b] === 1'b0, $sformatf("%s: INT_RAW bit %0d set as well", what, b));
    clear_errors();
    expect_reg(REG_INT_RAW, 32'h7, 32'h0, {what, ", after clearing"});
    check(irq === 1'b0, $sformatf("%s: irq high after INT_RAW was cleared", what));
    expect_reg(REG_ERR_LOG, 32'h8000_0000, 32'h0, {what, ", after clearing"});
  endtask

  function automatic int line_slots(int length);
    return length / 2;
  endfunction

  function automatic void sample_window(int side);
    window_fabric[side] = count(COUNT_PENDING, 0);
    window_upstream[side] = count(COUNT_BACKLOG, 0);
    window_sampled[side] = 1'b1;
  endfunction

  // the driver has already stepped past the cycle before a window that opens now, so such a
  // window is sampled here
  task automatic set_window(int low, int high);
    window_low  = low;
    window_high = high;
    window_sampled = '{1'b0, 1'b0};
    if (low <= cycle) sample_window(0);
    flo_model_window(low, high);
  endtask

  function automatic int warm_or(int fallback);
    return warm_plusarg >= 0 ? warm_plusarg : fallback;
  endfunction

  // background load of the event tests
  function automatic real load_or(real fallback);
    return load_plusarg >= 0.0 ? load_plusarg : fallback;
  endfunction

  // a model cell of one flow by its first three words; dst below 0 takes any destination
  function automatic bit cell_of_flow(logic [63:0] header, logic [63:0] word1, logic [63:0] word2,
                                      int src, int dst, int cls, bit multicast);
    return word1[63:52] == 12'hF10 && header[HDR_MC_BIT] == multicast &&
        int'(word2[23:16]) == src && (dst < 0 || int'(word2[15:8]) == dst) &&
        int'(word2[7:0]) == cls;
  endfunction

  // unicast cells and multicast copies offered in the window, the unit of the fabric's own count
  function automatic longint offered_in_window();
    longint total = count(COUNT_OFFERED, 0);
    for (int i = 0; i < PAIRS; i++) total += count(COUNT_OFFERED_MC_PAIR, i);
    return total;
  endfunction

  // A rate is taken only from a window over which the cells inside the fabric held still. The
  // cells owed upstream are printed but not judged, because they grow by what the fabric fails
  // to deliver.
  function automatic void report_steady(input string what, input bit gated = 1'b1);
    longint offered = offered_in_window();
    longint change = window_fabric[1] - window_fabric[0];
    longint size = change < 0 ? -change : change;
    bit sampled = window_sampled[0] && window_sampled[1];
    $display(
        "RESULT steady_window %s inside_fabric=%0d>%0d owed_upstream=%0d>%0d offered=%0d change=%.3f%% limit=0.2%%%s",
        what, window_fabric[0], window_fabric[1], window_upstream[0], window_upstream[1], offered,
        offered > 0 ? 100.0 * real'(change) / real'(offered) : 0.0, gated ? "" : " (not gated)");
    if (gated)
      check(sampled && offered > 0 && size * 500 < offered, $sformatf(
            "not a measurement: the cells inside the fabric changed by %0d over the window of %s, 0.2%% of the %0d offered is %.1f",
            change, what, offered, 0.002 * real'(offered)), "steady_window.change");
  endfunction

  // delivered over offered in the window, per class and for the worst output port
  task automatic print_shares();
    string line = "";
    real worst = 2.0;
    int worst_port = 0;
    for (int p = 0; p < CLASSES; p++) begin
      longint offered = 0;
      longint sent = 0;
      for (int d = 0; d < PORTS; d++) begin
        offered += count(COUNT_OFFERED_PAIR, d * CLASSES + p);
        sent += count(COUNT_DELIVERED_PAIR, d * CLASSES + p);
      end
      if (offered != 0) line = {line, $sformatf(" class%0d=%.3f", p, real'(sent) / real'(offered))};
    end
    for (int d = 0; d < PORTS; d++) begin
      longint offered = 0;
      longint sent = 0;
      for (int p = 0; p < CLASSES; p++) begin
        offered += count(COUNT_OFFERED_PAIR, d * CLASSES + p);
        sent += count(COUNT_DELIVERED_PAIR, d * CLASSES + p);
      end
      if (offered != 0 && real'(sent) / real'(offered) < worst) begin
        worst = real'(sent) / real'(offered);
        worst_port = d;
      end
    end
    $display("delivered over offered:%s, worst output port %0d at %.3f", line, worst_port, worst);
    $display("outputs idle with a cell owed for %0d cycles in %.1f%% of port cycles", OWED_AGE,
             100.0 * real'(count(COUNT_STARVED, 0)) / real'(PORTS * (window_high - window_low)));
  endtask

  // share of free port cycles in the window in which queued cells found no room
  function automatic real blocked_share(int length);
    return real'(count(COUNT_BLOCKED, 0)) / real'(length * PORTS);
  endfunction

  // tests

  task automatic test_zero_load_latency();
    int cells = cycles / 40 > PORTS ? cycles / 40 : PORTS;
    longint worst;
    for (int i = 0; i < cells; i++) begin
      int src = i % PORTS;
      int dst = (i < PORTS) ? (PORTS - 1 - i) : rng.below(PORTS);
      int cls = (i % 8 == 7) ? rng.below(CLASSES) : 0;
      flo_model_inject(src, dst, cls);
      while (owed() != 0) @(posedge clk);
      wait_cycles(4);
    end
    worst = count(COUNT_LAT_MAX, 0);
    $display("RESULT zero_load_latency max=%0d min=%0d cells=%0d limit=%0d", worst, count(
             COUNT_LAT_MIN, 0), count(COUNT_LAT_CELLS, 0), ZERO_LOAD_LIMIT);
    for (int p = 1; p < CLASSES; p++)
      $display("RESULT zero_load_latency_class%0d max=%0d (not gated)", p, count(COUNT_LAT_MAX, p));
    check(worst <= ZERO_LOAD_LIMIT, $sformatf(
          "zero-load class-0 latency %0d above %0d", worst, ZERO_LOAD_LIMIT),
          "zero_load_latency.max");
    drain();
  endtask

  task automatic test_class0_latency();
    longint worst;
    flo_model_add_bernoulli(-1, 1.0, 0.0, 1, CLASSES - 1, 1.0, cycle, -1);
    flo_model_add_bernoulli(-1, 0.2, 0.0, 0, 0, 1.0, cycle, -1);
    wait_cycles(cycles);
    worst = count(COUNT_LAT_MAX, 0);
    $display("RESULT class0_latency max=%0d cells=%0d limit=%0d", worst, count(COUNT_LAT_CELLS, 0),
             LOADED_LIMIT);
    check(worst <= LOADED_LIMIT, $sformatf(
          "class-0 latency %0d above %0d under bulk load", worst, LOADED_LIMIT),
          "class0_latency.max");
    drain();
  endtask

  task automatic test_uniform();
    real load = 0.95;
    real ratio;
    int  warm = warm_or(1000);
    void'($value$plusargs("load=%f", load));
    set_window(cycle + warm, cycle + warm + cycles);
    flo_model_add_bernoulli(-1, load, 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(warm + cycles);
    ratio = real'(count(COUNT_DELIVERED, 0)) / real'(count(COUNT_OFFERED, 0));
    $display("RESULT uniform_throughput load=%.2f delivered=%0d offered=%0d ratio=%.4f limit=0.99",
             load, count(COUNT_DELIVERED, 0), count(COUNT_OFFERED, 0), ratio);
    $display("RESULT uniform_backlog owed_at_window_end=%0d share_of_offered=%.4f (not gated)",
             owed(), real'(owed()) / real'(count(COUNT_OFFERED, 0)));
    $display("upstream held back by availability in %.1f%% of port cycles", 100 * blocked_share(
             cycles));
    print_shares();
    report_steady($sformatf("uniform load %.2f", load), load >= 0.9);
    if (load >= 0.9)
      check(ratio >= 0.99, $sformatf("uniform load %.2f delivered %.4f of offered", load, ratio),
            "uniform_throughput.ratio");
    drain();
  endtask

  task automatic test_bursts();
    flo_model_add_bernoulli(-1, 0.1, 0.0, 0, 0, 1.0, cycle, -1);
    flo_model_add_bernoulli(-1, 0.7, 0.0, 1, CLASSES - 1, 8.0, cycle, -1);
    flo_model_set_gaps(0.1);
    wait_cycles(cycles);
    $display("RESULT bursts delivered=%0d class0_max=%0d (not gated)", count(
             COUNT_DELIVERED_TOTAL, 0), count(COUNT_LAT_MAX, 0));
    flo_model_set_gaps(0.0);
    drain();
  endtask

  task automatic test_unbalanced();
    real w = 0.0;
    real ratio;
    int  warm = warm_or(1000);
    void'($value$plusargs("w=%f", w));
    set_window(cycle + warm, cycle + warm + cycles);
    flo_model_add_bernoulli(-1, 1.0, w, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(warm + cycles);
    ratio = real'(count(COUNT_DELIVERED, 0)) / real'(count(COUNT_OFFERED, 0));
    $display("RESULT unbalanced w=%.2f size=C(%0d,%0d,%0d) throughput=%.4f limit=0.92", w,
             MOD_PORTS, CENTERS, MODULES, ratio);
    $display("upstream held back by availability in %.1f%% of port cycles", 100 * blocked_share(
             cycles));
    print_shares();
    report_steady($sformatf("unbalanced w=%.2f", w));
    check(ratio >= 0.92, $sformatf("unbalanced traffic w=%.2f throughput %.4f", w, ratio),
          "unbalanced.throughput");

    // at w = 1 every input holds one flow, pinned to one center module at a time
    if ($test$plusargs("flows") && w == 1.0) begin
      real worst = 2.0;
      int  worst_port = 0;
      for (int g = 0; g < PORTS; g++) begin
        real rate = real'(count(COUNT_DELIVERED_SRC, g)) / real'(line_slots(cycles));
        if (rate < worst) begin
          worst = rate;
          worst_port = g;
        end
      end
      $display("RESULT unbalanced_flows w=1.00 min_rate=%.4f port=%0d limit=0.99", worst,
               worst_port);
      check(worst >= 0.99, $sformatf(
            "at w=1 the flow of port %0d ran at %.4f of line rate", worst_port, worst),
            "unbalanced_flows.min_rate");
    end
    drain();
  endtask

  task automatic test_single_flow();
    int  stagger = 24;
    int  start = cycle;
    int  last_start = start + stagger * (PORTS - 1);
    int  low = last_start + warm_or(250);
    real worst = 1.0;
    int  worst_port = 0;
    for (int g = 0; g < PORTS; g++)
      flo_model_add_flow(g, g, g % CLASSES, 1.0, start + stagger * g, -1);
    set_window(low, low + cycles);
    wait_cycles(low + cycles - cycle);
    for (int g = 0; g < PORTS; g++) begin
      real rate = real'(count(COUNT_DELIVERED_SRC, g)) / real'(line_slots(cycles));
      if (rate < worst) begin
        worst = rate;
        worst_port = g;
      end
    end
    $display("RESULT single_flow min_rate=%.4f port=%0d limit=0.99", worst, worst_port);
    report_steady("single_flow");
    check(worst >= 0.99, $sformatf(
          "flow %0d to %0d ran at %.4f of line rate", worst_port, worst_port, worst),
          "single_flow.min_rate");
    drain();
  endtask

  // pairs paused in the second of two runs on one seed
  task automatic test_pause_isolation();
    int warm = 2000;
    int pause_ports  [8];
    int pause_classes[8];
    int change;
    for (int i = 0; i < 8; i++) begin
      bit repeated;
      do begin
        pause_ports[i] = rng.below(PORTS);
        pause_classes[i] = rng.below(CLASSES);
        repeated = 0;
        for (int j = 0; j < i; j++)
        if (pause_ports[j] == pause_ports[i] && pause_classes[j] == pause_classes[i]) repeated = 1;
      end while (repeated && PAIRS > 8);
    end
    for (int run = 0; run < 2; run++) begin
      int start;
      apply_reset(4);
      flo_model_restart(seed);
      start = cycle + 1;
      flo_model_add_bernoulli(-1, 0.6, 0.0, 0, CLASSES - 1, 1.0, start, start + warm + cycles);
      set_window(start + warm, start + warm + cycles);
      if (run == 1)
        for (int i = 0; i < 8; i++)
        tm.add_pause(pause_ports[i], pause_classes[i], start + warm, start + warm + cycles);
      wait_cycles(warm + cycles + 2);
      if (run == 0) flo_model_save_baseline();
      drain();
    end
    change = flo_model_baseline_change();
    $display("RESULT pause_isolation max_change=%.3f%% limit=1%%", real'(change) / 1e4);
    check(change < 10000, $sformatf(
          "an unpaused pair changed throughput by %.3f%%", real'(change) / 1e4),
          "pause_isolation.max_change");
  endtask

  task automatic test_pause_beside_flow();
    int  port = rng.below(PORTS);
    int  src = rng.below(PORTS);
    int  paused_class = CLASSES > 2 ? 1 : 0;
    int  flow_class = CLASSES > 2 ? 2 : 1;
    int  warm = 1000;
    real rate;
    flo_model_add_flow(src, port, flow_class, 1.0, cycle, -1);
    for (int g = 0; g < PORTS; g++)
      if (g != src) flo_model_add_flow(g, port, paused_class, 0.02, cycle, -1);
    tm.add_pause(port, paused_class, cycle, cycle + warm + cycles + 100);
    set_window(cycle + warm, cycle + warm + cycles);
    wait_cycles(warm + cycles);
    rate = real'(count(COUNT_DELIVERED_PAIR, port * CLASSES + flow_class)) /
        real'(line_slots(cycles));
    $display(
        "RESULT pause_beside_flow port=%0d paused_class=%0d flow_class=%0d rate=%.4f limit=0.99",
        port, paused_class, flow_class, rate);
    check(rate >= 0.99, $sformatf("line-rate flow beside a paused class ran at %.4f", rate),
          "pause_beside_flow.rate");
    drain();
  endtask

  task automatic test_pool_cap_pause();
    int src = rng.below(PORTS);
    int paused_port = rng.below(PORTS);
    int other_port = (paused_port + 1 + rng.below(PORTS - 1)) % PORTS;
    int cls = CLASSES - 1;
    int warm = 1000;
    real rate;
    logic [31:0] raw;
    flo_model_add_flow(src, paused_port, cls, 0.25, cycle, -1);
    flo_model_add_flow(src, other_port, cls, 0.45, cycle, -1);
    flo_model_add_bernoulli(-1, 0.2, 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    tm.add_pause(paused_port, cls, cycle, cycle + warm + cycles + 100);
    set_window(cycle + warm, cycle + warm + cycles);
    wait_cycles(warm + cycles);
    rate = real'(count(COUNT_DELIVERED_PAIR, other_port * CLASSES + cls)) /
        real'(count(COUNT_OFFERED_PAIR, other_port * CLASSES + cls));
    $display("RESULT pool_cap_pause location_bit=%0b other_flow_ratio=%.4f limit=0.99",
             avail_uc[(src*PORTS+paused_port)*CLASSES+cls], rate);
    check(rate >= 0.99, $sformatf(
          "the other flow of the paused class ran at %.4f of offered", rate),
          "pool_cap_pause.other_flow_ratio");
    check(avail_uc[(src*PORTS+paused_port)*CLASSES+cls] === 1'b0,
          "the paused location still advertises room after a long pause");
    apb_read(REG_INT_RAW, raw);
    check(raw[INT_ROOM_DROP] === 1'b0, "a cell was dropped for no room under the contract");
    drain();
    check(count(COUNT_ROOM_DROP, 0) == 0, "cells were lost at the pool cap");
  endtask

  task automatic test_header_errors();
    kind_e kinds[$] = '{
        KIND_HDR_DEST,
        KIND_HDR_CLASS,
        KIND_HDR_LEN0,
        KIND_HDR_LEN_BIG,
        KIND_HDR_MC
    };
    int injected = 0;
    flo_model_add_bernoulli(-1, load_or(0.3), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(200);
    clear_errors();
    foreach (kinds[i]) begin
      int port = rng.below(PORTS);
      int cls = rng.below(CLASSES);
      if (kinds[i] == KIND_HDR_CLASS && CLASSES == 4) begin
        $display("header_errors: a class error needs fewer than four classes, skipped here");
        continue;
      end
      flo_model_inject_special(port, rng.below(PORTS), cls, kinds[i]);
      injected++;
      wait_cycles(60);
      expect_error(CODE_HEADER, port, kinds[i] == KIND_HDR_CLASS ? -1 : cls, INT_HDR_ERR, $sformatf(
                   "header error kind %0d on port %0d", kinds[i], port));
    end
    wait_cycles(cycles);
    check(count(COUNT_HDR_ERR, -1) == injected, $sformatf(
          "model saw %0d header errors, %0d injected", count(COUNT_HDR_ERR, -1), injected));
    $display("RESULT header_errors injected=%0d", injected);
    drain();
  endtask

  task automatic test_framing_errors();
    kind_e kinds[$] = '{KIND_FRAME_LONE, KIND_FRAME_NOLAST, KIND_FRAME_HDR, KIND_FRAME_LONE};
    flo_model_add_bernoulli(-1, load_or(0.3), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(200);
    clear_errors();
    foreach (kinds[i]) begin
      int port = rng.below(PORTS);
      flo_model_inject_special(port, rng.below(PORTS), rng.below(CLASSES), kinds[i]);
      wait_cycles(60);
      expect_error(CODE_FRAMING, port, -1, INT_FRAME_ERR, $sformatf(
                   "framing error kind %0d on port %0d", kinds[i], port));
    end
    wait_cycles(cycles);
    $display("RESULT framing_errors injected=%0d model=%0d", kinds.size(), count(
             COUNT_FRAME_ERR, -1));
    check(count(COUNT_FRAME_ERR, -1) == kinds.size(), "model framing count differs");
    check(count(COUNT_HDR_ERR, -1) == 0, "a framing error was also taken as a header error");
    drain();
  endtask

  task automatic test_room_drop();
    int src = rng.below(PORTS);
    int port = rng.below(PORTS);
    int cls = rng.below(CLASSES);
    flo_model_add_flow(src, port, cls, 1.0, cycle, -1);
    tm.add_pause(port, cls, cycle, cycle + cycles + 1000);
    wait_cycles(cycles);
    clear_errors();
    for (int i = 0; i < 24; i++) flo_model_inject_special(src, port, cls, KIND_FORCED);
    wait_cycles(200);
    expect_error(CODE_ROOM, src, cls, INT_ROOM_DROP, $sformatf(
                 "cells forced into the full location (%0d, %0d, %0d)", src, port, cls));
    drain();
    $display("RESULT room_drop dropped=%0d", count(COUNT_ROOM_DROP, 0));
    check(count(COUNT_ROOM_DROP, 0) > 0, "no forced cell was dropped");
  endtask

  task automatic test_reset_traffic();
    logic [31:0] raw;
    flo_model_set_gaps(0.05);
    flo_model_add_bernoulli(-1, load_or(0.9), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(cycles / 2 + rng.below(16));
    apply_reset(1 + rng.below(4));
    wait_cycles(cycles / 2);
    apb_read(REG_INT_RAW, raw);
    check(raw[INT_ROOM_DROP] === 1'b0, "a cell was dropped for no room after the reset");
    check(raw[INT_HDR_ERR] === 1'b0, "a header error was logged after the reset");
    flo_model_set_gaps(0.0);
    $display("RESULT reset_traffic lost_in_reset=%0d framing=%0d", count(COUNT_LOST_RESET, 0),
             count(COUNT_FRAME_ERR, -1));
    drain();
  endtask

  task automatic test_reset_midcell();
    int ports_midcell;
    flo_model_set_gaps(0.3);
    flo_model_add_bernoulli(-1, load_or(0.8), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(300);
    // reset in the very next cycle, so the ports counted here are still in mid-cell
    do @(posedge clk); while (flo_model_midcell_ports() < (PORTS > 4 ? 4 : 1));
    ports_midcell = flo_model_midcell_ports();
    rst_request   = 1'b1;
    @(posedge clk);
    rst_request = 1'b0;
    @(posedge clk);
    flo_model_set_gaps(0.0);
    wait_cycles(100);
    check(count(COUNT_FRAME_ERR, -1) == ports_midcell, $sformatf(
          "%0d ports were in mid-cell, model counted %0d framing errors",
          ports_midcell,
          count(
              COUNT_FRAME_ERR, -1
          )
          ));
    expect_reg(REG_INT_RAW, 32'h7, 32'h2, "after a reset in mid-cell");
    expect_reg(REG_ERR_LOG, 32'h800F_0000, 32'h8002_0000, "after a reset in mid-cell");
    wait_cycles(cycles);
    $display("RESULT reset_midcell ports=%0d framing=%0d", ports_midcell, count(COUNT_FRAME_ERR, -1
             ));
    drain();
  endtask

  // an apb access whose setup phase and a cell offered in the first cycle after reset
  task automatic test_reset_first_cycle();
    for (int i = 0; i < 4; i++) begin
      logic [31:0] data;
      logic slverr;
      int port = rng.below(PORTS);
      flo_model_add_bernoulli(-1, load_or(0.5), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
      wait_cycles(100 + rng.below(50));
      @(posedge clk);
      rst_request = 1'b1;
      repeat (2 + i) @(posedge clk);
      rst_request = 1'b0;
      // the driver drops reset at the next negedge, which starts the first cycle after it
      flo_model_inject_special(port, rng.below(PORTS), 0, KIND_FORCED);
      if (i % 2 == 0) begin
        apb_access(1'b0, REG_ID, 32'h0, 4'h0, data, slverr);
        check(data === ID_VALUE && slverr === 1'b0, $sformatf(
              "ID read in the first cycle after reset gave 0x%08h", data));
      end else begin
        apb_access(1'b1, REG_INT_ENABLE, 32'h5, 4'hF, data, slverr);
        check(slverr === 1'b0, "write in the first cycle after reset answered pslverr");
        expect_reg(REG_INT_ENABLE, 32'hFF, 32'h5,
                   "INT_ENABLE written in the first cycle after reset");
      end
      wait_cycles(cycles);
      flo_model_stop();
      flo_model_clear_traffic();
      while (owed() != 0) @(posedge clk);
    end
    $display("RESULT reset_first_cycle resets=4");
    drain();
  endtask

  task automatic test_backpressure();
    flo_model_add_bernoulli(-1, load_or(0.7), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    tm.ready_random(50);
    wait_cycles(cycles / 2);
    tm.ready_stalls(200, 1000);
    wait_cycles(cycles / 2);
    $display("RESULT backpressure delivered=%0d", count(COUNT_DELIVERED_TOTAL, 0));
    drain();
  endtask

  // byte shares of backlogged classes 1 and up on one port, quanta 128, 256 and 512
  task automatic test_dwrr_shares();
    int port = rng.below(PORTS);
    int warm = 2000;
    longint bytes[CLASSES];
    longint total = 0;
    int quantum_total = 0;
    real worst = 0.0;
    for (int p = 1; p < CLASSES; p++) begin
      apb_write(REG_QUANTUM + 16'(4 * p), 32'(64 << p));
      quantum_total += 64 << p;
    end
    for (int p = 1; p < CLASSES; p++)
      for (int k = 0; k < 8; k++) flo_model_add_flow((p * 8 + k) % PORTS, port, p, 0.25, cycle, -1);
    set_window(cycle + warm, cycle + warm + cycles);
    wait_cycles(warm + cycles);
    for (int p = 1; p < CLASSES; p++) begin
      bytes[p] = count(COUNT_BYTES_PAIR, port * CLASSES + p);
      total += bytes[p];
    end
    for (int p = 1; p < CLASSES; p++) begin
      real share = real'(bytes[p]) / real'(total);
      real expected = real'(64 << p) / real'(quantum_total);
      real error = (share - expected) / expected;
      if (error < 0) error = -error;
      if (error > worst) worst = error;
      $display("RESULT dwrr_shares port=%0d class=%0d share=%.4f expected=%.4f", port, p, share,
               expected);
    end
    check(worst <= 0.05, $sformatf("a DWRR share is %.1f%% off its quantum's share", worst * 100),
          "dwrr_shares.share");
    check(count(COUNT_DELIVERED, 0) >= line_slots(cycles) * 99 / 100, $sformatf(
          "the backlogged port sent %0d cells in %0d slots",
          count(
              COUNT_DELIVERED, 0
          ),
          line_slots(
              cycles
          )
          ));
    drain();
  endtask

  task automatic test_random_start();
    flo_model_add_bernoulli(-1, load_or(0.5), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(cycles);
    $display("RESULT random_start delivered=%0d", count(COUNT_DELIVERED_TOTAL, 0));
    drain();
  endtask

  // multicast, fence and flush helpers

  function automatic longint all_ports();
    return PORTS >= 64 ? -64'sd1 : (64'sd1 << PORTS) - 1;
  endfunction

  function automatic longint random_members(int least);
    longint map;
    do map = ({32'(rng.next()), 32'(rng.next())} & all_ports()); while ($countones(map) < least);
    return map;
  endfunction

  task automatic group_set(int index, longint map, int command = GROUP_COMMIT);
    apb_write(REG_GROUP_INDEX, 32'(index));
    apb_write(REG_GROUP_MAP_LO, map[31:0]);
    if (PORTS > 32) apb_write(REG_GROUP_MAP_HI, map[63:32]);
    apb_write(REG_GROUP_CMD, 32'(command));
  endtask

  task automatic read_ports(input logic [15:0] low_addr, output logic [63:0] value);
    logic [31:0] data;
    value = '0;
    apb_read(low_addr, data);
    value[31:0] = data;
    if (PORTS > 32) begin
      apb_read(low_addr + 16'h4, data);
      value[63:32] = data;
    end
  endtask

  function automatic longint delivered_to(int port);
    longint total = 0;
    for (int p = 0; p < CLASSES; p++) total += count(COUNT_CELLS_OUT, port * CLASSES + p);
    return total;
  endfunction

  // unicast delivered over offered in the window, over the pairs of class only (or every class)
  // outside the skipped port and class
  function automatic real unicast_ratio(int skip_port, int skip_class = -1, int only = -1);
    longint offered = 0;
    longint sent = 0;
    for (int d = 0; d < PORTS; d++) begin
      for (int p = 0; p < CLASSES; p++) begin
        if (d == skip_port && (skip_class < 0 || p == skip_class)) continue;
        if (only >= 0 && p != only) continue;
        offered += count(COUNT_OFFERED_PAIR, d * CLASSES + p);
        sent += count(COUNT_DELIVERED_PAIR, d * CLASSES + p);
      end
    end
    return offered == 0 ? 1.0 : real'(sent) / real'(offered);
  endfunction

  function automatic real multicast_ratio(int skip_port, int cls);
    longint offered = 0;
    longint sent = 0;
    for (int d = 0; d < PORTS; d++) begin
      if (d == skip_port) continue;
      offered += count(COUNT_OFFERED_MC_PAIR, d * CLASSES + cls);
      sent += count(COUNT_DELIVERED_MC_PAIR, d * CLASSES + cls);
    end
    return offered == 0 ? 1.0 : real'(sent) / real'(offered);
  endfunction

  task automatic clear_int(int bit_index);
    apb_write(REG_INT_RAW, 32'h1 << bit_index);
  endtask

  task automatic expect_int(int bit_index, input string what);
    logic [31:0] raw;
    apb_read(REG_INT_RAW, raw);
    check(raw[bit_index] === 1'b1, $sformatf("%s: INT_RAW bit %0d not set", what, bit_index));
  endtask

  // polls FENCE_STATUS until the center module is fenced, returns the cycles it took
  task automatic wait_fenced(input int center, output int waited);
    logic [31:0] status;
    int start = cycle;
    do apb_read(REG_FENCE_STATUS, status); while (!status[center] && cycle - start < FENCE_TIMEOUT);
    waited = cycle - start;
    check(status[center] === 1'b1, $sformatf(
          "center module %0d not fenced %0d cycles after the request", center, FENCE_TIMEOUT));
  endtask

  task automatic expect_fence(int center, bit fenced, bit draining, input string what);
    logic [31:0] status;
    logic [31:0] busy;
    apb_read(REG_FENCE_STATUS, status);
    apb_read(REG_DRAINING, busy);
    check(status[center] === fenced && busy[center] === draining, $sformatf(
          "%s: center module %0d has FENCE_STATUS %b DRAINING %b, expected %b %b",
          what,
          center,
          status[center],
          busy[center],
          fenced,
          draining
          ));
  endtask

  // the model learns of a flush before the block and of its end after it, so it never counts a
  // legal discard as a loss
  task automatic flush_request(int port, bit on);
    logic [63:0] request = '0;
    request[port] = on;
    if (on) flo_model_flush(port, 1);
    apb_write(REG_FLUSH_REQ_LO, request[31:0]);
    if (PORTS > 32) apb_write(REG_FLUSH_REQ_HI, request[63:32]);
    if (!on) flo_model_flush(port, 0);
  endtask

  // cells owed to ports that are not flushed
  task automatic wait_delivered(input string what);
    int start = cycle;
    while (count(COUNT_PENDING, 0) != 0 && cycle - start < FLUSH_TIMEOUT) @(posedge clk);
    check(count(COUNT_PENDING, 0) == 0, $sformatf(
          "%s: %0d cells still owed %0d cycles after the traffic stopped",
          what,
          count(
              COUNT_PENDING, 0
          ),
          FLUSH_TIMEOUT
          ));
  endtask

  task automatic wait_flush_empty(int port, input string what);
    logic [63:0] empty;
    int start = cycle;
    do read_ports(REG_FLUSH_EMPTY_LO, empty); while (!empty[port] && cycle - start < FLUSH_TIMEOUT);
    check(empty[port] === 1'b1, $sformatf(
          "%s: FLUSH_EMPTY of port %0d still 0 after %0d cycles", what, port, FLUSH_TIMEOUT));
  endtask

  // every cell owed to a port under flush is discarded: the model seals them and checks the counters
  task automatic flush_settle(int port, input string what);
    flo_model_stop();
    wait_delivered(what);
    wait_flush_empty(port, what);
    wait_cycles(150);
    wait_flush_empty(port, what);
    flo_model_flush_seal(port);
    wait_cycles(4);
    for (int p = 0; p < CLASSES; p++)
      expect_counter(16'h1000 + 16'((port * 4 + p) * 32) + 16'h10, count(
                     COUNT_DROP_FLUSH, port * CLASSES + p), $sformatf(
                     "DROP_FLUSH of %0d.%0d (%s)", port, p, what));
  endtask

  task automatic test_multicast();
    int groups[4];
    longint maps[4];
    int port;
    int cls;
    longint copies;

    // header errors on an idle block
    clear_errors();
    port = rng.below(PORTS);
    cls  = rng.below(CLASSES);
    flo_model_inject_multicast(port, 5, cls);
    wait_cycles(60);
    expect_error(CODE_HEADER, port, cls, INT_HDR_ERR, "multicast to the uncommitted group 5");
    group_set(6, 0);
    port = rng.below(PORTS);
    flo_model_inject_multicast(port, 6, cls);
    wait_cycles(60);
    expect_error(CODE_HEADER, port, cls, INT_HDR_ERR,
                 "multicast to group 6 committed with no member");
    group_set(7, random_members(1));
    group_set(7, 0, GROUP_INVALIDATE);
    port = rng.below(PORTS);
    flo_model_inject_multicast(port, 7, cls);
    wait_cycles(60);
    expect_error(CODE_HEADER, port, cls, INT_HDR_ERR, "multicast to the invalidated group 7");
    group_set(8, random_members(1), 3);
    port = rng.below(PORTS);
    flo_model_inject_multicast(port, 8, cls);
    wait_cycles(60);
    expect_error(CODE_HEADER, port, cls, INT_HDR_ERR, "multicast to group 8 after GROUP_CMD 3");

    // four groups beside uniform unicast
    groups = '{0, GROUPS - 1, 9 + rng.below(GROUPS - 10), 1};
    maps   = '{all_ports(), random_members(2), 64'h1 << rng.below(PORTS), random_members(1)};
    foreach (groups[i]) group_set(groups[i], maps[i]);
    flo_model_add_bernoulli(-1, load_or(0.3), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    foreach (groups[i])
      for (int k = 0; k < 2; k++)
        flo_model_add_multicast(rng.below(PORTS), groups[i], rng.below(CLASSES), 0.05, cycle, -1);
    wait_cycles(cycles);
    drain_within(5000);
    copies = count(COUNT_MC_COPIES, 0);
    $display("RESULT multicast groups=%0d copies=%0d header_errors=%0d", $size(groups), copies,
             count(COUNT_HDR_ERR, -1));
    check(copies > 0, "no multicast copy was delivered");
    check(count(COUNT_HDR_ERR, -1) == 4, $sformatf(
          "model saw %0d header errors, 4 injected", count(COUNT_HDR_ERR, -1)));
  endtask

  // multicast to every port with one member paused in one class
  task automatic test_multicast_pause();
    int  port = rng.below(PORTS);
    int  paused = CLASSES - 1;
    int  other = 0;
    int  group = 1 + rng.below(GROUPS - 1);
    int  warm = 600;
    real other_members;
    real same_members;
    real same_unicast;
    real other_unicast;
    group_set(group, all_ports());
    for (int i = 0; i < 2; i++) begin
      flo_model_add_multicast(rng.below(PORTS), group, paused, 0.1, cycle, -1);
      flo_model_add_multicast(rng.below(PORTS), group, other, 0.15, cycle, -1);
    end
    flo_model_add_bernoulli(-1, load_or(0.2), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    tm.add_pause(port, paused, cycle + warm, cycle + warm + cycles);
    set_window(cycle + warm + 600, cycle + warm + cycles);
    wait_cycles(warm + cycles);
    for (int d = 0; d < PORTS; d++)
      $display(
          "multicast_pause: port %0d got %0d of %0d class-%0d and %0d of %0d class-%0d copies",
          d,
          count(
              COUNT_DELIVERED_MC_PAIR, d * CLASSES + other
          ),
          count(
              COUNT_OFFERED_MC_PAIR, d * CLASSES + other
          ),
          other,
          count(
              COUNT_DELIVERED_MC_PAIR, d * CLASSES + paused
          ),
          count(
              COUNT_OFFERED_MC_PAIR, d * CLASSES + paused
          ),
          paused
      );
    other_members = multicast_ratio(-1, other);
    same_members  = multicast_ratio(port, paused);
    other_unicast = unicast_ratio(port, paused, other);
    same_unicast  = unicast_ratio(port, paused, paused);
    $display(
        "RESULT multicast_pause port=%0d class=%0d multicast_other_class=%.4f unicast_other_class=%.4f unicast_same_class=%.4f limit=0.97",
        port, paused, other_members, other_unicast, same_unicast);
    $display("RESULT multicast_pause multicast_same_class_other_members=%.4f (not gated)",
             same_members);
    check(other_members >= 0.97, $sformatf(
          "multicast of class %0d reached its members at %.4f of offered while port %0d paused class %0d",
          other,
          other_members,
          port,
          paused
          ));
    check(other_unicast >= 0.97 && same_unicast >= 0.97, $sformatf(
          "unicast to other pairs got %.4f (class %0d) and %.4f (class %0d) of offered while port %0d paused class %0d",
          other_unicast,
          other,
          same_unicast,
          paused,
          port,
          paused
          ));
    drain_within(5000);
  endtask

  // commits and invalidations of a group while its cells arrive on every port
  task automatic test_multicast_commit();
    int group = rng.below(GROUPS);
    int commits = 0;
    int stop;
    group_set(group, random_members(1));
    flo_model_set_gaps(0.2);
    for (int g = 0; g < PORTS; g++)
      flo_model_add_multicast(g, group, rng.below(CLASSES), 1.5 / PORTS, cycle, -1);
    flo_model_add_bernoulli(-1, load_or(0.1), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    stop = cycle + cycles;
    while (cycle < stop) begin
      wait_cycles(10 + rng.below(40));
      if (commits % 6 == 5) group_set(group, 0, GROUP_INVALIDATE);
      else group_set(group, random_members(1));
      commits++;
    end
    flo_model_set_gaps(0.0);
    drain_within(5000);
    $display("RESULT multicast_commit commits=%0d copies=%0d header_errors=%0d", commits, count(
             COUNT_MC_COPIES, 0), count(COUNT_HDR_ERR, -1));
  endtask

  // fence one center module under load, measure the rest, return it to service
  task automatic test_fence();
    int center = rng.below(CENTERS);
    real capacity = real'(CENTERS - 1) / real'(MOD_PORTS);
    real load;
    real ratio;
    real rate;
    int waited;
    logic [31:0] status;
    if (capacity > 1.0) capacity = 1.0;
    load = 0.9 * capacity;
    flo_model_add_bernoulli(-1, load, 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    wait_cycles(500);
    clear_int(INT_FENCE_DONE);
    apb_write(REG_FENCE_REQ, 32'h1 << center);
    expect_fence(center, 1'b0, 1'b1, "right after the request");
    wait_fenced(center, waited);
    expect_int(INT_FENCE_DONE, "fence");
    expect_fence(center, 1'b1, 1'b0, "once fenced");

    // the other center modules carry the load
    set_window(cycle + 100, cycle + 100 + cycles);
    for (int t = 0; t < 8; t++) begin
      wait_cycles((100 + cycles) / 8);
      apb_read(REG_FENCE_STATUS, status);
      check(status == (32'h1 << center), $sformatf(
            "FENCE_STATUS reads 0x%0h while only center module %0d is fenced", status, center));
    end
    ratio = real'(count(COUNT_DELIVERED, 0)) / real'(count(COUNT_OFFERED, 0));
    rate  = real'(count(COUNT_DELIVERED, 0)) / real'(line_slots(cycles) * PORTS);
    $display(
        "RESULT fence_throughput center=%0d drain_cycles=%0d capacity=%.3f load=%.3f rate=%.4f ratio=%.4f limit=0.97",
        center, waited, capacity, load, rate, ratio);
    check(ratio >= 0.97, $sformatf(
          "with center module %0d fenced, %.4f of a %.3f load was delivered", center, ratio, load));

    // back in service: a load the other modules could not carry
    apb_write(REG_FENCE_REQ, 32'h0);
    expect_fence(center, 1'b0, 1'b0, "after the request was cleared");
    flo_model_clear_traffic();
    flo_model_add_bernoulli(-1, 0.9, 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    set_window(cycle + 300, cycle + 300 + cycles);
    wait_cycles(300 + cycles);
    ratio = real'(count(COUNT_DELIVERED, 0)) / real'(count(COUNT_OFFERED, 0));
    $display("RESULT fence_return load=0.90 ratio=%.4f limit=0.93 (gated when capacity < 0.85)",
             ratio);
    if (capacity < 0.85)
      check(ratio >= 0.93, $sformatf(
            "after center module %0d returned, %.4f of a 0.9 load was delivered", center, ratio));
    drain_within(5000);
  endtask

  // a paused class keeps cells in the fabric, and a module holding some stays draining until the
  // pause ends. A module found fenced during the pause is taken to hold none, and the next is tried.
  task automatic test_fence_pause();
    int port = rng.below(PORTS);
    int cls = CLASSES - 1;
    int first = rng.below(CENTERS);
    int center = -1;
    int waited;
    logic [31:0] status;
    for (int g = 0; g < PORTS; g += 2) flo_model_add_flow(g, port, cls, 0.5, cycle, cycle + 400);
    flo_model_add_bernoulli(-1, load_or(0.2), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    tm.add_pause(port, cls, cycle, cycle + 100000);
    wait_cycles(400);
    $display("fence_pause: %0d cells owed to port %0d class %0d", count(
             COUNT_OWED_PAIR, port * CLASSES + cls), port, cls);
    for (int k = 0; k < CENTERS && center < 0; k++) begin
      int candidate = (first + k) % CENTERS;
      bit held = 1'b1;
      clear_int(INT_FENCE_DONE);
      apb_write(REG_FENCE_REQ, 32'h1 << candidate);
      for (int t = 0; t < 6 && held; t++) begin
        wait_cycles(80);
        apb_read(REG_FENCE_STATUS, status);
        held = !status[candidate];
      end
      if (held) begin
        center = candidate;
        expect_fence(center, 1'b0, 1'b1, $sformatf(
                     "480 cycles into the fence, port %0d class %0d paused", port, cls));
      end else begin
        $display("fence_pause: center module %0d fenced during the pause, so it held no cell",
                 candidate);
        apb_write(REG_FENCE_REQ, 32'h0);
      end
    end
    check(center >= 0, $sformatf(
          "every center module fenced while %0d cells were held for port %0d class %0d",
          count(
              COUNT_OWED_PAIR, port * CLASSES + cls
          ),
          port,
          cls
          ));
    tm.clear_pause();
    if (center >= 0) begin
      wait_fenced(center, waited);
      expect_int(INT_FENCE_DONE, "fence after the pause");
      $display("RESULT fence_pause center=%0d port=%0d class=%0d fenced_after_pause=%0d", center,
               port, cls, waited);
    end
    wait_cycles(cycles);
    apb_write(REG_FENCE_REQ, 32'h0);
    drain_within(5000);
  endtask

  // fence requests swept over the cycles after a burst, then cleared and requested again at once
  task automatic test_fence_protocol();
    int sweep = 24;
    int longest = 0;
    int waited;
    logic [31:0] status;
    for (int offset = 0; offset < sweep; offset++) begin
      int center = offset % CENTERS;
      clear_int(INT_FENCE_DONE);
      for (int g = 0; g < PORTS; g++) flo_model_inject(g, rng.below(PORTS), rng.below(CLASSES));
      wait_cycles(offset);
      apb_write(REG_FENCE_REQ, 32'h1 << center);
      wait_fenced(center, waited);
      if (waited > longest) longest = waited;
      expect_int(INT_FENCE_DONE, $sformatf("fence %0d cycles after a burst", offset));
      apb_write(REG_FENCE_REQ, 32'h0);
      while (owed() != 0) @(posedge clk);
    end

    flo_model_add_bernoulli(-1, load_or(0.5), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    for (int i = 0; i < 8; i++) begin
      int center = rng.below(CENTERS);
      int second = (center + 1 + rng.below(CENTERS - 1)) % CENTERS;
      apb_write(REG_FENCE_REQ, 32'h1 << center);
      wait_cycles(rng.below(4));
      apb_write(REG_FENCE_REQ, 32'h0);
      wait_cycles(rng.below(4));
      apb_write(REG_FENCE_REQ, 32'h1 << center);
      expect_fence(center, 1'b0, 1'b1, "requested again after a clear");
      wait_fenced(center, waited);
      if (waited > longest) longest = waited;
      if (CENTERS > 2) begin
        apb_write(REG_FENCE_REQ, (32'h1 << center) | (32'h1 << second));
        apb_read(REG_FENCE_STATUS, status);
        check(status[center] === 1'b1, $sformatf(
              "center module %0d left FENCE_STATUS when %0d was requested", center, second));
        wait_fenced(second, waited);
        if (waited > longest) longest = waited;
      end
      apb_write(REG_FENCE_REQ, 32'h0);
      wait_cycles(20 + rng.below(40));
    end
    $display("RESULT fence_protocol sweep=%0d longest_drain=%0d", sweep, longest);
    drain_within(5000);
  endtask

  task automatic test_flush();
    int port = rng.below(PORTS);
    int idle = (port + 1 + rng.below(PORTS - 1)) % PORTS;
    longint sent_before;
    logic [63:0] empty;
    real others;

    // a flush of an empty port is done at once
    clear_int(INT_FLUSH_DONE);
    flush_request(idle, 1);
    expect_int(INT_FLUSH_DONE, "flush of an empty port");
    flush_request(idle, 0);

    flo_model_add_bernoulli(-1, load_or(0.3), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    for (int i = 0; i < 3; i++)
      flo_model_add_flow((port + 1 + i) % PORTS, port, rng.below(CLASSES), 0.5, cycle, -1);
    wait_cycles(250);
    clear_int(INT_FLUSH_DONE);
    flush_request(port, 1);
    wait_cycles(50);
    sent_before = delivered_to(port);
    set_window(cycle, cycle + cycles);
    wait_cycles(cycles);
    check(delivered_to(port) == sent_before, $sformatf(
          "%0d cells reached port %0d later than 50 cycles into its flush",
          delivered_to(
              port
          ) - sent_before,
          port
          ));
    others = unicast_ratio(port);
    flush_settle(port, "flush under load");
    expect_int(INT_FLUSH_DONE, "flush under load");
    $display("RESULT flush port=%0d discarded=%0d other_ports=%.4f limit=0.95", port, count(
             COUNT_FLUSHED, 0), others);
    check(others >= 0.95, $sformatf("the ports beside the flushed one got %.4f of offered", others
          ));
    check(count(COUNT_FLUSHED, 0) > 0, "the flush discarded no cell");

    // in service again
    flush_request(port, 0);
    read_ports(REG_FLUSH_EMPTY_LO, empty);
    check(empty[port] === 1'b1,
          "FLUSH_EMPTY dropped after the flush was cleared with nothing sent");
    sent_before = delivered_to(port);
    for (int i = 0; i < 3; i++)
      flo_model_add_flow((port + 1 + i) % PORTS, port, rng.below(CLASSES), 0.2, cycle, cycle + 400);
    wait_cycles(500);
    check(delivered_to(port) > sent_before, $sformatf("port %0d sent nothing after its flush", port
          ));
    drain_within(5000);
  endtask

  // flush wins over pause
  task automatic test_flush_pause();
    int port = rng.below(PORTS);
    int cls = CLASSES - 1;
    longint sent_before;
    flo_model_add_bernoulli(-1, load_or(0.2), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    for (int i = 0; i < 2; i++)
      flo_model_add_flow((port + 1 + i) % PORTS, port, cls, 0.5, cycle, -1);
    flo_model_add_flow((port + 3) % PORTS, port, 0, 0.3, cycle, -1);
    tm.add_pause(port, cls, cycle, cycle + 100000);
    wait_cycles(300);
    clear_int(INT_FLUSH_DONE);
    flush_request(port, 1);
    wait_cycles(200);
    flush_settle(port, "flush of a paused port");
    expect_int(INT_FLUSH_DONE, "flush of a paused port");
    $display("RESULT flush_pause port=%0d class=%0d discarded=%0d", port, cls, count(COUNT_FLUSHED,
                                                                                     0));
    check(count(COUNT_FLUSHED, 0) > 0, "the flush discarded no cell of the paused port");

    // the pause holds again once the flush is cleared
    flush_request(port, 0);
    sent_before = count(COUNT_CELLS_OUT, port * CLASSES + cls);
    flo_model_add_flow((port + 1) % PORTS, port, cls, 0.3, cycle, cycle + 200);
    flo_model_add_flow((port + 3) % PORTS, port, 0, 0.3, cycle, cycle + 200);
    wait_cycles(cycles);
    check(count(COUNT_CELLS_OUT, port * CLASSES + cls) - sent_before <= PAUSE_SLACK, $sformatf(
          "%0d cells of the paused class left port %0d after the flush was cleared",
          count(
              COUNT_CELLS_OUT, port * CLASSES + cls
          ) - sent_before,
          port
          ));
    drain_within(5000);
  endtask

  // a flush while m_axis_tready is low: the cell under way finishes, nothing else leaves
  task automatic test_flush_hold();
    int port = rng.below(PORTS);
    int first = 0;
    longint sent_before;
    void'($value$plusargs("variant=%d", first));
    for (int variant = first; variant < 2; variant++) begin
      logic [63:0] empty;
      int start;
      flo_model_add_bernoulli(-1, load_or(0.2), 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
      for (int i = 0; i < 2; i++)
      flo_model_add_flow((port + 1 + i) % PORTS, port, rng.below(CLASSES), 0.5, cycle, -1);
      wait_cycles(200);
      start = cycle;
      if (variant == 0) begin
        // hold the second beat: tready drops right after a first beat is taken
        do
        @(posedge clk);
        while (!(m_axis_tvalid[port] && m_axis_tready[port] && !m_axis_tlast[port]) &&
               cycle - start < FLUSH_TIMEOUT);
        tm.hold[port] = 1'b1;
      end else begin
        // hold the first beat: tready drops between two cells, before the next is offered
        do
        @(posedge clk);
        while (m_axis_tvalid[port] && !m_axis_tlast[port] && cycle - start < FLUSH_TIMEOUT);
        tm.hold[port] = 1'b1;
        do
        @(posedge clk);
        while (!(m_axis_tvalid[port] && !m_axis_tlast[port]) && cycle - start < FLUSH_TIMEOUT);
      end
      if (cycle - start >= FLUSH_TIMEOUT) begin
        check(0, $sformatf(
              "port %0d offered no cell for %0d cycles in variant %0d", port, FLUSH_TIMEOUT, variant
              ));
        tm.hold[port] = 1'b0;
        break;
      end
      clear_int(INT_FLUSH_DONE);
      flush_request(port, 1);
      wait_cycles(200);
      check(m_axis_tvalid[port] === 1'b1 && m_axis_tlast[port] === (variant == 0), $sformatf(
            "port %0d dropped the %s beat held by tready", port, variant == 0 ? "second" : "first"
            ));
      flo_model_stop();
      wait_delivered("flush with tready low");
      wait_cycles(150);
      read_ports(REG_FLUSH_EMPTY_LO, empty);
      $display("flush_hold: FLUSH_EMPTY of port %0d is %b with a %s beat held (not gated)", port,
               empty[port], variant == 0 ? "second" : "first");
      sent_before   = delivered_to(port);
      tm.hold[port] = 1'b0;
      wait_cycles(100);
      check(delivered_to(port) == sent_before + 1, $sformatf(
            "%0d cells left port %0d after tready returned under flush, 1 expected",
            delivered_to(
                port
            ) - sent_before,
            port
            ));
      flush_settle(port, $sformatf("flush with tready low, variant %0d", variant));
      expect_int(INT_FLUSH_DONE, "flush with tready low");
      flush_request(port, 0);
    end
    $display("RESULT flush_hold port=%0d discarded=%0d", port, count(COUNT_FLUSHED, 0));
    sent_before = delivered_to(port);
    flo_model_add_flow((port + 1) % PORTS, port, 0, 0.3, cycle, cycle + 200);
    wait_cycles(cycles);
    check(delivered_to(port) > sent_before, $sformatf("port %0d sent nothing after its flush", port
          ));
    drain_within(5000);
  endtask

  task automatic test_regs();
    logic [31:0] data;
    logic slverr;
    expect_reg(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID");
    expect_reg(REG_VERSION, 32'hFFFF_FFFF, VERSION_VALUE, "VERSION");
    expect_reg(REG_CONFIG, 32'hFFFF_FFFF, {8'(CLASSES), 8'(MODULES), 8'(CENTERS), 8'(MOD_PORTS)},
               "CONFIG");
    expect_reg(REG_GROUP_COUNT, 32'hFFFF_FFFF, GROUPS, "GROUP_COUNT");
    expect_reg(REG_IM_LOC_CAP, 32'hFFFF_FFFF, IM_LOC_CAP_RESET, "IM_LOC_CAP");
    expect_reg(REG_CM_LOC_CAP, 32'hFFFF_FFFF, CM_LOC_CAP_RESET, "CM_LOC_CAP");
    expect_reg(REG_OM_LOC_CAP, 32'hFFFF_FFFF, OM_LOC_CAP_RESET, "OM_LOC_CAP");
    for (int p = 0; p < CLASSES; p++) begin
      expect_reg(REG_IM_CLASS_CAP + 16'(4 * p), 32'hFFFF_FFFF, IM_CLASS_SHARE, "IM_CLASS_CAP");
      expect_reg(REG_QUANTUM + 16'(4 * p), 32'hFFFF_FFFF, p == 0 ? 0 : QUANTUM_RESET, "QUANTUM");
    end
    expect_reg(REG_CTRL, 32'hFFFF_FFFF, 32'h0, "CTRL");
    expect_reg(REG_INT_RAW, 32'hFFFF_FFFF, 32'h0, "INT_RAW");
    expect_reg(REG_INT_STATUS, 32'hFFFF_FFFF, 32'h0, "INT_STATUS");
    expect_reg(REG_FLUSH_EMPTY_LO, PORTS >= 32 ? 32'hFFFF_FFFF : (32'h1 << PORTS) - 1,
               32'hFFFF_FFFF, "FLUSH_EMPTY_LO");
    expect_reg(REG_FENCE_REQ, 32'hFFFF_FFFF, 32'h0, "FENCE_REQ");
    expect_reg(REG_MOVE_COUNT, 32'hFFFF_FFFF, 32'h0, "MOVE_COUNT");

    // byte strobes and read-only writes
    apb_access(1'b1, REG_INT_ENABLE, 32'hFFFF_FFA5, 4'h1, data, slverr);
    expect_reg(REG_INT_ENABLE, 32'hFF, 32'hA5, "INT_ENABLE after a one-lane write");
    apb_access(1'b1, REG_QUANTUM, 32'h123, 4'hF, data, slverr);
    expect_reg(REG_QUANTUM, 32'hFFFF_FFFF, 32'h0, "QUANTUM[0] after a write");
    apb_access(1'b1, REG_ID, 32'h0, 4'hF, data, slverr);
    check(slverr === 1'b0, "write to the read-only ID answered pslverr");
    expect_reg(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID after a write");
    apb_access(1'b1, REG_MOVE_COUNT, 32'h1234_5678, 4'hF, data, slverr);
    check(slverr === 1'b0, "write to the read-only MOVE_COUNT answered pslverr");
    expect_reg(REG_MOVE_COUNT, 32'hFFFF_FFFF, 32'h0, "MOVE_COUNT after a write");

    // unmapped addresses
    apb_access(1'b0, 16'h0FF0, 32'h0, 4'h0, data, slverr);
    check(slverr === 1'b1 && data === 32'h0, "unmapped read 0x0FF0 did not answer pslverr with 0");
    if (CLASSES < 4) begin
      apb_access(1'b0, REG_QUANTUM + 16'h000C, 32'h0, 4'h0, data, slverr);
      check(slverr === 1'b1, "QUANTUM[3] with fewer than four classes did not answer pslverr");
    end
    apb_access(1'b1, 16'h0FF0, 32'hFFFF_FFFF, 4'hF, data, slverr);
    check(slverr === 1'b1, "unmapped write 0x0FF0 did not answer pslverr");
    $display("RESULT regs checked");
  endtask

  // full-size acceptance

  // one run of a pause comparison: reset, the same arrivals, pauses only in the second run, where
  // the marked flow offers only scale of its cells and holds those of the last hold cycles to the
  // window end
  task automatic pause_run(int run, int pairs, int pause_ports[8], int pause_classes[8], int warm,
                           input int sources[$], input int targets[$], input int classes[$],
                           input real loads[$], input bit paced[$], input int marked = -1,
                           input real scale = 1.0, input int hold = 0);
    int start;
    int stop;
    apply_reset(4);
    flo_model_restart(seed);
    start = cycle + 1;
    stop = start + warm + cycles;
    foreach (sources[i]) begin
      if (paced[i])
        flo_model_add_paced(sources[i], targets[i], classes[i], loads[i], start, stop);
      else
        flo_model_add_flow(sources[i], targets[i], classes[i], loads[i], start, stop);
      if (run == 1 && i == marked) flo_model_mark_last(scale, stop - hold, stop);
    end
    set_window(start + warm, start + warm + cycles);
    if (run == 1)
      for (int i = 0; i < pairs; i++)
        tm.add_pause(pause_ports[i], pause_classes[i], start + warm, start + warm + cycles);
    wait_cycles(warm + cycles + 2);
    $display("pause_flows: run %0d delivered %.4f of offered, %0d cells owed at the window end",
             run, real'(count(COUNT_DELIVERED, 0)) / real'(count(COUNT_OFFERED, 0)), owed());
    print_shares();
    if (run == 1) begin
      string closed = "";
      for (int i = 0; i < PAIRS; i++)
      if (avail_pool[i] === 1'b0)
        closed = {closed, $sformatf(" %0d.%0d", i / CLASSES, i % CLASSES)};
      $display("pause_flows: pool shares closed at the end of the pause (input.class):%s", closed);
    end
    if (run == 0) flo_model_save_flow_baseline();
    drain();
  endtask

  // eight paused pairs, every other flow compared flow by flow with the run without pause
  task automatic test_pause_flows();
    int warm = 2000;
    int pairs = 8;
    int pause_ports[8];
    int pause_classes[8];
    int sources[$];
    int targets[$];
    int classes[$];
    real loads[$];
    bit paced[$];
    int count_change;
    int rate_change;
    int gated;
    int marked = -1;
    int slow = 0;
    int hold = 0;
    bit hard = $test$plusargs("hard");
    bit gate_count = $test$plusargs("gate_count");
    string placement = hard ? "hard" : "random";

    if (!hard) begin
      // four flows of 0.15 per input, at offsets that give every output 0.6 as well
      for (int g = 0; g < PORTS; g++)
      for (int k = 0; k < 4; k++) begin
        sources.push_back(g);
        targets.push_back((g + 1 + k * PORTS / 4) % PORTS);
        classes.push_back(k % CLASSES);
        loads.push_back(0.15);
        paced.push_back(1'b0);
      end
      if (pairs > PORTS * CLASSES / 2) pairs = PORTS * CLASSES / 2;
      for (int i = 0; i < pairs; i++) begin
        bit repeated;
        do begin
          int flow = rng.below(sources.size());
          pause_ports[i] = targets[flow];
          pause_classes[i] = classes[flow];
          repeated = 0;
          for (int j = 0; j < i; j++)
          if (pause_ports[j] == pause_ports[i] && pause_classes[j] == pause_classes[i])
            repeated = 1;
        end while (repeated);
      end
    end else begin
      // one class paused on the ports of one output module, fed by the inputs of one input
      // module, which also send flows of that class to the next ports
      int cls = CLASSES - 1;
      int first = rng.below(MODULES) * MOD_PORTS;
      int feeder = rng.below(MODULES) * MOD_PORTS;
      if (pairs > PORTS / 2) pairs = PORTS / 2;
      for (int i = 0; i < pairs; i++) begin
        pause_ports[i]   = (first + i) % PORTS;
        pause_classes[i] = cls;
      end
      for (int a = 0; a < MOD_PORTS; a++) begin
        int src = feeder + a;
        for (int i = 0; i < pairs; i++) begin
          sources.push_back(src);
          targets.push_back(pause_ports[i]);
          classes.push_back(cls);
          loads.push_back(0.01);
          paced.push_back(1'b0);
        end
        sources.push_back(src);
        targets.push_back((first + pairs + a % (PORTS - pairs)) % PORTS);
        classes.push_back(cls);
        loads.push_back(0.98 - 0.01 * pairs);
        paced.push_back(1'b1);
      end
    end
    for (int i = 0; i < pairs; i++)
      $display("pause_flows: pair %0d is port %0d class %0d", i, pause_ports[i], pause_classes[i]);

    // measurement check: in the paused run only, the first flow to no paused pair offers slow
    // percent fewer cells, or holds its cells of the last hold cycles to the window end
    void'($value$plusargs("slow_flow=%d", slow));
    void'($value$plusargs("late_flow=%d", hold));
    if (slow > 0 || hold > 0) begin
      foreach (sources[i]) begin
        bit reaches_pause = 0;
        for (int j = 0; j < pairs; j++)
        if (targets[i] == pause_ports[j] && classes[i] == pause_classes[j]) reaches_pause = 1;
        if (!reaches_pause && marked < 0) marked = i;
      end
      $display("pause_flows: flow src %0d dst %0d class %0d offers %0d%% fewer cells and holds its last %0d cycles",
               sources[marked], targets[marked], classes[marked], slow, hold);
    end

    for (int run = 0; run < 2; run++)
      pause_run(run, pairs, pause_ports, pause_classes, warm, sources, targets, classes, loads,
                paced, marked, 1.0 - slow / 100.0, hold);
    count_change = flo_model_flow_change(100);
    rate_change = flo_model_flow_rate_change(100);
    gated = gate_count ? count_change : rate_change;
    $display(
        "RESULT pause_flows placement=%s pairs=%0d max_change_count=%.3f%% max_change_rate=%.3f%% gate=%s limit=1%%",
        placement, pairs, real'(count_change) / 1e4, real'(rate_change) / 1e4,
        gate_count ? "count" : "rate");
    check(count_change >= 0 && rate_change >= 0 && gated < 10000, $sformatf(
          "with %0d pairs paused (%s placement) an unpaused flow changed its %s by %.3f%%",
          pairs,
          placement,
          gate_count ? "delivered count" : "delivery rate",
          real'(gated) / 1e4
          ), gate_count ? "pause_flows.max_change_count" : "pause_flows.max_change_rate");
  endtask

  // multicast to every port, one member paused in one class for the whole window
  task automatic test_multicast_member_pause();
    int  port = rng.below(PORTS);
    int  paused = CLASSES - 1;
    int  group = 1 + rng.below(GROUPS - 1);
    int  warm = 600;
    real worst_port = 2.0;
    real members;
    real others;
    group_set(group, all_ports());
    for (int p = 0; p < CLASSES; p++)
      for (int i = 0; i < 2; i++)
        flo_model_add_multicast(rng.below(PORTS), group, p, 0.06, cycle, -1);
    for (int p = 0; p < CLASSES; p++)
      flo_model_add_flow((port + 1 + p) % PORTS, port, p, 0.05, cycle, -1);
    flo_model_add_bernoulli(-1, 0.15, 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
    tm.add_pause(port, paused, cycle + warm, cycle + warm + cycles);
    set_window(cycle + 2 * warm, cycle + warm + cycles);
    wait_cycles(warm + cycles);

    // the paused port: every other class, multicast and unicast
    for (int p = 0; p < CLASSES; p++) begin
      int pair = port * CLASSES + p;
      real multicast = real'(count(
          COUNT_DELIVERED_MC_PAIR, pair
      )) / real'(count(
          COUNT_OFFERED_MC_PAIR, pair
      ));
      real unicast = real'(count(
          COUNT_DELIVERED_PAIR, pair
      )) / real'(count(
          COUNT_OFFERED_PAIR, pair
      ));
      $display("RESULT multicast_member_pause port=%0d class=%0d%s multicast=%.4f unicast=%.4f",
               port, p, p == paused ? " (paused, not gated)" : "", multicast, unicast);
      if (p != paused) begin
        if (multicast < worst_port) worst_port = multicast;
        if (unicast < worst_port) worst_port = unicast;
      end
    end
    members = 2.0;
    for (int p = 0; p < CLASSES; p++)
      if (p != paused && multicast_ratio(port, p) < members) members = multicast_ratio(port, p);
    others = unicast_ratio(port, paused);
    $display(
        "RESULT multicast_member_pause paused_port_other_classes=%.4f other_members=%.4f unicast_other_pairs=%.4f limit=0.97",
        worst_port, members, others);
    $display("RESULT multicast_member_pause paused_class_other_members=%.4f (not gated, may stall)",
             multicast_ratio(port, paused));
    check(worst_port >= 0.97, $sformatf(
          "port %0d with class %0d paused got %.4f of its other classes' offered cells",
          port,
          paused,
          worst_port
          ));
    check(members >= 0.97, $sformatf(
          "multicast of unpaused classes reached the other members at %.4f", members));
    check(others >= 0.97, $sformatf("unicast to unpaused pairs got %.4f of offered", others));

    // after the pause every copy arrives once
    wait_cycles(500);
    drain_within(5000);
    $display("RESULT multicast_member_pause copies=%0d", count(COUNT_MC_COPIES, 0));
  endtask

  // Every port saturated in two runs of one seed from reset, a center module fenced in the
  // second. The rates compare over the same cycles, 1,000 cycles after the request onwards. A
  // window of 1,000 cycles offers too few cells to hold the fabric's fill within 0.2%, so the
  // unfenced run is judged steady over a longer span from the request (+steady).
  task automatic test_fence_line_rate();
    int center = rng.below(CENTERS);
    int warm = warm_or(2000);
    int steady = 6000;
    int first = 4;
    int last = first + cycles / 500;
    int steps = last > 8 ? last : 8;
    longint marks[];
    real rates[2];
    real ratio;
    real least = real'(CENTERS - 1) / real'(CENTERS);
    int waited = 0;
    void'($value$plusargs("steady=%d", steady));
    if (warm < 1000) warm = 1000;
    if (steady < 1000 + cycles) steady = 1000 + cycles;
    marks = new[steps + 1];
    for (int run = 0; run < 2; run++) begin
      int start;
      int request;
      apply_reset(4);
      flo_model_restart(seed);
      start = cycle + 1;
      request = start + warm;
      flo_model_add_bernoulli(-1, 1.0, 0.0, 0, CLASSES - 1, 1.0, start, -1);
      if (run == 0) set_window(request, request + steady);
      else set_window(request + 1000, request + 1000 + cycles);
      wait_cycles(warm - 1000);
      fork
        for (int k = 0; k <= steps; k++) begin
          marks[k] = count(COUNT_DELIVERED_TOTAL, 0);
          if (k < steps) wait_cycles(500);
        end
        begin
          wait_cycles(1000);
          if (run == 1) begin
            apb_write(REG_FENCE_REQ, 32'h1 << center);
            wait_fenced(center, waited);
          end
        end
      join
      if (cycle < window_high) wait_cycles(window_high - cycle);
      for (int k = 0; k < steps; k++)
        $display("fence_line_rate: run %0d cycles %0d to %0d from the request, rate %.4f", run,
                 500 * k - 1000, 500 * k - 500,
                 real'(marks[k+1] - marks[k]) / real'(line_slots(500) * PORTS));
      rates[run] = real'(marks[last] - marks[first]) / real'(line_slots(cycles) * PORTS);
      report_steady($sformatf("fence_line_rate run %0d", run), run == 0);
      if (run == 0) begin
        drain();
      end else begin
        apb_write(REG_FENCE_REQ, 32'h0);
        wait_cycles(500);
        drain_within(5000);
      end
    end
    ratio = rates[1] / rates[0];
    $display(
        "RESULT fence_line_rate center=%0d drain_cycles=%0d rate_fenced=%.4f rate_unfenced=%.4f ratio=%.4f limit=%.4f",
        center, waited, rates[1], rates[0], ratio, least);
    check(ratio >= least, $sformatf(
          "with center module %0d fenced, %.4f of line rate delivered 1,000 to %0d cycles after the request, %.4f of the %.4f without the fence",
          center, rates[1], 1000 + cycles, ratio, rates[0]), "fence_line_rate.ratio");
  endtask

  // a line-rate flow while each center module is fenced in turn, so one fence takes its module
  task automatic test_fence_flow();
    int src = rng.below(PORTS);
    int dst = rng.below(PORTS);
    int cls = rng.below(CLASSES);
    int pair = dst * CLASSES + cls;
    int longest = 0;
    int longest_center = 0;
    longint sent;
    int start;
    flo_model_add_flow(src, dst, cls, 1.0, cycle, -1);
    wait_cycles(500);
    start = cycle;
    sent  = count(COUNT_CELLS_OUT, pair);
    for (int k = 0; k < CENTERS; k++) begin
      int waited;
      longint earlier;
      apb_write(REG_FENCE_REQ, 32'h1 << k);
      wait_fenced(k, waited);
      if (waited > longest) begin
        longest = waited;
        longest_center = k;
      end
      earlier = count(COUNT_CELLS_OUT, pair);
      wait_cycles(300);
      check(count(COUNT_CELLS_OUT, pair) > earlier, $sformatf(
            "flow %0d to %0d class %0d stopped while center module %0d was fenced", src, dst, cls, k
            ));
      apb_write(REG_FENCE_REQ, 32'h0);
      wait_cycles(100);
    end
    $display(
        "RESULT fence_flow src=%0d dst=%0d class=%0d rate=%.4f longest_drain=%0d center=%0d (rate not gated)",
        src, dst, cls, real'(count(COUNT_CELLS_OUT, pair) - sent) / real'(line_slots(cycle - start
        )), longest, longest_center);
    drain_within(5000);
  endtask

  // reset under line-rate traffic, then a beat on every input and an apb access in the first
  // cycle after it
  task automatic test_reset_all_ports();
    logic [31:0] raw;
    for (int i = 0; i < 2; i++) begin
      logic [31:0] data;
      logic slverr;
      logic [PORTS-1:0] first_valid;
      logic [PORTS-1:0] first_ready;
      logic first_setup;
      flo_model_add_bernoulli(-1, 1.0, 0.0, 0, CLASSES - 1, 1.0, cycle, -1);
      wait_cycles(cycles / 2 + rng.below(16));
      @(posedge clk);
      rst_request = 1'b1;
      repeat (1 + rng.below(4)) @(posedge clk);
      rst_request = 1'b0;
      // the driver drops reset at the next negedge, which starts the first cycle after it
      for (int g = 0; g < PORTS; g++)
      flo_model_inject_special(g, rng.below(PORTS), rng.below(CLASSES), KIND_FORCED);
      fork
        begin
          @(posedge clk);
          first_valid = s_axis_tvalid;
          first_ready = s_axis_tready;
          first_setup = s_apb_psel && !s_apb_penable;
        end
        if (i == 0) apb_access(1'b0, REG_ID, 32'h0, 4'h0, data, slverr);
        else apb_access(1'b1, REG_INT_ENABLE, 32'h5, 4'hF, data, slverr);
      join
      check(
          &first_valid, $sformatf(
          "reset %0d: inputs 0x%0h offered no beat in the first cycle after reset", i, ~first_valid
          ));
      check(first_ready == '0, $sformatf(
            "reset %0d: s_axis_tready 0x%0h in the first cycle after reset", i, first_ready));
      check(first_setup, $sformatf("reset %0d: the apb setup phase missed the first cycle", i));
      check(slverr === 1'b0, $sformatf("reset %0d: apb access answered pslverr", i));
      if (i == 0)
        check(data === ID_VALUE, $sformatf(
              "ID read in the first cycle after reset gave 0x%08h", data));
      else
        expect_reg(REG_INT_ENABLE, 32'hFF, 32'h5,
                   "INT_ENABLE written in the first cycle after reset");
      wait_cycles(cycles / 2);
      apb_read(REG_INT_RAW, raw);
      check(raw[INT_ROOM_DROP] === 1'b0, $sformatf("reset %0d: a cell was dropped for no room", i));
      check(raw[INT_HDR_ERR] === 1'b0, $sformatf("reset %0d: a header error was logged", i));
      flo_model_stop();
      flo_model_clear_traffic();
      while (owed() != 0) @(posedge clk);
    end
    $display("RESULT reset_all_ports resets=2 lost_in_reset=%0d framing=%0d", count(
             COUNT_LOST_RESET, 0), count(COUNT_FRAME_ERR, -1));
    drain();
  endtask

  `include "flo_tb_mut.svh"
  `include "flo_tb_iso.svh"
  `include "flo_tb_egress.svh"
  // the ecc tests reach into the rtl hierarchy, which a netlist does not keep
`ifndef FLO_NETLIST
  `include "flo_tb_ecc.svh"
  `include "flo_tb_contain.svh"
  `include "flo_tb_corner.svh"
  `include "flo_tb_repair.svh"
  `include "flo_tb_level.svh"
`endif

  initial begin
    int lag;
    if (!$value$plusargs("test=%s", test_name)) test_name = "uniform";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 2000;
    void'($value$plusargs("warm=%d", warm_plusarg));
    void'($value$plusargs("load=%f", load_plusarg));
    void'($value$plusargs("fill=%d", fill_every));
    cycle_limit = 8 * (cycles + (warm_plusarg > 0 ? warm_plusarg : 0)) + 100000;
    lag = UPSTREAM_LAG;
    if ($value$plusargs("lag=%d", lag) && lag > UPSTREAM_LAG)
      $fatal(
          1,
          "a scheduler lag of %0d breaks the contract of a block built for %0d",
          lag,
          UPSTREAM_LAG
      );
    rng = new(seed);
    flo_model_init(MOD_PORTS, CENTERS, MODULES, CLASSES, UPSTREAM_LAG, seed);
    flo_model_set_lag(lag);
    tm = new(PORTS, CLASSES, seed);
    $display("test %s seed %0d cycles %0d size C(%0d,%0d,%0d) classes %0d scheduler lag %0d",
             test_name, seed, cycles, MOD_PORTS, CENTERS, MODULES, CLASSES, lag);
    apply_reset(4);

    case (test_name)
`ifndef FLO_NETLIST
      "ecc_single": test_ecc_single();
      "ecc_double": test_ecc_double();
      "ecc_multicast": test_ecc_multicast();
      "ecc_control": test_ecc_control();
      "ecc_same_cycle": test_ecc_same_cycle();
      "ecc_auto_fence": test_ecc_auto_fence();
      "contain_im_cm", "contain_cm_om", "contain_mc", "contain_im_bank", "lost_return",
          "lost_return_unfence", "lost_return_draining", "lost_return_pause", "lost_return_last",
          "fence_first_cycle":
      test_contain_run(test_name);
      "fence_pinned", "pause_queue_cap", "reset_full", "summed_cap_row": test_corner(test_name);
      "repair_loc_cap0", "repair_paused_pool": test_repair(test_name);
      "level_corrupt", "level_max": test_level(test_name == "level_max");
`endif
      "zero_load_latency": test_zero_load_latency();
      "class0_latency": test_class0_latency();
      "uniform": test_uniform();
      "bursts": test_bursts();
      "unbalanced": test_unbalanced();
      "single_flow": test_single_flow();
      "pause_isolation": test_pause_isolation();
      "pause_beside_flow": test_pause_beside_flow();
      "pool_cap_pause": test_pool_cap_pause();
      "header_errors": test_header_errors();
      "framing_errors": test_framing_errors();
      "room_drop": test_room_drop();
      "reset_traffic": test_reset_traffic();
      "reset_midcell": test_reset_midcell();
      "reset_first_cycle": test_reset_first_cycle();
      "backpressure": test_backpressure();
      "dwrr_shares": test_dwrr_shares();
      "random_start": test_random_start();
      "regs": test_regs();
      "multicast": test_multicast();
      "multicast_pause": test_multicast_pause();
      "multicast_commit": test_multicast_commit();
      "fence": test_fence();
      "fence_pause": test_fence_pause();
      "fence_protocol": test_fence_protocol();
      "flush": test_flush();
      "flush_pause": test_flush_pause();
      "flush_hold": test_flush_hold();
      "pause_flows": test_pause_flows();
      "multicast_member_pause": test_multicast_member_pause();
      "fence_line_rate": test_fence_line_rate();
      "fence_flow": test_fence_flow();
      "reset_all_ports": test_reset_all_ports();
      "reset_quiet": test_reset_quiet();
      "multicast_reserve": test_multicast_reserve();
      "strict_backpressure": test_strict_backpressure();
      "dwrr_small_quantum": test_dwrr_small_quantum();
      "latency_bins": test_latency_bins();
      default: test_iso(test_name);
    endcase
    finish_test();
  end

endmodule
