module tb_flo_ram_macro;

  // widths and depths that map to every macro, one to many rows and columns
  localparam int CASES = 5;
  localparam int WIDTHS[CASES] = '{300, 600, 20, 10, 72};
  localparam int DEPTHS[CASES] = '{516, 32, 3000, 516, 1024};

  logic clk;
  int   passed    [CASES];
  int   failed    [CASES];
  int   collisions[CASES];
  bit   done      [CASES];

  for (genvar index = 0; index < CASES; index++) begin : cases
    tb_flo_ram_case #(
        .WIDTH(WIDTHS[index]),
        .DEPTH(DEPTHS[index])
    ) ram_case (
        .clk       (clk),
        .passed    (passed[index]),
        .failed    (failed[index]),
        .collisions(collisions[index]),
        .done      (done[index])
    );
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int total_passed;
    int total_failed;

    total_passed = 0;
    total_failed = 0;
    wait (done.and());
    for (int index = 0; index < CASES; index++) begin
      $display("ram_macro %0dx%0d: %0d passed, %0d failed, %0d collisions", WIDTHS[index],
               DEPTHS[index], passed[index], failed[index], collisions[index]);
      total_passed += passed[index];
      total_failed += failed[index];
      if (collisions[index] == 0) begin
        total_failed++;
        $error("%0dx%0d: no read-write collision was exercised", WIDTHS[index], DEPTHS[index]);
      end
    end
    $display("ram_macro: %0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) begin
      $fatal(1, "ram_macro test failed");
    end
    $finish;
  end

endmodule
