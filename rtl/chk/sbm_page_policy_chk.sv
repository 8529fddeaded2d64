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
    input logic        [QUEUE_DEPTH-1:0] wq_no_column,
    input bank_mask_t                    refresh_urgent,
    input logic                          sched_dir_write,
    input col_issue_t  [  COL_SLOTS-1:0] sched_col_issue,
    input row_cmd_t                      sched_row_issue,
    input pend_tag_t   [  PEND_TAGS-1:0] rd_pend_tag,
    input pend_tag_t   [  PEND_TAGS-1:0] wr_pend_tag,
    input bank_ready_t [  NUM_BANKS-1:0] timing_bank_ready,
    input hit_update_t [HIT_UPDATES-1:0] policy_hit_update,
    input logic        [QUEUE_DEPTH-1:0] policy_rq_bypass_inc,
    input logic        [QUEUE_DEPTH-1:0] policy_wq_bypass_inc,
    input logic        [QUEUE_DEPTH-1:0] policy_blocked,
    input logic        [QUEUE_DEPTH-1:0] policy_near_blocked,
    input bank_mask_t                    policy_ap_bank,
    input bank_mask_t                    policy_ap_switch,
    input bank_mask_t                    policy_pre_want,
    input bank_mask_t                    policy_hold_close,
    input bank_mask_t                    policy_bank_hit,
    input bank_mask_t                    policy_bank_wanted,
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

  // Page matches count every queued hit, also one that waits on a write, but not one that issued
  // and not a write that may complete without a column.
  function automatic logic queued_hit(input q_view_t entry, input logic write,
                                      input logic no_column);
    return entry.valid && !entry.issued && entry.hit && (write || !entry.fwd) && !no_column;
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

  // Near-limit passes, kept by payload pointer from the cycle of the choice
  // A column chosen in the previous cycle takes a request to the limit when it is younger than
  // a request of its bank without a hit whose count is one short of the limit, or two short with
  // a column to the bank still to add its increment. The first cycle of a new limit blocks behind
  // every column of the issue registers.
  logic [QUEUE_DEPTH-1:0] ref_rd_pass_by_ptr;
  logic [QUEUE_DEPTH-1:0] ref_wr_pass_by_ptr;
  logic [QUEUE_DEPTH-1:0] ref_rd_pass_by_ptr_q;
  logic [QUEUE_DEPTH-1:0] ref_wr_pass_by_ptr_q;

  function automatic logic nearing(input q_view_t entry, input bank_mask_t issue_banks);
    return entry.valid && !entry.issued && !entry.hit &&
        (32'(entry.bypass) + 1 == 32'(cfg.bypass_limit) ||
         (cfg.bypass_limit > 1 && 32'(entry.bypass) + 2 == 32'(cfg.bypass_limit) &&
          issue_banks[entry.bank]));
  endfunction

  always_comb begin
    ref_rd_pass_by_ptr = '0;
    ref_wr_pass_by_ptr = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      for (int j = 0; j < i; j++) begin
        if (rq_view[i].valid && nearing(
                rq_view[j], ref_column_bank
            ) && rq_view[j].bank == rq_view[i].bank) begin
          ref_rd_pass_by_ptr[rq_view[i].ptr] = 1'b1;
        end
        if (wq_view[i].valid && nearing(
                wq_view[j], ref_column_bank
            ) && wq_view[j].bank == wq_view[i].bank) begin
          ref_wr_pass_by_ptr[wq_view[i].ptr] = 1'b1;
        end
      end
    end
  end

  logic [BYPASS_W-1:0] ref_limit_q;
  logic                ref_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rd_pass_by_ptr_q <= '0;
      ref_wr_pass_by_ptr_q <= '0;
      ref_limit_q          <= '0;
      ref_started_q        <= 1'b0;
    end else begin
      ref_rd_pass_by_ptr_q <= ref_rd_pass_by_ptr;
      ref_wr_pass_by_ptr_q <= ref_wr_pass_by_ptr;
      ref_limit_q          <= cfg.bypass_limit;
      ref_started_q        <= 1'b1;
    end
  end

  bank_mask_t ref_near_inflight;

  always_comb begin
    ref_near_inflight = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (ref_column[s] && sched_col_issue[s].write == sched_dir_write &&
          (cfg.bypass_limit != ref_limit_q || !ref_started_q ||
           (sched_col_issue[s].write ? ref_wr_pass_by_ptr_q[sched_col_issue[s].ptr] :
                                       ref_rd_pass_by_ptr_q[sched_col_issue[s].ptr]))) begin
        ref_near_inflight[sched_col_issue[s].bank] = 1'b1;
      end
    end
  end

  // Pending matches against the open rows, registered
  bank_mask_t ref_rd_pend_q;
  bank_mask_t ref_wr_pend_q;

  function automatic bank_mask_t pending(input pend_tag_t [PEND_TAGS-1:0] tags);
    bank_mask_t result;
    result = '0;
    for (int k = 0; k < PEND_TAGS; k++) begin
      if (tags[k].valid && timing_bank_ready[tags[k].bank].open &&
          timing_bank_ready[tags[k].bank].row == tags[k].row) begin
        result[tags[k].bank] = 1'b1;
      end
    end
    return result;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_rd_pend_q <= '0;
      ref_wr_pend_q <= '0;
    end else begin
      ref_rd_pend_q <= pending(rd_pend_tag);
      ref_wr_pend_q <= pending(wr_pend_tag);
    end
  end

  // Hold state, formed below
  logic                          ref_adaptive;
  logic                          ref_hold_on;
  bank_mask_t                    ref_hit_now;
  bank_mask_t                    ref_no_ap_column;
  bank_mask_t                    ref_any_column;
  bank_mask_t                    ref_row_touch;
  bank_mask_t                    ref_hold_q;
  int unsigned                   ref_hold_cycles_q [NUM_BANKS];
  bank_mask_t                    ref_hold_over;
  bank_mask_t                    ref_held;
  bank_mask_t                    ref_hold_close;

  // Blocking and precharge wishes of the search direction
  // The bank field of an empty position has no reset value, so it is read only behind the valid
  // bit, and the flags of an empty position are not compared.
  bank_mask_t                    ref_stop;
  bank_mask_t                    ref_near;
  bank_mask_t                    ref_unblocked_hit;
  bank_mask_t                    ref_waiting;
  logic        [QUEUE_DEPTH-1:0] ref_blocked;
  logic        [QUEUE_DEPTH-1:0] ref_near_blocked;
  bank_mask_t                    ref_pre_want;
  logic        [QUEUE_DEPTH-1:0] cur_valid;

  // Open mode stops every entry of a refresh-urgent bank
  always_comb begin
    ref_stop = (cfg.policy_mode == POLICY_OPEN) ? refresh_urgent : '0;
    ref_near = '0;
    ref_unblocked_hit = '0;
    ref_waiting = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      q_view_t entry;
      entry = view_of(sched_dir_write, i);
      cur_valid[i] = entry.valid;
      ref_blocked[i] = entry.valid && ref_stop[entry.bank] && (sched_dir_write || !entry.fwd);
      ref_near_blocked[i] = entry.valid && ref_near[entry.bank] && ref_near_inflight[entry.bank] &&
          (sched_dir_write || !entry.fwd);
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
    ref_pre_want = ref_waiting & ~ref_unblocked_hit & ~ref_held;
  end

  // Page match, hits per direction and limited banks for the next cycle
  logic       [NUM_BANKS-1:0][QCOUNT_W:0] ref_hits;
  bank_mask_t                             ref_rd_hit_d;
  bank_mask_t                             ref_wr_hit_d;
  bank_mask_t                             ref_limited_d;

  always_comb begin
    ref_hits = '0;
    ref_rd_hit_d = '0;
    ref_wr_hit_d = '0;
    ref_limited_d = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (queued_hit(rq_view[i], 1'b0, 1'b0) && !ref_rd_named[i]) begin
        ref_rd_hit_d[rq_view[i].bank] = 1'b1;
        ref_hits[rq_view[i].bank] = ref_hits[rq_view[i].bank] + 1'b1;
      end
      if (queued_hit(wq_view[i], 1'b1, wq_no_column[i]) && !ref_wr_named[i]) begin
        ref_wr_hit_d[wq_view[i].bank] = 1'b1;
        ref_hits[wq_view[i].bank] = ref_hits[wq_view[i].bank] + 1'b1;
      end
      if (takes_page(rq_view[i], 1'b0) && !ref_rd_named[i]) begin
        if (32'(rq_view[i].bypass) + 32'(ref_rq_inc[i]) >= 32'(cfg.bypass_limit)) begin
          ref_limited_d[rq_view[i].bank] = 1'b1;
        end
      end
      if (takes_page(wq_view[i], 1'b1) && !ref_wr_named[i]) begin
        if (32'(wq_view[i].bypass) + 32'(ref_wq_inc[i]) >= 32'(cfg.bypass_limit)) begin
          ref_limited_d[wq_view[i].bank] = 1'b1;
        end
      end
    end
  end

  logic       [NUM_BANKS-1:0][QCOUNT_W:0] ref_hits_q;
  bank_mask_t                             ref_rd_hit_q;
  bank_mask_t                             ref_wr_hit_q;
  bank_mask_t                             ref_limited_q;
  bank_mask_t                             ref_limited_prev_q;
  logic                                   ref_bypass_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_hits_q         <= '0;
      ref_rd_hit_q       <= '0;
      ref_wr_hit_q       <= '0;
      ref_limited_q      <= '0;
      ref_limited_prev_q <= '0;
      ref_bypass_event_q <= 1'b0;
    end else begin
      ref_hits_q         <= ref_hits;
      ref_rd_hit_q       <= ref_rd_hit_d;
      ref_wr_hit_q       <= ref_wr_hit_d;
      ref_limited_q      <= ref_limited_d;
      ref_limited_prev_q <= ref_limited_q;
      ref_bypass_event_q <= |{ref_rq_inc, ref_wq_inc};
    end
  end

  // Holds
  // A bank is held from the issue of a column without auto-precharge in adaptive mode with HOLD
  // set, counting cycles from 1, until a queued hit, a close, another column or the end of the
  // count. A limited or refresh-urgent bank, or a mode other than adaptive, ends it at once.
  assign ref_adaptive = cfg.policy_mode == POLICY_ADAPTIVE;
  assign ref_hold_on  = cfg.policy_hold != 0;

  always_comb begin
    ref_hit_now = '0;
    ref_no_ap_column = '0;
    ref_any_column = '0;
    ref_row_touch = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (queued_hit(rq_view[i], 1'b0, 1'b0)) ref_hit_now[rq_view[i].bank] = 1'b1;
      if (queued_hit(wq_view[i], 1'b1, wq_no_column[i])) ref_hit_now[wq_view[i].bank] = 1'b1;
    end
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (ref_column[s]) begin
        ref_any_column[sched_col_issue[s].bank] = 1'b1;
        if (!sched_col_issue[s].ap) ref_no_ap_column[sched_col_issue[s].bank] = 1'b1;
      end
    end
    if (sched_row_issue.cmd == ROW_PREA || sched_row_issue.cmd == ROW_REFAB) ref_row_touch = '1;
    if (sched_row_issue.cmd == ROW_ACT || sched_row_issue.cmd == ROW_PRE ||
        sched_row_issue.cmd == ROW_REFPB) begin
      ref_row_touch[sched_row_issue.bank] = 1'b1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      ref_hold_over[b] = ref_hold_q[b] && (ref_hold_cycles_q[b] >= 32'(cfg.policy_hold) ||
                                           ref_limited_q[b] || refresh_urgent[b] || !ref_adaptive);
      ref_held[b] = (ref_hold_q[b] && !ref_hold_over[b]) ||
          (ref_no_ap_column[b] && ref_adaptive && ref_hold_on);
      ref_hold_close[b] = ref_hold_over[b] && !ref_hit_now[b] && !ref_any_column[b];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_hold_q <= '0;
      for (int b = 0; b < NUM_BANKS; b++) ref_hold_cycles_q[b] <= 0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ref_no_ap_column[b] && ref_adaptive && ref_hold_on) begin
          ref_hold_q[b] <= 1'b1;
          ref_hold_cycles_q[b] <= 1;
        end else if (ref_any_column[b] || ref_row_touch[b] || ref_hit_now[b] ||
                     !timing_bank_ready[b].open) begin
          ref_hold_q[b] <= 1'b0;
          ref_hold_cycles_q[b] <= 0;
        end else if (ref_hold_q[b] && ref_hold_cycles_q[b] < 63) begin
          ref_hold_cycles_q[b] <= ref_hold_cycles_q[b] + 1;
        end
      end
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
      match   = 32'(ref_hits_q[b]) >= 2 + 32'(ref_column_bank[b]) ||
          (ref_hold_on && (ref_rd_pend_q[b] || ref_wr_pend_q[b]));
      limited = ref_limited_q[b] || ref_near_inflight[b];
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
          ref_ap_bank[b] = !match || limited || refresh_urgent[b];
          ref_ap_switch[b] = !(sched_dir_write ? ref_rd_hit_q[b] || (ref_hold_on && ref_rd_pend_q[b]) :
                                                 ref_wr_hit_q[b] || (ref_hold_on && ref_wr_pend_q[b]));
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

  a_hold_close :
  assert property (@(posedge clk) disable iff (!rst_n) policy_hold_close == ref_hold_close)
  else $error("page policy: hold closes %h, reference %h", policy_hold_close, ref_hold_close);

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

  // Banks wanted by a queued request that still needs the DRAM or by a pending beat
  bank_mask_t ref_wanted_d;
  bank_mask_t ref_wanted_q;

  always_comb begin
    ref_wanted_d = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (rq_view[i].valid && !rq_view[i].issued && !rq_view[i].fwd) begin
        ref_wanted_d[rq_view[i].bank] = 1'b1;
      end
      if (wq_view[i].valid && !wq_view[i].issued && !wq_no_column[i]) begin
        ref_wanted_d[wq_view[i].bank] = 1'b1;
      end
    end
    for (int k = 0; k < PEND_TAGS; k++) begin
      if (rd_pend_tag[k].valid) ref_wanted_d[rd_pend_tag[k].bank] = 1'b1;
      if (wr_pend_tag[k].valid) ref_wanted_d[wr_pend_tag[k].bank] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_wanted_q <= '0;
    else ref_wanted_q <= ref_wanted_d;
  end

  a_bank_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) policy_bank_wanted == ref_wanted_q)
  else $error("page policy: wanted banks %h, reference %h", policy_bank_wanted, ref_wanted_q);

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

    // A write with the forward bit set leaves the write queue without a command (ECC on).
    issue_entry_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_issue[s].valid && !(sched_col_issue[s].write && sched_col_issue[s].fwd) &&
        ref_found[s]
        |-> !ref_named_entry[s].issued && ref_named_entry[s].bank == sched_col_issue[s].bank &&
        ref_named_entry[s].fwd == sched_col_issue[s].fwd);

    column_still_hit :
    assert property (@(posedge clk) disable iff (!rst_n)
        ref_column[s] && ref_found[s] |-> ref_named_entry[s].hit);

    // The page match leaves out the writes flagged as leaving without a column, which is safe
    // only while every write that the flags count leaves by a column.
    completion_was_flagged :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_issue[s].valid && sched_col_issue[s].write && sched_col_issue[s].fwd &&
        ref_found[s] |-> wq_no_column[ref_pos[s]])
    else
      $error("page policy: slot %0d completes a write not flagged as leaving without a column", s);

    write_column_not_flagged :
    assert property (@(posedge clk) disable iff (!rst_n)
        ref_column[s] && sched_col_issue[s].write && ref_found[s] |-> !wq_no_column[ref_pos[s]])
    else
      $error("page policy: slot %0d writes a column for a write flagged as leaving without one", s);
  end

  // NEAR-LIMIT BLOCK BY BANK
  // A column of the issue registers that passes a waiting request one short of the limit takes it
  // to the limit, so every younger entry of that bank in the search queue must be near-blocked.
  logic [QUEUE_DEPTH-1:0] near_exposed;

  always_comb begin
    near_exposed = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      logic behind_near;
      behind_near = 1'b0;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        q_view_t entry;
        logic    waits_near;
        entry = view_of(sched_dir_write, i);
        waits_near = takes_page(entry, sched_dir_write) && !entry.hit &&
            32'(entry.bypass) + 1 == 32'(cfg.bypass_limit);
        if (behind_near && entry.valid && entry.bank == sched_col_issue[s].bank &&
            (sched_dir_write || !entry.fwd)) begin
          near_exposed[i] = 1'b1;
        end
        if (ref_column[s] && ref_found[s] && sched_col_issue[s].write == sched_dir_write &&
            i < ref_pos[s] && waits_near && entry.bank == sched_col_issue[s].bank) begin
          behind_near = 1'b1;
        end
      end
    end
  end

  near_limit_pass_blocks_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (near_exposed & ~policy_near_blocked) == '0)
  else
    $error(
        "page policy: entries %h behind a request taken to the limit are not near-blocked",
        near_exposed & ~policy_near_blocked
    );

  // BYPASS BOUND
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

  // Each increment is held to the limit in force when its column was chosen, a cycle earlier,
  // whatever the limit did since. Counts above a lowered limit are kept, so the count checks stop
  // once the limit has dropped.
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
    rq_increment_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n || !ref_started_q)
        policy_rq_bypass_inc[i] |-> rq_view[i].bypass < ref_limit_q);
    wq_increment_below_limit :
    assert property (@(posedge clk) disable iff (!rst_n || !ref_started_q)
        policy_wq_bypass_inc[i] |-> wq_view[i].bypass < ref_limit_q);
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
    .wq_no_column        (wq_no_column),
    .refresh_urgent      (refresh_urgent),
    .sched_dir_write     (sched_dir_write),
    .sched_col_issue     (sched_col_issue),
    .sched_row_issue     (sched_row_issue),
    .rd_pend_tag         (rd_pend_tag),
    .wr_pend_tag         (wr_pend_tag),
    .timing_bank_ready   (timing_bank_ready),
    .policy_hit_update   (policy_hit_update),
    .policy_rq_bypass_inc(policy_rq_bypass_inc),
    .policy_wq_bypass_inc(policy_wq_bypass_inc),
    .policy_blocked      (policy_blocked),
    .policy_near_blocked (policy_near_blocked),
    .policy_ap_bank      (policy_ap_bank),
    .policy_ap_switch    (policy_ap_switch),
    .policy_pre_want     (policy_pre_want),
    .policy_hold_close   (policy_hold_close),
    .policy_bank_hit     (policy_bank_hit),
    .policy_bank_wanted  (policy_bank_wanted),
    .policy_bypass_event (policy_bypass_event),
    .policy_disable_event(policy_disable_event)
);
/* verilator lint_on SYNCASYNCNET */
