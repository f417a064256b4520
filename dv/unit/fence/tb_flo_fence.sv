`ifndef TB_CENTERS
`define TB_CENTERS 8
`endif
`ifndef TB_MODULES
`define TB_MODULES 8
`endif

module tb_flo_fence;

  parameter int CENTERS = `TB_CENTERS;
  parameter int MODULES = `TB_MODULES;
  parameter int MOD_PORTS = 8;
  parameter int CLASSES = 4;

  localparam int GUARD = 17;
  localparam int RANDOM_CYCLES = 20000;

  logic clk = 1'b0;
  logic rst = 1'b1;

  logic [CENTERS-1:0] fence_req = '0;
  logic [MODULES*CENTERS-1:0] cm_idle = '0;
  logic auto_fence = 1'b0;
  logic [CENTERS-1:0] cm_fatal = '0;
  logic [CENTERS-1:0] cm_lost = '0;
  logic [CENTERS-1:0] im_lost = '0;
  logic [CENTERS-1:0] cm_empty = '0;
  logic [CENTERS-1:0] cm_repaired;
  wire [CENTERS-1:0] resync_im;
  wire [CENTERS-1:0] repair;
  wire [CENTERS-1:0] cm_enable;
  wire [CENTERS-1:0] fence_status;
  wire [CENTERS-1:0] draining;
  wire [CENTERS-1:0] fence_auto;

  flo_fence #(
      .MOD_PORTS(MOD_PORTS),
      .CENTERS  (CENTERS),
      .MODULES  (MODULES),
      .CLASSES  (CLASSES)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .fence_req   (fence_req),
      .cm_idle     (cm_idle),
      .auto_fence  (auto_fence),
      .cm_fatal    (cm_fatal),
      .cm_lost     (cm_lost),
      .im_lost     (im_lost),
      .cm_empty    (cm_empty),
      .cm_repaired (cm_repaired),
      .cm_enable   (cm_enable),
      .resync_im   (resync_im),
      .repair      (repair),
      .fence_status(fence_status),
      .draining    (draining),
      .fence_auto  (fence_auto)
  );

  always #5 clk = ~clk;

  // center module model: the OM locations that a loss names are repaired
  // LOC_CYCLES after it, or later while loc_held keeps one of them waiting
  localparam int LOC_CYCLES = 20;
  logic [CENTERS-1:0] loc_held = '0;
  int loc_wait[CENTERS];

  always_ff @(posedge clk) begin
    for (int center = 0; center < CENTERS; center++) begin
      if (rst) begin
        cm_repaired[center] <= 1'b1;
        loc_wait[center] <= 0;
      end else if (cm_lost[center]) begin
        cm_repaired[center] <= 1'b0;
        loc_wait[center] <= LOC_CYCLES;
      end else if (loc_wait[center] != 0) begin
        loc_wait[center] <= loc_wait[center] - 1;
      end else if (!loc_held[center]) begin
        cm_repaired[center] <= 1'b1;
      end
    end
  end

  // the request register as the register block keeps it: software writes,
  // and hardware sets win
  logic [CENTERS-1:0] soft_write = '0;
  logic soft_write_vld = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) fence_req <= '0;
    else fence_req <= (soft_write_vld ? soft_write : fence_req) | fence_auto;
  end

  // model of the automatic request, from the fatal pulses of the cycle before
  logic [CENTERS-1:0] fatal_q;
  int errors = 0;
  int autos = 0;
  int spared = 0;
  int refused = 0;
  int cleared_im = 0;
  int losses = 0;
  int seed;

  always_ff @(posedge clk) begin
    if (rst) fatal_q <= '0;
    else fatal_q <= cm_fatal;
  end

  function automatic logic [CENTERS-1:0] expected_auto();
    logic [CENTERS-1:0] blamed = auto_fence ? (fatal_q & ~fence_req) : '0;
    logic [CENTERS-1:0] result = blamed;
    if (blamed != '0 && (~fence_req & ~blamed) == '0) begin
      for (int center = 0; center < CENTERS; center++) begin
        if (blamed[center]) begin
          result[center] = 1'b0;
          break;
        end
      end
    end
    return result;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("%s at %0t", what, $time);
  endtask

  always @(negedge clk) begin
    if (!rst) begin
      automatic logic [CENTERS-1:0] expect_auto = expected_auto();
      if (fence_auto !== expect_auto) begin
        fail($sformatf("fence_auto %b, model %b", fence_auto, expect_auto));
      end
      if (fence_auto != '0) autos++;
      if (auto_fence && fatal_q != '0 && (fatal_q & ~fence_req) != '0 &&
          expect_auto != (fatal_q & ~fence_req)) begin
        spared++;
      end
      if (auto_fence && (fatal_q & fence_req) != '0) refused++;
      if (cm_enable !== (~fence_req & ~draining & ~fence_status)) fail("cm_enable");
    end
  end

  task automatic cycle();
    @(posedge clk);
    #1;
    soft_write_vld = 0;
    cm_fatal = '0;
  endtask

  task automatic software(logic [CENTERS-1:0] value);
    soft_write = value;
    soft_write_vld = 1;
    cycle();
  endtask

  task automatic fatal_pulse(logic [CENTERS-1:0] centers);
    cm_fatal = centers;
    cycle();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    repeat (3) cycle();
    rst = 0;
    cm_idle = '1;
    cycle();

    // disabled: nothing happens
    fatal_pulse(CENTERS'(1));
    repeat (3) cycle();
    if (fence_req != '0) fail("fence with AUTO_FENCE clear");

    // a fatal error drains its module as a software request would
    auto_fence = 1;
    fatal_pulse(CENTERS'(2));
    cycle();
    if (fence_req != CENTERS'(2)) fail($sformatf("fence_req %b after one error", fence_req));
    cycle();
    if (draining != CENTERS'(2)) fail("no drain after the automatic request");
    repeat (GUARD + 2) cycle();
    if (fence_status != CENTERS'(2)) fail("automatic fence did not complete");
    software('0);
    cycle();
    if (fence_status != '0 || draining != '0 || cm_enable != '1) fail("module not back in service");

    // an error on a module already requested changes nothing
    software(CENTERS'(4));
    fatal_pulse(CENTERS'(4));
    repeat (2) cycle();
    if (fence_req != CENTERS'(4)) fail("second request on a requested module");

    // the last module in service stays in service
    software(~CENTERS'(1));
    fatal_pulse(CENTERS'(1));
    repeat (2) cycle();
    if (fence_req != ~CENTERS'(1)) fail("last module in service fenced");

    // every module in service blamed at once: the lowest-numbered one stays
    software(CENTERS'(1));
    fatal_pulse('1);
    repeat (2) cycle();
    if (fence_req != ~CENTERS'(2)) fail($sformatf("fence_req %b after a full sweep", fence_req));
    software('0);

    // a lost return: the OM locations are repaired first, even with the
    // module already empty, then the IMs' counts are cleared, and a 0
    // written meanwhile takes effect afterwards
    auto_fence = 0;
    cm_empty = '1;
    loc_held = CENTERS'(1);
    cm_lost = CENTERS'(1);
    im_lost = CENTERS'(1);
    cycle();
    cm_lost = '0;
    im_lost = '0;
    if (repair != CENTERS'(1)) fail("lost return not marked for repair");
    if (cm_enable != '1) fail("module left service without a request");
    soft_write = CENTERS'(1);
    soft_write_vld = 1;
    @(posedge clk);
    #1;
    soft_write_vld = 0;
    repeat (GUARD + 40) begin
      if (resync_im[0]) cleared_im++;
      cycle();
    end
    if (cleared_im != 0) fail("IM counts cleared before the OM locations were repaired");
    if (draining != CENTERS'(1) || fence_status != '0) fail("repair ended early");
    software('0);
    repeat (3) cycle();
    if (draining != CENTERS'(1) || cm_enable[0]) fail("repair cut short by a 0 request");

    // another loss names more locations
    cm_lost = CENTERS'(1);
    cycle();
    cm_lost = '0;
    repeat (5) cycle();
    loc_held = '0;
    repeat (LOC_CYCLES + GUARD + 20) begin
      if (resync_im[0]) cleared_im++;
      cycle();
    end
    if (cleared_im != 1 || repair != '0) fail($sformatf("IM counts cleared %0d times", cleared_im));
    if (cm_enable != '1 || draining != '0) fail("module not back in service after the repair");

    // a loss while the IMs' counts wait for the module to empty sends it back
    // to wait for the OM locations
    cm_empty = '0;
    software(CENTERS'(4));
    cm_lost = CENTERS'(4);
    cycle();
    cm_lost = '0;
    repeat (LOC_CYCLES + 5) cycle();
    cm_lost = CENTERS'(4);
    cycle();
    cm_lost = '0;
    if (cm_repaired[2]) fail("locations not under repair after a loss during the drain");
    cm_empty   = '1;
    cleared_im = 0;
    repeat (LOC_CYCLES + GUARD + 20) begin
      if (resync_im[2]) begin
        cleared_im++;
        if (loc_wait[2] != 0 || !cm_repaired[2]) fail("IM counts cleared before the restart ended");
      end
      cycle();
    end
    if (cleared_im != 1 || fence_status != CENTERS'(4)) fail("repair after a restart not done");
    software('0);
    cycle();

    // a lost return on a module being drained, whose IM counts never reach zero
    cm_idle = '0;
    software(CENTERS'(2));
    repeat (5) cycle();
    cm_lost = CENTERS'(2);
    cycle();
    cm_lost = '0;
    repeat (LOC_CYCLES + GUARD + 40) cycle();
    if (fence_status != CENTERS'(2) || repair != '0)
      fail("drain did not complete through the repair");
    software('0);
    cm_idle = '1;
    cycle();

    // a loss on the way from an OM leaves the IMs' counts exact, so their hold
    // and move rules keep treating the module as usual
    cm_lost = CENTERS'(8);
    cycle();
    cm_lost = '0;
    repeat (LOC_CYCLES + 5) cycle();
    if (repair != '0 || cm_enable != '1) fail("an OM-side loss marked the IMs' counts for repair");
    software(CENTERS'(8));
    repeat (LOC_CYCLES + GUARD + 40) cycle();
    if (fence_status != CENTERS'(8) || repair != '0) fail("fence after an OM-side loss not done");
    software('0);
    cycle();

    // random errors, requests and idle reports
    for (int step = 0; step < RANDOM_CYCLES; step++) begin
      if ($urandom_range(0, 15) == 0) auto_fence = $urandom_range(0, 3) != 0;
      if ($urandom_range(0, 4) == 0) begin
        for (int center = 0; center < CENTERS; center++) begin
          cm_fatal[center] = $urandom_range(0, 3) == 0;
        end
      end
      if ($urandom_range(0, 9) == 0) begin
        soft_write = CENTERS'($urandom) & CENTERS'($urandom);
        soft_write_vld = 1;
      end
      if ($urandom_range(0, 7) == 0) begin
        for (int bit_index = 0; bit_index < MODULES * CENTERS; bit_index++) begin
          cm_idle[bit_index] = $urandom_range(0, 3) != 0;
        end
      end
      if ($urandom_range(0, 63) == 0) begin
        automatic int center = $urandom_range(0, CENTERS - 1);
        cm_lost[center] = 1'b1;
        im_lost[center] = $urandom_range(0, 1);
      end
      if ($urandom_range(0, 15) == 0) cm_empty[$urandom_range(0, CENTERS-1)] ^= 1'b1;
      if ($urandom_range(0, 15) == 0) loc_held[$urandom_range(0, CENTERS-1)] ^= 1'b1;
      if (cm_lost != '0) losses++;
      if (resync_im != '0) cleared_im++;
      if (step == RANDOM_CYCLES / 2) begin
        rst = 1;
        cycle();
        rst = 0;
      end
      @(posedge clk);
      #1;
      soft_write_vld = 0;
      cm_fatal = '0;
      cm_lost = '0;
      im_lost = '0;
    end
    repeat (3) cycle();

    $display(
        "fence: %0d automatic requests, %0d with a module spared, %0d on requested modules, %0d losses, %0d IM clears, %0d errors",
        autos, spared, refused, losses, cleared_im, errors);
    if (autos == 0 || spared == 0 || refused == 0 || cleared_im < 3) fail("a case did not run");
    if (errors != 0) $fatal(1, "FAIL tb_flo_fence");
    $display("PASS tb_flo_fence");
    $finish;
  end

endmodule
