// Check bits on the write-mask lanes of one pseudo-channel's write data.
module sbm_ecc_wrdata
  import sbm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           ecc_enable,
    input  wrdata_phase_t [NUM_PHASES-1:0] pc_wrdata,
    input  ecc_inject_t                    regs_ecc_inject,
    output wrdata_phase_t [NUM_PHASES-1:0] ecc_wrdata,
    output logic                           wr_inject_taken   // pulse
);

  // BURST HALVES
  // Every write fills two consecutive data phases, the second possibly in phase 0 of the next cycle,
  // so counting enabled phases tells the first half of a burst from the second.
  logic                second_half_q;
  logic [NUM_PHASES:0] second_half;  // before phase k, and after the last

  always_comb begin
    logic parity;
    parity = second_half_q;
    for (int k = 0; k < NUM_PHASES; k++) begin
      second_half[k] = parity;
      parity ^= pc_wrdata[k].en;
    end
    second_half[NUM_PHASES] = parity;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_half_q <= 1'b0;
    end else begin
      second_half_q <= second_half[NUM_PHASES];
    end
  end

  // INJECTION
  // The flip goes to the first burst that starts while it is armed. A word of the second half of a
  // burst that starts in phase 3 is flipped in phase 0 of the next cycle.
  logic [ NUM_PHASES-1:0]                burst_start;
  logic [ NUM_PHASES-1:0]                first_start;
  logic [ NUM_PHASES-1:0][DFI_ECC_W-1:0] phase_flip;
  logic                                  carry_q;
  logic                                  carry_d;
  logic [ECC_CHECK_W-1:0]                carry_flip_q;
  logic                                  carry_upper_q;

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_start
    assign burst_start[k] = pc_wrdata[k].en && !second_half[k];
  end

  always_comb begin
    first_start = '0;
    for (int k = NUM_PHASES - 1; k >= 0; k--) begin
      if (burst_start[k]) first_start = NUM_PHASES'(1) << k;
    end
    if (!regs_ecc_inject.valid) first_start = '0;
  end

  assign wr_inject_taken = first_start != '0;

  always_comb begin
    phase_flip = '0;
    carry_d    = 1'b0;
    if (carry_q) begin
      phase_flip[0][ECC_CHECK_W*carry_upper_q+:ECC_CHECK_W] = carry_flip_q;
    end
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (first_start[k]) begin
        if (!regs_ecc_inject.word[1]) begin
          phase_flip[k][ECC_CHECK_W*regs_ecc_inject.word[0]+:ECC_CHECK_W] = regs_ecc_inject.flip;
        end else if (k < NUM_PHASES - 1) begin
          phase_flip[k+1][ECC_CHECK_W*regs_ecc_inject.word[0]+:ECC_CHECK_W] = regs_ecc_inject.flip;
        end else begin
          carry_d = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= 1'b0;
    end else begin
      carry_q <= carry_d;
    end
  end

  always_ff @(posedge clk) begin
    if (carry_d) begin
      carry_flip_q  <= regs_ecc_inject.flip;
      carry_upper_q <= regs_ecc_inject.word[0];
    end
  end

  // CHECK BITS
  // A poisoned word keeps the encoding of its data XOR a fixed even-weight pattern, so every later
  // read of it decodes as uncorrectable whatever the data.
  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_phase
    logic [DFI_ECC_W-1:0] check;
    logic [DFI_ECC_W-1:0] poison;

    for (genvar w = 0; w < ECC_PHASE_WORDS; w++) begin : g_word
      sbm_ecc_encode u_encode (
          .data (pc_wrdata[k].data[ECC_DATA_W*w+:ECC_DATA_W]),
          .check(check[ECC_CHECK_W*w+:ECC_CHECK_W])
      );

      assign poison[ECC_CHECK_W*w+:ECC_CHECK_W] = pc_wrdata[k].poison[w] ? ECC_POISON : '0;
    end

    always_comb begin
      ecc_wrdata[k] = pc_wrdata[k];
      if (ecc_enable) begin
        ecc_wrdata[k].mask = check ^ poison ^ phase_flip[k];
      end
    end
  end

endmodule
