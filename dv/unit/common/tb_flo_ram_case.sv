module tb_flo_ram_case #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 16,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output int   collisions,
    output bit   done
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              sp_en;
  logic              sp_we;
  logic [ADDR_W-1:0] sp_addr;
  logic [ WIDTH-1:0] sp_wdata;
  logic [ WIDTH-1:0] sp_rdata;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] sp_model        [DEPTH];
  logic [ WIDTH-1:0] tp_model        [DEPTH];
  bit                sp_known        [DEPTH];
  bit                tp_known        [DEPTH];
  logic [ WIDTH-1:0] sp_expect;
  logic [ WIDTH-1:0] rd_expect;
  bit                sp_expect_known;
  bit                rd_expect_known;
  bit                rd_collision;

  flo_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) sp (
      .clk  (clk),
      .en   (sp_en),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  flo_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) tp (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%0dx%0d: %s", WIDTH, DEPTH, what);
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    collisions = 0;
    done = 1'b0;
    sp_en = 1'b0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    sp_expect_known = 1'b0;
    rd_expect_known = 1'b0;
    rd_collision = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      sp_known[i] = 1'b0;
      tp_known[i] = 1'b0;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // read data holds until the next read
      if (sp_expect_known) begin
        check(sp_rdata === sp_expect, $sformatf("sp read %h, expected %h", sp_rdata, sp_expect));
      end
      if (rd_expect_known) begin
        check(rd_data === rd_expect, $sformatf("1r1w read %h, expected %h", rd_data, rd_expect));
      end
`ifndef VERILATOR
      if (rd_collision) begin
        check($isunknown(rd_data), "1r1w collision did not read x");
      end
`endif

      // writes lead early so that reads find known words
      sp_en = ($urandom % 4) != 0;
      sp_we = (cycle < DEPTH) ? 1'b1 : 1'($urandom);
      sp_addr = ADDR_W'($urandom % DEPTH);
      sp_wdata = random_word();
      wr_en = (cycle < DEPTH) ? 1'b1 : 1'($urandom);
      wr_addr = ADDR_W'($urandom % DEPTH);
      wr_data = random_word();
      rd_en = ($urandom % 3) != 0;
      rd_addr = ($urandom % 8 == 0) ? wr_addr : ADDR_W'($urandom % DEPTH);

      @(posedge clk);
      if (sp_en && !sp_we) begin
        sp_expect = sp_model[sp_addr];
        sp_expect_known = sp_known[sp_addr];
      end
      if (sp_en && sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_known[sp_addr] = 1'b1;
      end
      if (rd_en) begin
        rd_collision = wr_en && wr_addr == rd_addr;
        rd_expect = tp_model[rd_addr];
        rd_expect_known = tp_known[rd_addr] && !rd_collision;
        if (rd_collision) begin
          collisions++;
        end
      end
      if (wr_en) begin
        tp_model[wr_addr] = wr_data;
        tp_known[wr_addr] = 1'b1;
      end
    end

    done = 1'b1;
  end

endmodule
