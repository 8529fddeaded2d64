// Page-policy engine of one pseudo-channel: hit broadcasts, bank flags, bypass counts and auto-precharge.
module sbm_page_policy
  import sbm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // policy mode and bypass limit only
    input cfg_t cfg,
    input q_view_t [QUEUE_DEPTH-1:0] rq_view,
    input q_view_t [QUEUE_DEPTH-1:0] wq_view,
    /* verilator lint_on UNUSEDSIGNAL */
    input bank_mask_t refresh_urgent,
    // A refresh that is due but not urgent leaves the auto-precharge decision alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_mask_t sched_ref_close,  // banks a pending refresh wants closed
    /* verilator lint_on UNUSEDSIGNAL */
    input logic sched_dir_write,  // current batch direction
    input logic sched_switch_last,  // this cycle ends the batch
    input col_pick_t [COL_SLOTS-1:0] sched_col_pick,
    input row_cmd_t sched_row_cmd,
    output logic [COL_SLOTS-1:0] policy_col_ap,
    output hit_update_t [HIT_UPDATES-1:0] policy_hit_update,
    output logic [QUEUE_DEPTH-1:0] policy_rq_bypass_inc,
    output logic [QUEUE_DEPTH-1:0] policy_wq_bypass_inc,
    output logic [QUEUE_DEPTH-1:0] policy_blocked,  // current queue, by view position
    output bank_mask_t policy_pre_want,
    output bank_mask_t policy_bank_hit,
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

  // ENTRY CLASSES
  // Forwarded reads never touch the DRAM, so they neither hold a page nor wait for one. A queued
  // hit still counts toward the page match while it waits on a write, and stops counting once it
  // has issued, because it stays in the view for one cycle after its pick.
  entry_mask_t rq_hit;
  entry_mask_t wq_hit;
  entry_mask_t rq_queued_hit;
  entry_mask_t wq_queued_hit;
  entry_mask_t rq_conflict;
  entry_mask_t wq_conflict;
  entry_mask_t rq_at_limit;
  entry_mask_t wq_at_limit;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_class
    assign rq_hit[i]        = rq_view[i].ready && rq_view[i].hit && !rq_view[i].fwd;
    assign wq_hit[i]        = wq_view[i].ready && wq_view[i].hit;
    assign rq_queued_hit[i] = rq_view[i].valid && !rq_view[i].issued && rq_view[i].hit &&
        !rq_view[i].fwd;
    assign wq_queued_hit[i] = wq_view[i].valid && !wq_view[i].issued && wq_view[i].hit;
    assign rq_conflict[i]   = rq_view[i].ready && !rq_view[i].hit && !rq_view[i].fwd;
    assign wq_conflict[i]   = wq_view[i].ready && !wq_view[i].hit;
    assign rq_at_limit[i]   = rq_view[i].bypass >= cfg.bypass_limit;
    assign wq_at_limit[i]   = wq_view[i].bypass >= cfg.bypass_limit;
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

  // CURRENT QUEUE
  entry_mask_t                 cur_hit;
  entry_mask_t                 cur_conflict;
  entry_mask_t                 cur_at_limit;
  entry_mask_t                 cur_fwd;
  entry_mask_t [NUM_BANKS-1:0] cur_in_bank;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      cur_fwd[i] = !sched_dir_write && rq_view[i].fwd;
    end
    cur_hit      = sched_dir_write ? wq_hit : rq_hit;
    cur_conflict = sched_dir_write ? wq_conflict : rq_conflict;
    cur_at_limit = sched_dir_write ? wq_at_limit : rq_at_limit;
    cur_in_bank  = sched_dir_write ? wq_in_bank : rq_in_bank;
  end

  // BANK-LIMIT BLOCKING
  // A hit is blocked when an older entry of its bank waits for another row and has reached the
  // limit, or waits at all on a refresh-urgent bank. The scheduler drops a blocked pick after its
  // search, so these prefixes run beside the search instead of in front of it. The refresh flags
  // arrive late, so they are applied after the prefixes and not folded into them.
  entry_mask_t [NUM_BANKS-1:0] limit_stopped;  // an older waiting entry at the limit is queued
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
    assign waiting_before[b] = prefix_or(waiting) << 1;
    assign stopped[b] = limit_stopped[b] | (waiting_before[b] & {QUEUE_DEPTH{refresh_urgent[b]}});

    assign open_hit_limit = |(bank_hits & ~limit_stopped[b]);
    assign open_hit_urgent = |(bank_hits & ~limit_stopped[b] & ~waiting_before[b]);
    assign open_hit[b] = refresh_urgent[b] ? open_hit_urgent : open_hit_limit;
    assign cur_waiting[b] = |waiting;
  end

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      logic stop;
      stop = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) stop = stop | (cur_in_bank[b][i] & stopped[b][i]);
      policy_blocked[i] = stop && !cur_fwd[i];
    end
  end

  // A precharge is wanted where a request of the current direction waits for another row and
  // no unblocked hit of that direction is left, whatever the other queue holds.
  assign policy_pre_want = cur_waiting & ~open_hit;

  // PAGE-MATCH FLAGS
  // Entries picked this cycle are taken off before the flags are registered, so a flag never
  // counts the column that just left. The two picks of a cycle are in different banks.
  tally_t     [NUM_BANKS-1:0] rd_tally;
  tally_t     [NUM_BANKS-1:0] wr_tally;
  tally_t     [NUM_BANKS-1:0] bank_tally;
  bank_mask_t                 rd_hit_bank;
  bank_mask_t                 wr_hit_bank;
  bank_mask_t                 picked_bank;
  bank_mask_t                 page_match_d;
  bank_mask_t                 page_match_q;
  bank_mask_t                 rd_hit_q;
  bank_mask_t                 wr_hit_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_tally
    assign rd_tally[b]     = tally(rq_queued_hit & rq_in_bank[b]);
    assign wr_tally[b]     = tally(wq_queued_hit & wq_in_bank[b]);
    assign bank_tally[b]   = tally_merge(rd_tally[b], wr_tally[b]);
    assign rd_hit_bank[b]  = rd_tally[b][0];
    assign wr_hit_bank[b]  = wr_tally[b][0];
    assign page_match_d[b] = picked_bank[b] ? bank_tally[b][2] : bank_tally[b][1];
  end

  always_comb begin
    picked_bank = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (sched_col_pick[s].valid) picked_bank[sched_col_pick[s].bank] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_match_q <= '0;
      rd_hit_q     <= '0;
      wr_hit_q     <= '0;
    end else begin
      page_match_q <= page_match_d;
      rd_hit_q     <= rd_hit_bank;
      wr_hit_q     <= wr_hit_bank;
    end
  end

  assign policy_bank_hit = rd_hit_q | wr_hit_q;

  // AUTO-PRECHARGE
  // Open mode never sets the bit. A limited or refresh-urgent bank is closed there by a PRE. The
  // bit is formed for every bank first, so only a bank select follows the late picks.
  bank_mask_t limited;
  bank_mask_t ap_by_bank;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic forced;
      logic incoming_hit;
      forced = limited[b] || refresh_urgent[b];
      incoming_hit = sched_dir_write ? rd_hit_q[b] : wr_hit_q[b];
      case (cfg.policy_mode)
        POLICY_ADAPTIVE: begin
          ap_by_bank[b] = forced || !page_match_q[b] || (sched_switch_last && !incoming_hit);
        end
        POLICY_OPEN: ap_by_bank[b] = 1'b0;
        default: ap_by_bank[b] = 1'b1;
      endcase
    end
  end

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_ap
    assign policy_col_ap[s] = ap_by_bank[sched_col_pick[s].bank];
  end

  // HIT BROADCASTS
  always_comb begin
    policy_hit_update = '0;
    policy_hit_update[0].bank = sched_row_cmd.bank;
    policy_hit_update[0].row = sched_row_cmd.row;
    case (sched_row_cmd.cmd)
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
      policy_hit_update[1+s].valid = sched_col_pick[s].valid && policy_col_ap[s];
      policy_hit_update[1+s].bank  = sched_col_pick[s].bank;
    end
  end

  // BYPASS COUNTING
  // Every column pick is a hit. It passes each older ready entry of its queue and bank that
  // waits for another row. The two picks of a cycle are in different bank groups, so an entry
  // counts at most one bypass per cycle.
  entry_mask_t [COL_SLOTS-1:0] rq_passed;
  entry_mask_t [COL_SLOTS-1:0] wq_passed;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_pass
    entry_mask_t older;
    entry_mask_t rq_same_bank;
    entry_mask_t wq_same_bank;
    logic        rd_pick;
    logic        wr_pick;

    always_comb begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        older[i]        = QIDX_W'(i) < sched_col_pick[s].idx;
        rq_same_bank[i] = rq_view[i].bank == sched_col_pick[s].bank;
        wq_same_bank[i] = wq_view[i].bank == sched_col_pick[s].bank;
      end
    end

    assign rd_pick = sched_col_pick[s].valid && !sched_col_pick[s].write;
    assign wr_pick = sched_col_pick[s].valid && sched_col_pick[s].write;
    assign rq_passed[s] = {QUEUE_DEPTH{rd_pick}} & older & rq_same_bank & rq_conflict;
    assign wq_passed[s] = {QUEUE_DEPTH{wr_pick}} & older & wq_same_bank & wq_conflict;
  end

  assign policy_rq_bypass_inc = rq_passed[0] | rq_passed[1];
  assign policy_wq_bypass_inc = wq_passed[0] | wq_passed[1];

  // LIMITED BANKS
  // The flags are read from the registered view against the limit of the previous cycle. That
  // gives the same flags as the previous cycle's picks and increments would predict, because a
  // picked entry shows as issued, and an entry that was waiting on a write has no bypasses while
  // the limit is at least one. The late picks are thus kept off these paths.
  logic        [BYPASS_W-1:0] limit_q;
  entry_mask_t                rq_limiting;
  entry_mask_t                wq_limiting;
  bank_mask_t                 limited_q;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_limiting
    assign rq_limiting[i] = rq_view[i].ready && !rq_view[i].fwd && rq_view[i].bypass >= limit_q;
    assign wq_limiting[i] = wq_view[i].ready && wq_view[i].bypass >= limit_q;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_limited
    assign limited[b] = |(rq_limiting & rq_in_bank[b]) || |(wq_limiting & wq_in_bank[b]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q   <= BYPASS_LIMIT_DEFAULT;
      limited_q <= '0;
    end else begin
      limit_q   <= cfg.bypass_limit;
      limited_q <= limited;
    end
  end

  // EVENTS
  // Both counters count cycles, so two bypassing columns or two newly limited banks in one cycle
  // are one event. The counters register their inputs, so both events leave unregistered. The
  // increments are registered per entry and reduced in the next cycle, which keeps the wide OR off
  // the pick path without moving the event.
  entry_mask_t bypassed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypassed_q <= '0;
    end else begin
      bypassed_q <= policy_rq_bypass_inc | policy_wq_bypass_inc;
    end
  end

  assign policy_bypass_event  = |bypassed_q;
  assign policy_disable_event = |(limited & ~limited_q);

endmodule
