// Exhaustive single-bit and double-bit error testbench of the SEC-DED encoder and decoder.
module tb_ecc;
  import sbm_pkg::*;

  localparam int unsigned CODE_W = ECC_DATA_W + ECC_CHECK_W;
  localparam int unsigned WORDS = 12;  // random data words per seed, after all zeros and all ones

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic [ ECC_DATA_W-1:0] enc_data;
  logic [ECC_CHECK_W-1:0] enc_check;
  logic [ ECC_DATA_W-1:0] dec_data;
  logic [ECC_CHECK_W-1:0] dec_check;
  logic [ ECC_DATA_W-1:0] dec_corrected;
  logic [ECC_CHECK_W-1:0] dec_syndrome;
  logic                   dec_correctable;
  logic                   dec_uncorrectable;

  sbm_ecc_encode u_encode (
      .data (enc_data),
      .check(enc_check)
  );

  sbm_ecc_decode u_decode (
      .data          (dec_data),
      .check         (dec_check),
      .data_corrected(dec_corrected),
      .syndrome      (dec_syndrome),
      .correctable   (dec_correctable),
      .uncorrectable (dec_uncorrectable)
  );

  // CHECK BOOKKEEPING
  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // REFERENCE CODE
  // Built from the definition of the code, not from the package table: the 56 columns of weight 3
  // in lexicographic order of their bits, then five adjacent bits rotated left by 0 to 7, then a
  // unit column per check bit.
  logic [ECC_CHECK_W-1:0] column[CODE_W];

  function automatic logic [ECC_CHECK_W-1:0] rotate_five(int shift);
    logic [2*ECC_CHECK_W-1:0] wide;
    wide = (2 * ECC_CHECK_W)'(8'h1F) << shift;
    return wide[ECC_CHECK_W-1:0] | wide[2*ECC_CHECK_W-1:ECC_CHECK_W];
  endfunction

  task automatic build_code();
    int n = 0;
    for (int a = 0; a < ECC_CHECK_W; a++) begin
      for (int b = a + 1; b < ECC_CHECK_W; b++) begin
        for (int c = b + 1; c < ECC_CHECK_W; c++) begin
          column[n] = ECC_CHECK_W'((1 << a) | (1 << b) | (1 << c));
          n++;
        end
      end
    end
    for (int s = 0; s < ECC_CHECK_W; s++) begin
      column[n] = rotate_five(s);
      n++;
    end
    for (int i = 0; i < ECC_CHECK_W; i++) column[ECC_DATA_W+i] = ECC_CHECK_W'(1 << i);
    check(n == ECC_DATA_W, $sformatf("%0d data columns built", n));
  endtask

  // Hsiao conditions: distinct nonzero odd-weight columns, data columns of weight 3 or more, every
  // check bit over the same number of data bits
  task automatic check_code();
    int row_ones[ECC_CHECK_W];
    for (int i = 0; i < ECC_CHECK_W; i++) row_ones[i] = 0;
    for (int j = 0; j < CODE_W; j++) begin
      int weight = $countones(column[j]);
      check(weight % 2 == 1, $sformatf("column %0d has even weight %0d", j, weight));
      if (j < ECC_DATA_W) begin
        check(weight >= 3, $sformatf("data column %0d has weight %0d", j, weight));
        for (int i = 0; i < ECC_CHECK_W; i++) row_ones[i] += int'(column[j][i]);
      end
      for (int k = j + 1; k < CODE_W; k++) begin
        check(column[j] != column[k], $sformatf("columns %0d and %0d are equal", j, k));
      end
    end
    for (int i = 0; i < ECC_CHECK_W; i++) begin
      check(row_ones[i] == row_ones[0], $sformatf(
            "check bit %0d covers %0d data bits, check bit 0 %0d", i, row_ones[i], row_ones[0]));
    end
  endtask

  // The package table must be the code above
  task automatic check_table();
    for (int j = 0; j < ECC_DATA_W; j++) begin
      logic [ECC_CHECK_W-1:0] table_column;
      for (int i = 0; i < ECC_CHECK_W; i++) table_column[i] = ECC_H_ROWS[i][j];
      check(table_column == column[j], $sformatf(
            "package column %0d is 0x%02h, expected 0x%02h", j, table_column, column[j]));
    end
  endtask

  function automatic logic [ECC_CHECK_W-1:0] ref_check(logic [ECC_DATA_W-1:0] data);
    logic [ECC_CHECK_W-1:0] result = '0;
    for (int j = 0; j < ECC_DATA_W; j++) begin
      if (data[j]) result ^= column[j];
    end
    return result;
  endfunction

  // STIMULUS
  // A case is applied at the falling edge, checked by value at once and by the properties below at
  // the next rising edge.
  logic [ ECC_DATA_W-1:0] sent_data;
  logic [ECC_CHECK_W-1:0] sent_check;
  logic [     CODE_W-1:0] error_bits;
  logic [     CODE_W-1:0] received;

  assign received  = {sent_check, sent_data} ^ error_bits;
  assign dec_data  = received[ECC_DATA_W-1:0];
  assign dec_check = received[CODE_W-1:ECC_DATA_W];

  int cases_clean = 0;
  int cases_single = 0;
  int cases_double = 0;

  task automatic apply(input logic [ECC_DATA_W-1:0] data, input logic [CODE_W-1:0] flips);
    logic [ECC_CHECK_W-1:0] expected_syndrome;
    @(negedge clk);
    enc_data   = data;
    sent_data  = data;
    sent_check = ref_check(data);
    error_bits = flips;
    #1;
    check(enc_check == sent_check, $sformatf(
          "encoder: data 0x%016h gives 0x%02h, expected 0x%02h", data, enc_check, sent_check));
    expected_syndrome = '0;
    for (int p = 0; p < CODE_W; p++) begin
      if (flips[p]) expected_syndrome ^= column[p];
    end
    check(dec_syndrome == expected_syndrome, $sformatf(
          "data 0x%016h flips %h: syndrome 0x%02h, expected 0x%02h",
          data,
          flips,
          dec_syndrome,
          expected_syndrome
          ));
    unique case ($countones(
        flips
    ))
      0: begin
        check(!dec_correctable && !dec_uncorrectable && dec_corrected == data, $sformatf(
              "clean 0x%016h: correctable %0b, uncorrectable %0b, data 0x%016h",
              data,
              dec_correctable,
              dec_uncorrectable,
              dec_corrected
              ));
        cases_clean++;
      end
      1: begin
        check(dec_correctable && !dec_uncorrectable && dec_corrected == data, $sformatf(
              "0x%016h flips %h: correctable %0b, uncorrectable %0b, data 0x%016h",
              data,
              flips,
              dec_correctable,
              dec_uncorrectable,
              dec_corrected
              ));
        cases_single++;
      end
      default: begin
        check(!dec_correctable && dec_uncorrectable && dec_corrected == dec_data, $sformatf(
              "0x%016h flips %h: correctable %0b, uncorrectable %0b, data 0x%016h",
              data,
              flips,
              dec_correctable,
              dec_uncorrectable,
              dec_corrected
              ));
        cases_double++;
      end
    endcase
  endtask

  task automatic all_errors(input logic [ECC_DATA_W-1:0] data);
    apply(data, '0);
    for (int p = 0; p < CODE_W; p++) begin
      apply(data, CODE_W'(1) << p);
    end
    for (int p = 0; p < CODE_W; p++) begin
      for (int q = p + 1; q < CODE_W; q++) begin
        apply(data, (CODE_W'(1) << p) | (CODE_W'(1) << q));
      end
    end
  endtask

  // PROPERTIES
  // The proven properties, restated on the applied case: a single-bit error anywhere in the
  // codeword is corrected, a double-bit error is flagged and leaves the data as read.
  int                          property_failures = 0;
  logic [$clog2(CODE_W+1)-1:0] error_weight;

  assign error_weight = $countones(error_bits);

  a_clean_passes :
  assert property (@(posedge clk) error_weight == 0 |->
      !dec_correctable && !dec_uncorrectable && dec_corrected == sent_data)
  else begin
    property_failures++;
    $error("clean word flagged or changed");
  end

  a_single_corrected :
  assert property (@(posedge clk) error_weight == 1 |->
      dec_correctable && !dec_uncorrectable && dec_corrected == sent_data)
  else begin
    property_failures++;
    $error("single-bit error not corrected");
  end

  a_double_flagged :
  assert property (@(posedge clk) error_weight == 2 |->
      dec_uncorrectable && !dec_correctable && dec_corrected == dec_data)
  else begin
    property_failures++;
    $error("double-bit error not flagged");
  end

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    enc_data   = '0;
    sent_data  = '0;
    sent_check = '0;
    error_bits = '0;

    build_code();
    check_code();
    check_table();

    all_errors('0);
    all_errors('1);
    for (int w = 0; w < WORDS; w++) begin
      all_errors({$urandom(), $urandom()});
    end

    @(negedge clk);
    check(property_failures == 0, $sformatf("%0d property failures", property_failures));
    check(cases_single == (WORDS + 2) * CODE_W, $sformatf("%0d single-bit cases", cases_single));
    check(cases_double == (WORDS + 2) * CODE_W * (CODE_W - 1) / 2, $sformatf(
          "%0d double-bit cases", cases_double));
    $display("ecc: %0d words, %0d clean, %0d single-bit and %0d double-bit cases", WORDS + 2,
             cases_clean, cases_single, cases_double);
    $display("ecc: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "ecc: failed");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "ecc: timeout");
  end

endmodule
