// Checker for the bypass bound of a pseudo-channel, with its own count of every request's bypasses.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_bypass_bound_chk
  import sbm_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
    input logic                        clk,
    input logic                        rst_n,
    input cfg_t                        cfg,
    input q_view_t   [QUEUE_DEPTH-1:0] rq_view,
    input q_view_t   [QUEUE_DEPTH-1:0] wq_view,
    input q_pick_t   [  COL_SLOTS-1:0] sched_rq_pick,
    input q_pick_t   [  COL_SLOTS-1:0] sched_wq_pick,
    input col_pick_t [  COL_SLOTS-1:0] sched_col_pick
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned COUNT_W = BYPASS_W + 2;

  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic [QUEUE_DEPTH-1:0]   pop;    // entries picked in the previous cycle
    count_t [QUEUE_DEPTH-1:0] count;
  } tally_t;

  // The bound holds for the limit in force, so it is checked only while the limit never dropped.
  logic [BYPASS_W-1:0] limit_q;
  logic                limit_dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q         <= '0;
      limit_dropped_q <= 1'b0;
    end else begin
      limit_q <= cfg.bypass_limit;
      if (cfg.bypass_limit < limit_q) limit_dropped_q <= 1'b1;
    end
  end

  // BYPASSES SEEN AT THE PICKS
  // An entry is passed by a DRAM column of its own queue and bank picked from a younger position
  // while it waits for another row.
  function automatic logic [QUEUE_DEPTH-1:0] passed(input q_view_t [QUEUE_DEPTH-1:0] view,
                                                    input logic write,
                                                    input col_pick_t [COL_SLOTS-1:0] col);
    logic [QUEUE_DEPTH-1:0] result;
    result = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int s = 0; s < COL_SLOTS; s++) begin
        if (col[s].valid && col[s].write == write && 32'(col[s].idx) > i &&
            col[s].bank == view[i].bank &&
            view[i].ready && !view[i].hit && !view[i].fwd) begin
          result[i] = 1'b1;
        end
      end
    end
    return result;
  endfunction

  // COUNTS FOLLOWING THEIR REQUESTS
  // Every entry picked in one cycle leaves the view at the end of the next, and the entries
  // above it move down, so each count moves with its request by the same rule.
  function automatic tally_t tally_next(input tally_t tally, input q_view_t [QUEUE_DEPTH-1:0] view,
                                        input logic [QUEUE_DEPTH-1:0] bypassed,
                                        input q_pick_t [COL_SLOTS-1:0] pick);
    tally_t      next;
    int unsigned below;
    next  = '0;
    below = 0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (view[i].valid && !tally.pop[i]) begin
        next.count[i-below] = tally.count[i] + count_t'(bypassed[i]);
        for (int s = 0; s < COL_SLOTS; s++) begin
          if (pick[s].valid && 32'(pick[s].idx) == i) next.pop[i-below] = 1'b1;
        end
      end
      if (tally.pop[i]) below++;
    end
    return next;
  endfunction

  logic   [QUEUE_DEPTH-1:0] rq_passed;
  logic   [QUEUE_DEPTH-1:0] wq_passed;
  tally_t                   rq_tally_q;
  tally_t                   wq_tally_q;

  assign rq_passed = passed(rq_view, 1'b0, sched_col_pick);
  assign wq_passed = passed(wq_view, 1'b1, sched_col_pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_tally_q <= '0;
      wq_tally_q <= '0;
    end else begin
      rq_tally_q <= tally_next(rq_tally_q, rq_view, rq_passed, sched_rq_pick);
      wq_tally_q <= tally_next(wq_tally_q, wq_view, wq_passed, sched_wq_pick);
    end
  end

  // YOUNGER HITS OF LIMITED BANKS
  logic [COL_SLOTS-1:0] passes_limited;

  always_comb begin
    for (int s = 0; s < COL_SLOTS; s++) begin
      passes_limited[s] = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        q_view_t entry;
        /* verilator lint_on UNUSEDSIGNAL */
        entry = sched_col_pick[s].write ? wq_view[i] : rq_view[i];
        if (sched_col_pick[s].valid && 32'(sched_col_pick[s].idx) > i && entry.ready &&
            !entry.hit && !entry.fwd && entry.bank == sched_col_pick[s].bank &&
            entry.bypass >= cfg.bypass_limit) begin
          passes_limited[s] = 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_slot
    limited_bank_takes_no_younger_hit :
    assert property (@(posedge clk) disable iff (!rst_n) !passes_limited[s]);
  end

  // BYPASS BOUND
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    rq_bypass_count_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped_q)
        rq_view[i].valid |-> rq_view[i].bypass <= cfg.bypass_limit);
    wq_bypass_count_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped_q)
        wq_view[i].valid |-> wq_view[i].bypass <= cfg.bypass_limit);
    rq_bypassed_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped_q)
        rq_view[i].valid |-> rq_tally_q.count[i] <= count_t'(cfg.bypass_limit));
    wq_bypassed_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped_q)
        wq_view[i].valid |-> wq_tally_q.count[i] <= count_t'(cfg.bypass_limit));
    rq_bypass_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped_q)
        rq_view[i].valid |-> rq_tally_q.count[i] == count_t'(rq_view[i].bypass));
    wq_bypass_count_exact :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped_q)
        wq_view[i].valid |-> wq_tally_q.count[i] == count_t'(wq_view[i].bypass));
  end

endmodule

bind sbm_pc sbm_bypass_bound_chk u_sbm_bypass_bound_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (cfg),
    .rq_view       (rq_view),
    .wq_view       (wq_view),
    .sched_rq_pick (sched_rq_pick),
    .sched_wq_pick (sched_wq_pick),
    .sched_col_pick(sched_col_pick)
);
/* verilator lint_on SYNCASYNCNET */
