module flo_lane_dec #(
    parameter DATA_W = 13
) (
    input  wire [DATA_W+8-1:0] lane,
    output wire [  DATA_W-1:0] data,
    output wire                single,
    output wire                lost
);

  wire [63:0] word;
  wire [63:0] fixed;
  wire        double_error;

  // the missing data bits are zero, so the shortened code needs no other decoder
  assign word = {{(64 - DATA_W) {1'b0}}, lane[DATA_W-1:0]};

  flo_secded_dec dec (
      .code  ({lane[DATA_W+:8], word}),
      .data  (fixed),
      .single(single),
      .double(double_error)
  );

  assign data = fixed[DATA_W-1:0];
  assign lost = double_error;

  // a full 64-bit lane leaves no bits above the data
  generate
    if (DATA_W < 64) begin : g_short
      wire unused_bits = &{1'b0, fixed[63:DATA_W]};
    end
  endgenerate

endmodule
