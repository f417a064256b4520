module tb_flo_rr_pick;

  localparam int RANDOM_TRIALS = 20000;

  int          passed;
  int          failed;

  logic [ 4:0] req5;
  logic [ 2:0] start5;
  logic [ 4:0] gnt5;
  logic [ 2:0] idx5;
  logic        any5;

  logic [ 7:0] req8;
  logic [ 2:0] start8;
  logic [ 7:0] gnt8;
  logic [ 2:0] idx8;
  logic        any8;

  logic [63:0] req64;
  logic [ 5:0] start64;
  logic [63:0] gnt64;
  logic [ 5:0] idx64;
  logic        any64;

  logic [ 0:0] req1;
  logic [ 0:0] start1;
  logic [ 0:0] gnt1;
  logic [ 0:0] idx1;
  logic        any1;

  flo_rr_pick #(
      .WIDTH(5)
  ) pick5 (
      .req    (req5),
      .start  (start5),
      .gnt    (gnt5),
      .gnt_idx(idx5),
      .any    (any5)
  );

  flo_rr_pick #(
      .WIDTH(8)
  ) pick8 (
      .req    (req8),
      .start  (start8),
      .gnt    (gnt8),
      .gnt_idx(idx8),
      .any    (any8)
  );

  flo_rr_pick #(
      .WIDTH(64)
  ) pick64 (
      .req    (req64),
      .start  (start64),
      .gnt    (gnt64),
      .gnt_idx(idx64),
      .any    (any64)
  );

  flo_rr_pick #(
      .WIDTH(1)
  ) pick1 (
      .req    (req1),
      .start  (start1),
      .gnt    (gnt1),
      .gnt_idx(idx1),
      .any    (any1)
  );

  // first request at or after start with wrap, or -1
  function automatic int model(input logic [63:0] req, input int width, input int start);
    for (int k = 0; k < width; k++) begin
      int index;
      index = (start + k) % width;
      if (req[index]) begin
        return index;
      end
    end
    return -1;
  endfunction

  task automatic compare(input int width, input logic [63:0] req, input int start,
                         input logic [63:0] gnt, input int idx, input logic any);
    int          expected;
    logic [63:0] expected_gnt;

    // a start past the last index searches from 0
    expected = model(req, width, (start < width) ? start : 0);
    expected_gnt = (expected < 0) ? 64'd0 : (64'd1 << expected);
    if (gnt == expected_gnt && any == (expected >= 0) && (expected < 0 || idx == expected)) begin
      passed++;
    end else begin
      failed++;
      $error("width %0d req %h start %0d: gnt %h idx %0d any %b, expected %0d", width, req, start,
             gnt, idx, any, expected);
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;

    // exhaustive at widths 1 and 5, start 5 to 7 included
    for (int r = 0; r < 2; r++) begin
      req1   = r[0:0];
      start1 = 1'b0;
      #1;
      compare(1, {63'd0, req1}, 0, {63'd0, gnt1}, int'(idx1), any1);
    end
    for (int r = 0; r < 32; r++) begin
      for (int s = 0; s < 8; s++) begin
        req5   = r[4:0];
        start5 = s[2:0];
        #1;
        compare(5, {59'd0, req5}, s, {59'd0, gnt5}, int'(idx5), any5);
      end
    end

    for (int r = 0; r < 256; r++) begin
      for (int s = 0; s < 8; s++) begin
        req8   = r[7:0];
        start8 = s[2:0];
        #1;
        compare(8, {56'd0, req8}, s, {56'd0, gnt8}, int'(idx8), any8);
      end
    end

    // random sparse and dense requests at width 64
    for (int n = 0; n < RANDOM_TRIALS; n++) begin
      case (n % 4)
        0: req64 = {$urandom, $urandom};
        1: req64 = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
        2: req64 = 64'd1 << ($urandom % 64);
        default: req64 = ~(64'd1 << ($urandom % 64));
      endcase
      start64 = 6'($urandom);
      #1;
      compare(64, req64, int'(start64), gnt64, int'(idx64), any64);
    end

    $display("rr_pick: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "rr_pick test failed");
    end
    $finish;
  end

endmodule
