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
  // Forwarded reads never touch the DRAM, so they neither hold a page nor wait for one.
  entry_mask_t rq_hit;
  entry_mask_t wq_hit;
  entry_mask_t rq_conflict;
  entry_mask_t wq_conflict;
  entry_mask_t rq_at_limit;
  entry_mask_t wq_at_limit;
  entry_mask_t rq_near_limit;
  entry_mask_t wq_near_limit;
  logic [BYPASS_W-1:0] limit_minus_one;

  assign limit_minus_one = cfg.bypass_limit - BYPASS_W'(1);

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_class
    assign rq_hit[i]        = rq_view[i].ready && rq_view[i].hit && !rq_view[i].fwd;
    assign wq_hit[i]        = wq_view[i].ready && wq_view[i].hit;
    assign rq_conflict[i]   = rq_view[i].ready && !rq_view[i].hit && !rq_view[i].fwd;
    assign wq_conflict[i]   = wq_view[i].ready && !wq_view[i].hit;
    assign rq_at_limit[i]   = rq_view[i].bypass >= cfg.bypass_limit;
    assign wq_at_limit[i]   = wq_view[i].bypass >= cfg.bypass_limit;
    assign rq_near_limit[i] = rq_view[i].bypass >= limit_minus_one;
    assign wq_near_limit[i] = wq_view[i].bypass >= limit_minus_one;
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
  // search, so these prefixes run beside the search instead of in front of it.
  entry_mask_t [NUM_BANKS-1:0] stopper;
  entry_mask_t [NUM_BANKS-1:0] stopped;  // an older stopper of the bank is queued
  bank_mask_t                  open_hit;
  bank_mask_t                  cur_waiting;
  bank_mask_t                  limited_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stop
    entry_mask_t waiting;

    assign waiting = cur_conflict & cur_in_bank[b];
    assign stopper[b] = waiting & (cur_at_limit | {QUEUE_DEPTH{refresh_urgent[b]}});
    assign stopped[b] = prefix_or(stopper[b]) << 1;
    assign open_hit[b] = |(cur_hit & cur_in_bank[b] & ~stopped[b]);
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
    assign rd_tally[b]     = tally(rq_hit & rq_in_bank[b]);
    assign wr_tally[b]     = tally(wq_hit & wq_in_bank[b]);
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
  // Open mode never sets the bit. A limited or refresh-urgent bank is closed there by a PRE.
  always_comb begin
    for (int s = 0; s < COL_SLOTS; s++) begin
      bank_t b;
      logic  forced;
      logic  incoming_hit;
      b = sched_col_pick[s].bank;
      forced = limited_q[b] || refresh_urgent[b];
      incoming_hit = sched_dir_write ? rd_hit_q[b] : wr_hit_q[b];
      case (cfg.policy_mode)
        POLICY_ADAPTIVE: begin
          policy_col_ap[s] = forced || !page_match_q[b] || (sched_switch_last && !incoming_hit);
        end
        POLICY_OPEN: policy_col_ap[s] = 1'b0;
        default: policy_col_ap[s] = 1'b1;
      endcase
    end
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
  logic        [COL_SLOTS-1:0] pick_bypasses;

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
    assign pick_bypasses[s] = |(rq_passed[s] | wq_passed[s]);
  end

  assign policy_rq_bypass_inc = rq_passed[0] | rq_passed[1];
  assign policy_wq_bypass_inc = wq_passed[0] | wq_passed[1];

  // LIMITED BANKS
  // The flags take this cycle's increments and picks, so they match the view of the next cycle.
  entry_mask_t rq_picked;
  entry_mask_t wq_picked;
  entry_mask_t rq_limiting;
  entry_mask_t wq_limiting;
  bank_mask_t  limited_d;

  always_comb begin
    rq_picked = '0;
    wq_picked = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (sched_col_pick[s].valid) begin
        if (sched_col_pick[s].write) wq_picked[sched_col_pick[s].idx] = 1'b1;
        else rq_picked[sched_col_pick[s].idx] = 1'b1;
      end
    end

    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      rq_limiting[i] = rq_view[i].ready && !rq_view[i].fwd && !rq_picked[i] &&
          (rq_at_limit[i] || (policy_rq_bypass_inc[i] && rq_near_limit[i]));
      wq_limiting[i] = wq_view[i].ready && !wq_picked[i] &&
          (wq_at_limit[i] || (policy_wq_bypass_inc[i] && wq_near_limit[i]));
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      limited_d[b] = |(rq_limiting & rq_in_bank[b]) || |(wq_limiting & wq_in_bank[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limited_q <= '0;
    end else begin
      limited_q <= limited_d;
    end
  end

  // EVENTS
  // Both counters count cycles, so two bypassing columns or two newly limited banks in one cycle
  // are one event.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      policy_bypass_event  <= 1'b0;
      policy_disable_event <= 1'b0;
    end else begin
      policy_bypass_event  <= |pick_bypasses;
      policy_disable_event <= |(limited_d & ~limited_q);
    end
  end

endmodule
