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
    input col_issue_t  [  COL_SLOTS-1:0] sched_col_issue,
    input row_cmd_t                      sched_row_issue,
    input hit_update_t [HIT_UPDATES-1:0] policy_hit_update,
    input logic        [QUEUE_DEPTH-1:0] policy_rq_bypass_inc,
    input logic        [QUEUE_DEPTH-1:0] policy_wq_bypass_inc,
    input logic        [QUEUE_DEPTH-1:0] policy_blocked,
    input logic        [QUEUE_DEPTH-1:0] policy_near_blocked,
    input bank_mask_t                    policy_ap_bank,
    input bank_mask_t                    policy_ap_switch,
    input bank_mask_t                    policy_pre_want,
    input bank_mask_t                    policy_bank_hit,
    input logic                          policy_bypass_event,
    input logic                          policy_disable_event
    /* verilator lint_on UNUSEDSIGNAL */
);

  // REFERENCE
  // The rules are restated here entry by entry and in age order, apart from the design's trees
  // and prefixes, and compared with its outputs.
  function automatic logic takes_page(input q_view_t entry, input logic write);
    return entry.ready && (write || !entry.fwd);
  endfunction

  // Page matches count every queued hit, also one that waits on a write, but not one that issued.
  function automatic logic queued_hit(input q_view_t entry, input logic write);
    return entry.valid && !entry.issued && entry.hit && (write || !entry.fwd);
  endfunction

  function automatic q_view_t view_of(input logic write, input int i);
    return write ? wq_view[i] : rq_view[i];
  endfunction

  // Issue slots found again by pointer
  logic       [  COL_SLOTS-1:0] ref_column;
  logic       [  COL_SLOTS-1:0] ref_found;
  int                           ref_pos         [COL_SLOTS];
  int                           ref_matches     [COL_SLOTS];
  logic       [QUEUE_DEPTH-1:0] ref_rd_named;
  logic       [QUEUE_DEPTH-1:0] ref_wr_named;
  bank_mask_t                   ref_column_bank;
  q_view_t                      ref_named_entry [COL_SLOTS];

  always_comb begin
    ref_rd_named = '0;
    ref_wr_named = '0;
    ref_column_bank = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      ref_column[s] = sched_col_issue[s].valid && !sched_col_issue[s].fwd;
      ref_found[s] = 1'b0;
      ref_pos[s] = 0;
      ref_matches[s] = 0;
      ref_named_entry[s] = '0;
      if (ref_column[s]) ref_column_bank[sched_col_issue[s].bank] = 1'b1;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        q_view_t entry;
        entry = view_of(sched_col_issue[s].write, i);
        if (sched_col_issue[s].valid && entry.valid && entry.ptr == sched_col_issue[s].ptr) begin
          ref_found[s] = 1'b1;
          ref_pos[s]   = i;
          ref_matches[s]++;
          ref_named_entry[s] = entry;
          if (sched_col_issue[s].write) ref_wr_named[i] = 1'b1;
          else ref_rd_named[i] = 1'b1;
        end
      end
    end
  end

  // Bypasses
  logic [QUEUE_DEPTH-1:0] ref_rq_inc;
  logic [QUEUE_DEPTH-1:0] ref_wq_inc;

  always_comb begin
    ref_rq_inc = '0;
    ref_wq_inc = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        q_view_t entry;
        entry = view_of(sched_col_issue[s].write, i);
        if (ref_column[s] && ref_found[s] && i < ref_pos[s] && takes_page(
                entry, sched_col_issue[s].write
            ) && !entry.hit && entry.bank == sched_col_issue[s].bank) begin
          if (sched_col_issue[s].write) ref_wq_inc[i] = 1'b1;
          else ref_rq_inc[i] = 1'b1;
        end
      end
    end
  end

  // Blocking and precharge wishes of the search direction
  // The bank field of an empty position has no reset value, so it is read only behind the valid
  // bit, and the flags of an empty position are not compared.
  bank_mask_t                   ref_stop;
  bank_mask_t                   ref_near;
  bank_mask_t                   ref_unblocked_hit;
  bank_mask_t                   ref_waiting;
  logic       [QUEUE_DEPTH-1:0] ref_blocked;
  logic       [QUEUE_DEPTH-1:0] ref_near_blocked;
  bank_mask_t                   ref_pre_want;
  logic       [QUEUE_DEPTH-1:0] cur_valid;

  always_comb begin
    ref_stop = '0;
    ref_near = '0;
    ref_unblocked_hit = '0;
    ref_waiting = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      q_view_t entry;
      entry = view_of(sched_dir_write, i);
      cur_valid[i] = entry.valid;
      ref_blocked[i] = entry.valid && ref_stop[entry.bank] && (sched_dir_write || !entry.fwd);
      ref_near_blocked[i] = entry.valid && ref_near[entry.bank] && (sched_dir_write || !entry.fwd);
      if (takes_page(entry, sched_dir_write)) begin
        if (entry.hit) begin
          if (!ref_stop[entry.bank]) ref_unblocked_hit[entry.bank] = 1'b1;
        end else begin
          ref_waiting[entry.bank] = 1'b1;
          if (entry.bypass >= cfg.bypass_limit || refresh_urgent[entry.bank]) begin
            ref_stop[entry.bank] = 1'b1;
          end
          if (32'(entry.bypass) + 1 == 32'(cfg.bypass_limit)) ref_near[entry.bank] = 1'b1;
        end
      end
    end
    ref_pre_want = ref_waiting & ~ref_unblocked_hit;
  end

  // Page match, hits per direction and limited banks for the next cycle
  logic       [NUM_BANKS-1:0][QCOUNT_W:0] ref_hits;
  bank_mask_t                             ref_rd_hit_d;
  bank_mask_t                             ref_wr_hit_d;
  bank_mask_t                             ref_limited_d;
  bank_mask_t                             ref_near_d;

  always_comb begin
    ref_hits = '0;
    ref_rd_hit_d = '0;
    ref_wr_hit_d = '0;
    ref_limited_d = '0;
    ref_near_d = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (queued_hit(rq_view[i], 1'b0) && !ref_rd_named[i]) begin
        ref_rd_hit_d[rq_view[i].bank] = 1'b1;
        ref_hits[rq_view[i].bank] = ref_hits[rq_view[i].bank] + 1'b1;
      end
      if (queued_hit(wq_view[i], 1'b1) && !ref_wr_named[i]) begin
        ref_wr_hit_d[wq_view[i].bank] = 1'b1;
        ref_hits[wq_view[i].bank] = ref_hits[wq_view[i].bank] + 1'b1;
      end
      if (takes_page(rq_view[i], 1'b0) && !ref_rd_named[i]) begin
        if (32'(rq_view[i].bypass) + 32'(ref_rq_inc[i]) >= 32'(cfg.bypass_limit)) begin
          ref_limited_d[rq_view[i].bank] = 1'b1;
        end
        if (32'(rq_view[i].bypass) + 32'(ref_rq_inc[i]) + 1 == 32'(cfg.bypass_limit)) begin
          ref_near_d[rq_view[i].bank] = 1'b1;
        end
      end
      if (takes_page(wq_view[i], 1'b1) && !ref_wr_named[i]) begin
        if (32'(wq_view[i].bypass) + 32'(ref_wq_inc[i]) >= 32'(cfg.bypass_limit)) begin
          ref_limited_d[wq_view[i].bank] = 1'b1;
        end
        if (32'(wq_view[i].bypass) + 32'(ref_wq_inc[i]) + 1 == 32'(cfg.bypass_limit)) begin
          ref_near_d[wq_view[i].bank] = 1'b1;
        end
      end
    end
  end

  logic       [NUM_BANKS-1:0][QCOUNT_W:0] ref_hits_q;
  bank_mask_t                             ref_rd_hit_q;
  bank_mask_t                             ref_wr_hit_q;
  bank_mask_t                             ref_limited_q;
  bank_mask_t                             ref_near_q;
  bank_mask_t                             ref_limited_prev_q;
  logic                                   ref_bypass_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_hits_q         <= '0;
      ref_rd_hit_q       <= '0;
      ref_wr_hit_q       <= '0;
      ref_limited_q      <= '0;
      ref_near_q         <= '0;
      ref_limited_prev_q <= '0;
      ref_bypass_event_q <= 1'b0;
    end else begin
      ref_hits_q         <= ref_hits;
      ref_rd_hit_q       <= ref_rd_hit_d;
      ref_wr_hit_q       <= ref_wr_hit_d;
      ref_limited_q      <= ref_limited_d;
      ref_near_q         <= ref_near_d;
      ref_limited_prev_q <= ref_limited_q;
      ref_bypass_event_q <= |{ref_rq_inc, ref_wq_inc};
    end
  end

  // Auto-precharge by bank for this cycle's search
  // A column of the issue registers was one of the hits counted a cycle ago, so it is taken off.
  bank_mask_t ref_ap_bank;
  bank_mask_t ref_ap_switch;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic match;
      logic limited;
      match   = 32'(ref_hits_q[b]) >= 2 + 32'(ref_column_bank[b]);
      limited = ref_limited_q[b] || (ref_near_q[b] && ref_column_bank[b]);
      case (cfg.policy_mode)
        POLICY_CLOSED: begin
          ref_ap_bank[b]   = 1'b1;
          ref_ap_switch[b] = 1'b0;
        end
        POLICY_OPEN: begin
          ref_ap_bank[b]   = 1'b0;
          ref_ap_switch[b] = 1'b0;
        end
        default: begin
          ref_ap_bank[b]   = !match || limited || refresh_urgent[b];
          ref_ap_switch[b] = !(sched_dir_write ? ref_rd_hit_q[b] : ref_wr_hit_q[b]);
        end
      endcase
    end
  end

  // Hit broadcasts
  hit_update_t [HIT_UPDATES-1:0] ref_update;

  always_comb begin
    ref_update = '0;
    case (sched_row_issue.cmd)
      ROW_ACT:
      ref_update[0] = '{
          valid: 1'b1,
          set: 1'b1,
          all_banks: 1'b0,
          bank: sched_row_issue.bank,
          row: sched_row_issue.row
      };
      ROW_PRE, ROW_REFPB:
      ref_update[0] = '{
          valid: 1'b1,
          set: 1'b0,
          all_banks: 1'b0,
          bank: sched_row_issue.bank,
          row: '0
      };
      ROW_PREA, ROW_REFAB:
      ref_update[0] = '{valid: 1'b1, set: 1'b0, all_banks: 1'b1, bank: '0, row: '0};
      default: ;
    endcase
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (ref_column[s] && sched_col_issue[s].ap) begin
        ref_update[1+s] = '{
            valid: 1'b1,
            set: 1'b0,
            all_banks: 1'b0,
            bank: sched_col_issue[s].bank,
            row: '0
        };
      end
    end
  end

  // Fields an update does not use are not compared
  function automatic logic same_update(input hit_update_t actual, input hit_update_t expected);
    if (actual.valid != expected.valid) return 1'b0;
    if (!expected.valid) return 1'b1;
    if (actual.all_banks != expected.all_banks || actual.set != expected.set) return 1'b0;
    if (expected.all_banks) return 1'b1;
    return actual.bank == expected.bank && (!expected.set || actual.row == expected.row);
  endfunction

  logic [HIT_UPDATES-1:0] update_ok;

  for (genvar u = 0; u < HIT_UPDATES; u++) begin : g_update
    assign update_ok[u] = same_update(policy_hit_update[u], ref_update[u]);
  end

  // OUTPUTS AGAINST THE REFERENCE
  a_bypass_increments :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_rq_bypass_inc == ref_rq_inc && policy_wq_bypass_inc == ref_wq_inc)
  else $error("page policy: bypass increments differ from the reference");

  a_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) (policy_blocked & cur_valid) == ref_blocked)
  else
    $error(
        "page policy: blocked entries %h, reference %h", policy_blocked & cur_valid, ref_blocked
    );

  a_near_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      (policy_near_blocked & cur_valid) == ref_near_blocked)
  else
    $error(
        "page policy: near-limit entries %h, reference %h",
        policy_near_blocked & cur_valid,
        ref_near_blocked
    );

  a_pre_want :
  assert property (@(posedge clk) disable iff (!rst_n) policy_pre_want == ref_pre_want)
  else $error("page policy: precharge wishes %h, reference %h", policy_pre_want, ref_pre_want);

  a_ap_bank :
  assert property (@(posedge clk) disable iff (!rst_n) policy_ap_bank == ref_ap_bank)
  else $error("page policy: auto-precharge banks %h, reference %h", policy_ap_bank, ref_ap_bank);

  a_ap_switch :
  assert property (@(posedge clk) disable iff (!rst_n) policy_ap_switch == ref_ap_switch)
  else
    $error(
        "page policy: switch auto-precharge banks %h, reference %h", policy_ap_switch, ref_ap_switch
    );

  a_bank_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_bank_hit == (ref_rd_hit_q | ref_wr_hit_q))
  else
    $error(
        "page policy: banks with hits %h, reference %h",
        policy_bank_hit,
        ref_rd_hit_q | ref_wr_hit_q
    );

  a_hit_updates :
  assert property (@(posedge clk) disable iff (!rst_n) &update_ok)
  else $error("page policy: hit updates %h, reference %h", policy_hit_update, ref_update);

  // One event per cycle at most, as the counters count cycles
  a_bypass_event :
  assert property (@(posedge clk) disable iff (!rst_n) policy_bypass_event == ref_bypass_event_q)
  else
    $error("page policy: bypass event %b, reference %b", policy_bypass_event, ref_bypass_event_q);

  a_disable_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      policy_disable_event == |(ref_limited_q & ~ref_limited_prev_q))
  else
    $error(
        "page policy: disable event %b, reference %b",
        policy_disable_event,
        |(ref_limited_q & ~ref_limited_prev_q)
    );

  // ISSUE REGISTERS IN THE VIEW
  // The issue stage names an entry picked from the previous view. It must still be queued and
  // unissued, and a DRAM column must still be a hit, because the search left alone every bank
  // that the issue stage of its own cycle closed or reopened.
  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_slot
    issue_names_one_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_issue[s].valid |-> ref_matches[s] == 1)
    else
      $error(
          "page policy: slot %0d pointer %0d matches %0d entries",
          s,
          sched_col_issue[s].ptr,
          ref_matches[s]
      );

    issue_entry_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_issue[s].valid && ref_found[s]
        |-> !ref_named_entry[s].issued && ref_named_entry[s].bank == sched_col_issue[s].bank &&
        ref_named_entry[s].fwd == sched_col_issue[s].fwd);

    column_still_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        ref_column[s] && ref_found[s] |-> ref_named_entry[s].hit);
  end

  // BYPASS BOUND
  // The bound holds for the limit in force, so it is checked only while the limit never dropped.
  logic [BYPASS_W-1:0] limit_q;
  logic                limit_dropped_q;
  logic                limit_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q         <= '0;
      limit_dropped_q <= 1'b0;
    end else begin
      limit_q <= cfg.bypass_limit;
      if (limit_dropped) limit_dropped_q <= 1'b1;
    end
  end

  assign limit_dropped = limit_dropped_q || cfg.bypass_limit < limit_q;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    rq_increment_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped)
        policy_rq_bypass_inc[i] |-> rq_view[i].bypass < cfg.bypass_limit);
    wq_increment_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped)
        policy_wq_bypass_inc[i] |-> wq_view[i].bypass < cfg.bypass_limit);
    rq_count_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped)
        rq_view[i].valid |-> rq_view[i].bypass <= cfg.bypass_limit);
    wq_count_within_limit :
    assert property (@(posedge clk) disable iff (!rst_n || limit_dropped)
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
    .sched_col_issue     (sched_col_issue),
    .sched_row_issue     (sched_row_issue),
    .policy_hit_update   (policy_hit_update),
    .policy_rq_bypass_inc(policy_rq_bypass_inc),
    .policy_wq_bypass_inc(policy_wq_bypass_inc),
    .policy_blocked      (policy_blocked),
    .policy_near_blocked (policy_near_blocked),
    .policy_ap_bank      (policy_ap_bank),
    .policy_ap_switch    (policy_ap_switch),
    .policy_pre_want     (policy_pre_want),
    .policy_bank_hit     (policy_bank_hit),
    .policy_bypass_event (policy_bypass_event),
    .policy_disable_event(policy_disable_event)
);
/* verilator lint_on SYNCASYNCNET */
