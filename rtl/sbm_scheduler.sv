// Issue loop of one pseudo-channel: column and row picks, batching and the command pipeline.
module sbm_scheduler
  import sbm_pkg::*;
#(
    parameter int unsigned PC_ID = 0
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // batching fields, WL and tCCD_S only
    input  cfg_t                                             cfg,
    input  q_view_t       [ QUEUE_DEPTH-1:0]                 rq_view,
    input  q_view_t       [ QUEUE_DEPTH-1:0]                 wq_view,
    input  q_issue_t      [   COL_SLOTS-1:0]                 rq_issue,
    input  q_issue_t      [   COL_SLOTS-1:0]                 wq_issue,
    input  rd_insert_t    [INSERT_LANES-1:0]                 rd_insert,
    input  wr_insert_t    [INSERT_LANES-1:0]                 wr_insert,
    input  raw_resp_t     [INSERT_LANES-1:0]                 wq_raw_resp,
    input  bank_ready_t   [   NUM_BANKS-1:0]                 timing_bank_ready,
    input  pwr_pc_ctrl_t                                     pwr_pc_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [    QCOUNT_W-1:0]                 rq_count,
    input  logic          [    QCOUNT_W-1:0]                 wq_count,
    input  wr_tag_t       [   COL_SLOTS-1:0]                 wq_wr_tag,
    output q_pick_t       [   COL_SLOTS-1:0]                 sched_rq_pick,
    output q_pick_t       [   COL_SLOTS-1:0]                 sched_wq_pick,
    output wbuf_read_t    [   COL_SLOTS-1:0]                 sched_wbuf_read,
    input  logic          [   COL_SLOTS-1:0][AXI_DATA_W-1:0] wq_wbuf_data,
    input  logic          [   COL_SLOTS-1:0][AXI_STRB_W-1:0] wq_wbuf_strb,
    input  logic                                             timing_prea_ok,
    input  logic                                             timing_refab_ok,
    input  logic                                             timing_all_closed,
    input  ref_req_t                                         refresh_req,
    input  bank_mask_t                                       refresh_urgent,
    output row_cmd_t                                         sched_row_cmd,
    output col_cmd_t      [   COL_SLOTS-1:0]                 sched_col_cmd,
    output logic                                             sched_idle,
    input  logic          [ QUEUE_DEPTH-1:0]                 policy_blocked,
    input  bank_mask_t                                       policy_pre_want,
    input  logic          [   COL_SLOTS-1:0]                 policy_col_ap,
    output col_pick_t     [   COL_SLOTS-1:0]                 sched_col_pick,
    output logic                                             sched_dir_write,
    output logic                                             sched_switch_last,
    output bank_mask_t                                       sched_ref_close,
    output row_cmd_t                                         pc_row_cmd,
    output col_cmd_t      [   COL_SLOTS-1:0]                 pc_col_cmd,
    output wrdata_phase_t [  NUM_PHASES-1:0]                 pc_wrdata,
    output rd_issue_t     [   COL_SLOTS-1:0]                 pc_rd_issue,
    output logic          [   COL_SLOTS-1:0][AXI_DATA_W-1:0] pc_fwd_data,
    input  logic          [             1:0]                 rr_tag_credit,
    input  logic          [             1:0]                 rr_fwd_credit,
    input  logic                                             peer_refab_ready,
    output logic                                             sched_refab_ready,
    output logic                                             sched_pipe_empty,
    output logic                                             sched_closed,
    output bank_mask_t                                       sched_act_event,
    output bank_mask_t                                       sched_hit_event,
    output logic          [             2:0]                 sched_busy_phases
);

  localparam int unsigned WDATA_DELAY_MAX = 16;  // write-data read delay in cycles, WL up to 60 CK
  localparam int unsigned COUNT_W = QCOUNT_W + 1;

  typedef enum logic [1:0] {
    BATCH_WATERMARK = 2'd0,
    BATCH_RAW       = 2'd1,
    BATCH_IDLE      = 2'd2
  } batch_kind_e;

  typedef logic [COUNT_W-1:0] count_t;

  // CREDITS
  logic [CREDIT_W-1:0] tag_credit_q;
  logic [CREDIT_W-1:0] fwd_credit_q;
  logic                tag_ok1;
  logic                tag_ok2;
  logic                fwd_ok1;
  logic                fwd_ok2;

  assign tag_ok1 = tag_credit_q != '0;
  assign tag_ok2 = tag_credit_q > CREDIT_W'(1);
  assign fwd_ok1 = fwd_credit_q != '0;
  assign fwd_ok2 = fwd_credit_q > CREDIT_W'(1);

  // BANK STATE
  bank_mask_t open_bank;
  bank_mask_t pre_ok_bank;
  logic       any_open;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign open_bank[b]   = timing_bank_ready[b].open;
    assign pre_ok_bank[b] = timing_bank_ready[b].open && timing_bank_ready[b].pre_ok;
  end
  assign any_open = |open_bank;

  // Log-depth prefix OR, so that no priority chain ripples across a queue
  function automatic logic [QUEUE_DEPTH-1:0] lowest_one(input logic [QUEUE_DEPTH-1:0] bits);
    logic [QUEUE_DEPTH-1:0] below;
    below = bits;
    for (int unsigned step = 1; step < QUEUE_DEPTH; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~(below << 1);
  endfunction

  function automatic bank_t first_bank(input bank_mask_t mask);
    first_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (mask[b]) first_bank = bank_t'(b);
    end
  endfunction

  // REFRESH AND CLOSE COMMANDS
  // These come first in the row pick and are known early, so the banks they close can be
  // taken out of this cycle's column search.
  logic       ref_all_pending;
  logic       ref_bank_pending;
  row_cmd_t   urgent_row_cmd;
  logic       urgent_row_valid;
  bank_mask_t col_bank_block;
  logic       col_block_all;

  assign ref_all_pending   = refresh_req.valid && refresh_req.all_bank;
  assign ref_bank_pending  = refresh_req.valid && !refresh_req.all_bank;
  assign sched_refab_ready = ref_all_pending && !any_open && timing_refab_ok;

  always_comb begin
    sched_ref_close = '0;
    if (ref_all_pending) sched_ref_close = '1;
    else if (ref_bank_pending) sched_ref_close[refresh_req.bank] = 1'b1;
  end

  always_comb begin
    urgent_row_cmd   = '{cmd: ROW_NOP, bank: '0, row: '0};
    urgent_row_valid = 1'b0;
    if (ref_all_pending) begin
      if (any_open) begin
        if (timing_prea_ok) urgent_row_cmd.cmd = ROW_PREA;
      end else if (sched_refab_ready && peer_refab_ready) begin
        urgent_row_cmd.cmd = ROW_REFAB;
      end
    end else if (ref_bank_pending) begin
      urgent_row_cmd.bank = refresh_req.bank;
      if (open_bank[refresh_req.bank]) begin
        if (pre_ok_bank[refresh_req.bank]) urgent_row_cmd.cmd = ROW_PRE;
      end else if (timing_bank_ready[refresh_req.bank].ref_ok) begin
        urgent_row_cmd.cmd = ROW_REFPB;
      end
    end
    if (urgent_row_cmd.cmd == ROW_NOP && pwr_pc_ctrl.close_all && any_open) begin
      if (timing_prea_ok) begin
        urgent_row_cmd.cmd = ROW_PREA;
      end else if (|pre_ok_bank) begin
        urgent_row_cmd.cmd  = ROW_PRE;
        urgent_row_cmd.bank = first_bank(pre_ok_bank);
      end
    end
    urgent_row_valid = urgent_row_cmd.cmd != ROW_NOP;
  end

  // Columns are blocked from the same terms as the refresh command above, formed per bank, so
  // that the refresh request does not pass through the readiness of its target bank first. A
  // close for power-down blocks every column anyway.
  logic prea_for_refresh;
  logic refab_now;

  assign prea_for_refresh = any_open && timing_prea_ok;
  assign refab_now        = !any_open && sched_refab_ready && peer_refab_ready;
  assign col_block_all    = pwr_pc_ctrl.hold || pwr_pc_ctrl.close_all ||
      (ref_all_pending && (prea_for_refresh || refab_now));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_col_block
    assign col_bank_block[b] = ref_bank_pending && refresh_req.bank == bank_t'(b) &&
        (open_bank[b] ? pre_ok_bank[b] : timing_bank_ready[b].ref_ok);
  end

  // BATCH STATE
  // A read counts as eligible for batching when it is queued, unissued and not waiting on a
  // write. Timing, hits and credits do not matter here, so a read held back only by tWTR or an
  // ACT still keeps the read direction.
  logic                          dir_write_q;
  batch_kind_e                   kind_q;
  logic        [   QCOUNT_W-1:0] rd_batch_q;  // reads since the read batch began, saturating
  logic        [   QCOUNT_W-1:0] wr_batch_q;  // writes in this write batch, saturating
  logic        [   QCOUNT_W-1:0] pending_wr_q;  // unissued writes in the queue
  logic        [QUEUE_DEPTH-1:0] awaited_q;  // write tags that reads wait on
  logic                          raw_any;
  logic                          rd_queued;
  logic                          rd_ready_any;

  assign raw_any         = |awaited_q;
  assign rd_queued       = rq_count != '0;
  assign sched_dir_write = dir_write_q;

  // BATCH END, AFTER K COLUMNS OF THIS CYCLE
  // Each end rule is evaluated for zero, one and two picks from registered state only. An end
  // with zero picks stops the cycle's columns, otherwise the pick count selects the result.
  // Nothing is eligible under hold, so the direction is frozen then.
  logic        [2:0] batch_end;
  batch_kind_e [2:0] next_kind;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      count_t reads;
      count_t writes;
      count_t pending;
      logic   read_guard;
      logic   watermark;
      logic   idle;
      reads = count_t'(rd_batch_q) + count_t'(k);
      writes = count_t'(wr_batch_q) + count_t'(k);
      pending = count_t'(pending_wr_q);
      read_guard = reads >= count_t'(cfg.min_read_batch) || !rd_ready_any;
      watermark = pending >= count_t'(cfg.wq_high);
      idle = !rd_ready_any && pending != '0;
      if (!dir_write_q) begin
        batch_end[k] = read_guard && (watermark || raw_any || idle);
        next_kind[k] = watermark ? BATCH_WATERMARK : raw_any ? BATCH_RAW : BATCH_IDLE;
      end else begin
        batch_end[k] = pending <= count_t'(k) ||
            (rd_queued && writes >= count_t'(cfg.max_write_batch));
        case (kind_q)
          BATCH_WATERMARK: begin
            if (pending <= count_t'(cfg.wq_low) + count_t'(k)) batch_end[k] = 1'b1;
          end
          BATCH_RAW: begin
            if (!raw_any) batch_end[k] = 1'b1;
          end
          default: begin
            if (rd_ready_any) batch_end[k] = 1'b1;
          end
        endcase
        next_kind[k] = kind_q;
      end
    end
  end

  // A batch that would pass its low watermark or its maximum with two writes takes one.
  logic last_write;

  assign last_write = (kind_q == BATCH_WATERMARK &&
                       count_t'(pending_wr_q) == count_t'(cfg.wq_low) + count_t'(1)) ||
      (rd_queued && count_t'(wr_batch_q) + count_t'(1) == count_t'(cfg.max_write_batch));

  // COLUMN PICKS
  logic [COL_SLOTS-1:0]             wbuf_busy;
  logic [COL_SLOTS-1:0]             slot_valid;
  logic [COL_SLOTS-1:0][QIDX_W-1:0] slot_idx;
  logic [COL_SLOTS-1:0]             slot_fwd;
  bank_t [COL_SLOTS-1:0]            slot_bank;
  col_t [COL_SLOTS-1:0]             slot_col;
  logic [1:0]                       pick_count;

  sbm_sched_col_pick u_col_pick (
      .dir_write        (dir_write_q),
      .ccd_s            (cfg.timing.ccd_s),
      .rq_view          (rq_view),
      .wq_view          (wq_view),
      .timing_bank_ready(timing_bank_ready),
      .policy_blocked   (policy_blocked),
      .col_bank_block   (col_bank_block),
      .col_block_all    (col_block_all),
      .wbuf_busy        (wbuf_busy),
      .tag_ok1          (tag_ok1),
      .tag_ok2          (tag_ok2),
      .fwd_ok1          (fwd_ok1),
      .fwd_ok2          (fwd_ok2),
      .end_now          (batch_end[0]),
      .last_write       (last_write),
      .slot_valid       (slot_valid),
      .slot_idx         (slot_idx),
      .slot_fwd         (slot_fwd),
      .slot_bank        (slot_bank),
      .slot_col         (slot_col),
      .pick_count       (pick_count),
      .rd_ready_any     (rd_ready_any)
  );

  logic        switch_now;
  batch_kind_e switch_kind;

  // Two picks at most
  always_comb begin
    case (pick_count)
      2'd0: begin
        switch_now  = batch_end[0];
        switch_kind = next_kind[0];
      end
      2'd1: begin
        switch_now  = batch_end[1];
        switch_kind = next_kind[1];
      end
      default: begin
        switch_now  = batch_end[2];
        switch_kind = next_kind[2];
      end
    endcase
  end

  assign sched_switch_last = switch_now && pick_count != 2'd0;

  // COLUMN PICK OUTPUTS
  logic [COL_SLOTS-1:0] pick_read;
  logic [COL_SLOTS-1:0] pick_write;
  logic [COL_SLOTS-1:0] pick_fwd;
  logic [COL_SLOTS-1:0] pick_dram;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_slot
    assign pick_read[s] = slot_valid[s] && !dir_write_q;
    assign pick_write[s] = slot_valid[s] && dir_write_q;
    assign pick_fwd[s] = pick_read[s] && slot_fwd[s];
    assign pick_dram[s] = slot_valid[s] && !slot_fwd[s];

    assign sched_rq_pick[s] = '{valid: pick_read[s], idx: slot_idx[s]};
    assign sched_wq_pick[s] = '{valid: pick_write[s], idx: slot_idx[s]};

    assign sched_col_pick[s] = '{
            valid: pick_dram[s],
            write: dir_write_q,
            idx: slot_idx[s],
            bank: slot_bank[s]
        };

    always_comb begin
      sched_col_cmd[s] = '{
          cmd: COL_NOP,
          bank: slot_bank[s],
          col: slot_col[s],
          ap: 1'b0
      };
      if (pick_dram[s]) begin
        sched_col_cmd[s].cmd = dir_write_q ? COL_WR : COL_RD;
        sched_col_cmd[s].ap  = policy_col_ap[s];
      end
    end
  end

  // ROW PICK
  q_view_t    [QUEUE_DEPTH-1:0] cur_view;

  assign cur_view = dir_write_q ? wq_view : rq_view;

  logic       [QUEUE_DEPTH-1:0] act_elig;
  logic       [QUEUE_DEPTH-1:0] act_first;
  row_cmd_t                     act_cmd;
  logic                         act_valid;
  bank_mask_t                   pre_cand;

  bank_mask_t act_bank_ok;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_act_ok
    assign act_bank_ok[b] = timing_bank_ready[b].act_ok && !refresh_urgent[b] &&
        !sched_ref_close[b];
  end

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      act_elig[i] = cur_view[i].valid && cur_view[i].ready && !cur_view[i].hit &&
          !(cur_view[i].fwd && !dir_write_q) && act_bank_ok[cur_view[i].bank];
    end
    act_first = lowest_one(act_elig);
    act_valid = (|act_elig) && !pwr_pc_ctrl.hold && !pwr_pc_ctrl.close_all && !ref_all_pending;
    act_cmd   = '{cmd: ROW_ACT, bank: '0, row: '0};
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (act_first[i]) begin
        act_cmd.bank = act_cmd.bank | cur_view[i].bank;
        act_cmd.row  = act_cmd.row | cur_view[i].row;
      end
    end
  end

  assign pre_cand = policy_pre_want & pre_ok_bank;

  always_comb begin
    if (urgent_row_valid) begin
      sched_row_cmd = urgent_row_cmd;
    end else if (act_valid) begin
      sched_row_cmd = act_cmd;
    end else if (|pre_cand) begin
      sched_row_cmd = '{cmd: ROW_PRE, bank: first_bank(pre_cand), row: '0};
    end else begin
      sched_row_cmd = '{cmd: ROW_NOP, bank: '0, row: '0};
    end
  end

  // BATCH UPDATE
  logic [1:0] read_picks;
  logic [1:0] write_picks;
  logic [1:0] fwd_picks;
  logic [1:0] write_inserts;

  assign read_picks    = {1'b0, pick_read[0]} + {1'b0, pick_read[1]};
  assign write_picks   = {1'b0, pick_write[0]} + {1'b0, pick_write[1]};
  assign fwd_picks     = {1'b0, pick_fwd[0]} + {1'b0, pick_fwd[1]};
  assign write_inserts = {1'b0, wr_insert[0].valid} + {1'b0, wr_insert[1].valid};

  function automatic logic [QCOUNT_W-1:0] saturate_add(input logic [QCOUNT_W-1:0] value,
                                                       input logic [1:0] add);
    count_t sum;
    sum = count_t'(value) + count_t'(add);
    return sum[QCOUNT_W] ? '1 : sum[QCOUNT_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dir_write_q <= 1'b0;
      kind_q      <= BATCH_IDLE;
      rd_batch_q  <= '0;
      wr_batch_q  <= '0;
    end else if (switch_now && !pwr_pc_ctrl.hold) begin
      dir_write_q <= !dir_write_q;
      kind_q      <= switch_kind;
      rd_batch_q  <= '0;
      wr_batch_q  <= '0;
    end else begin
      rd_batch_q <= saturate_add(rd_batch_q, read_picks);
      wr_batch_q <= saturate_add(wr_batch_q, write_picks);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_wr_q <= '0;
    end else begin
      pending_wr_q <= pending_wr_q + QCOUNT_W'(write_inserts) - QCOUNT_W'(write_picks);
    end
  end

  // RAW WAITS
  // A read that waits on a write sets the write's tag, and the write's pick clears it. A tag
  // picked in the read's own insert cycle is never set.
  logic [QUEUE_DEPTH-1:0] awaited_d;

  always_comb begin
    logic [QUEUE_DEPTH-1:0] released;
    released = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (wq_wr_tag[s].valid) released[wq_wr_tag[s].tag] = 1'b1;
    end
    awaited_d = awaited_q;
    for (int l = 0; l < INSERT_LANES; l++) begin
      if (rd_insert[l].valid && wq_raw_resp[l].match && !wq_raw_resp[l].full) begin
        awaited_d[wq_raw_resp[l].tag] = 1'b1;
      end
    end
    awaited_d = awaited_d & ~released;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaited_q <= '0;
    end else begin
      awaited_q <= awaited_d;
    end
  end

  // CREDIT COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_credit_q <= CREDIT_W'(RR_TAG_DEPTH);
      fwd_credit_q <= CREDIT_W'(RR_FWD_DEPTH);
    end else begin
      tag_credit_q <= tag_credit_q + CREDIT_W'(rr_tag_credit) - CREDIT_W'(read_picks);
      fwd_credit_q <= fwd_credit_q + CREDIT_W'(rr_fwd_credit) - CREDIT_W'(fwd_picks);
    end
  end

  // COMMAND AND WRITE-DATA PIPELINE
  logic [COL_SLOTS-1:0] fire_write;
  logic [COL_SLOTS-1:0] fwd_s1;
  logic [COL_SLOTS-1:0] pick_ap;
  logic                 row_pipe_empty;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_ap
    assign pick_ap[s] = sched_col_cmd[s].ap;
  end

  sbm_sched_issue_pipe #(
      .PC_ID          (PC_ID),
      .WDATA_DELAY_MAX(WDATA_DELAY_MAX)
  ) u_issue_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .wl             (cfg.timing.wl),
      .dir_write      (dir_write_q),
      .pick_valid     (slot_valid),
      .pick_fwd       (pick_fwd),
      .pick_bank      (slot_bank),
      .pick_col       (slot_col),
      .pick_ap        (pick_ap),
      .sched_row_cmd  (sched_row_cmd),
      .rq_issue       (rq_issue),
      .wq_issue       (wq_issue),
      .wq_wbuf_data   (wq_wbuf_data),
      .wq_wbuf_strb   (wq_wbuf_strb),
      .wbuf_busy      (wbuf_busy),
      .sched_wbuf_read(sched_wbuf_read),
      .fire_write     (fire_write),
      .fwd_s1         (fwd_s1),
      .pc_row_cmd     (pc_row_cmd),
      .pc_col_cmd     (pc_col_cmd),
      .pc_wrdata      (pc_wrdata),
      .pc_rd_issue    (pc_rd_issue),
      .pc_fwd_data    (pc_fwd_data),
      .pipe_empty     (sched_pipe_empty),
      .row_pipe_empty (row_pipe_empty)
  );

  // STATUS
  logic [1:0] closed_history_q;

  assign sched_idle = rq_count == '0 && wq_count == '0;

  // The DFI sees a picked command three cycles later but a power command only one cycle later,
  // so the banks must have been closed for the last two cycles as well.
  assign sched_closed = timing_all_closed && (&closed_history_q) && row_pipe_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_history_q <= '0;
    end else begin
      closed_history_q <= {closed_history_q[0], timing_all_closed};
    end
  end

  // EVENTS
  bank_mask_t served_q;  // the open page has had a column
  bank_mask_t served_d;
  bank_mask_t act_event_d;
  bank_mask_t hit_event_d;

  always_comb begin
    served_d    = served_q;
    act_event_d = '0;
    hit_event_d = '0;
    if (sched_row_cmd.cmd == ROW_ACT) begin
      act_event_d[sched_row_cmd.bank] = 1'b1;
      served_d[sched_row_cmd.bank]    = 1'b0;
    end
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (pick_dram[s]) begin
        hit_event_d[slot_bank[s]] = served_q[slot_bank[s]];
        served_d[slot_bank[s]]    = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      served_q          <= '0;
      sched_act_event   <= '0;
      sched_hit_event   <= '0;
      sched_busy_phases <= '0;
    end else begin
      served_q          <= served_d;
      sched_act_event   <= act_event_d;
      sched_hit_event   <= hit_event_d;
      sched_busy_phases <= {1'b0, pick_dram[0] && pick_dram[1], pick_dram[0] ^ pick_dram[1]} << 1;
    end
  end

endmodule
