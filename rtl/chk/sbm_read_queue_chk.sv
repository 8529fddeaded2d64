// Checker for the read queue: forward and wait decisions at insert, issue payloads, credits and occupancy.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_read_queue_chk
  import sbm_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input rd_insert_t  [INSERT_LANES-1:0]                  rd_insert,
    input rmw_insert_t [INSERT_LANES-1:0]                  wq_rmw_insert,
    input logic        [INSERT_LANES-1:0]                  lane_valid,
    input logic        [INSERT_LANES-1:0]                  lane_rmw,
    input logic        [INSERT_LANES-1:0]                  lane_scrub,
    input logic        [INSERT_LANES-1:0][  RMW_IDX_W-1:0] lane_entry,
    input logic        [INSERT_LANES-1:0][RBUF_SLOT_W-1:0] lane_rbuf_slot,
    input logic        [INSERT_LANES-1:0][WBUF_SLOT_W-1:0] lane_wbuf_slot,
    input raw_resp_t   [INSERT_LANES-1:0]                  lane_resp,
    input fwd_pin_t    [INSERT_LANES-1:0]                  rq_fwd_pin,
    input logic        [INSERT_LANES-1:0]                  older_same_block,
    input logic        [INSERT_LANES-1:0]                  lane_fwd,
    input logic        [INSERT_LANES-1:0]                  lane_wait,
    input logic        [INSERT_LANES-1:0][     QIDX_W-1:0] cam_push_ptr,
    input col_issue_t  [   COL_SLOTS-1:0]                  sched_col_issue,
    input q_view_t     [ QUEUE_DEPTH-1:0]                  rq_view,
    input q_issue_t    [   COL_SLOTS-1:0]                  rq_issue,
    input logic        [             1:0]                  rq_credit,
    input logic        [    QCOUNT_W-1:0]                  rq_count
);

  // INSERT DECISIONS
  logic [INSERT_LANES-1:0] fwd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_q <= '0;
    end else begin
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        fwd_q[l] <= lane_valid[l] && lane_fwd[l] && !lane_rmw[l];
      end
    end
  end

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_lane
    a_fwd_full_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[l] && lane_fwd[l] |-> lane_resp[l].match && lane_resp[l].full)
    else $error("read queue: lane %0d forwards without a full-mask match", l);

    // An older unissued read of the block must see the DRAM first, so a host read may not
    // forward. An RMW read returns no data to a port and may.
    a_fwd_no_older_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[l] && lane_fwd[l] && !lane_rmw[l] |-> !older_same_block[l])
    else $error("read queue: lane %0d forwards past an older read of its block", l);

    a_match_waits_or_forwards :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[l] && lane_resp[l].match |-> lane_fwd[l] != lane_wait[l])
    else $error("read queue: lane %0d matched a write and neither waits nor forwards", l);

    a_no_match_no_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid[l] && !lane_resp[l].match |-> !lane_wait[l] && !lane_fwd[l])
    else $error("read queue: lane %0d waits or forwards with no matching write", l);

    a_pin_follows_insert :
    assert property (@(posedge clk) disable iff (!rst_n) rq_fwd_pin[l].valid == fwd_q[l])
    else
      $error(
          "read queue: lane %0d pin %0d, forward decided in the previous cycle %0d",
          l,
          rq_fwd_pin[l].valid,
          fwd_q[l]
      );
  end

  // RMW LANES
  // RMW reads take the first lanes and the arbiter leaves those free, so no host read is lost.
  a_rmw_lanes_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      wq_rmw_insert[1].valid |-> wq_rmw_insert[0].valid)
  else $error("read queue: RMW read on lane 1 without one on lane 0");

  a_rmw_lanes_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wq_rmw_insert[0].valid && rd_insert[1].valid)
      && !(wq_rmw_insert[1].valid && rd_insert[0].valid))
  else $error("read queue: a host read was granted a lane that an RMW read takes");

  logic [1:0] lanes_pushed;

  assign lanes_pushed = {1'b0, lane_valid[0]} + {1'b0, lane_valid[1]};

  a_rmw_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(lane_valid & lane_rmw) |-> 32'(rq_count) + 32'(lanes_pushed) <= QUEUE_DEPTH)
  else $error("read queue: an RMW read found the queue full");

  // PAYLOAD SHADOW, BY POINTER
  logic [ QUEUE_DEPTH-1:0][RBUF_SLOT_W-1:0] shadow_slot_q;
  logic [ QUEUE_DEPTH-1:0][WBUF_SLOT_W-1:0] shadow_wbuf_q;
  logic [ QUEUE_DEPTH-1:0][2+RMW_IDX_W-1:0] shadow_info_q;
  logic [INSERT_LANES-1:0]                  lane_q;
  logic [INSERT_LANES-1:0][     QIDX_W-1:0] lane_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_q <= '0;
    end else begin
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        lane_q[l] <= lane_valid[l] && lane_fwd[l];
        lane_ptr_q[l] <= cam_push_ptr[l];
        if (lane_valid[l]) begin
          shadow_slot_q[cam_push_ptr[l]] <= lane_rbuf_slot[l];
          shadow_info_q[cam_push_ptr[l]] <= {lane_rmw[l], lane_scrub[l], lane_entry[l]};
        end
        if (lane_q[l]) shadow_wbuf_q[lane_ptr_q[l]] <= lane_wbuf_slot[l];
      end
    end
  end

  // ISSUE
  // The read in an issue register is found in the view by its pointer, and its payload follows
  // one cycle later. The register must come from a search of the previous cycle's view, because
  // the payload of an entry is written in the cycle it first shows in the view.
  logic [QUEUE_DEPTH-1:0] ready_ptrs;
  logic [QUEUE_DEPTH-1:0] ready_ptrs_q;

  always_comb begin
    ready_ptrs = '0;
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (rq_view[i].ready) ready_ptrs[rq_view[i].ptr] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_ptrs_q <= '0;
    end else begin
      ready_ptrs_q <= ready_ptrs;
    end
  end

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_issue
    logic                      issue_read;
    logic                      found;
    logic    [QUEUE_DEPTH-1:0] match;
    q_view_t                   entry;
    logic                      issue_q;
    q_view_t                   entry_q;
    logic    [     QIDX_W-1:0] ptr_q;

    assign issue_read = sched_col_issue[k].valid && !sched_col_issue[k].write;

    always_comb begin
      entry = '0;
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        match[i] = rq_view[i].valid && !rq_view[i].issued && rq_view[i].ptr == sched_col_issue[k].ptr;
        if (match[i]) entry = rq_view[i];
      end
      found = $onehot(match);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issue_q <= 1'b0;
        entry_q <= '0;
        ptr_q   <= '0;
      end else begin
        issue_q <= issue_read;
        if (issue_read) begin
          entry_q <= entry;
          ptr_q   <= sched_col_issue[k].ptr;
        end
      end
    end

    a_issue_names_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_read |-> found && entry.ready && entry.fwd == sched_col_issue[k].fwd
        && entry.port == sched_col_issue[k].port && entry.bank == sched_col_issue[k].bank
        && entry.col == sched_col_issue[k].col)
    else
      $error(
          "read queue: issue register %0d names pointer %0d, which no ready entry matches",
          k,
          sched_col_issue[k].ptr
      );

    a_issue_searched :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_read |-> ready_ptrs_q[sched_col_issue[k].ptr])
    else
      $error(
          "read queue: issue register %0d names pointer %0d, not ready in the previous cycle",
          k,
          sched_col_issue[k].ptr
      );

    a_issue_follows_register :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_q |-> rq_issue[k].valid && rq_issue[k].fwd == entry_q.fwd
        && rq_issue[k].port == entry_q.port && rq_issue[k].col == entry_q.col
        && rq_issue[k].slot == shadow_slot_q[ptr_q]
        && (!entry_q.fwd || rq_issue[k].wbuf_slot == shadow_wbuf_q[ptr_q])
        && {rq_issue[k].rmw, rq_issue[k].scrub, rq_issue[k].rmw_entry} == shadow_info_q[ptr_q])
    else
      $error(
          "read queue: issue %0d carries port %0d col %0d slot %0d, entry %0d has port %0d col %0d slot %0d",
          k,
          rq_issue[k].port,
          rq_issue[k].col,
          rq_issue[k].slot,
          ptr_q,
          entry_q.port,
          entry_q.col,
          shadow_slot_q[ptr_q]
      );

    a_issue_only_after_register :
    assert property (@(posedge clk) disable iff (!rst_n) rq_issue[k].valid |-> issue_q)
    else $error("read queue: issue %0d without an issue register", k);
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
    .wq_rmw_insert   (wq_rmw_insert),
    .lane_valid      (lane_valid),
    .lane_rmw        (lane_rmw),
    .lane_scrub      (lane_scrub),
    .lane_entry      (lane_entry),
    .lane_rbuf_slot  (lane_rbuf_slot),
    .lane_wbuf_slot  (lane_wbuf_slot),
    .lane_resp       (lane_resp),
    .rq_fwd_pin      (rq_fwd_pin),
    .older_same_block(older_same_block),
    .lane_fwd        (lane_fwd),
    .lane_wait       (lane_wait),
    .cam_push_ptr    (cam_push_ptr),
    .sched_col_issue (sched_col_issue),
    .rq_view         (rq_view),
    .rq_issue        (rq_issue),
    .rq_credit       (rq_credit),
    .rq_count        (rq_count)
);
/* verilator lint_on SYNCASYNCNET */
