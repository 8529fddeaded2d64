// Checker of the RMW buffer: fills against reads of one entry and the merge outputs.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_rmw_buffer_chk
  import sbm_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input rmw_fill_t [COL_SLOTS-1:0]                      rr_rmw_fill,
    input rmw_read_t [COL_SLOTS-1:0]                      sched_rmw_read,
    input logic      [COL_SLOTS-1:0][     AXI_STRB_W-1:0] rmw_wbuf_strb,
    input logic      [COL_SLOTS-1:0][ECC_BLOCK_WORDS-1:0] rmw_wbuf_poison,
    // internal state
    input rmw_read_t [COL_SLOTS-1:0]                      read_q
);

  // Entries filled since their last read. An entry whose write completes without a DRAM access is
  // filled and never read, so a fill may find its bit already set.
  logic [RMW_ENTRIES-1:0] filled_q;
  logic [RMW_ENTRIES-1:0] fill_mask;
  logic [RMW_ENTRIES-1:0] read_mask;

  always_comb begin
    fill_mask = '0;
    read_mask = '0;
    for (int k = 0; k < COL_SLOTS; k++) begin
      if (rr_rmw_fill[k].valid) fill_mask[rr_rmw_fill[k].entry] = 1'b1;
      if (read_q[k].valid) read_mask[read_q[k].entry] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else begin
      filled_q <= (filled_q & ~read_mask) | fill_mask;
    end
  end

  // FILLS
  a_fills_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    rr_rmw_fill[0].valid && rr_rmw_fill[1].valid |-> rr_rmw_fill[0].entry != rr_rmw_fill[1].entry)
  else $error("%m: both fills of a cycle write entry %0d", rr_rmw_fill[0].entry);

  for (genvar f = 0; f < COL_SLOTS; f++) begin : g_fill
    a_ce_ue_exclusive :
    assert property (@(posedge clk) disable iff (!rst_n)
      rr_rmw_fill[f].valid |-> (rr_rmw_fill[f].ce & rr_rmw_fill[f].ue) == '0)
    else $error("%m: a word of fill lane %0d is both corrected and uncorrectable", f);
  end

  // READS
  // The merge reads its entry in the cycle after the scheduler names it. A fill of that entry in
  // the same cycle would be missed, and the write issues only after its old data are in.
  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_read
    for (genvar f = 0; f < COL_SLOTS; f++) begin : g_fill
      a_no_fill_under_read :
      assert property (@(posedge clk) disable iff (!rst_n)
        read_q[k].valid && rr_rmw_fill[f].valid |-> rr_rmw_fill[f].entry != read_q[k].entry)
      else
        $error(
            "%m: fill lane %0d writes entry %0d while slot %0d reads it", f, rr_rmw_fill[f].entry, k
        );
    end

    a_read_after_fill :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_q[k].valid |-> filled_q[read_q[k].entry])
    else $error("%m: slot %0d reads entry %0d before its old data arrived", k, read_q[k].entry);

    a_merge_full_block :
    assert property (@(posedge clk) disable iff (!rst_n) read_q[k].valid |-> rmw_wbuf_strb[k] == '1)
    else $error("%m: slot %0d merged block does not write every byte", k);

    a_poison_only_merged :
    assert property (@(posedge clk) disable iff (!rst_n)
      !read_q[k].valid |-> rmw_wbuf_poison[k] == '0)
    else $error("%m: slot %0d poisons a write that is not an RMW", k);
  end

  a_reads_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_rmw_read[0].valid && sched_rmw_read[1].valid
    |-> sched_rmw_read[0].entry != sched_rmw_read[1].entry)
  else $error("%m: both column slots read entry %0d", sched_rmw_read[0].entry);

endmodule

bind sbm_rmw_buffer sbm_rmw_buffer_chk u_rmw_buffer_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rr_rmw_fill    (rr_rmw_fill),
    .sched_rmw_read (sched_rmw_read),
    .rmw_wbuf_strb  (rmw_wbuf_strb),
    .rmw_wbuf_poison(rmw_wbuf_poison),
    .read_q         (read_q)
);
