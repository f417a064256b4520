module tb_flo_fifo;

  localparam int WIDTH = 16;
  localparam int DEPTH = 3;
  localparam int CYCLES = 20000;

  logic             clk;
  logic             rst;
  logic             push;
  logic [WIDTH-1:0] push_data;
  logic             pop;
  logic [WIDTH-1:0] pop_data;
  logic             empty;
  logic             full;
  logic [      1:0] count;

  logic [WIDTH-1:0] model       [$];
  int               passed;
  int               failed;
  int               full_pushes;

  flo_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst      (rst),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic compare();
    bit ok;

    ok = (empty == (model.size() == 0)) && (full == (model.size() == DEPTH)) &&
        (int'(count) == model.size()) && (model.size() == 0 || pop_data == model[0]);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("count %0d empty %b full %b head %h, model size %0d head %h", count, empty, full,
             pop_data, model.size(), (model.size() != 0) ? model[0] : '0);
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    full_pushes = 0;
    rst = 1'b1;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    repeat (3) @(posedge clk);
    #1 rst = 1'b0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      compare();

      // mid-run reset empties the fifo
      if (cycle == CYCLES / 2) begin
        rst = 1'b1;
        @(posedge clk);
        model.delete();
        #1 rst = 1'b0;
        compare();
      end

      pop = !empty && ($urandom % 3 != 0);
      push = (!full || pop) && ($urandom % 2 != 0);
      push_data = WIDTH'($urandom);
      if (push && full) begin
        full_pushes++;
      end
      @(posedge clk);
      if (pop) begin
        void'(model.pop_front());
      end
      if (push) begin
        model.push_back(push_data);
      end
      #1;
    end

    if (full_pushes == 0) begin
      failed++;
      $error("no push and pop on a full fifo was exercised");
    end

    $display("fifo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "fifo test failed");
    end
    $finish;
  end

endmodule
