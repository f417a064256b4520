module tb_flo_credit_reset;

  localparam int SOURCES = 3;
  localparam int ENTRIES = 2;
  localparam int DESTS = 3;
  localparam int PAYLOAD_W = 5;
  localparam int LATENCY = 4;
  localparam int DST_W = $clog2(DESTS);
  localparam int TOTAL = SOURCES * ENTRIES;
  localparam int CYCLES = 300;
  localparam int RESETS = 3;

  logic clk = 1'b0;
  logic rst = 1'b1;
  logic [TOTAL-1:0] s_ret_vld = '0;
  logic [TOTAL*DST_W-1:0] s_ret_dst = '0;
  logic [TOTAL*PAYLOAD_W-1:0] s_ret_payload = '0;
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

  int errors = 0;
  int checked = 0;

  // Returns still in the pipeline when reset is asserted are lost, so the
  // expected rows start over with empty ones after every reset.
  task automatic run_phase(int length, bit drive);
    logic [DESTS*TOTAL-1:0] want_vld[$];
    logic [TOTAL*PAYLOAD_W-1:0] want_payload[$];
    repeat (LATENCY - 1) begin
      want_vld.push_back('0);
      want_payload.push_back('0);
    end
    for (int cycle = 0; cycle < length; cycle++) begin
      logic [DESTS*TOTAL-1:0] row = '0;
      logic [DESTS*TOTAL-1:0] expect_vld;
      logic [TOTAL*PAYLOAD_W-1:0] expect_payload;
      for (int entry = 0; entry < TOTAL; entry++) begin
        int dest = $urandom_range(0, DESTS - 1);
        s_ret_vld[entry] = drive && ($urandom_range(0, 1) != 0);
        s_ret_dst[entry*DST_W+:DST_W] = DST_W'(dest);
        s_ret_payload[entry*PAYLOAD_W+:PAYLOAD_W] = PAYLOAD_W'($urandom);
        if (s_ret_vld[entry]) row[dest*TOTAL+entry] = 1'b1;
      end
      want_vld.push_back(row);
      want_payload.push_back(s_ret_payload);

      @(negedge clk);
      expect_vld = want_vld.pop_front();
      expect_payload = want_payload.pop_front();
      if (m_ret_vld !== expect_vld) begin
        errors++;
        if (errors < 5)
          $display(
              "cycle %0d after reset: m_ret_vld %h, expected %h", cycle, m_ret_vld, expect_vld
          );
      end
      for (int index = 0; index < DESTS * TOTAL; index++) begin
        if (expect_vld[index]) begin
          checked++;
          if (m_ret_payload[index*PAYLOAD_W+:PAYLOAD_W] !==
              expect_payload[(index%TOTAL)*PAYLOAD_W+:PAYLOAD_W])
            errors++;
        end
      end
    end
  endtask

  initial begin
    @(negedge clk);
    for (int reset = 0; reset < RESETS; reset++) begin
      // returns offered during reset must not come out after it
      rst = 1'b1;
      for (int cycle = 0; cycle < 2 + reset; cycle++) begin
        s_ret_vld = {TOTAL{1'b1}};
        @(negedge clk);
      end
      rst = 1'b0;
      run_phase(reset == 0 ? 2 * LATENCY : CYCLES, reset != 0);
    end
    if (errors != 0) $error("flo_credit after reset: %0d mismatches", errors);
    $display("flo_credit after reset: %0d returns checked, %0d mismatches", checked, errors);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    $finish;
  end

endmodule
