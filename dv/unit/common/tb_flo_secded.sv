module tb_flo_secded;

  localparam int WORDS = 10;

  logic [63:0] enc_data;
  logic [71:0] enc_code;
  logic [71:0] dec_code;
  logic [63:0] dec_data;
  logic        dec_single;
  logic        dec_double;

  int          passed;
  int          failed;

  flo_secded_enc enc (
      .data(enc_data),
      .code(enc_code)
  );

  flo_secded_dec dec (
      .code  (dec_code),
      .data  (dec_data),
      .single(dec_single),
      .double(dec_double)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  task automatic check_matrix();
    logic [7:0] columns   [64];
    int         row_weight[ 8];
    int         total;

    total = 0;
    row_weight = '{default: 0};
    for (int k = 0; k < 64; k++) begin
      enc_data = 64'd1 << k;
      #1;
      columns[k] = enc_code[71:64];
      total += $countones(columns[k]);
      for (int r = 0; r < 8; r++) begin
        row_weight[r] += columns[k][r];
      end
      check($countones(columns[k]) % 2 == 1 && $countones(columns[k]) >= 3, $sformatf(
            "column %0d = %b is not odd weight 3 or more", k, columns[k]));
      for (int j = 0; j < k; j++) begin
        check(columns[j] != columns[k], $sformatf("columns %0d and %0d are equal", j, k));
      end
    end

    // 56 weight-3 columns and 8 of weight 5
    check(total == 56 * 3 + 8 * 5, $sformatf("total weight %0d is not minimal", total));
    for (int r = 0; r < 8; r++) begin
      check(row_weight[r] == 26, $sformatf("row %0d has weight %0d", r, row_weight[r]));
    end
  endtask

  task automatic check_word(input logic [63:0] word);
    logic [71:0] code;

    enc_data = word;
    #1;
    code = enc_code;
    check(code[63:0] == word, "data bits not passed through");

    dec_code = code;
    #1;
    check(dec_data == word && !dec_single && !dec_double, $sformatf(
          "clean word %h flagged or changed", word));

    for (int i = 0; i < 72; i++) begin
      dec_code = code ^ (72'd1 << i);
      #1;
      check(dec_data == word && dec_single && !dec_double, $sformatf(
            "word %h single error at %0d: data %h single %b double %b",
            word,
            i,
            dec_data,
            dec_single,
            dec_double
            ));
    end

    for (int i = 0; i < 72; i++) begin
      for (int j = i + 1; j < 72; j++) begin
        dec_code = code ^ (72'd1 << i) ^ (72'd1 << j);
        #1;
        check(!dec_single && dec_double, $sformatf(
              "word %h double error at %0d,%0d: single %b double %b",
              word,
              i,
              j,
              dec_single,
              dec_double
              ));
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;

    check_matrix();

    check_word(64'd0);
    check_word({64{1'b1}});
    for (int n = 0; n < WORDS; n++) begin
      check_word({$urandom, $urandom});
    end

    $display("secded: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "secded test failed");
    end
    $finish;
  end

endmodule
