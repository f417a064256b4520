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

endmodule
