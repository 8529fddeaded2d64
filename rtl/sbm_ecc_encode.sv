// Check bits of one 64-bit word under the (72,64) SEC-DED code.
module sbm_ecc_encode
  import sbm_pkg::*;
(
    input  logic [ ECC_DATA_W-1:0] data,
    output logic [ECC_CHECK_W-1:0] check
);

  for (genvar i = 0; i < ECC_CHECK_W; i++) begin : g_check
    assign check[i] = ^(data & ECC_H_ROWS[i]);
  end

endmodule
