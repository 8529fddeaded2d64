// Checker for the bypass bound of a pseudo-channel, with its own count of every request's bypasses.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_bypass_bound_chk
  import sbm_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
    input logic                         clk,
    input logic                         rst_n,
    input cfg_t                         cfg,
    input q_view_t    [QUEUE_DEPTH-1:0] rq_view,
    input q_view_t    [QUEUE_DEPTH-1:0] wq_view,
    input col_issue_t [  COL_SLOTS-1:0] sched_col_issue
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned COUNT_W = BYPASS_W + 2;

  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic [QUEUE_DEPTH-1:0]   pop;    // entries issued in the previous cycle
    count_t [QUEUE_DEPTH-1:0] count;
  } tally_t;

  // A column is held to the limit in force when it was chosen, one cycle before its issue. Counts
  // above a lowered limit are kept, so the checks of the counts against the limit stop once the
  // limit has dropped, while the check of every bypass goes on.
  logic [BYPASS_W-1:0] limit_q;
  logic                limit_dropped_q;
  logic                limit_dropped;
  logic                started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q         <= '0;
      limit_dropped_q <= 1'b0;
      started_q       <= 1'b0;
    end else begin
      limit_q   <= cfg.bypass_limit;
      started_q <= 1'b1;
      if (limit_dropped) limit_dropped_q <= 1'b1;
    end
  end

  assign limit_dropped = limit_dropped_q || cfg.bypass_limit < limit_q;

  // ISSUED ENTRIES
  // Each issue slot names its entry by payload pointer, found here by a search of the view.
  function automatic logic [QUEUE_DEPTH-1:0] named(input q_view_t [QUEUE_DEPTH-1:0] view,
                                                   input logic write, input col_issue_t issue);
    logic [QUEUE_DEPTH-1:0] result;
    result = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      result[i] = issue.valid && issue.write == write && view[i].valid && view[i].ptr == issue.ptr;
    end
    return result;
  endfunction

  logic [COL_SLOTS-1:0][QUEUE_DEPTH-1:0] rq_named;
  logic [COL_SLOTS-1:0][QUEUE_DEPTH-1:0] wq_named;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_named
    assign rq_named[s] = named(rq_view, 1'b0, sched_col_issue[s]);
    assign wq_named[s] = named(wq_view, 1'b1, sched_col_issue[s]);
  end

  // BYPASSES SEEN AT THE ISSUE STAGE
  // An entry is passed by a DRAM column of its own queue and bank issued from a younger position
  // while it waits for another row.
  function automatic logic [QUEUE_DEPTH-1:0] passed(
      input q_view_t [QUEUE_DEPTH-1:0] view, input logic write,
      input col_issue_t [COL_SLOTS-1:0] issue,
      input logic [COL_SLOTS-1:0][QUEUE_DEPTH-1:0] issue_named);
    logic [QUEUE_DEPTH-1:0] result;
    result = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      logic younger_found;
      younger_found = 1'b0;
      for (int i = QUEUE_DEPTH - 1; i >= 0; i--) begin
        if (issue[s].valid && !issue[s].fwd && issue[s].write == write && younger_found &&
            issue[s].bank == view[i].bank && view[i].ready && !view[i].hit && !view[i].fwd) begin
          result[i] = 1'b1;
        end
        if (issue_named[s][i]) younger_found = 1'b1;
      end
    end
    return result;
  endfunction

  // COUNTS FOLLOWING THEIR REQUESTS
  // Every entry named by the issue stage leaves the view at the end of the next cycle, and the
  // entries above it move down, so each count moves with its request by the same rule.
  function automatic tally_t tally_next(input tally_t tally, input q_view_t [QUEUE_DEPTH-1:0] view,
                                        input logic [QUEUE_DEPTH-1:0] bypassed,
                                        input logic [COL_SLOTS-1:0][QUEUE_DEPTH-1:0] issue_named);
    tally_t      next;
    int unsigned gone;
    next = '0;
    gone = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (view[i].valid && !tally.pop[i]) begin
        next.count[i-gone] = tally.count[i] + count_t'(bypassed[i]);
        next.pop[i-gone]   = issue_named[0][i] | issue_named[1][i];
      end
      if (tally.pop[i]) gone++;
    end
    return next;
  endfunction

  logic   [QUEUE_DEPTH-1:0] rq_passed;
  logic   [QUEUE_DEPTH-1:0] wq_passed;
  tally_t                   rq_tally_q;
  tally_t                   wq_tally_q;

  assign rq_passed = passed(rq_view, 1'b0, sched_col_issue, rq_named);
  assign wq_passed = passed(wq_view, 1'b1, sched_col_issue, wq_named);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_tally_q <= '0;
      wq_tally_q <= '0;
    end else begin
      rq_tally_q <= tally_next(rq_tally_q, rq_view, rq_passed, rq_named);
      wq_tally_q <= tally_next(wq_tally_q, wq_view, wq_passed, wq_named);
    end
  end

  // YOUNGER HITS OF LIMITED BANKS
  // A column issued past a waiting entry whose count has reached the limit of its choice would
  // take it over. This holds across every change of the limit.
  logic passes_limited;

  always_comb begin
    passes_limited = 1'b0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if ((rq_passed[i] && rq_view[i].bypass >= limit_q) ||
          (wq_passed[i] && wq_view[i].bypass >= limit_q)) begin
        passes_limited = 1'b1;
      end
    end
  end

  limited_bank_takes_no_younger_hit :
  assert property (@(posedge clk) disable iff (!rst_n || !started_q) !passes_limited);

  // BYPASS BOUND
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    rq_write_wait_has_no_bypass :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_view[i].valid && !rq_view[i].ready && !rq_view[i].issued |-> rq_view[i].bypass == '0);
    rq_forward_has_no_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_view[i].valid && rq_view[i].fwd |-> !rq_view[i].hit);
    rq_pop_on_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_view[i].valid |-> rq_tally_q.pop[i] == rq_view[i].issued);
    wq_pop_on_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
        wq_view[i].valid |-> wq_tally_q.pop[i] == wq_view[i].issued);
    rq_bypass_count_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped)
        rq_view[i].valid |-> rq_view[i].bypass <= cfg.bypass_limit);
    wq_bypass_count_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped)
        wq_view[i].valid |-> wq_view[i].bypass <= cfg.bypass_limit);
    rq_bypassed_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped)
        rq_view[i].valid |-> rq_tally_q.count[i] <= count_t'(cfg.bypass_limit));
    wq_bypassed_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped)
        wq_view[i].valid |-> wq_tally_q.count[i] <= count_t'(cfg.bypass_limit));
    rq_bypass_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_view[i].valid |-> rq_tally_q.count[i] == count_t'(rq_view[i].bypass));
    wq_bypass_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        wq_view[i].valid |-> wq_tally_q.count[i] == count_t'(wq_view[i].bypass));
  end

endmodule

bind sbm_pc sbm_bypass_bound_chk u_sbm_bypass_bound_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (cfg),
    .rq_view        (rq_view),
    .wq_view        (wq_view),
    .sched_col_issue(sched_col_issue)
);
/* verilator lint_on SYNCASYNCNET */
