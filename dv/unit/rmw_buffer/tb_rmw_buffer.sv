// Random testbench of the RMW buffer: fills, reads aligned with the write buffer, merge and poison.
module tb_rmw_buffer;
  import sbm_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned RESET_CYCLE = 17321;
  localparam int unsigned WORD_BYTES = 8;
  localparam int unsigned BLOCK_WORDS = AXI_DATA_W / 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  rmw_fill_t [COL_SLOTS-1:0]                      rr_rmw_fill;
  rmw_read_t [COL_SLOTS-1:0]                      sched_rmw_read;
  logic      [COL_SLOTS-1:0][     AXI_DATA_W-1:0] wq_wbuf_data;
  logic      [COL_SLOTS-1:0][     AXI_STRB_W-1:0] wq_wbuf_strb;
  logic      [COL_SLOTS-1:0][     AXI_DATA_W-1:0] rmw_wbuf_data;
  logic      [COL_SLOTS-1:0][     AXI_STRB_W-1:0] rmw_wbuf_strb;
  logic      [COL_SLOTS-1:0][ECC_BLOCK_WORDS-1:0] rmw_wbuf_poison;

  sbm_rmw_buffer u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rr_rmw_fill    (rr_rmw_fill),
      .sched_rmw_read (sched_rmw_read),
      .wq_wbuf_data   (wq_wbuf_data),
      .wq_wbuf_strb   (wq_wbuf_strb),
      .rmw_wbuf_data  (rmw_wbuf_data),
      .rmw_wbuf_strb  (rmw_wbuf_strb),
      .rmw_wbuf_poison(rmw_wbuf_poison)
  );

  // CHECK BOOKKEEPING
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR t=%0t: %s", $time, what);
    end
  endfunction

  // MODEL STATE
  // The old data and UE flags each entry holds, whether it has been filled since its last read, and the
  // reads named in the previous cycle, whose merged data are due in this one.
  logic [AXI_DATA_W-1:0] model_data[RMW_ENTRIES];
  logic [ECC_BLOCK_WORDS-1:0] model_ue[RMW_ENTRIES];
  bit model_filled[RMW_ENTRIES];
  rmw_read_t [COL_SLOTS-1:0] due_read;

  // Scenario counters, required to be nonzero at the end
  int unsigned merges;
  int unsigned scrub_merges;
  int unsigned poisoned_words;
  int unsigned covered_ue_words;  // UE word fully covered by the host, not poisoned
  int unsigned double_fills;
  int unsigned double_reads;
  int unsigned pass_throughs;

  function automatic logic [AXI_DATA_W-1:0] random_block();
    logic [AXI_DATA_W-1:0] block;
    for (int w = 0; w < BLOCK_WORDS; w++) block[w*32+:32] = $urandom();
    return block;
  endfunction

  // Strobes of a host write: full, empty, some words whole, or any bytes
  function automatic logic [AXI_STRB_W-1:0] random_strobes();
    logic [AXI_STRB_W-1:0] strb;
    case ($urandom_range(
        0, 4
    ))
      0: strb = '1;
      1: strb = '0;
      2: begin
        for (int w = 0; w < ECC_BLOCK_WORDS; w++) begin
          strb[w*WORD_BYTES+:WORD_BYTES] = ($urandom_range(0, 1) != 0) ? '1 : '0;
        end
      end
      3: begin
        strb = '1;
        strb[$urandom_range(0, AXI_STRB_W-1)] = 1'b0;
      end
      default: strb = $urandom();
    endcase
    return strb;
  endfunction

  // EXPECTED MERGE
  // Host bytes over the old ones, every byte written, and a word poisoned when its old data were
  // uncorrectable and the host did not write all eight of its bytes. A scrub has no host bytes.
  function automatic void check_slot(input int unsigned k);
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] host;
    logic [ECC_BLOCK_WORDS-1:0] poison;
    if (!due_read[k].valid) begin
      pass_throughs++;
      check(
          rmw_wbuf_data[k] == wq_wbuf_data[k] && rmw_wbuf_strb[k] == wq_wbuf_strb[k]
            && rmw_wbuf_poison[k] == '0,
          $sformatf("slot %0d changed a write that is not an RMW", k));
      return;
    end
    host   = due_read[k].scrub ? '0 : wq_wbuf_strb[k];
    data   = model_data[due_read[k].entry];
    poison = '0;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (host[b]) data[8*b+:8] = wq_wbuf_data[k][8*b+:8];
    end
    for (int w = 0; w < ECC_BLOCK_WORDS; w++) begin
      bit whole;
      whole = 1'b1;
      for (int b = 0; b < WORD_BYTES; b++) whole &= host[w*WORD_BYTES+b];
      if (model_ue[due_read[k].entry][w]) begin
        poison[w] = !whole;
        if (whole) covered_ue_words++;
        else poisoned_words++;
      end
    end
    merges++;
    if (due_read[k].scrub) scrub_merges++;
    check(rmw_wbuf_data[k] == data, $sformatf(
          "slot %0d entry %0d%s: merged data mismatch",
          k,
          due_read[k].entry,
          due_read[k].scrub ? " (scrub)" : ""
          ));
    check(rmw_wbuf_strb[k] == '1, $sformatf(
          "slot %0d entry %0d: strobes 0x%08h, not all ones", k, due_read[k].entry, rmw_wbuf_strb[k]
          ));
    check(rmw_wbuf_poison[k] == poison, $sformatf(
          "slot %0d entry %0d: poison %b, expected %b (old UE %b, host strobes 0x%08h)",
          k,
          due_read[k].entry,
          rmw_wbuf_poison[k],
          poison,
          model_ue[due_read[k].entry],
          host
          ));
  endfunction

  // STIMULUS
  // A fill never names an entry that is read in the same cycle, and the two fills and the two reads
  // of a cycle name different entries, as the pseudo-channel guarantees.
  function automatic void drive(input int unsigned fill_pct, input int unsigned read_pct);
    logic [RMW_ENTRIES-1:0] busy;
    rr_rmw_fill = '0;
    sched_rmw_read = '0;
    busy = '0;
    for (int k = 0; k < COL_SLOTS; k++) begin
      if (due_read[k].valid) busy[due_read[k].entry] = 1'b1;
    end

    for (int k = 0; k < COL_SLOTS; k++) begin
      int unsigned entry;
      if ($urandom_range(0, 99) >= fill_pct) continue;
      entry = $urandom_range(0, RMW_ENTRIES - 1);
      if (busy[entry]) continue;
      busy[entry] = 1'b1;
      rr_rmw_fill[k] = '{
          valid: 1'b1,
          entry: RMW_IDX_W'(entry),
          ce: ECC_BLOCK_WORDS'($urandom()),
          ue: ($urandom_range(0, 2) == 0) ? ECC_BLOCK_WORDS'($urandom()) : '0,
          data: random_block()
      };
      rr_rmw_fill[k].ce &= ~rr_rmw_fill[k].ue;
    end
    if (rr_rmw_fill[0].valid && rr_rmw_fill[1].valid) double_fills++;

    // Reads name entries that hold old data by the end of this cycle
    busy = '0;
    for (int k = 0; k < COL_SLOTS; k++) begin
      int unsigned entry;
      if ($urandom_range(0, 99) >= read_pct) continue;
      entry = $urandom_range(0, RMW_ENTRIES - 1);
      if (busy[entry]) continue;
      if (!model_filled[entry] && !(rr_rmw_fill[0].valid && rr_rmw_fill[0].entry == RMW_IDX_W'(entry))
          && !(rr_rmw_fill[1].valid && rr_rmw_fill[1].entry == RMW_IDX_W'(entry))) begin
        continue;
      end
      busy[entry] = 1'b1;
      sched_rmw_read[k] = '{
          valid: 1'b1,
          scrub: $urandom_range(0, 4) == 0,
          entry: RMW_IDX_W'(entry)
      };
    end
    if (sched_rmw_read[0].valid && sched_rmw_read[1].valid) double_reads++;

    // Write-buffer output: host data of the slots read in the previous cycle, noise otherwise
    for (int k = 0; k < COL_SLOTS; k++) begin
      wq_wbuf_data[k] = random_block();
      wq_wbuf_strb[k] = random_strobes();
    end
  endfunction

  // The fills of a cycle land at its closing edge
  function automatic void model_step();
    for (int k = 0; k < COL_SLOTS; k++) begin
      if (rr_rmw_fill[k].valid) begin
        model_data[rr_rmw_fill[k].entry] = rr_rmw_fill[k].data;
        model_ue[rr_rmw_fill[k].entry] = rr_rmw_fill[k].ue;
        model_filled[rr_rmw_fill[k].entry] = 1'b1;
      end
    end
    // An entry's old data are read once, by the write that holds it
    for (int k = 0; k < COL_SLOTS; k++) begin
      if (sched_rmw_read[k].valid) model_filled[sched_rmw_read[k].entry] = 1'b0;
    end
    due_read = sched_rmw_read;
  endfunction

  // SEQUENCE
  initial begin
    int unsigned seed;
    int unsigned fill_pct;
    int unsigned read_pct;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    merges = 0;
    scrub_merges = 0;
    poisoned_words = 0;
    covered_ue_words = 0;
    double_fills = 0;
    double_reads = 0;
    pass_throughs = 0;
    for (int e = 0; e < RMW_ENTRIES; e++) model_filled[e] = 1'b0;
    due_read = '0;
    rr_rmw_fill = '0;
    sched_rmw_read = '0;
    wq_wbuf_data = '0;
    wq_wbuf_strb = '0;
    fill_pct = 50;
    read_pct = 50;
    $display("rmw_buffer: seed %0d", seed);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 2000 == 0) begin
        fill_pct = $urandom_range(0, 100);
        read_pct = $urandom_range(0, 100);
      end

      // reset in mid-traffic: reads named before it are lost, and like the pseudo-channel the
      // testbench reads no entry again before it is filled anew
      if (cycle == RESET_CYCLE) begin
        rr_rmw_fill = '0;
        sched_rmw_read = '0;
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        due_read = '0;
        for (int e = 0; e < RMW_ENTRIES; e++) model_filled[e] = 1'b0;
        rst_n = 1'b1;
      end

      drive(fill_pct, read_pct);
      #1;
      for (int k = 0; k < COL_SLOTS; k++) check_slot(k);
      model_step();
      @(negedge clk);
    end

    check(merges > 1000 && scrub_merges > 100, $sformatf(
          "only %0d merges, %0d of scrubs", merges, scrub_merges));
    check(poisoned_words > 100 && covered_ue_words > 10, $sformatf(
          "only %0d poisoned and %0d covered UE words", poisoned_words, covered_ue_words));
    check(double_fills > 100 && double_reads > 100 && pass_throughs > 1000,
          "two fills, two reads or pass-through cycles too rare");
    $display("rmw_buffer: %0d merges (%0d scrub), %0d words poisoned, %0d UE words covered",
             merges, scrub_merges, poisoned_words, covered_ue_words);
    $display("rmw_buffer: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "rmw_buffer: FAILED");
    $finish;
  end

endmodule
