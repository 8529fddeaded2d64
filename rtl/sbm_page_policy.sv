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
    input bank_mask_t sched_ref_close,  // banks a pending refresh wants closed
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

  localparam int unsigned EVENT_BACKLOG_W = 5;

  typedef logic [EVENT_BACKLOG_W-1:0] backlog_t;

  // ENTRY CLASSES
  // Forwarded reads never touch the DRAM, so they neither hold a page nor wait for one.
  logic [QUEUE_DEPTH-1:0] rq_hit;
  logic [QUEUE_DEPTH-1:0] wq_hit;
  logic [QUEUE_DEPTH-1:0] rq_conflict;
  logic [QUEUE_DEPTH-1:0] wq_conflict;
  logic [QUEUE_DEPTH-1:0] rq_at_limit;
  logic [QUEUE_DEPTH-1:0] wq_at_limit;
  logic [QUEUE_DEPTH-1:0] rq_near_limit;
  logic [QUEUE_DEPTH-1:0] wq_near_limit;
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

  // CURRENT QUEUE
  logic  [QUEUE_DEPTH-1:0] cur_hit;
  logic  [QUEUE_DEPTH-1:0] cur_conflict;
  logic  [QUEUE_DEPTH-1:0] cur_at_limit;
  logic  [QUEUE_DEPTH-1:0] cur_fwd;
  bank_t [QUEUE_DEPTH-1:0] cur_bank;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      cur_hit[i]      = sched_dir_write ? wq_hit[i] : rq_hit[i];
      cur_conflict[i] = sched_dir_write ? wq_conflict[i] : rq_conflict[i];
      cur_at_limit[i] = sched_dir_write ? wq_at_limit[i] : rq_at_limit[i];
      cur_fwd[i]      = !sched_dir_write && rq_view[i].fwd;
      cur_bank[i]     = sched_dir_write ? wq_view[i].bank : rq_view[i].bank;
    end
  end

  // BANK-LIMIT BLOCKING
  // A hit is blocked when an older entry of its bank waits for another row and has reached the
  // limit, or waits at all on a refresh-urgent bank. The scheduler drops a blocked pick after its
  // search, so this prefix runs beside the search instead of in front of it.
  bank_mask_t limited_q;
  bank_mask_t stop_mask;
  bank_mask_t open_hit;
  bank_mask_t cur_waiting;

  always_comb begin
    stop_mask   = '0;
    open_hit    = '0;
    cur_waiting = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      policy_blocked[i] = stop_mask[cur_bank[i]] && !cur_fwd[i];
      if (cur_hit[i] && !stop_mask[cur_bank[i]]) open_hit[cur_bank[i]] = 1'b1;
      if (cur_conflict[i]) begin
        cur_waiting[cur_bank[i]] = 1'b1;
        if (cur_at_limit[i] || refresh_urgent[cur_bank[i]]) stop_mask[cur_bank[i]] = 1'b1;
      end
    end
  end

  // A precharge is wanted where a request of the current direction waits for another row and
  // no unblocked hit of that direction is left, whatever the other queue holds.
  assign policy_pre_want = cur_waiting & ~open_hit;

  // PAGE-MATCH FLAGS
  // Counts saturate at three. Entries picked this cycle are taken off before the flags are
  // registered, so a flag never counts the column that just left.
  typedef logic [1:0] hit_count_t;

  hit_count_t [NUM_BANKS-1:0] hit_count;
  bank_mask_t                 rd_hit_bank;
  bank_mask_t                 wr_hit_bank;
  bank_mask_t                 picked_bank;
  bank_mask_t                 page_match_d;
  bank_mask_t                 page_match_q;
  bank_mask_t                 rd_hit_q;
  bank_mask_t                 wr_hit_q;

  always_comb begin
    hit_count   = '0;
    rd_hit_bank = '0;
    wr_hit_bank = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (rq_hit[i]) begin
        rd_hit_bank[rq_view[i].bank] = 1'b1;
        if (hit_count[rq_view[i].bank] != 2'd3) begin
          hit_count[rq_view[i].bank] = hit_count[rq_view[i].bank] + 2'd1;
        end
      end
      if (wq_hit[i]) begin
        wr_hit_bank[wq_view[i].bank] = 1'b1;
        if (hit_count[wq_view[i].bank] != 2'd3) begin
          hit_count[wq_view[i].bank] = hit_count[wq_view[i].bank] + 2'd1;
        end
      end
    end

    picked_bank = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (sched_col_pick[s].valid) picked_bank[sched_col_pick[s].bank] = 1'b1;
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      page_match_d[b] = picked_bank[b] ? hit_count[b] == 2'd3 : hit_count[b] >= 2'd2;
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
  always_comb begin
    for (int s = 0; s < COL_SLOTS; s++) begin
      bank_t b;
      logic  forced;
      logic  incoming_hit;
      b = sched_col_pick[s].bank;
      forced = limited_q[b] || refresh_urgent[b] || sched_ref_close[b];
      incoming_hit = sched_dir_write ? rd_hit_q[b] : wr_hit_q[b];
      case (cfg.policy_mode)
        POLICY_CLOSED: policy_col_ap[s] = 1'b1;
        POLICY_OPEN:   policy_col_ap[s] = forced;
        default: begin
          policy_col_ap[s] = forced || !page_match_q[b] || (sched_switch_last && !incoming_hit);
        end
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
  logic [COL_SLOTS-1:0] pick_bypasses;

  always_comb begin
    policy_rq_bypass_inc = '0;
    policy_wq_bypass_inc = '0;
    pick_bypasses        = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (sched_col_pick[s].valid && QIDX_W'(i) < sched_col_pick[s].idx) begin
          if (sched_col_pick[s].write) begin
            if (wq_conflict[i] && wq_view[i].bank == sched_col_pick[s].bank) begin
              policy_wq_bypass_inc[i] = 1'b1;
              pick_bypasses[s]        = 1'b1;
            end
          end else begin
            if (rq_conflict[i] && rq_view[i].bank == sched_col_pick[s].bank) begin
              policy_rq_bypass_inc[i] = 1'b1;
              pick_bypasses[s]        = 1'b1;
            end
          end
        end
      end
    end
  end

  // LIMITED BANKS
  // The flags take this cycle's increments and picks, so they match the view of the next cycle.
  logic       [QUEUE_DEPTH-1:0] rq_picked;
  logic       [QUEUE_DEPTH-1:0] wq_picked;
  bank_mask_t                   limited_d;

  always_comb begin
    rq_picked = '0;
    wq_picked = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (sched_col_pick[s].valid) begin
        if (sched_col_pick[s].write) wq_picked[sched_col_pick[s].idx] = 1'b1;
        else rq_picked[sched_col_pick[s].idx] = 1'b1;
      end
    end

    limited_d = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (rq_view[i].ready && !rq_view[i].fwd && !rq_picked[i] &&
          (rq_at_limit[i] || (policy_rq_bypass_inc[i] && rq_near_limit[i]))) begin
        limited_d[rq_view[i].bank] = 1'b1;
      end
      if (wq_view[i].ready && !wq_picked[i] &&
          (wq_at_limit[i] || (policy_wq_bypass_inc[i] && wq_near_limit[i]))) begin
        limited_d[wq_view[i].bank] = 1'b1;
      end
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
  // The counters take one event per cycle. Extra events of a busy cycle wait in a small
  // backlog and are counted in the following cycles.
  function automatic backlog_t backlog_next(input backlog_t backlog, input int unsigned add);
    int unsigned total;
    total = int'(backlog) + add;
    if (total != 0) total = total - 1;
    if (total > (2 ** EVENT_BACKLOG_W) - 1) total = (2 ** EVENT_BACKLOG_W) - 1;
    return backlog_t'(total);
  endfunction

  backlog_t    bypass_backlog_q;
  backlog_t    disable_backlog_q;
  int unsigned bypass_new;
  int unsigned disable_new;

  always_comb begin
    bypass_new  = 0;
    disable_new = 0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (pick_bypasses[s]) bypass_new = bypass_new + 1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (limited_d[b] && !limited_q[b]) disable_new = disable_new + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass_backlog_q     <= '0;
      disable_backlog_q    <= '0;
      policy_bypass_event  <= 1'b0;
      policy_disable_event <= 1'b0;
    end else begin
      bypass_backlog_q     <= backlog_next(bypass_backlog_q, bypass_new);
      disable_backlog_q    <= backlog_next(disable_backlog_q, disable_new);
      policy_bypass_event  <= bypass_backlog_q != '0 || bypass_new != 0;
      policy_disable_event <= disable_backlog_q != '0 || disable_new != 0;
    end
  end

endmodule
