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

endmodule
