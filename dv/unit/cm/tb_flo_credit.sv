module tb_flo_credit;

  localparam int SOURCES = 4;
  localparam int ENTRIES = 3;
  localparam int DESTS = 5;
  localparam int PAYLOAD_W = 7;
  localparam int LATENCY = 2;
  localparam int DST_W = $clog2(DESTS);
  localparam int TOTAL = SOURCES * ENTRIES;
  localparam int CYCLES = 2000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [TOTAL-1:0] s_ret_vld;
  logic [TOTAL*DST_W-1:0] s_ret_dst;
  logic [TOTAL*PAYLOAD_W-1:0] s_ret_payload;
  logic [DESTS*TOTAL-1:0] m_ret_vld;
  logic [DESTS*TOTAL*PAYLOAD_W-1:0] m_ret_payload;

  flo_credit #(
      .SOURCES  (SOURCES),
      .ENTRIES  (ENTRIES),
      .DESTS    (DESTS),
      .PAYLOAD_W(PAYLOAD_W),
      .LATENCY  (LATENCY)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .s_ret_vld    (s_ret_vld),
      .s_ret_dst    (s_ret_dst),
      .s_ret_payload(s_ret_payload),
      .m_ret_vld    (m_ret_vld),
      .m_ret_payload(m_ret_payload)
  );

  always #1 clk = ~clk;

  // expected rows, checked LATENCY cycles after they were driven
  logic [DESTS*TOTAL-1:0] want_vld[$];
  logic [TOTAL*PAYLOAD_W-1:0] want_payload[$];
  int errors = 0;
  int delivered = 0;

  task automatic check_row();
    logic [DESTS*TOTAL-1:0] expect_vld;
    logic [TOTAL*PAYLOAD_W-1:0] expect_payload;
    expect_vld = want_vld.pop_front();
    expect_payload = want_payload.pop_front();
    if (m_ret_vld !== expect_vld) begin
      errors++;
      if (errors < 5) $display("vld mismatch at %0t", $time);
    end
    for (int index = 0; index < DESTS * TOTAL; index++) begin
      if (expect_vld[index]) begin
        delivered++;
        if (m_ret_payload[index*PAYLOAD_W+:PAYLOAD_W] !==
            expect_payload[(index%TOTAL)*PAYLOAD_W+:PAYLOAD_W]) begin
          errors++;
        end
      end
    end
  endtask

  initial begin
    s_ret_vld = '0;
    s_ret_dst = '0;
    s_ret_payload = '0;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    for (int cycle = 0; cycle < CYCLES + LATENCY; cycle++) begin
      logic [DESTS*TOTAL-1:0] row;
      @(negedge clk);
      if (want_vld.size() == LATENCY) check_row();
      row = '0;
      for (int entry = 0; entry < TOTAL; entry++) begin
        int dest;
        dest = $urandom_range(0, DESTS - 1);
        s_ret_vld[entry] = (cycle < CYCLES) && ($urandom_range(0, 2) != 0);
        s_ret_dst[entry*DST_W+:DST_W] = DST_W'(dest);
        s_ret_payload[entry*PAYLOAD_W+:PAYLOAD_W] = PAYLOAD_W'($urandom);
        if (s_ret_vld[entry]) row[dest*TOTAL+entry] = 1'b1;
      end
      want_vld.push_back(row);
      want_payload.push_back(s_ret_payload);
    end
    if (errors != 0) $error("flo_credit: %0d mismatches", errors);
    $display("flo_credit: %0d returns checked, %0d mismatches", delivered, errors);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    $finish;
  end

endmodule
