module flo_secded_dec (
    input  wire [71:0] code,
    output wire [63:0] data,
    output wire        single,
    // the port name is fixed by the interface and only clashes with C++
    /* verilator lint_off SYMRSVDWORD */
    output wire        double
    /* verilator lint_on SYMRSVDWORD */
);

  wire [511:0] rows;
  wire [  7:0] syndrome;
  wire [ 63:0] flip;
  wire         check_hit;

  flo_secded_matrix matrix (.rows(rows));

  genvar row;
  genvar bit_index;
  generate
    for (row = 0; row < 8; row = row + 1) begin : g_syndrome
      assign syndrome[row] = code[64+row] ^ (^(code[63:0] & rows[64*row+:64]));
    end

    for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin : g_flip
      wire [7:0] column = {
        rows[448+bit_index],
        rows[384+bit_index],
        rows[320+bit_index],
        rows[256+bit_index],
        rows[192+bit_index],
        rows[128+bit_index],
        rows[64+bit_index],
        rows[bit_index]
      };
      assign flip[bit_index] = syndrome == column;
    end
  endgenerate

  // check-bit error, one-hot syndrome
  assign check_hit = (syndrome != 8'd0) && ((syndrome & (syndrome - 8'd1)) == 8'd0);

  assign data = code[63:0] ^ flip;

  // an odd syndrome that matches no column comes from three or more errors
  // and is reported as uncorrectable
  assign single = check_hit || (|flip);
  assign double = (syndrome != 8'd0) && !single;

endmodule
