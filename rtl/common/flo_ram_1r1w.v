module flo_ram_1r1w #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input  wire                                         clk,
    input  wire                                         wr_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input  wire [                            WIDTH-1:0] wr_data,
    input  wire                                         rd_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_addr,
    output wire [                            WIDTH-1:0] rd_data
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // arrays up to this size stay flops
  localparam FLOP_MAX_BITS = 4096;

  // fakeregfile_128x64 is left out because the router leaves spacing faults
  // at its pins, whose power rails lie 24 nm inside the edge
  localparam USE_MACRO = WIDTH * DEPTH > FLOP_MAX_BITS;

  // tile geometry
  localparam TILE_W = 64;
  localparam TILE_ADDR_W = 6;
  localparam TILE_D = 1 << TILE_ADDR_W;
  localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam FULL_ADDR_W = TILE_ADDR_W + ROW_W;
  localparam PAD_W = COLS * TILE_W;

  generate
    if (!USE_MACRO) begin : flops

      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
`ifndef SYNTHESIS
          // a read of the address being written returns x in simulation, so a
          // caller that forgets its bypass is caught
          if (wr_en && (wr_addr == rd_addr)) begin
            rd_data_reg <= {WIDTH{1'bx}};
          end
`endif
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : macros

      reg  [FULL_ADDR_W-1:0] full_wr_addr;
      reg  [FULL_ADDR_W-1:0] full_rd_addr;
      reg  [      PAD_W-1:0] pad_wr_data;
      wire [TILE_ADDR_W-1:0] tile_wr_addr;
      wire [TILE_ADDR_W-1:0] tile_rd_addr;
      wire [      ROW_W-1:0] wr_row;
      wire [      ROW_W-1:0] rd_row;
      // columns past WIDTH are never read
      // verilator lint_off UNUSEDSIGNAL
      wire [ ROWS*PAD_W-1:0] tile_rd_data;
      // verilator lint_on UNUSEDSIGNAL

      always @(*) begin
        full_wr_addr = {FULL_ADDR_W{1'b0}};
        full_wr_addr[ADDR_W-1:0] = wr_addr;
        full_rd_addr = {FULL_ADDR_W{1'b0}};
        full_rd_addr[ADDR_W-1:0] = rd_addr;
        pad_wr_data = {PAD_W{1'b0}};
        pad_wr_data[WIDTH-1:0] = wr_data;
      end

      assign tile_wr_addr = full_wr_addr[TILE_ADDR_W-1:0];
      assign tile_rd_addr = full_rd_addr[TILE_ADDR_W-1:0];
      assign wr_row = full_wr_addr[FULL_ADDR_W-1:TILE_ADDR_W];
      assign rd_row = full_rd_addr[FULL_ADDR_W-1:TILE_ADDR_W];

      genvar tile_row;
      genvar tile_col;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : rows
        localparam [ROW_W-1:0] ROW_INDEX = tile_row;
        wire wen = wr_en && (wr_row == ROW_INDEX);
        wire ren = rd_en && (rd_row == ROW_INDEX);

        for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : cols
          localparam LSB = tile_row * PAD_W + tile_col * TILE_W;

          fakeregfile_64x64 macro (
              .wclk     (clk),
              .wen_in   (wen),
              .waddr_in (tile_wr_addr),
              .wdata_in (pad_wr_data[tile_col*TILE_W+:TILE_W]),
              .wmask_in ({TILE_W{1'b1}}),
              .rclk     (clk),
              .ren_in   (ren),
              .raddr_in (tile_rd_addr),
              .rdata_out(tile_rd_data[LSB+:TILE_W])
          );
        end
      end

      // read row mux
      if (ROWS == 1) begin : one_row
        assign rd_data = tile_rd_data[WIDTH-1:0];
      end else begin : row_mux
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            read_row_reg <= rd_row;
          end
        end

        assign rd_data = tile_rd_data[read_row_reg*PAD_W+:WIDTH];
      end

    end
  endgenerate

endmodule
