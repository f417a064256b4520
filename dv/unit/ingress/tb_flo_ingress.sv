module tb_flo_ingress;

  parameter int MOD_PORTS = 4;
  parameter int CENTERS = 4;
  parameter int MODULES = 2;
  parameter int CLASSES = 4;
  parameter int GROUPS = 16;
  parameter int MODULE_INDEX = 1;
  parameter int CYCLES = 24000;

  `include "flo_defs.vh"

  localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int TEST_GROUPS = (GROUPS < 8) ? GROUPS : 8;

  typedef enum int {
    EV_HDR,
    EV_FRM,
    EV_ROOM,
    EV_IN
  } event_kind_t;

  typedef struct {
    bit            keep;
    logic [1023:0] data;
    logic [127:0]  ctl;
    bit            mc;
  } cell_t;

  typedef struct {
    event_kind_t kind;
    int          class_id;
  } event_t;

  typedef struct {
    logic [511:0] data;
    bit           last;
  } beat_t;

  typedef enum int {
    M_FIRST,
    M_SECOND,
    M_DISCARD
  } mstate_t;

  logic                                clk;
  logic                                rst;
  logic [               MOD_PORTS-1:0] s_axis_tvalid;
  logic [               MOD_PORTS-1:0] s_axis_tready;
  logic [     MOD_PORTS*BEAT_BITS-1:0] s_axis_tdata;
  logic [               MOD_PORTS-1:0] s_axis_tlast;
  logic                                commit_vld;
  logic [                 GROUP_W-1:0] commit_index;
  logic [                   PORTS-1:0] commit_map;
  logic                                commit_invalidate;
  logic [               MOD_PORTS-1:0] adm_vld;
  logic [       MOD_PORTS*QUEUE_W-1:0] adm_queue;
  logic [               MOD_PORTS-1:0] adm_ok;
  logic [               MOD_PORTS-1:0] cell_vld;
  logic [               MOD_PORTS-1:0] cell_keep;
  logic [MOD_PORTS*CELL_CODE_BITS-1:0] cell_data;
  logic [ MOD_PORTS*CTL_CODE_BITS-1:0] cell_ctl;
  logic [               MOD_PORTS-1:0] evt_hdr_err;
  logic [               MOD_PORTS-1:0] evt_frm_err;
  logic [               MOD_PORTS-1:0] evt_room_drop;
  logic [               MOD_PORTS-1:0] evt_cell_in;
  logic [       MOD_PORTS*CLASS_W-1:0] evt_class;

  logic [     MOD_PORTS*CELL_BITS-1:0] dec_data;
  logic [            MOD_PORTS*16-1:0] dec_single;
  logic [            MOD_PORTS*16-1:0] dec_double;
  logic [      MOD_PORTS*CTL_BITS-1:0] dec_ctl;
  logic [             MOD_PORTS*2-1:0] dec_ctl_single;
  logic [             MOD_PORTS*2-1:0] dec_ctl_double;

  flo_ingress #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES),
      .GROUPS   (GROUPS)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .module_id        (MOD_W'(MODULE_INDEX)),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tlast     (s_axis_tlast),
      .commit_vld       (commit_vld),
      .commit_index     (commit_index),
      .commit_map       (commit_map),
      .commit_invalidate(commit_invalidate),
      .adm_vld          (adm_vld),
      .adm_queue        (adm_queue),
      .adm_ok           (adm_ok),
      .cell_vld         (cell_vld),
      .cell_keep        (cell_keep),
      .cell_data        (cell_data),
      .cell_ctl         (cell_ctl),
      .evt_hdr_err      (evt_hdr_err),
      .evt_frm_err      (evt_frm_err),
      .evt_room_drop    (evt_room_drop),
      .evt_cell_in      (evt_cell_in),
      .evt_class        (evt_class)
  );

  // decoders on the cell outputs
  for (genvar a = 0; a < MOD_PORTS; a++) begin : g_dec
    for (genvar w = 0; w < 16; w++) begin : g_word
      flo_secded_dec dec (
          .code  (cell_data[a*CELL_CODE_BITS+w*CODE_BITS+:CODE_BITS]),
          .data  (dec_data[a*CELL_BITS+w*WORD_BITS+:WORD_BITS]),
          .single(dec_single[a*16+w]),
          .double(dec_double[a*16+w])
      );
    end
    for (genvar w = 0; w < 2; w++) begin : g_ctl
      flo_secded_dec dec (
          .code  (cell_ctl[a*CTL_CODE_BITS+w*CODE_BITS+:CODE_BITS]),
          .data  (dec_ctl[a*CTL_BITS+w*WORD_BITS+:WORD_BITS]),
          .single(dec_ctl_single[a*2+w]),
          .double(dec_ctl_double[a*2+w])
      );
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference state
  bit             group_valid    [   GROUPS];
  logic    [63:0] group_map      [   GROUPS];
  mstate_t        mstate         [MOD_PORTS];
  bit             cur_ok         [MOD_PORTS];
  bit             cur_admit      [MOD_PORTS];
  int             cur_class      [MOD_PORTS];
  cell_t          cur_cell       [MOD_PORTS];
  int             exp_adm        [MOD_PORTS] [int];
  cell_t          exp_cell       [MOD_PORTS] [int];
  event_t         exp_evt        [MOD_PORTS] [int];
  bit             adm_decision   [MOD_PORTS];
  bit             adm_due        [MOD_PORTS];

  // stimulus state
  beat_t          pending        [MOD_PORTS] [$];
  bit             accepted       [MOD_PORTS];
  int             gap_percent;
  int             commit_percent;
  bit             mc_storm;

  int             cycle;
  int             passed;
  int             failed;
  int             count_in;
  int             count_hdr;
  int             count_frm;
  int             count_room;
  int             count_mc;
  int             count_release;

  task automatic fail(input string what);
    failed++;
    if (failed < 20) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [63:0] random_header(input int a);
    logic [63:0] header;
    int          kind;

    header = {$urandom, $urandom};
    header[HDR_MC_BIT] = 1'b0;
    header[HDR_DEST_LSB+:HDR_DEST_W] = 10'($urandom % PORTS);
    header[HDR_CLASS_LSB+:HDR_CLASS_W] = 2'($urandom % CLASSES);
    header[HDR_LEN_LSB+:HDR_LEN_W] = 7'(1 + $urandom % MAX_PAYLOAD);
    kind = mc_storm ? 100 : $urandom % 100;
    if (kind >= 70) begin
      header[HDR_MC_BIT] = 1'b1;
      if (mc_storm) begin
        header[HDR_DEST_LSB+:HDR_DEST_W] = 10'($urandom % 2);
      end else if ($urandom % 8 == 0) begin
        header[HDR_DEST_LSB+:HDR_DEST_W] = 10'(GROUPS - 1);
      end else begin
        header[HDR_DEST_LSB+:HDR_DEST_W] = 10'($urandom % TEST_GROUPS);
      end
    end
    if (kind >= 60 && kind < 70) begin
      case ($urandom % 5)
        0: header[HDR_DEST_LSB+:HDR_DEST_W] = 10'(PORTS + $urandom % (1024 - PORTS));
        1: header[HDR_LEN_LSB+:HDR_LEN_W] = 7'd0;
        2: header[HDR_LEN_LSB+:HDR_LEN_W] = 7'(MAX_PAYLOAD + 1 + $urandom % (127 - MAX_PAYLOAD));
        3: begin
          header[HDR_MC_BIT] = 1'b1;
          header[HDR_DEST_LSB+:HDR_DEST_W] = (GROUPS < 1024) ?
              10'(GROUPS + $urandom % (1024 - GROUPS)) : 10'($urandom % TEST_GROUPS);
        end
        default: begin
          if (CLASSES < 4) begin
            header[HDR_CLASS_LSB+:HDR_CLASS_W] = 2'(CLASSES + $urandom % (4 - CLASSES));
          end else begin
            header[HDR_LEN_LSB+:HDR_LEN_W] = 7'd0;
          end
        end
      endcase
    end
    return header;
  endfunction

  task automatic queue_cell(input int a);
    beat_t beat;
    int    kind;

    kind = mc_storm ? 0 : $urandom % 100;
    beat.data = {
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      64'd0
    };
    beat.data[63:0] = random_header(a);
    if (kind >= 95) begin
      // lone beat with tlast
      beat.last = 1'b1;
      pending[a].push_back(beat);
    end else if (kind >= 90) begin
      // second beat without tlast, then junk up to a tlast
      beat.last = 1'b0;
      pending[a].push_back(beat);
      repeat (1 + $urandom % 3) begin
        beat.data = {16{$urandom}};
        pending[a].push_back(beat);
      end
      beat.last = 1'b1;
      pending[a].push_back(beat);
    end else begin
      beat.last = 1'b0;
      pending[a].push_back(beat);
      beat.data = {16{$urandom}};
      beat.last = 1'b1;
      pending[a].push_back(beat);
    end
  endtask

  // write cycles are the even ones
  function automatic int write_at_or_after(input int n);
    return (n % 2 == 0) ? n : n + 1;
  endfunction

  task automatic model_reset();
    for (int g = 0; g < GROUPS; g++) begin
      group_valid[g] = 1'b0;
    end
    for (int a = 0; a < MOD_PORTS; a++) begin
      mstate[a] = M_FIRST;
      exp_adm[a].delete();
      exp_cell[a].delete();
      exp_evt[a].delete();
      adm_due[a] = 1'b0;
    end
  endtask

  task automatic model_commit();
    if (commit_vld && int'(commit_index) < GROUPS) begin
      if (commit_invalidate) begin
        group_valid[commit_index] = 1'b0;
      end else begin
        group_valid[commit_index] = 1'b1;
        group_map[commit_index]   = 64'(commit_map);
      end
    end
  endtask

  task automatic model_beat(input int a, input logic [511:0] data, input bit last);
    logic   [63:0] header;
    int            dest;
    int            cls;
    int            len;
    bit            mc;
    bit            ok;
    logic   [63:0] ctl;
    event_t        ev;
    cell_t         entry;

    case (mstate[a])
      M_FIRST: begin
        if (last) begin
          ev.kind = EV_FRM;
          ev.class_id = -1;
          exp_evt[a][cycle+2] = ev;
        end else begin
          header = data[63:0];
          dest = int'(header[HDR_DEST_LSB+:HDR_DEST_W]);
          mc = header[HDR_MC_BIT];
          cls = int'(header[HDR_CLASS_LSB+:HDR_CLASS_W]);
          len = int'(header[HDR_LEN_LSB+:HDR_LEN_W]);
          if (mc) begin
            ok = dest < GROUPS && group_valid[dest] && group_map[dest] != 0;
          end else begin
            ok = dest < PORTS;
          end
          ok = ok && cls < CLASSES && len >= 1 && len <= MAX_PAYLOAD;
          cur_ok[a] = ok;
          cur_class[a] = cls;
          cur_admit[a] = ($urandom % 4) != 0;
          if (ok) begin
            exp_adm[a][cycle+1] = mc ? UC_QUEUES + cls : dest * CLASSES + cls;
          end

          entry.mc = mc;
          entry.data = '0;
          entry.data[511:0] = data;
          entry.data[HDR_SRC_LSB+:HDR_SRC_W] = 6'(MODULE_INDEX * MOD_PORTS + a);
          ctl = '0;
          if (!mc) begin
            ctl[CTL_DEST_LSB+:CTL_DEST_W] = 6'(dest);
          end
          ctl[CTL_MC_BIT] = mc;
          ctl[CTL_CLASS_LSB+:CTL_CLASS_W] = 2'(cls);
          ctl[CTL_SRC_IN_LSB+:CTL_SRC_IN_W] = 3'(a);
          ctl[CTL_SRC_IM_LSB+:CTL_SRC_IM_W] = 3'(MODULE_INDEX);
          ctl[CTL_LEN_LSB+:CTL_LEN_W] = 7'(len);
          ctl[CTL_STAMP_LSB+:CTL_STAMP_W] = CTL_STAMP_W'(cycle);
          entry.ctl = {(mc && ok) ? group_map[dest] : 64'd0, ctl};
          cur_cell[a] = entry;
          mstate[a] = M_SECOND;
        end
      end

      M_SECOND: begin
        entry = cur_cell[a];
        entry.data[1023:512] = data;
        entry.keep = last;
        ev.class_id = cur_class[a];
        if (!last) begin
          ev.kind = EV_FRM;
        end else if (!cur_ok[a]) begin
          ev.kind = EV_HDR;
        end else begin
          ev.kind = cur_admit[a] ? EV_IN : EV_ROOM;
        end
        exp_evt[a][cycle+2] = ev;
        if (cur_ok[a] && cur_admit[a]) begin
          exp_cell[a][write_at_or_after(cycle+1)] = entry;
        end
        mstate[a] = last ? M_FIRST : M_DISCARD;
      end

      default: begin
        if (last) begin
          mstate[a] = M_FIRST;
        end
      end
    endcase
  endtask

  // compare one port's outputs in this cycle with the reference
  task automatic check_port(input int a);
    event_t ev;
    cell_t  entry;
    bit     got;
    int     kind;

    if (exp_adm[a].exists(cycle)) begin
      if (adm_vld[a] && int'(adm_queue[a*QUEUE_W+:QUEUE_W]) == exp_adm[a][cycle]) begin
        passed++;
      end else begin
        fail($sformatf(
             "port %0d adm_vld %b queue %0d, expected queue %0d",
             a,
             adm_vld[a],
             adm_queue[a*QUEUE_W+:QUEUE_W],
             exp_adm[a][cycle]
             ));
      end
      exp_adm[a].delete(cycle);
    end else if (adm_vld[a]) begin
      fail($sformatf("port %0d unexpected adm_vld", a));
    end

    if (exp_cell[a].exists(cycle)) begin
      entry = exp_cell[a][cycle];
      if (!cell_vld[a] || cell_keep[a] != entry.keep) begin
        fail($sformatf(
             "port %0d cell_vld %b keep %b, expected keep %b",
             a,
             cell_vld[a],
             cell_keep[a],
             entry.keep
             ));
      end else if (entry.keep) begin
        logic [127:0] ctl_mask;
        ctl_mask = '1;
        if (entry.mc) begin
          ctl_mask[CTL_DEST_LSB+:CTL_DEST_W] = '0;
        end
        if (dec_data[a*CELL_BITS+:CELL_BITS] !== entry.data
            || dec_single[a*16+:16] != 0 || dec_double[a*16+:16] != 0) begin
          fail($sformatf("port %0d entry data differs", a));
        end else if ((dec_ctl[a*CTL_BITS+:CTL_BITS] & ctl_mask) !== (entry.ctl & ctl_mask)
            || dec_ctl_single[a*2+:2] != 0 || dec_ctl_double[a*2+:2] != 0) begin
          fail($sformatf("port %0d ctl %h, expected %h", a, dec_ctl[a*CTL_BITS+:CTL_BITS], entry.ctl
               ));
        end else begin
          passed++;
          if (entry.mc) begin
            count_mc++;
          end
        end
      end else begin
        passed++;
        count_release++;
      end
      exp_cell[a].delete(cycle);
    end else if (cell_vld[a]) begin
      fail($sformatf("port %0d unexpected cell_vld", a));
    end

    got = evt_hdr_err[a] || evt_frm_err[a] || evt_room_drop[a] || evt_cell_in[a];
    if (exp_evt[a].exists(cycle)) begin
      ev = exp_evt[a][cycle];
      case (ev.kind)
        EV_HDR:  got = evt_hdr_err[a];
        EV_FRM:  got = evt_frm_err[a];
        EV_ROOM: got = evt_room_drop[a] && int'(evt_class[a*CLASS_W+:CLASS_W]) == ev.class_id;
        default: got = evt_cell_in[a] && int'(evt_class[a*CLASS_W+:CLASS_W]) == ev.class_id;
      endcase
      kind = int'(ev.kind);
      if (got && $onehot({evt_hdr_err[a], evt_frm_err[a], evt_room_drop[a], evt_cell_in[a]})) begin
        passed++;
        case (ev.kind)
          EV_HDR:  count_hdr++;
          EV_FRM:  count_frm++;
          EV_ROOM: count_room++;
          default: count_in++;
        endcase
      end else begin
        fail($sformatf(
             "port %0d event %b%b%b%b class %0d, expected kind %0d class %0d",
             a,
             evt_hdr_err[a],
             evt_frm_err[a],
             evt_room_drop[a],
             evt_cell_in[a],
             evt_class[a*CLASS_W+:CLASS_W],
             kind,
             ev.class_id
             ));
      end
      exp_evt[a].delete(cycle);
    end else if (got) begin
      fail($sformatf("port %0d unexpected event", a));
    end
  endtask

  // drive the inputs of the coming cycle
  task automatic drive();
    for (int a = 0; a < MOD_PORTS; a++) begin
      if (accepted[a]) begin
        void'(pending[a].pop_front());
        s_axis_tvalid[a] = 1'b0;
      end
      if (!s_axis_tvalid[a] && ($urandom % 100) >= gap_percent) begin
        if (pending[a].size() == 0) begin
          queue_cell(a);
        end
        s_axis_tvalid[a] = 1'b1;
      end
      if (s_axis_tvalid[a]) begin
        s_axis_tdata[a*BEAT_BITS+:BEAT_BITS] = pending[a][0].data;
        s_axis_tlast[a] = pending[a][0].last;
      end else begin
        s_axis_tdata[a*BEAT_BITS+:BEAT_BITS] = {16{$urandom}};
        s_axis_tlast[a] = 1'($urandom);
      end
      adm_ok[a] = adm_due[a] ? adm_decision[a] : 1'($urandom);
    end

    commit_vld = ($urandom % 100) < commit_percent;
    commit_index = mc_storm ? GROUP_W'($urandom % 2)
        : ($urandom % 8 == 0) ? GROUP_W'(GROUPS - 1) : GROUP_W'($urandom % TEST_GROUPS);
    commit_map = ($urandom % 10 == 0) ? '0 : PORTS'({$urandom, $urandom});
    commit_invalidate = ($urandom % 7) == 0;
  endtask

  task automatic sample ();
    for (int a = 0; a < MOD_PORTS; a++) begin
      accepted[a] = s_axis_tvalid[a] && s_axis_tready[a];
    end
    if (rst) begin
      if (s_axis_tready != 0) begin
        fail("tready high in reset");
      end
      return;
    end
    if ((cycle == 0 && s_axis_tready != 0) || (cycle > 0 && s_axis_tready != '1)) begin
      fail($sformatf("tready %b in cycle %0d after reset", s_axis_tready, cycle));
    end

    model_commit();
    for (int a = 0; a < MOD_PORTS; a++) begin
      check_port(a);
      adm_due[a] = adm_vld[a];
      if (adm_vld[a]) begin
        adm_decision[a] = cur_admit[a];
      end
      if (accepted[a]) begin
        model_beat(a, s_axis_tdata[a*BEAT_BITS+:BEAT_BITS], s_axis_tlast[a]);
      end
    end
  endtask

  task automatic run(input int cycles, input int reset_at, input int reset_len);
    for (int n = 0; n < cycles; n++) begin
      @(posedge clk);
      #1;
      if (n == reset_at) begin
        rst = 1'b1;
      end
      if (n == reset_at + reset_len) begin
        rst = 1'b0;
        model_reset();
        cycle = 0;
      end
      drive();
      @(negedge clk);
      sample ();
      if (!rst) begin
        cycle++;
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    count_in = 0;
    count_hdr = 0;
    count_frm = 0;
    count_room = 0;
    count_mc = 0;
    count_release = 0;
    cycle = 0;
    mc_storm = 1'b0;
    gap_percent = 0;
    commit_percent = 5;
    s_axis_tvalid = '0;
    s_axis_tdata = '0;
    s_axis_tlast = '0;
    commit_vld = 1'b0;
    commit_index = '0;
    commit_map = '0;
    commit_invalidate = 1'b0;
    adm_ok = '0;
    for (int a = 0; a < MOD_PORTS; a++) begin
      accepted[a] = 1'b0;
      adm_decision[a] = 1'b0;
    end
    model_reset();

    rst = 1'b1;

    // back to back, then with gaps
    run(CYCLES / 4, 0, 3);
    gap_percent = 30;
    run(CYCLES / 4, -1, 0);

    // multicast on two groups with a commit in most cycles
    gap_percent = 0;
    mc_storm = 1'b1;
    commit_percent = 80;
    run(CYCLES / 4, -1, 0);

    // resets in mid-traffic, one of them a single cycle
    mc_storm = 1'b0;
    commit_percent = 5;
    gap_percent = 10;
    run(CYCLES / 8, CYCLES / 16, 5);
    run(CYCLES / 8, CYCLES / 16, 1);

    $display("ingress: cells %0d (multicast %0d), releases %0d, header errors %0d,", count_in,
             count_mc, count_release, count_hdr);
    $display("ingress: framing errors %0d, room drops %0d", count_frm, count_room);
    if (count_in == 0 || count_mc == 0 || count_release == 0 || count_hdr == 0
        || count_frm == 0 || count_room == 0) begin
      fail("a case was not exercised");
    end
    $display("ingress: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "ingress test failed");
    end
    $finish;
  end

endmodule
