// Random testbench of the write-side check bits and check-bit injection of one pseudo-channel.
module tb_ecc_wrdata;
  import sbm_pkg::*;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_CYCLE = 9000;  // reset once in mid-stream

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic                           ecc_enable;
  wrdata_phase_t [NUM_PHASES-1:0] pc_wrdata;
  ecc_inject_t                    inject;
  wrdata_phase_t [NUM_PHASES-1:0] ecc_wrdata;
  logic                           inject_taken;

  sbm_ecc_wrdata u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ecc_enable     (ecc_enable),
      .pc_wrdata      (pc_wrdata),
      .regs_ecc_inject(inject),
      .ecc_wrdata     (ecc_wrdata),
      .wr_inject_taken(inject_taken)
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
  // Check bits from the definition of the code: data bits 0 to 55 take the weight-3 check-bit sets
  // in lexicographic order, data bits 56 to 63 five adjacent check bits rotated by 0 to 7.
  logic [ECC_CHECK_W-1:0] column[ECC_DATA_W];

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
      logic [2*ECC_CHECK_W-1:0] wide;
      wide      = (2 * ECC_CHECK_W)'(8'h1F) << s;
      column[n] = wide[ECC_CHECK_W-1:0] | wide[2*ECC_CHECK_W-1:ECC_CHECK_W];
      n++;
    end
  endtask

  function automatic logic [ECC_CHECK_W-1:0] ref_check(logic [ECC_DATA_W-1:0] data);
    logic [ECC_CHECK_W-1:0] result = '0;
    for (int j = 0; j < ECC_DATA_W; j++) begin
      if (data[j]) result ^= column[j];
    end
    return result;
  endfunction

  // STIMULUS AND EXPECTED OUTPUT
  // Bursts fill two adjacent phases, the second spilling into phase 0 of the next cycle when the
  // first is in phase 3. The generator numbers its bursts, so the testbench knows each phase's
  // burst and half without the DUT's count.
  int                     burst_count = 0;
  bit                     spill_pending = 1'b0;
  int                     spill_burst = 0;
  int                     phase_burst                                                [NUM_PHASES];
  bit                     phase_second                                               [NUM_PHASES];
  // Bursts that took an injection, with the word and pattern they took
  logic [ECC_CHECK_W-1:0] taken_flip[int];
  logic [ ECC_WORD_W-1:0] taken_word[int];
  int                     injections = 0;
  int                     injections_checked = 0;
  int                     bursts_checked = 0;
  int                     poisoned_checked = 0;

  // The specification's poison pattern: check bits 0 and 1 inverted
  localparam logic [ECC_CHECK_W-1:0] POISON_PATTERN = 8'h03;

  task automatic drive_cycle(input int density);
    bit started;
    pc_wrdata = '0;
    for (int k = 0; k < NUM_PHASES; k++) begin
      phase_burst[k]  = -1;
      phase_second[k] = 1'b0;
    end
    if (spill_pending) begin
      pc_wrdata[0].en = 1'b1;
      phase_burst[0]  = spill_burst;
      phase_second[0] = 1'b1;
      spill_pending   = 1'b0;
    end
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (phase_burst[k] >= 0) continue;
      started = ($urandom_range(99) < density);
      if (!started) continue;
      pc_wrdata[k].en = 1'b1;
      phase_burst[k]  = burst_count;
      if (k < NUM_PHASES - 1) begin
        pc_wrdata[k+1].en = 1'b1;
        phase_burst[k+1]  = burst_count;
        phase_second[k+1] = 1'b1;
      end else begin
        spill_pending = 1'b1;
        spill_burst   = burst_count;
      end
      burst_count++;
    end
    for (int k = 0; k < NUM_PHASES; k++) begin
      pc_wrdata[k].data = {$urandom(), $urandom(), $urandom(), $urandom()};
      pc_wrdata[k].mask = DFI_MASK_W'($urandom());
      for (int w = 0; w < ECC_PHASE_WORDS; w++) pc_wrdata[k].poison[w] = ($urandom_range(4) == 0);
    end
  endtask

  // The first burst that starts in a cycle with the injection armed takes it
  function automatic int first_start();
    for (int k = 0; k < NUM_PHASES; k++) begin
      if (phase_burst[k] >= 0 && !phase_second[k]) return phase_burst[k];
    end
    return -1;
  endfunction

  task automatic check_cycle();
    int start;
    start = first_start();
    if (inject.valid && start >= 0) begin
      taken_flip[start] = inject.flip;
      taken_word[start] = inject.word;
    end
    check(inject_taken == (inject.valid && start >= 0), $sformatf(
          "taken %0b with the injection %0s and %0s burst starting",
          inject_taken,
          inject.valid ? "armed" : "not armed",
          start >= 0 ? "a" : "no"
          ));

    for (int k = 0; k < NUM_PHASES; k++) begin
      logic [DFI_MASK_W-1:0] expected;
      logic [ECC_CHECK_W-1:0] flip;
      logic [ECC_WORD_W-1:0] word;
      check(ecc_wrdata[k].en == pc_wrdata[k].en && ecc_wrdata[k].data == pc_wrdata[k].data,
            $sformatf("phase %0d enable or data changed", k));
      if (!pc_wrdata[k].en) continue;
      if (ecc_enable) begin
        expected = {ref_check(pc_wrdata[k].data[127:64]), ref_check(pc_wrdata[k].data[63:0])};
        if (taken_flip.exists(phase_burst[k])) begin
          flip = taken_flip[phase_burst[k]];
          word = taken_word[phase_burst[k]];
        end else begin
          flip = '0;
          word = '0;
        end
        for (int w = 0; w < ECC_PHASE_WORDS; w++) begin
          if (pc_wrdata[k].poison[w]) begin
            expected[ECC_CHECK_W*w+:ECC_CHECK_W] ^= POISON_PATTERN;
            poisoned_checked++;
          end
        end
        if (flip != '0 && phase_second[k] == word[1]) begin
          expected[ECC_CHECK_W*word[0]+:ECC_CHECK_W] ^= flip;
          injections_checked++;
        end
        bursts_checked++;
      end else begin
        expected = pc_wrdata[k].mask;
      end
      check(ecc_wrdata[k].mask == expected, $sformatf(
            "phase %0d of burst %0d (%0s half): mask 0x%04h, expected 0x%04h",
            k,
            phase_burst[k],
            phase_second[k] ? "second" : "first",
            ecc_wrdata[k].mask,
            expected
            ));
    end
  endtask

  // SEQUENCE
  initial begin
    int seed;
    int density;
    bit taken_now;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    build_code();
    ecc_enable = 1'b0;
    pc_wrdata  = '0;
    inject     = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) begin
        density    = $urandom_range(100);
        ecc_enable = ($urandom_range(3) != 0);
        if (!ecc_enable) inject.valid = 1'b0;
      end

      // reset in mid-stream: the spilled half is lost and the count restarts
      if (cycle == RESET_CYCLE) begin
        rst_n         = 1'b0;
        spill_pending = 1'b0;
        pc_wrdata     = '0;
        inject        = '0;
        @(negedge clk);
        rst_n = 1'b1;
      end

      // arm a new injection now and then, as ECC_INJECT does with ECC on
      if (!inject.valid && ecc_enable && $urandom_range(40) == 0) begin
        inject.valid = 1'b1;
        inject.word  = ECC_WORD_W'($urandom());
        inject.flip  = ECC_CHECK_W'($urandom());
        injections++;
      end

      drive_cycle(density);
      #1;
      check_cycle();
      taken_now = inject_taken;
      @(negedge clk);
      if (taken_now) inject.valid = 1'b0;
    end

    check(injections_checked > 100, $sformatf("only %0d injected words checked", injections_checked
          ));
    check(poisoned_checked > 100, $sformatf("only %0d poisoned words checked", poisoned_checked));
    $display(
        "ecc_wrdata: %0d bursts, %0d phases checked with ECC on, %0d injections armed, %0d words injected",
        burst_count, bursts_checked, injections, injections_checked);
    $display("ecc_wrdata: %0d poisoned words checked", poisoned_checked);
    $display("ecc_wrdata: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "ecc_wrdata: failed");
    $finish;
  end

  initial begin
    #50ms;
    $fatal(1, "ecc_wrdata: timeout");
  end

endmodule
