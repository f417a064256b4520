module flo_lane_enc #(
    parameter DATA_W = 13
) (
    input  wire [  DATA_W-1:0] data,
    output wire [DATA_W+8-1:0] lane
);

  wire [71:0] code;

  flo_secded_enc enc (
      .data({{(64 - DATA_W) {1'b0}}, data}),
      .code(code)
  );

  assign lane = {code[71:64], data};

  wire unused_code = &{1'b0, code[63:0]};

endmodule
