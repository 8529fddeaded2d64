// Checker for the page policy: bypass bound, limited banks, auto-precharge by mode and hit broadcasts.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_page_policy_chk
  import sbm_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
    input logic                          clk,
    input logic                          rst_n,
    input cfg_t                          cfg,
    input q_view_t     [QUEUE_DEPTH-1:0] rq_view,
    input q_view_t     [QUEUE_DEPTH-1:0] wq_view,
    input col_pick_t   [  COL_SLOTS-1:0] sched_col_pick,
    input row_cmd_t                      sched_row_cmd,
    input logic        [  COL_SLOTS-1:0] policy_col_ap,
    input hit_update_t [HIT_UPDATES-1:0] policy_hit_update,
    input logic        [QUEUE_DEPTH-1:0] policy_rq_bypass_inc,
    input logic        [QUEUE_DEPTH-1:0] policy_wq_bypass_inc
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The bound holds for the limit in force, so it is checked only while the limit never dropped.
  logic limit_dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_dropped_q <= 1'b0;
    end else if (cfg.bypass_limit < $past(cfg.bypass_limit)) begin
      limit_dropped_q <= 1'b1;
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
        if (sched_col_pick[s].valid && QIDX_W'(i) < sched_col_pick[s].idx && entry.ready &&
            !entry.hit && !entry.fwd && entry.bank == sched_col_pick[s].bank &&
            entry.bypass >= cfg.bypass_limit) begin
          passes_limited[s] = 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_slot
    no_younger_hit_of_limited_bank :
    assert property (@(posedge clk) disable iff (!rst_n) !passes_limited[s]);
    closed_mode_precharges :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_pick[s].valid && cfg.policy_mode == POLICY_CLOSED |-> policy_col_ap[s]);
    ap_clears_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_pick[s].valid && policy_col_ap[s]
        |-> policy_hit_update[1+s].valid && !policy_hit_update[1+s].set &&
        policy_hit_update[1+s].bank == sched_col_pick[s].bank);
  end

  act_sets_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_row_cmd.cmd == ROW_ACT |-> policy_hit_update[0].valid && policy_hit_update[0].set &&
      policy_hit_update[0].bank == sched_row_cmd.bank && policy_hit_update[0].row == sched_row_cmd.row);
  all_bank_clears_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_row_cmd.cmd inside {ROW_PREA, ROW_REFAB}
      |-> policy_hit_update[0].valid && policy_hit_update[0].all_banks);

  // BYPASS BOUND
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    rq_increment_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        policy_rq_bypass_inc[i] |-> rq_view[i].bypass < cfg.bypass_limit);
    wq_increment_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        policy_wq_bypass_inc[i] |-> wq_view[i].bypass < cfg.bypass_limit);
    rq_count_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped_q)
        rq_view[i].valid |-> rq_view[i].bypass <= cfg.bypass_limit);
    wq_count_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped_q)
        wq_view[i].valid |-> wq_view[i].bypass <= cfg.bypass_limit);
  end

endmodule

bind sbm_page_policy sbm_page_policy_chk u_sbm_page_policy_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .cfg                 (cfg),
    .rq_view             (rq_view),
    .wq_view             (wq_view),
    .sched_col_pick      (sched_col_pick),
    .sched_row_cmd       (sched_row_cmd),
    .policy_col_ap       (policy_col_ap),
    .policy_hit_update   (policy_hit_update),
    .policy_rq_bypass_inc(policy_rq_bypass_inc),
    .policy_wq_bypass_inc(policy_wq_bypass_inc)
);
/* verilator lint_on SYNCASYNCNET */
