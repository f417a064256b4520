// cell bank without contents, its read data is free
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
endmodule
