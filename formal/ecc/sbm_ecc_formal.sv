// Formal harness of the SEC-DED encoder and decoder over every data word and error pattern.
module sbm_ecc_formal
  import sbm_pkg::*;
(
    input logic [            ECC_DATA_W-1:0] data,
    input logic [ECC_DATA_W+ECC_CHECK_W-1:0] flips
);

  localparam int unsigned CODE_W = ECC_DATA_W + ECC_CHECK_W;

  // ENCODE, CORRUPT AND DECODE
  logic [ECC_CHECK_W-1:0] check;
  logic [     CODE_W-1:0] received;
  logic [ ECC_DATA_W-1:0] corrected;
  logic [ECC_CHECK_W-1:0] syndrome;
  logic                   correctable;
  logic                   uncorrectable;

  sbm_ecc_encode u_encode (
      .data (data),
      .check(check)
  );

  assign received = {check, data} ^ flips;

  sbm_ecc_decode u_decode (
      .data          (received[ECC_DATA_W-1:0]),
      .check         (received[CODE_W-1:ECC_DATA_W]),
      .data_corrected(corrected),
      .syndrome      (syndrome),
      .correctable   (correctable),
      .uncorrectable (uncorrectable)
  );

  // PROPERTIES
  // The logic holds no state, so the inputs of one step cover every case. The checks are
  // combinational, so they apply to the inputs of the step itself.
  logic [$clog2(CODE_W+1)-1:0] weight;

  always_comb begin
    weight = '0;
    for (int p = 0; p < CODE_W; p++) weight += $bits(weight)'(flips[p]);
  end

  always_comb begin
    if (weight == 0) begin
      assert (!correctable && !uncorrectable && syndrome == '0 && corrected == data);
    end
    if (weight == 1) begin
      assert (correctable && !uncorrectable && syndrome != '0 && corrected == data);
    end
    if (weight == 2) begin
      assert (uncorrectable && !correctable && corrected == received[ECC_DATA_W-1:0]);
    end
  end

  // Every case is reachable, so the properties do not hold by an empty premise
  always_comb begin
    cover (weight == 1 && flips[CODE_W-1]);
    cover (weight == 2 && flips[0] && flips[CODE_W-1]);
  end

endmodule
