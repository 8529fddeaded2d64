// Checker of one pseudo-channel of the read return: FIFO bounds, credit conservation and DRAM data.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_read_return_pc_chk
  import sbm_pkg::*;
#(
    parameter  int unsigned BEAT_DEPTH   = 8,
    localparam int unsigned TAG_COUNT_W  = $clog2(RR_TAG_DEPTH) + 1,
    localparam int unsigned FWD_COUNT_W  = $clog2(RR_FWD_DEPTH) + 1,
    localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH) + 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input rd_issue_t [   COL_SLOTS-1:0] pc_rd_issue,
    input logic      [  NUM_PHASES-1:0] mux_rddata_valid,
    input logic      [             1:0] rr_tag_credit,
    input logic      [             1:0] rr_fwd_credit,
    // internal state
    input logic      [ TAG_COUNT_W-1:0] tag_count,
    input logic                         tag_push,
    input logic                         tag_pop,
    input rd_issue_t [   COL_SLOTS-1:0] tag_head,
    input logic                         tag_head_match,    // head register equals the array head
    input logic      [ FWD_COUNT_W-1:0] fwd_count,
    input logic      [             1:0] fwd_push_count,
    input logic      [             1:0] fwd_pop_count,
    input logic      [BEAT_COUNT_W-1:0] beat_count,
    input logic      [             1:0] beat_push_count,
    input logic      [             1:0] beat_pop_count,
    input logic                         cfg_ecc_enable,
    input rmw_fill_t [   COL_SLOTS-1:0] rr_rmw_fill,
    input logic      [   COL_SLOTS-1:0] fill_valid_q
);

  localparam int unsigned COUNT_W = 16;

  logic [COUNT_W-1:0] reads_out_q;  // issued, credit not yet returned
  logic [COUNT_W-1:0] reads_queued_q;  // issued, not yet written out
  logic [COUNT_W-1:0] fwd_out_q;
  logic [COUNT_W-1:0] halves_due_q;  // DFI phases still owed to issued DRAM reads
  logic [1:0] issue_reads;
  logic [1:0] issue_dram;
  logic [1:0] issue_fwd;
  logic [1:0] pop_reads;
  logic [2:0] valid_phases;

  assign issue_reads = 2'(pc_rd_issue[0].valid) + 2'(pc_rd_issue[1].valid);
  assign issue_fwd = 2'(pc_rd_issue[0].valid && pc_rd_issue[0].fwd)
      + 2'(pc_rd_issue[1].valid && pc_rd_issue[1].fwd);
  assign issue_dram = issue_reads - issue_fwd;
  assign pop_reads = tag_pop ? 2'(tag_head[0].valid) + 2'(tag_head[1].valid) : 2'd0;
  assign valid_phases = 3'(mux_rddata_valid[0]) + 3'(mux_rddata_valid[1])
      + 3'(mux_rddata_valid[2]) + 3'(mux_rddata_valid[3]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out_q    <= '0;
      reads_queued_q <= '0;
      fwd_out_q      <= '0;
      halves_due_q   <= '0;
    end else begin
      reads_out_q <= reads_out_q + COUNT_W'(issue_reads) - COUNT_W'(rr_tag_credit);
      reads_queued_q <= reads_queued_q + COUNT_W'(issue_reads) - COUNT_W'(pop_reads);
      fwd_out_q <= fwd_out_q + COUNT_W'(issue_fwd) - COUNT_W'(rr_fwd_credit);
      halves_due_q <= halves_due_q + COUNT_W'(2 * issue_dram) - COUNT_W'(valid_phases);
    end
  end

  // ISSUE SIDE
  // A credit returned in a cycle may be used by a read issued in the same cycle. An RMW read takes
  // no return slot, so its port field is free.
  a_issue_lanes_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
    pc_rd_issue[0].valid && pc_rd_issue[1].valid && !pc_rd_issue[0].rmw && !pc_rd_issue[1].rmw
    |-> pc_rd_issue[0].port != pc_rd_issue[1].port)
  else $error("%m: reads of one cycle target one port");

  a_tag_credit_respected :
  assert property (@(posedge clk) disable iff (!rst_n)
    reads_out_q + COUNT_W'(issue_reads) <= COUNT_W'(RR_TAG_DEPTH) + COUNT_W'(rr_tag_credit))
  else $error("%m: read issued without a tag credit");

  a_fwd_credit_respected :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_out_q + COUNT_W'(issue_fwd) <= COUNT_W'(RR_FWD_DEPTH) + COUNT_W'(rr_fwd_credit))
  else $error("%m: forwarded read issued without a forward credit");

  // FIFO BOUNDS
  a_tag_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    tag_push && !tag_pop |-> tag_count < TAG_COUNT_W'(RR_TAG_DEPTH))
  else $error("%m: tag FIFO overflow");

  a_tag_head_register :
  assert property (@(posedge clk) disable iff (!rst_n) tag_count != '0 |-> tag_head_match)
  else $error("%m: tag head register differs from the FIFO head");

  a_fwd_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    COUNT_W'(fwd_count) + COUNT_W'(fwd_push_count) - COUNT_W'(fwd_pop_count)
    <= COUNT_W'(RR_FWD_DEPTH))
  else $error("%m: forward FIFO overflow");

  a_fwd_data_with_tag :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_count >= FWD_COUNT_W'(fwd_pop_count))
  else $error("%m: forwarded read written out before its data");

  a_beat_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    COUNT_W'(beat_count) + COUNT_W'(beat_push_count) - COUNT_W'(beat_pop_count)
    <= COUNT_W'(BEAT_DEPTH))
  else $error("%m: beat FIFO overflow");

  // CREDITS
  a_tag_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    reads_out_q == reads_queued_q + COUNT_W'(rr_tag_credit))
  else $error("%m: tag credits lost or made up");

  a_fwd_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_out_q == COUNT_W'(fwd_count) + COUNT_W'(rr_fwd_credit))
  else $error("%m: forward credits lost or made up");

  a_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    reads_out_q <= COUNT_W'(RR_TAG_DEPTH) && fwd_out_q <= reads_out_q)
  else $error("%m: credits out of range");

  // RMW READS
  // Old data of a partial or scrub write go to the RMW buffer, never to a port's return slot.
  for (genvar l = 0; l < COL_SLOTS; l++) begin : g_rmw_lane
    a_rmw_only_with_ecc :
    assert property (@(posedge clk) disable iff (!rst_n)
      pc_rd_issue[l].valid && pc_rd_issue[l].rmw |-> cfg_ecc_enable)
    else $error("%m: RMW read issued on lane %0d with ECC off", l);

    a_scrub_is_rmw :
    assert property (@(posedge clk) disable iff (!rst_n)
      pc_rd_issue[l].valid && pc_rd_issue[l].scrub |-> pc_rd_issue[l].rmw)
    else $error("%m: scrub read on lane %0d is not an RMW read", l);

    a_rmw_fill_or_slot :
    assert property (@(posedge clk) disable iff (!rst_n) !(rr_rmw_fill[l].valid && fill_valid_q[l]))
    else $error("%m: lane %0d fills both the RMW buffer and a return slot", l);
  end

  a_rmw_fill_entries_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    rr_rmw_fill[0].valid && rr_rmw_fill[1].valid |-> rr_rmw_fill[0].entry != rr_rmw_fill[1].entry)
  else $error("%m: both RMW fills of a cycle name entry %0d", rr_rmw_fill[0].entry);

  // DRAM DATA
  a_dram_data_with_tag :
  assert property (@(posedge clk) disable iff (!rst_n) COUNT_W'(valid_phases) <= halves_due_q)
  else $error("%m: DRAM read data with no read waiting for it");

endmodule

bind sbm_read_return_pc sbm_read_return_pc_chk #(
    .BEAT_DEPTH(BEAT_DEPTH)
) u_read_return_pc_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pc_rd_issue     (pc_rd_issue),
    .mux_rddata_valid(mux_rddata_valid),
    .rr_tag_credit   (rr_tag_credit),
    .rr_fwd_credit   (rr_fwd_credit),
    .tag_count       (tag_count_q),
    .tag_push        (tag_push),
    .tag_pop         (tag_pop),
    .tag_head        (tag_head),
    .tag_head_match  (tag_head_q == tag_mem_q[tag_rd_ptr_q]),
    .fwd_count       (fwd_count_q),
    .fwd_push_count  (fwd_push_count),
    .fwd_pop_count   (fwd_pop_count),
    .beat_count      (beat_count_q),
    .beat_push_count (beat_push_count),
    .beat_pop_count  (beat_pop_count),
    .cfg_ecc_enable  (cfg_ecc_enable),
    .rr_rmw_fill     (rr_rmw_fill),
    .fill_valid_q    (fill_valid_q)
);
