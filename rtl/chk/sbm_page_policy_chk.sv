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
    input bank_mask_t                    refresh_urgent,
    input logic                          sched_dir_write,
    input logic                          sched_switch_last,
    input col_pick_t   [  COL_SLOTS-1:0] sched_col_pick,
    input row_cmd_t                      sched_row_cmd,
    input logic        [  COL_SLOTS-1:0] policy_col_ap,
    input hit_update_t [HIT_UPDATES-1:0] policy_hit_update,
    input logic        [QUEUE_DEPTH-1:0] policy_rq_bypass_inc,
    input logic        [QUEUE_DEPTH-1:0] policy_wq_bypass_inc,
    input logic        [QUEUE_DEPTH-1:0] policy_blocked,
    input bank_mask_t                    policy_pre_want,
    input bank_mask_t                    policy_bank_hit,
    input logic                          policy_bypass_event,
    input logic                          policy_disable_event
    /* verilator lint_on UNUSEDSIGNAL */
);

  // REFERENCE
  // The rules are restated here entry by entry and in age order, apart from the design's trees
  // and prefixes, and compared with its outputs.
  logic       [QUEUE_DEPTH-1:0] ref_rq_inc;
  logic       [QUEUE_DEPTH-1:0] ref_wq_inc;
  logic       [  COL_SLOTS-1:0] ref_pick_bypasses;
  logic       [QUEUE_DEPTH-1:0] ref_blocked;
  bank_mask_t                   ref_pre_want;
  bank_mask_t                   ref_match_d;
  bank_mask_t                   ref_rd_hit_d;
  bank_mask_t                   ref_wr_hit_d;
  bank_mask_t                   ref_limited_d;
  bank_mask_t                   ref_match_q;
  bank_mask_t                   ref_rd_hit_q;
  bank_mask_t                   ref_wr_hit_q;
  bank_mask_t                   ref_limited_q;
  logic                         ref_bypass_event_q;
  logic                         ref_disable_event_q;

  function automatic logic takes_page(input q_view_t entry, input logic write);
    return entry.ready && (write || !entry.fwd);
  endfunction

  // Page matches count every queued hit, also one that waits on a write, but not one that issued.
  function automatic logic queued_hit(input q_view_t entry, input logic write);
    return entry.valid && !entry.issued && entry.hit && (write || !entry.fwd);
  endfunction

  // Bypasses
  always_comb begin
    ref_rq_inc = '0;
    ref_wq_inc = '0;
    ref_pick_bypasses = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        q_view_t entry;
        entry = sched_col_pick[s].write ? wq_view[i] : rq_view[i];
        if (sched_col_pick[s].valid && i < int'(sched_col_pick[s].idx) &&
            takes_page(entry, sched_col_pick[s].write) && !entry.hit &&
            entry.bank == sched_col_pick[s].bank) begin
          if (sched_col_pick[s].write) ref_wq_inc[i] = 1'b1;
          else ref_rq_inc[i] = 1'b1;
          ref_pick_bypasses[s] = 1'b1;
        end
      end
    end
  end

  // Blocking and precharge wishes of the current direction
  // The bank field of an empty position has no reset value, so it is read only behind the valid
  // bit, and the blocked flag of an empty position is not compared.
  bank_mask_t                   ref_stop;
  bank_mask_t                   ref_unblocked_hit;
  bank_mask_t                   ref_waiting;
  logic       [QUEUE_DEPTH-1:0] cur_valid;

  always_comb begin
    ref_stop = '0;
    ref_unblocked_hit = '0;
    ref_waiting = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      q_view_t entry;
      entry = sched_dir_write ? wq_view[i] : rq_view[i];
      cur_valid[i] = entry.valid;
      ref_blocked[i] = entry.valid && ref_stop[entry.bank] && (sched_dir_write || !entry.fwd);
      if (takes_page(entry, sched_dir_write)) begin
        if (entry.hit) begin
          if (!ref_stop[entry.bank]) ref_unblocked_hit[entry.bank] = 1'b1;
        end else begin
          ref_waiting[entry.bank] = 1'b1;
          if (entry.bypass >= cfg.bypass_limit || refresh_urgent[entry.bank]) begin
            ref_stop[entry.bank] = 1'b1;
          end
        end
      end
    end
    ref_pre_want = ref_waiting & ~ref_unblocked_hit;
  end

  // Page match, hits per direction and limited banks for the next cycle
  logic [NUM_BANKS-1:0][QCOUNT_W:0] ref_hits;
  logic [QUEUE_DEPTH-1:0]           ref_rd_picked;
  logic [QUEUE_DEPTH-1:0]           ref_wr_picked;

  always_comb begin
    ref_rd_picked = '0;
    ref_wr_picked = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int s = 0; s < COL_SLOTS; s++) begin
        if (sched_col_pick[s].valid && int'(sched_col_pick[s].idx) == i) begin
          if (sched_col_pick[s].write) ref_wr_picked[i] = 1'b1;
          else ref_rd_picked[i] = 1'b1;
        end
      end
    end

    ref_hits = '0;
    ref_rd_hit_d = '0;
    ref_wr_hit_d = '0;
    ref_limited_d = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (queued_hit(rq_view[i], 1'b0)) begin
        ref_rd_hit_d[rq_view[i].bank] = 1'b1;
        if (!ref_rd_picked[i]) ref_hits[rq_view[i].bank] = ref_hits[rq_view[i].bank] + 1'b1;
      end
      if (queued_hit(wq_view[i], 1'b1)) begin
        ref_wr_hit_d[wq_view[i].bank] = 1'b1;
        if (!ref_wr_picked[i]) ref_hits[wq_view[i].bank] = ref_hits[wq_view[i].bank] + 1'b1;
      end
      if (takes_page(rq_view[i], 1'b0) && !ref_rd_picked[i] &&
          32'(rq_view[i].bypass) + 32'(ref_rq_inc[i]) >= 32'(cfg.bypass_limit)) begin
        ref_limited_d[rq_view[i].bank] = 1'b1;
      end
      if (takes_page(wq_view[i], 1'b1) && !ref_wr_picked[i] &&
          32'(wq_view[i].bypass) + 32'(ref_wq_inc[i]) >= 32'(cfg.bypass_limit)) begin
        ref_limited_d[wq_view[i].bank] = 1'b1;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) ref_match_d[b] = 32'(ref_hits[b]) >= 2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_match_q         <= '0;
      ref_rd_hit_q        <= '0;
      ref_wr_hit_q        <= '0;
      ref_limited_q       <= '0;
      ref_bypass_event_q  <= 1'b0;
      ref_disable_event_q <= 1'b0;
    end else begin
      ref_match_q         <= ref_match_d;
      ref_rd_hit_q        <= ref_rd_hit_d;
      ref_wr_hit_q        <= ref_wr_hit_d;
      ref_limited_q       <= ref_limited_d;
      ref_bypass_event_q  <= |ref_pick_bypasses;
      ref_disable_event_q <= |(ref_limited_d & ~ref_limited_q);
    end
  end

  logic [COL_SLOTS-1:0] ref_ap;

  always_comb begin
    for (int s = 0; s < COL_SLOTS; s++) begin
      bank_t b;
      b = sched_col_pick[s].bank;
      case (cfg.policy_mode)
        POLICY_CLOSED: ref_ap[s] = 1'b1;
        POLICY_OPEN:   ref_ap[s] = 1'b0;
        default: begin
          ref_ap[s] = !ref_match_q[b] || ref_limited_q[b] || refresh_urgent[b] ||
              (sched_switch_last && !(sched_dir_write ? ref_rd_hit_q[b] : ref_wr_hit_q[b]));
        end
      endcase
    end
  end

  a_bypass_increments :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_rq_bypass_inc == ref_rq_inc && policy_wq_bypass_inc == ref_wq_inc)
  else $error("page policy: bypass increments differ from the reference");

  a_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) (policy_blocked & cur_valid) == ref_blocked)
  else $error("page policy: blocked entries %h, reference %h", policy_blocked & cur_valid,
              ref_blocked);

  a_pre_want :
  assert property (@(posedge clk) disable iff (!rst_n) policy_pre_want == ref_pre_want)
  else $error("page policy: precharge wishes %h, reference %h", policy_pre_want, ref_pre_want);

  a_bank_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_bank_hit == (ref_rd_hit_q | ref_wr_hit_q))
  else $error("page policy: banks with hits %h, reference %h", policy_bank_hit,
              ref_rd_hit_q | ref_wr_hit_q);

  // One event per cycle at most, as the counters count cycles
  a_bypass_event :
  assert property (@(posedge clk) disable iff (!rst_n) policy_bypass_event == ref_bypass_event_q)
  else $error("page policy: bypass event %b, reference %b", policy_bypass_event,
              ref_bypass_event_q);

  a_disable_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_disable_event == ref_disable_event_q)
  else $error("page policy: disable event %b, reference %b", policy_disable_event,
              ref_disable_event_q);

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
    open_mode_never_precharges :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_pick[s].valid && cfg.policy_mode == POLICY_OPEN |-> !policy_col_ap[s]);
    ap_by_mode :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_pick[s].valid |-> policy_col_ap[s] == ref_ap[s])
    else $error("page policy: slot %0d auto-precharge %b, reference %b", s, policy_col_ap[s],
                ref_ap[s]);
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
    .refresh_urgent      (refresh_urgent),
    .sched_dir_write     (sched_dir_write),
    .sched_switch_last   (sched_switch_last),
    .sched_col_pick      (sched_col_pick),
    .sched_row_cmd       (sched_row_cmd),
    .policy_col_ap       (policy_col_ap),
    .policy_hit_update   (policy_hit_update),
    .policy_rq_bypass_inc(policy_rq_bypass_inc),
    .policy_wq_bypass_inc(policy_wq_bypass_inc),
    .policy_blocked      (policy_blocked),
    .policy_pre_want     (policy_pre_want),
    .policy_bank_hit     (policy_bank_hit),
    .policy_bypass_event (policy_bypass_event),
    .policy_disable_event(policy_disable_event)
);
/* verilator lint_on SYNCASYNCNET */
