module flo_secded_enc (
    input  wire [63:0] data,
    output wire [71:0] code
);

  wire [511:0] rows;

  flo_secded_matrix matrix (.rows(rows));

  genvar row;
  generate
    for (row = 0; row < 8; row = row + 1) begin : g_check
      assign code[64+row] = ^(data & rows[64*row+:64]);
    end
  endgenerate

  assign code[63:0] = data;

endmodule
