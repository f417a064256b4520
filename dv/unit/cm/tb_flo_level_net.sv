`ifndef TB_LATENCY
`define TB_LATENCY 2
`endif

module tb_flo_level_net;

  localparam int SOURCES = 3;
  localparam int DESTS = 5;
  localparam int LANE_W = 9;
  localparam int LATENCY = `TB_LATENCY;
  localparam int TOTAL_W = SOURCES * LANE_W;
  localparam int CYCLES = 2000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [TOTAL_W-1:0] s_lane = '0;
  wire [DESTS*TOTAL_W-1:0] m_lane;

  flo_level_net #(
      .SOURCES(SOURCES),
      .DESTS  (DESTS),
      .LANE_W (LANE_W),
      .LATENCY(LATENCY)
  ) dut (
      .clk   (clk),
      .rst   (rst),
      .s_lane(s_lane),
      .m_lane(m_lane)
  );

  always #1 clk = ~clk;

  // lanes driven since reset, the oldest first
  logic [TOTAL_W-1:0] sent[$];
  logic [TOTAL_W-1:0] want;
  int errors = 0;
  int checks = 0;
  int quiet = 0;

  always @(posedge clk) begin
    if (rst) begin
      sent.delete();
    end else begin
      want = (sent.size() >= LATENCY) ? sent[sent.size()-LATENCY] : '0;
      if (sent.size() < LATENCY) quiet++;
      for (int dest = 0; dest < DESTS; dest++) begin
        checks++;
        if (m_lane[dest*TOTAL_W+:TOTAL_W] !== want) begin
          errors++;
          $error("destination %0d got %h, expected %h", dest, m_lane[dest*TOTAL_W+:TOTAL_W], want);
        end
      end
      sent.push_back(s_lane);
      if (sent.size() > LATENCY) void'(sent.pop_front());
    end
  end

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    repeat (3) @(negedge clk);
    rst = 1'b0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      s_lane = TOTAL_W'({$urandom, $urandom});
      if (cycle == CYCLES / 2) begin
        rst = 1'b1;
        @(negedge clk);
        rst = 1'b0;
      end
    end
    repeat (LATENCY + 1) @(negedge clk);
    $display("level_net: latency %0d, %0d checks, %0d in the first cycles after reset", LATENCY,
             checks, quiet);
    if (quiet == 0) errors++;
    if (errors != 0) $fatal(1, "FAIL tb_flo_level_net");
    $display("PASS tb_flo_level_net");
    $finish;
  end

endmodule
