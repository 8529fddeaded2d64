// Checker for the read queue: forward and wait decisions at insert, credits and occupancy.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_read_queue_chk
  import sbm_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input rd_insert_t [INSERT_LANES-1:0] rd_insert,
    input raw_resp_t  [INSERT_LANES-1:0] wq_raw_resp,
    input fwd_pin_t   [INSERT_LANES-1:0] rq_fwd_pin,
    input logic       [INSERT_LANES-1:0] older_same_block,
    input logic       [INSERT_LANES-1:0] lane_wait,
    input q_pick_t    [   COL_SLOTS-1:0] sched_pick,
    input q_view_t    [ QUEUE_DEPTH-1:0] rq_view,
    input q_issue_t   [   COL_SLOTS-1:0] rq_issue,
    input logic       [             1:0] rq_credit,
    input logic       [    QCOUNT_W-1:0] rq_count
);

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_lane
    a_fwd_full_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_fwd_pin[l].valid |-> rd_insert[l].valid && wq_raw_resp[l].match && wq_raw_resp[l].full)
    else $error("read queue: lane %0d forwards without a full-mask match", l);

    // An older unissued read of the block must see the DRAM first, so this one may not forward.
    a_fwd_no_older_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_fwd_pin[l].valid |-> !older_same_block[l])
    else $error("read queue: lane %0d forwards past an older read of its block", l);

    a_match_waits_or_forwards :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_insert[l].valid && wq_raw_resp[l].match |-> rq_fwd_pin[l].valid != lane_wait[l])
    else $error("read queue: lane %0d matched a write and neither waits nor forwards", l);

    a_no_match_no_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_insert[l].valid && !wq_raw_resp[l].match |-> !lane_wait[l] && !rq_fwd_pin[l].valid)
    else $error("read queue: lane %0d waits or forwards with no matching write", l);
  end

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_issue
    /* verilator lint_off UNUSEDSIGNAL */  // only the issue fields are compared
    q_view_t picked_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    pick_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pick_valid_q <= 1'b0;
        picked_q     <= '0;
      end else begin
        pick_valid_q <= sched_pick[k].valid;
        if (sched_pick[k].valid) picked_q <= rq_view[sched_pick[k].idx];
      end
    end

    a_issue_follows_pick :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_valid_q |-> rq_issue[k].valid && rq_issue[k].fwd == picked_q.fwd
        && rq_issue[k].port == picked_q.port && rq_issue[k].col == picked_q.col)
    else
      $error(
          "read queue: issue %0d carries port %0d col %0d fwd %0d, picked port %0d col %0d fwd %0d",
          k,
          rq_issue[k].port,
          rq_issue[k].col,
          rq_issue[k].fwd,
          picked_q.port,
          picked_q.col,
          picked_q.fwd
      );

    a_issue_only_after_pick :
    assert property (@(posedge clk) disable iff (!rst_n) rq_issue[k].valid |-> pick_valid_q)
    else $error("read queue: issue %0d without a pick", k);
  end

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rq_credit != 2'd3)
  else $error("read queue: more than two entries freed in one cycle");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rq_count) <= QUEUE_DEPTH)
  else $error("read queue: occupancy %0d", rq_count);

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    a_fwd_no_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_view[i].valid && rq_view[i].fwd |-> !rq_view[i].hit)
    else $error("read queue: forwarded read at position %0d holds a hit", i);
  end

endmodule

bind sbm_read_queue sbm_read_queue_chk u_read_queue_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_insert       (rd_insert),
    .wq_raw_resp     (wq_raw_resp),
    .rq_fwd_pin      (rq_fwd_pin),
    .older_same_block(older_same_block),
    .lane_wait       (lane_wait),
    .sched_pick      (sched_pick),
    .rq_view         (rq_view),
    .rq_issue        (rq_issue),
    .rq_credit       (rq_credit),
    .rq_count        (rq_count)
);
/* verilator lint_on SYNCASYNCNET */
