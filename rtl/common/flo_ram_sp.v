module flo_ram_sp #(
    parameter WIDTH = 8,
    parameter DEPTH = 16
) (
    input  wire                                         clk,
    input  wire                                         en,
    input  wire                                         we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  wire [                            WIDTH-1:0] wdata,
    output wire [                            WIDTH-1:0] rdata
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // arrays up to this size stay flops
  localparam FLOP_MAX_BITS = 4096;

  // macro choice by least total area (um2)
  localparam KIND_FLOPS = 0;
  localparam KIND_64X256 = 1;
  localparam KIND_256X256 = 2;
  localparam KIND_2048X39 = 3;
  localparam AREA_64X256 = ((WIDTH + 255) / 256) * ((DEPTH + 63) / 64) * 1517;
  localparam AREA_256X256 = ((WIDTH + 255) / 256) * ((DEPTH + 255) / 256) * 2752;
  localparam AREA_2048X39 = ((WIDTH + 38) / 39) * ((DEPTH + 2047) / 2048) * 3354;
  localparam KIND = (WIDTH * DEPTH <= FLOP_MAX_BITS) ? KIND_FLOPS :
      ((AREA_64X256 <= AREA_256X256) && (AREA_64X256 <= AREA_2048X39)) ? KIND_64X256 :
      (AREA_256X256 <= AREA_2048X39) ? KIND_256X256 : KIND_2048X39;

  // tile geometry
  localparam TILE_W = (KIND == KIND_2048X39) ? 39 : 256;
  localparam TILE_ADDR_W = (KIND == KIND_64X256) ? 6 : (KIND == KIND_256X256) ? 8 : 11;
  localparam TILE_D = 1 << TILE_ADDR_W;
  localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
  localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam FULL_ADDR_W = TILE_ADDR_W + ROW_W;
  localparam PAD_W = COLS * TILE_W;

  generate
    if (KIND == KIND_FLOPS) begin : flops

      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem_reg[addr] <= wdata;
          end else begin
            rdata_reg <= mem_reg[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : macros

      reg  [FULL_ADDR_W-1:0] full_addr;
      reg  [      PAD_W-1:0] pad_wdata;
      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [      ROW_W-1:0] row;
      // columns past WIDTH are never read
      // verilator lint_off UNUSEDSIGNAL
      wire [ ROWS*PAD_W-1:0] tile_rdata;
      // verilator lint_on UNUSEDSIGNAL

      always @(*) begin
        full_addr = {FULL_ADDR_W{1'b0}};
        full_addr[ADDR_W-1:0] = addr;
        pad_wdata = {PAD_W{1'b0}};
        pad_wdata[WIDTH-1:0] = wdata;
      end

      assign tile_addr = full_addr[TILE_ADDR_W-1:0];
      assign row = full_addr[FULL_ADDR_W-1:TILE_ADDR_W];

      genvar tile_row;
      genvar tile_col;
      for (tile_row = 0; tile_row < ROWS; tile_row = tile_row + 1) begin : rows
        localparam [ROW_W-1:0] ROW_INDEX = tile_row;
        wire ce = en && (row == ROW_INDEX);

        for (tile_col = 0; tile_col < COLS; tile_col = tile_col + 1) begin : cols
          localparam LSB = tile_row * PAD_W + tile_col * TILE_W;

          if (KIND == KIND_64X256) begin : ram
            fakeram7_64x256 macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (pad_wdata[tile_col*TILE_W+:TILE_W]),
                .rd_out (tile_rdata[LSB+:TILE_W])
            );
          end else if (KIND == KIND_256X256) begin : ram
            fakeram7_256x256 macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (pad_wdata[tile_col*TILE_W+:TILE_W]),
                .rd_out (tile_rdata[LSB+:TILE_W])
            );
          end else begin : ram
            fakeram7_2048x39 macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (pad_wdata[tile_col*TILE_W+:TILE_W]),
                .rd_out (tile_rdata[LSB+:TILE_W])
            );
          end
        end
      end

      // read row mux
      if (ROWS == 1) begin : one_row
        assign rdata = tile_rdata[WIDTH-1:0];
      end else begin : row_mux
        reg [ROW_W-1:0] read_row_reg;

        always @(posedge clk) begin
          if (en && !we) begin
            read_row_reg <= row;
          end
        end

        assign rdata = tile_rdata[read_row_reg*PAD_W+:WIDTH];
      end

    end
  endgenerate

endmodule
