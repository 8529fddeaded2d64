// Syndrome, single-bit correction and double-bit detection of one 72-bit codeword.
module sbm_ecc_decode
  import sbm_pkg::*;
(
    input  logic [ ECC_DATA_W-1:0] data,
    input  logic [ECC_CHECK_W-1:0] check,
    output logic [ ECC_DATA_W-1:0] data_corrected,
    output logic [ECC_CHECK_W-1:0] syndrome,
    output logic                   correctable,
    output logic                   uncorrectable
);

  // SYNDROME
  logic [ECC_CHECK_W-1:0] check_expected;

  sbm_ecc_encode u_encode (
      .data (data),
      .check(check_expected)
  );

  assign syndrome = check ^ check_expected;

  // CORRECTION
  logic [ECC_DATA_W-1:0] data_flip;
  logic                  check_flip;

  for (genvar j = 0; j < ECC_DATA_W; j++) begin : g_flip
    logic [ECC_CHECK_W-1:0] column;

    for (genvar i = 0; i < ECC_CHECK_W; i++) begin : g_row
      assign column[i] = ECC_H_ROWS[i][j];
    end

    assign data_flip[j] = syndrome == column;
  end

  assign check_flip     = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
  assign data_corrected = data ^ data_flip;

  // Every nonzero syndrome that names no single bit is an even-weight syndrome of a double-bit
  // error or an unused odd-weight one, and both are reported as uncorrectable.
  assign correctable    = check_flip || (data_flip != '0);
  assign uncorrectable  = (syndrome != '0) && !correctable;

endmodule
