// Checker of the write-side check bits and the injection of one pseudo-channel.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_ecc_wrdata_chk
  import sbm_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ecc_enable,
    input wrdata_phase_t [NUM_PHASES-1:0] pc_wrdata,
    input ecc_inject_t                    regs_ecc_inject,
    input wrdata_phase_t [NUM_PHASES-1:0] ecc_wrdata,
    input logic                           wr_inject_taken,
    // internal state
    input logic          [  NUM_PHASES:0] second_half,
    input logic                           carry_q
);

  // BURSTS
  // Each burst fills two adjacent phases, which the first-half count relies on
  for (genvar k = 0; k < NUM_PHASES - 1; k++) begin : g_pair
    a_second_half_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
      pc_wrdata[k].en && !second_half[k] |-> pc_wrdata[k+1].en)
    else
      $error(
          "ECC write data: burst starting in phase %0d has no second half in phase %0d", k, k + 1
      );
  end

  a_second_half_spills :
  assert property (@(posedge clk) disable iff (!rst_n) second_half[NUM_PHASES] |=> pc_wrdata[0].en)
  else $error("ECC write data: burst starting in phase 3 has no second half in the next cycle");

  // PASS-THROUGH AND CHECK LANES
  a_off_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) !ecc_enable |-> ecc_wrdata == pc_wrdata)
  else $error("ECC write data: changed with ECC off");

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_phase
    a_on_data_unchanged :
    assert property (@(posedge clk) disable iff (!rst_n)
      ecc_enable |-> ecc_wrdata[k].en == pc_wrdata[k].en && ecc_wrdata[k].data == pc_wrdata[k].data)
    else $error("ECC write data: phase %0d data or enable changed", k);
  end

  // INJECTION
  a_taken_armed :
  assert property (@(posedge clk) disable iff (!rst_n) wr_inject_taken |-> regs_ecc_inject.valid)
  else $error("ECC write data: injection taken while not armed");

  a_carry_lands :
  assert property (@(posedge clk) disable iff (!rst_n) carry_q |-> pc_wrdata[0].en && second_half[0])
  else $error("ECC write data: carried injection has no second half to land in");

endmodule

bind sbm_ecc_wrdata sbm_ecc_wrdata_chk u_ecc_wrdata_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ecc_enable     (ecc_enable),
    .pc_wrdata      (pc_wrdata),
    .regs_ecc_inject(regs_ecc_inject),
    .ecc_wrdata     (ecc_wrdata),
    .wr_inject_taken(wr_inject_taken),
    .second_half    (second_half),
    .carry_q        (carry_q)
);
