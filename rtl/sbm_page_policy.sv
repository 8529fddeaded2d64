// Page-policy engine of one pseudo-channel: hit broadcasts, bank flags, bypass counts and auto-precharge.
module sbm_page_policy
  import sbm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input q_view_t [QUEUE_DEPTH-1:0] rq_view,
    input q_view_t [QUEUE_DEPTH-1:0] wq_view,
    input logic [QUEUE_DEPTH-1:0] wq_no_column,  // writes that may leave without a DRAM column
    input col_issue_t [COL_SLOTS-1:0] sched_col_issue,
    input bank_mask_t refresh_urgent,
    input logic sched_dir_write,  // direction of this cycle's search
    input row_cmd_t sched_row_issue,
    input pend_tag_t [PEND_TAGS-1:0] rd_pend_tag,
    input pend_tag_t [PEND_TAGS-1:0] wr_pend_tag,
    input bank_ready_t [NUM_BANKS-1:0] timing_bank_ready,
    output hit_update_t [HIT_UPDATES-1:0] policy_hit_update,
    output logic [QUEUE_DEPTH-1:0] policy_rq_bypass_inc,
    output logic [QUEUE_DEPTH-1:0] policy_wq_bypass_inc,
    output logic [QUEUE_DEPTH-1:0] policy_blocked,  // search queue, by view position
    output logic [QUEUE_DEPTH-1:0] policy_near_blocked,  // search queue, by view position
    output bank_mask_t policy_ap_bank,
    output bank_mask_t policy_ap_switch,
    output bank_mask_t policy_pre_want,
    output bank_mask_t policy_hold_close,  // held banks whose hold ran out, to close by PRE
    output bank_mask_t policy_bank_hit,
    output bank_mask_t policy_bank_wanted,  // banks with any queued request or pending beat
    output logic policy_bypass_event,
    output logic policy_disable_event
);

  typedef logic [QUEUE_DEPTH-1:0] entry_mask_t;
  typedef logic [2:0] tally_t;  // one or more, two or more, three or more (bits 0 to 2)

  function automatic tally_t tally_merge(input tally_t left, input tally_t right);
    tally_t merged;
    merged[0] = left[0] | right[0];
    merged[1] = left[1] | right[1] | (left[0] & right[0]);
    merged[2] = left[2] | right[2] | (left[1] & right[0]) | (left[0] & right[1]);
    return merged;
  endfunction

  // Pairwise reduction, so the depth grows with the log of the queue depth.
  function automatic tally_t tally(input entry_mask_t bits);
    tally_t [QUEUE_DEPTH-1:0] node;
    for (int i = 0; i < QUEUE_DEPTH; i++) node[i] = {2'b00, bits[i]};
    for (int width = QUEUE_DEPTH / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) node[i] = tally_merge(node[2*i], node[2*i+1]);
    end
    return node[0];
  endfunction

  function automatic entry_mask_t prefix_or(input entry_mask_t bits);
    entry_mask_t result;
    result = bits;
    for (int step = 1; step < QUEUE_DEPTH; step = step * 2) result = result | (result << step);
    return result;
  endfunction

  // Positions strictly below the set bit, and none when no bit is set.
  function automatic entry_mask_t below(input entry_mask_t onehot);
    entry_mask_t result;
    result = onehot;
    for (int step = 1; step < QUEUE_DEPTH; step = step * 2) result = result | (result >> step);
    return result >> 1;
  endfunction

  // LIMIT COMPARES
  // At a limit of one no count is two short of it, so the wrapped compare is masked.
  logic [BYPASS_W-1:0] limit_less_one;
  logic [BYPASS_W-1:0] limit_less_two;
  logic                limit_over_one;

  assign limit_less_one = cfg.bypass_limit - BYPASS_W'(1);
  assign limit_less_two = cfg.bypass_limit - BYPASS_W'(2);
  assign limit_over_one = cfg.bypass_limit > BYPASS_W'(1);

  // ENTRY CLASSES
  // Forwarded reads never touch the DRAM, so they neither hold a page nor wait for one.
  entry_mask_t rq_hit;
  entry_mask_t wq_hit;
  entry_mask_t rq_conflict;
  entry_mask_t wq_conflict;
  entry_mask_t rq_takes_page;
  entry_mask_t wq_takes_page;
  entry_mask_t rq_at_limit;
  entry_mask_t wq_at_limit;
  entry_mask_t rq_near_limit;
  entry_mask_t wq_near_limit;
  entry_mask_t rq_two_short;
  entry_mask_t wq_two_short;
  entry_mask_t rq_no_hit;
  entry_mask_t wq_no_hit;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_class
    assign rq_takes_page[i] = rq_view[i].ready && !rq_view[i].fwd;
    assign wq_takes_page[i] = wq_view[i].ready;
    assign rq_hit[i]        = rq_takes_page[i] && rq_view[i].hit;
    assign wq_hit[i]        = wq_takes_page[i] && wq_view[i].hit;
    assign rq_conflict[i]   = rq_takes_page[i] && !rq_view[i].hit;
    assign wq_conflict[i]   = wq_takes_page[i] && !wq_view[i].hit;
    assign rq_at_limit[i]   = rq_view[i].bypass >= cfg.bypass_limit;
    assign wq_at_limit[i]   = wq_view[i].bypass >= cfg.bypass_limit;
    assign rq_near_limit[i] = rq_view[i].bypass == limit_less_one;
    assign wq_near_limit[i] = wq_view[i].bypass == limit_less_one;
    assign rq_two_short[i]  = limit_over_one && rq_view[i].bypass == limit_less_two;
    assign wq_two_short[i]  = limit_over_one && wq_view[i].bypass == limit_less_two;
    assign rq_no_hit[i]     = rq_view[i].valid && !rq_view[i].issued && !rq_view[i].hit;
    assign wq_no_hit[i]     = wq_view[i].valid && !wq_view[i].issued && !wq_view[i].hit;
  end

  // BANK DECODE
  entry_mask_t [NUM_BANKS-1:0] rq_in_bank;
  entry_mask_t [NUM_BANKS-1:0] wq_in_bank;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_decode
    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
      assign rq_in_bank[b][i] = rq_view[i].bank == BANK_W'(b);
      assign wq_in_bank[b][i] = wq_view[i].bank == BANK_W'(b);
    end
  end

  // ISSUED COLUMNS
  // The issue registers name their entries by payload pointer, because the view has compacted
  // since the search that chose them.
  logic        [COL_SLOTS-1:0] rd_column;
  logic        [COL_SLOTS-1:0] wr_column;
  entry_mask_t [COL_SLOTS-1:0] rq_named;
  entry_mask_t [COL_SLOTS-1:0] wq_named;
  entry_mask_t                 rq_marked;
  entry_mask_t                 wq_marked;
  bank_mask_t                  column_bank;  // a DRAM column to the bank is in the issue registers

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_named
    assign rd_column[s] = sched_col_issue[s].valid && !sched_col_issue[s].fwd &&
        !sched_col_issue[s].write;
    assign wr_column[s] = sched_col_issue[s].valid && !sched_col_issue[s].fwd &&
        sched_col_issue[s].write;

    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
      assign rq_named[s][i] = sched_col_issue[s].valid && !sched_col_issue[s].write &&
          rq_view[i].valid && rq_view[i].ptr == sched_col_issue[s].ptr;
      assign wq_named[s][i] = sched_col_issue[s].valid && sched_col_issue[s].write &&
          wq_view[i].valid && wq_view[i].ptr == sched_col_issue[s].ptr;
    end
  end

  assign rq_marked = rq_named[0] | rq_named[1];
  assign wq_marked = wq_named[0] | wq_named[1];

  always_comb begin
    column_bank = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (rd_column[s] || wr_column[s]) column_bank[sched_col_issue[s].bank] = 1'b1;
    end
  end

  // SEARCH QUEUE
  entry_mask_t                 cur_hit;
  entry_mask_t                 cur_conflict;
  entry_mask_t                 cur_at_limit;
  entry_mask_t                 cur_near_limit;
  entry_mask_t                 cur_fwd;
  entry_mask_t [NUM_BANKS-1:0] cur_in_bank;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      cur_fwd[i] = !sched_dir_write && rq_view[i].fwd;
    end
    cur_hit        = sched_dir_write ? wq_hit : rq_hit;
    cur_conflict   = sched_dir_write ? wq_conflict : rq_conflict;
    cur_at_limit   = sched_dir_write ? wq_at_limit : rq_at_limit;
    cur_near_limit = sched_dir_write ? wq_near_limit : rq_near_limit;
    cur_in_bank    = sched_dir_write ? wq_in_bank : rq_in_bank;
  end

  // NEAR-LIMIT PASSES
  // A column passes a request one bypass short of the limit when it is younger than it. Its
  // increment lands a cycle after the next search, so the search of cycle t chooses its entries
  // knowing only whether the column of cycle t-1 passes one. That flag is formed for every entry
  // while the view of t-1 is current and kept beside the payload pointers of that view, where the
  // column finds its entry by pointer in cycle t. The column was chosen from that view as a ready
  // entry, so it is always there. The flags are not moved with the compacting view, because the
  // compaction would then follow the prefix OR on one of the longest paths of the block. A
  // request counts here whether it waits for a row or on a write, because a release from the
  // write wait makes it a waiting request by the time the column issues. A request two short
  // counts as well while a column to its bank is still to add its increment.
  entry_mask_t [  NUM_BANKS-1:0]             rq_after_near;
  entry_mask_t [  NUM_BANKS-1:0]             wq_after_near;
  entry_mask_t                               rq_pass_near;
  entry_mask_t                               wq_pass_near;
  entry_mask_t                               rq_pass_near_q;
  entry_mask_t                               wq_pass_near_q;
  logic        [QUEUE_DEPTH-1:0][QIDX_W-1:0] rq_pass_ptr_q;  // payload pointers of the flags
  logic        [QUEUE_DEPTH-1:0][QIDX_W-1:0] wq_pass_ptr_q;

  // The two-short term takes the column flag of the bank being scanned, so no entry looks up its
  // own bank.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_after_near
    entry_mask_t rq_nearing;
    entry_mask_t wq_nearing;

    assign rq_nearing = rq_no_hit & rq_in_bank[b] &
        (rq_near_limit | (rq_two_short & {QUEUE_DEPTH{column_bank[b]}}));
    assign wq_nearing = wq_no_hit & wq_in_bank[b] &
        (wq_near_limit | (wq_two_short & {QUEUE_DEPTH{column_bank[b]}}));
    assign rq_after_near[b] = prefix_or(rq_nearing) << 1;
    assign wq_after_near[b] = prefix_or(wq_nearing) << 1;
  end

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rq_pass_near[i] = 1'b0;
      wq_pass_near[i] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        rq_pass_near[i] = rq_pass_near[i] | (rq_in_bank[b][i] & rq_after_near[b][i]);
        wq_pass_near[i] = wq_pass_near[i] | (wq_in_bank[b][i] & wq_after_near[b][i]);
      end
      rq_pass_near[i] = rq_pass_near[i] && rq_view[i].valid;
      wq_pass_near[i] = wq_pass_near[i] && wq_view[i].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_pass_near_q <= '0;
      wq_pass_near_q <= '0;
      rq_pass_ptr_q  <= '0;
      wq_pass_ptr_q  <= '0;
    end else begin
      rq_pass_near_q <= rq_pass_near;
      wq_pass_near_q <= wq_pass_near;
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        rq_pass_ptr_q[i] <= rq_view[i].ptr;
        wq_pass_ptr_q[i] <= wq_view[i].ptr;
      end
    end
  end

  // The first search under a new limit cannot trust flags formed against the old one, so it
  // blocks behind every column of the issue registers, as a full near-limit block would.
  logic [BYPASS_W-1:0] limit_q;
  logic                limit_changed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q <= BYPASS_LIMIT_DEFAULT;
    end else begin
      limit_q <= cfg.bypass_limit;
    end
  end

  assign limit_changed = cfg.bypass_limit != limit_q;

  logic [COL_SLOTS-1:0] slot_pass_near;
  bank_mask_t near_inflight;  // the issue registers take a request of the bank to the limit

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_slot_pass
    entry_mask_t rq_flag_named;
    entry_mask_t wq_flag_named;

    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
      assign rq_flag_named[i] = rq_pass_ptr_q[i] == sched_col_issue[s].ptr;
      assign wq_flag_named[i] = wq_pass_ptr_q[i] == sched_col_issue[s].ptr;
    end

    assign slot_pass_near[s] = limit_changed ||
        (sched_col_issue[s].write ? |(wq_flag_named & wq_pass_near_q) :
                                    |(rq_flag_named & rq_pass_near_q));
  end

  always_comb begin
    near_inflight = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if ((rd_column[s] || wr_column[s]) && sched_col_issue[s].write == sched_dir_write &&
          slot_pass_near[s]) begin
        near_inflight[sched_col_issue[s].bank] = 1'b1;
      end
    end
  end

  // BANK-LIMIT BLOCKING
  // A hit is blocked when an older entry of its bank waits for another row and has reached the
  // limit, or waits at all on a refresh-urgent bank. It is near-blocked when an older waiting
  // entry is one bypass short and the column of the issue registers takes that entry to the limit.
  // Open mode blocks every hit of a refresh-urgent bank, because hits in every cycle would leave
  // no gap for the PRE that closes it there.
  logic urgent_stops_all;

  assign urgent_stops_all = cfg.policy_mode == POLICY_OPEN;

  entry_mask_t [NUM_BANKS-1:0] limit_stopped;  // an older waiting entry at the limit is queued
  entry_mask_t [NUM_BANKS-1:0] near_stopped;  // an older waiting entry one short of it is queued
  entry_mask_t [NUM_BANKS-1:0] waiting_before;  // an older waiting entry is queued
  entry_mask_t [NUM_BANKS-1:0] stopped;
  bank_mask_t                  open_hit;
  bank_mask_t                  cur_waiting;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stop
    entry_mask_t waiting;
    entry_mask_t bank_hits;
    logic        open_hit_limit;
    logic        open_hit_urgent;

    assign waiting = cur_conflict & cur_in_bank[b];
    assign bank_hits = cur_hit & cur_in_bank[b];
    assign limit_stopped[b] = prefix_or(waiting & cur_at_limit) << 1;
    assign near_stopped[b] = (prefix_or(
        waiting & cur_near_limit
    ) << 1) & {QUEUE_DEPTH{near_inflight[b]}};
    assign waiting_before[b] = prefix_or(waiting) << 1;
    assign stopped[b] = limit_stopped[b] | ((waiting_before[b] | {QUEUE_DEPTH{urgent_stops_all}}) &
                                            {QUEUE_DEPTH{refresh_urgent[b]}});

    assign open_hit_limit = |(bank_hits & ~limit_stopped[b]);
    assign open_hit_urgent = |(bank_hits & ~stopped[b]);
    assign open_hit[b] = refresh_urgent[b] ? open_hit_urgent : open_hit_limit;
    assign cur_waiting[b] = |waiting;
  end

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      logic stop;
      logic near;
      stop = 1'b0;
      near = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        stop = stop | (cur_in_bank[b][i] & stopped[b][i]);
        near = near | (cur_in_bank[b][i] & near_stopped[b][i]);
      end
      policy_blocked[i] = stop && !cur_fwd[i];
      policy_near_blocked[i] = near && !cur_fwd[i];
    end
  end

  // BYPASS COUNTING
  // A DRAM column passes each older ready entry of its queue and bank that waits for another
  // row. The two columns of a cycle are in different bank groups, so an entry counts at most one
  // bypass per cycle.
  entry_mask_t [COL_SLOTS-1:0] rq_passed;
  entry_mask_t [COL_SLOTS-1:0] wq_passed;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_pass
    entry_mask_t rq_older;
    entry_mask_t wq_older;
    entry_mask_t rq_same_bank;
    entry_mask_t wq_same_bank;

    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
      assign rq_same_bank[i] = rq_view[i].bank == sched_col_issue[s].bank;
      assign wq_same_bank[i] = wq_view[i].bank == sched_col_issue[s].bank;
    end

    assign rq_older = below(rq_named[s]);
    assign wq_older = below(wq_named[s]);
    assign rq_passed[s] = {QUEUE_DEPTH{rd_column[s]}} & rq_older & rq_same_bank & rq_conflict;
    assign wq_passed[s] = {QUEUE_DEPTH{wr_column[s]}} & wq_older & wq_same_bank & wq_conflict;
  end

  assign policy_rq_bypass_inc = rq_passed[0] | rq_passed[1];
  assign policy_wq_bypass_inc = wq_passed[0] | wq_passed[1];

  // LIMITED BANKS
  // The flags are registered from the view with this cycle's increments added, so they describe
  // the counts of the next view. The entries marked this cycle are hits and leave.
  entry_mask_t rq_limiting;
  entry_mask_t wq_limiting;
  bank_mask_t  at_limit_d;
  bank_mask_t  at_limit_q;
  bank_mask_t  at_limit_prev_q;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_limiting
    logic rq_counted;
    logic wq_counted;

    assign rq_counted = rq_takes_page[i] && !rq_marked[i];
    assign wq_counted = wq_takes_page[i] && !wq_marked[i];
    assign rq_limiting[i] = rq_counted && (policy_rq_bypass_inc[i] ?
        rq_at_limit[i] || rq_near_limit[i] : rq_at_limit[i]);
    assign wq_limiting[i] = wq_counted && (policy_wq_bypass_inc[i] ?
        wq_at_limit[i] || wq_near_limit[i] : wq_at_limit[i]);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_limited
    assign at_limit_d[b] = |(rq_limiting & rq_in_bank[b]) || |(wq_limiting & wq_in_bank[b]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_limit_q      <= '0;
      at_limit_prev_q <= '0;
    end else begin
      at_limit_q      <= at_limit_d;
      at_limit_prev_q <= at_limit_q;
    end
  end

  // PAGE-MATCH FLAGS
  // Entries issued or marked this cycle are left out, so the flags count only hits that are
  // still to be picked. In the next cycle a column of the issue registers to the bank was one
  // of them, and the match then takes three hits instead of two. A write that may complete
  // without a column is left out as well, because nothing would close the page after it.
  entry_mask_t                 rq_queued_hit;
  entry_mask_t                 wq_queued_hit;
  tally_t      [NUM_BANKS-1:0] rd_tally;
  tally_t      [NUM_BANKS-1:0] wr_tally;
  tally_t      [NUM_BANKS-1:0] bank_tally;
  bank_mask_t                  two_hits_d;
  bank_mask_t                  three_hits_d;
  bank_mask_t                  rd_hit_d;
  bank_mask_t                  wr_hit_d;
  bank_mask_t                  two_hits_q;
  bank_mask_t                  three_hits_q;
  bank_mask_t                  rd_hit_q;
  bank_mask_t                  wr_hit_q;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_queued
    assign rq_queued_hit[i] = rq_view[i].valid && !rq_view[i].issued && rq_view[i].hit &&
        !rq_view[i].fwd && !rq_marked[i];
    assign wq_queued_hit[i] = wq_view[i].valid && !wq_view[i].issued && wq_view[i].hit &&
        !wq_no_column[i] && !wq_marked[i];
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_tally
    assign rd_tally[b]     = tally(rq_queued_hit & rq_in_bank[b]);
    assign wr_tally[b]     = tally(wq_queued_hit & wq_in_bank[b]);
    assign bank_tally[b]   = tally_merge(rd_tally[b], wr_tally[b]);
    assign two_hits_d[b]   = bank_tally[b][1];
    assign three_hits_d[b] = bank_tally[b][2];
    assign rd_hit_d[b]     = rd_tally[b][0];
    assign wr_hit_d[b]     = wr_tally[b][0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_hits_q   <= '0;
      three_hits_q <= '0;
      rd_hit_q     <= '0;
      wr_hit_q     <= '0;
    end else begin
      two_hits_q   <= two_hits_d;
      three_hits_q <= three_hits_d;
      rd_hit_q     <= rd_hit_d;
      wr_hit_q     <= wr_hit_d;
    end
  end

  assign policy_bank_hit = rd_hit_q | wr_hit_q;

  // WANTED BANKS
  // Refresh passes over these banks before the others. A bank that a queued miss or a pending
  // beat is about to open would otherwise sit in tRFCpb while its requests wait.
  bank_mask_t wanted_d;
  bank_mask_t wanted_q;

  always_comb begin
    wanted_d = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (rq_in_bank[b][i] && rq_view[i].valid && !rq_view[i].issued && !rq_view[i].fwd) begin
          wanted_d[b] = 1'b1;
        end
        if (wq_in_bank[b][i] && wq_view[i].valid && !wq_view[i].issued && !wq_no_column[i]) begin
          wanted_d[b] = 1'b1;
        end
      end
    end
    for (int k = 0; k < PEND_TAGS; k++) begin
      if (rd_pend_tag[k].valid) wanted_d[rd_pend_tag[k].bank] = 1'b1;
      if (wr_pend_tag[k].valid) wanted_d[wr_pend_tag[k].bank] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wanted_q <= '0;
    end else begin
      wanted_q <= wanted_d;
    end
  end

  assign policy_bank_wanted = wanted_q;

  // PENDING MATCH
  // Each tag is compared with the open row of its bank. The tags leave the ports from flops and
  // the open-row table is registered, so the flags are one cycle behind both, and a beat that
  // enters its queue in cycle t is gone from them by the search of t+1.
  bank_mask_t rd_pend_d;
  bank_mask_t wr_pend_d;
  bank_mask_t rd_pend_q;
  bank_mask_t wr_pend_q;

  always_comb begin
    rd_pend_d = '0;
    wr_pend_d = '0;
    for (int k = 0; k < PEND_TAGS; k++) begin
      if (rd_pend_tag[k].valid && timing_bank_ready[rd_pend_tag[k].bank].open &&
          timing_bank_ready[rd_pend_tag[k].bank].row == rd_pend_tag[k].row) begin
        rd_pend_d[rd_pend_tag[k].bank] = 1'b1;
      end
      if (wr_pend_tag[k].valid && timing_bank_ready[wr_pend_tag[k].bank].open &&
          timing_bank_ready[wr_pend_tag[k].bank].row == wr_pend_tag[k].row) begin
        wr_pend_d[wr_pend_tag[k].bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend_q <= '0;
      wr_pend_q <= '0;
    end else begin
      rd_pend_q <= rd_pend_d;
      wr_pend_q <= wr_pend_d;
    end
  end

  // AUTO-PRECHARGE
  // Open mode never sets the bit. A limited or refresh-urgent bank is closed there by a PRE.
  logic       hold_on;
  logic       adaptive;
  bank_mask_t page_match;
  bank_mask_t pend_match;
  bank_mask_t limited;
  bank_mask_t incoming_hit;

  assign hold_on = cfg.policy_hold != '0;
  assign adaptive = cfg.policy_mode == POLICY_ADAPTIVE;
  assign page_match = (column_bank & three_hits_q) | (~column_bank & two_hits_q);
  assign pend_match = (rd_pend_q | wr_pend_q) & {NUM_BANKS{hold_on}};
  assign limited = at_limit_q | near_inflight;
  assign incoming_hit = sched_dir_write ? rd_hit_q | (rd_pend_q & {NUM_BANKS{hold_on}}) :
      wr_hit_q | (wr_pend_q & {NUM_BANKS{hold_on}});

  always_comb begin
    case (cfg.policy_mode)
      POLICY_ADAPTIVE: begin
        policy_ap_bank   = limited | refresh_urgent | ~(page_match | pend_match);
        policy_ap_switch = ~incoming_hit;
      end
      POLICY_OPEN: begin
        policy_ap_bank   = '0;
        policy_ap_switch = '0;
      end
      default: begin
        policy_ap_bank   = '1;
        policy_ap_switch = '0;
      end
    endcase
  end

  // HOLD LIMIT
  // Every column without auto-precharge in adaptive mode holds its bank, and a queued hit ends
  // the hold at once, so only a pending match alone keeps a bank held for long. The count starts
  // at one in the column's issue cycle, so the hold runs out HOLD cycles after it. A write that
  // may complete without a column does not end the hold, for the same reason as above.
  entry_mask_t                             rq_any_hit;
  entry_mask_t                             wq_any_hit;
  bank_mask_t                              queued_hit_now;
  bank_mask_t                              column_no_ap;
  bank_mask_t                              column_ap;
  bank_mask_t                              row_closing;
  bank_mask_t                              hold_active_q;
  logic        [NUM_BANKS-1:0][HOLD_W-1:0] hold_count_q;
  bank_mask_t                              hold_out;
  bank_mask_t                              held;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_any_hit
    assign rq_any_hit[i] = rq_view[i].valid && !rq_view[i].issued && rq_view[i].hit &&
        !rq_view[i].fwd;
    assign wq_any_hit[i] = wq_view[i].valid && !wq_view[i].issued && wq_view[i].hit &&
        !wq_no_column[i];
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_hit_now
    assign queued_hit_now[b] = |(rq_any_hit & rq_in_bank[b]) || |(wq_any_hit & wq_in_bank[b]);
  end

  always_comb begin
    column_no_ap = '0;
    column_ap    = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (rd_column[s] || wr_column[s]) begin
        if (sched_col_issue[s].ap) column_ap[sched_col_issue[s].bank] = 1'b1;
        else column_no_ap[sched_col_issue[s].bank] = 1'b1;
      end
    end
    row_closing = '0;
    case (sched_row_issue.cmd)
      ROW_ACT, ROW_PRE, ROW_REFPB: row_closing[sched_row_issue.bank] = 1'b1;
      ROW_PREA, ROW_REFAB: row_closing = '1;
      default: ;
    endcase
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_hold
    logic hold_start;
    logic hold_end;

    assign hold_start = column_no_ap[b] && adaptive && hold_on;
    assign hold_end = column_ap[b] || column_no_ap[b] || row_closing[b] || queued_hit_now[b] ||
        !timing_bank_ready[b].open;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_active_q[b] <= 1'b0;
        hold_count_q[b]  <= '0;
      end else begin
        if (hold_start) begin
          hold_active_q[b] <= 1'b1;
          hold_count_q[b]  <= HOLD_W'(1);
        end else if (hold_end) begin
          hold_active_q[b] <= 1'b0;
          hold_count_q[b]  <= '0;
        end else if (hold_active_q[b] && hold_count_q[b] != '1) begin
          hold_count_q[b] <= hold_count_q[b] + HOLD_W'(1);
        end
      end
    end

    assign hold_out[b] = hold_active_q[b] && (hold_count_q[b] >= cfg.policy_hold ||
        at_limit_q[b] || refresh_urgent[b] || !adaptive);
  end

  // A bank is held from the issue cycle of its column until the hold runs out. A queued hit or
  // a column of the issue registers to the bank keeps the PRE off, because the search may be
  // choosing that hit in this very cycle.
  assign held = (hold_active_q & ~hold_out) | (column_no_ap & {NUM_BANKS{adaptive && hold_on}});
  assign policy_hold_close = hold_out & ~queued_hit_now & ~column_ap & ~column_no_ap;

  // A precharge is wanted where a request of the search direction waits for another row and
  // no unblocked hit of that direction is left, whatever the other queue holds, unless the bank
  // is held for a pending beat.
  assign policy_pre_want = cur_waiting & ~open_hit & ~held;

  // HIT BROADCASTS
  always_comb begin
    policy_hit_update = '0;
    policy_hit_update[0].bank = sched_row_issue.bank;
    policy_hit_update[0].row = sched_row_issue.row;
    case (sched_row_issue.cmd)
      ROW_ACT: begin
        policy_hit_update[0].valid = 1'b1;
        policy_hit_update[0].set   = 1'b1;
      end
      ROW_PRE, ROW_REFPB: begin
        policy_hit_update[0].valid = 1'b1;
      end
      ROW_PREA, ROW_REFAB: begin
        policy_hit_update[0].valid     = 1'b1;
        policy_hit_update[0].all_banks = 1'b1;
      end
      default: ;
    endcase
    for (int s = 0; s < COL_SLOTS; s++) begin
      policy_hit_update[1+s].valid = (rd_column[s] || wr_column[s]) && sched_col_issue[s].ap;
      policy_hit_update[1+s].bank  = sched_col_issue[s].bank;
    end
  end

  // EVENTS
  // Both counters count cycles, so two bypassing columns or two newly limited banks in one cycle
  // are one event. Both leave from flops and trail their command by a cycle.
  logic bypass_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_event_q <= 1'b0;
    end else begin
      bypass_event_q <= |{policy_rq_bypass_inc, policy_wq_bypass_inc};
    end
  end

  assign policy_bypass_event  = bypass_event_q;
  assign policy_disable_event = |(at_limit_q & ~at_limit_prev_q);

endmodule
