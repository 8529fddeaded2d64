// Issue loop of one pseudo-channel: registered searches, batching and the command pipeline.
module sbm_scheduler
  import sbm_pkg::*;
#(
    parameter int unsigned PC_ID = 0,
    parameter int unsigned DEPTH = QUEUE_DEPTH  // entries of each queue
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  cfg_t                                                  cfg,
    input  q_view_t       [       DEPTH-1:0]                      rq_view,
    input  q_view_t       [       DEPTH-1:0]                      wq_view,
    input  q_issue_t      [   COL_SLOTS-1:0]                      rq_issue,
    input  q_issue_t      [   COL_SLOTS-1:0]                      wq_issue,
    input  wr_insert_t    [INSERT_LANES-1:0]                      wr_insert,
    input  wr_tag_t       [INSERT_LANES-1:0]                      rq_raw_wait,
    input  bank_ready_t   [   NUM_BANKS-1:0]                      timing_bank_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the refresh controls are for the refresh manager
    input  pwr_pc_ctrl_t                                          pwr_pc_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ref_req_t                                              refresh_req,
    input  logic          [    QCOUNT_W-1:0]                      rq_count,
    input  logic          [    QCOUNT_W-1:0]                      wq_count,
    output wbuf_read_t    [   COL_SLOTS-1:0]                      sched_wbuf_read,
    input  logic          [   COL_SLOTS-1:0][     AXI_DATA_W-1:0] wq_wbuf_data,
    input  logic          [       DEPTH-1:0]                      wq_complete,
    input  logic                                                  arb_rmw_wait,
    output rmw_read_t     [   COL_SLOTS-1:0]                      sched_rmw_read,
    input  logic          [   COL_SLOTS-1:0][     AXI_DATA_W-1:0] rmw_wbuf_data,
    input  logic          [   COL_SLOTS-1:0][     AXI_STRB_W-1:0] rmw_wbuf_strb,
    input  logic          [   COL_SLOTS-1:0][ECC_BLOCK_WORDS-1:0] rmw_wbuf_poison,
    output logic          [   COL_SLOTS-1:0]                      sched_rmw_free,
    output logic          [   COL_SLOTS-1:0][      RMW_IDX_W-1:0] sched_rmw_free_entry,
    output logic          [             1:0]                      sched_scrub_read,
    output logic          [             1:0]                      sched_scrub_wb,
    input  logic                                                  timing_faw_ok_after_act,
    input  logic                                                  timing_prea_ok,
    input  logic                                                  timing_refab_ok,
    input  logic                                                  timing_all_closed,
    input  bank_mask_t                                            refresh_urgent,
    input  logic                                                  refresh_limit,
    input  rfm_req_t                                              rh_rfm_req,
    input  bank_mask_t                                            rh_act_block,
    output logic                                                  sched_idle,
    input  logic          [       DEPTH-1:0]                      policy_blocked,
    input  logic          [       DEPTH-1:0]                      policy_near_blocked,
    input  bank_mask_t                                            policy_ap_bank,
    input  bank_mask_t                                            policy_ap_switch,
    input  bank_mask_t                                            policy_pre_want,
    input  bank_mask_t                                            policy_hold_close,
    output col_issue_t    [   COL_SLOTS-1:0]                      sched_col_issue,
    output row_cmd_t                                              sched_row_issue,
    output logic                                                  sched_dir_write,
    output row_cmd_t                                              pc_row_cmd,
    output col_cmd_t      [   COL_SLOTS-1:0]                      pc_col_cmd,
    output wrdata_phase_t [  NUM_PHASES-1:0]                      pc_wrdata,
    output rd_issue_t     [   COL_SLOTS-1:0]                      pc_rd_issue,
    output logic          [   COL_SLOTS-1:0][     AXI_DATA_W-1:0] pc_fwd_data,
    input  logic          [             1:0]                      rr_tag_credit,
    input  logic          [             1:0]                      rr_fwd_credit,
    input  logic                                                  peer_refab_ready,
    output logic                                                  sched_refab_ready,
    output logic                                                  sched_pipe_empty,
    output logic                                                  sched_closed,
    output bank_mask_t                                            sched_act_event,
    output logic                                                  sched_rfm_event,
    output bank_mask_t                                            sched_hit_event,
    output logic                                                  sched_hold_pre_event,
    output logic          [             2:0]                      sched_busy_phases
);

  localparam int unsigned WDATA_DELAY_MAX = 16;  // write-data read delay in cycles, WL up to 60 CK

  function automatic bank_t first_bank(input bank_mask_t mask);
    first_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (mask[b]) first_bank = bank_t'(b);
    end
  endfunction

  function automatic logic [1:0] count2(input logic [1:0] bits);
    return {1'b0, bits[0]} + {1'b0, bits[1]};
  endfunction

  // ISSUE REGISTERS AND SEARCH DIRECTION
  logic                       dir_write_q;
  col_issue_t [COL_SLOTS-1:0] col_issue_q;
  col_issue_t [COL_SLOTS-1:0] col_issue_d;
  row_cmd_t                   row_issue_q;
  row_cmd_t                   row_issue_d;
  row_t       [COL_SLOTS-1:0] col_row_q;  // row of each column, for the read's error log
  row_t       [COL_SLOTS-1:0] col_row_d;

  assign sched_col_issue = col_issue_q;
  assign sched_row_issue = row_issue_q;

  // ISSUE REGISTER DECODE AND BANK READINESS
  logic                                      two_columns_ok;
  bank_mask_t                                open_bank;
  bank_mask_t                                act_ok;
  bank_mask_t                                ref_ok;
  bank_mask_t                                pre_ok;
  logic       [NUM_BANKS-1:0][COL_SLOTS-1:0] bank_rd_ok;
  logic       [NUM_BANKS-1:0][COL_SLOTS-1:0] bank_wr_ok;
  bank_mask_t                                issue_hit_bank;  // column of the search direction
  logic                                      any_open;

  sbm_sched_issue_decode #(
      .PC_ID(PC_ID)
  ) u_issue_decode (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .col_issue_d            (col_issue_d),
      .row_issue_d            (row_issue_d),
      .col_issue_q            (col_issue_q),
      .row_issue_q            (row_issue_q),
      .dir_write              (dir_write_q),
      .timing_bank_ready      (timing_bank_ready),
      .timing_faw_ok_after_act(timing_faw_ok_after_act),
      .two_columns_ok         (two_columns_ok),
      .open_bank              (open_bank),
      .act_ok                 (act_ok),
      .ref_ok                 (ref_ok),
      .pre_ok                 (pre_ok),
      .bank_rd_ok             (bank_rd_ok),
      .bank_wr_ok             (bank_wr_ok),
      .issue_hit_bank         (issue_hit_bank),
      .sched_act_event        (sched_act_event),
      .sched_rfm_event        (sched_rfm_event),
      .sched_hit_event        (sched_hit_event),
      .sched_busy_phases      (sched_busy_phases)
  );

  assign any_open = |open_bank;

  // ISSUE DECODE
  logic [COL_SLOTS-1:0] issue_read;  // read-queue entry, forwarded or not
  logic [COL_SLOTS-1:0] issue_write;
  logic [COL_SLOTS-1:0] issue_fwd;
  logic                 issue_refpb;
  logic                 issue_refab;
  logic                 issue_rfm;
  logic                 issue_any;
  logic [          1:0] issue_reads;
  logic [          1:0] issue_fwds;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_issue_decode
    assign issue_read[s]  = col_issue_q[s].valid && !col_issue_q[s].write;
    assign issue_write[s] = col_issue_q[s].valid && col_issue_q[s].write;
    assign issue_fwd[s]   = issue_read[s] && col_issue_q[s].fwd;
  end

  assign issue_refpb = row_issue_q.cmd == ROW_REFPB;
  assign issue_refab = row_issue_q.cmd == ROW_REFAB;
  assign issue_rfm   = row_issue_q.cmd == ROW_RFM;
  assign issue_any   = row_issue_q.cmd != ROW_NOP || (|issue_read) || (|issue_write);
  assign issue_reads = count2(issue_read);
  assign issue_fwds  = count2(issue_fwd);

  // ENTRIES IN THE ISSUE REGISTERS
  // Their issued marks reach the views one cycle later, so the search leaves them out itself.
  logic [   DEPTH-1:0] rq_taken;
  logic [   DEPTH-1:0] wq_taken;

  // CREDITS
  // Each counter already holds what the issue registers of the previous cycles took, and the
  // search takes off what the current issue registers use. The flags that the search tests are
  // registered, formed from the next count for each number of reads and forwards that this
  // search can pick, so that the issue registers stay off the front of the search.
  logic [CREDIT_W-1:0] tag_credit_q;
  logic [CREDIT_W-1:0] fwd_credit_q;
  logic [CREDIT_W-1:0] tag_credit_d;
  logic [CREDIT_W-1:0] fwd_credit_d;
  logic                tag_ok1;  // one more read fits
  logic                tag_ok2;
  logic                fwd_ok1;
  logic                fwd_ok2;
  logic [         3:0] tag_above;  // next count above 0, 1, 2 and 3
  logic [         3:0] fwd_above;
  logic [         1:0] next_reads;
  logic [         1:0] next_fwds;

  assign tag_credit_d = tag_credit_q + CREDIT_W'(rr_tag_credit) - CREDIT_W'(issue_reads);
  assign fwd_credit_d = fwd_credit_q + CREDIT_W'(rr_fwd_credit) - CREDIT_W'(issue_fwds);

  for (genvar k = 0; k < 4; k++) begin : g_credit_above
    assign tag_above[k] = tag_credit_d > CREDIT_W'(k);
    assign fwd_above[k] = fwd_credit_d > CREDIT_W'(k);
  end

  always_comb begin
    logic [COL_SLOTS-1:0] read_d;
    logic [COL_SLOTS-1:0] fwd_d;
    for (int s = 0; s < COL_SLOTS; s++) begin
      read_d[s] = col_issue_d[s].valid && !col_issue_d[s].write;
      fwd_d[s]  = read_d[s] && col_issue_d[s].fwd;
    end
    next_reads = count2(read_d);
    next_fwds  = count2(fwd_d);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_credit_q <= CREDIT_W'(RR_TAG_DEPTH);
      fwd_credit_q <= CREDIT_W'(RR_FWD_DEPTH);
      tag_ok1      <= RR_TAG_DEPTH > 0;
      tag_ok2      <= RR_TAG_DEPTH > 1;
      fwd_ok1      <= RR_FWD_DEPTH > 0;
      fwd_ok2      <= RR_FWD_DEPTH > 1;
    end else begin
      tag_credit_q <= tag_credit_d;
      fwd_credit_q <= fwd_credit_d;
      tag_ok1      <= tag_above[next_reads];
      tag_ok2      <= tag_above[next_reads+2'd1];
      fwd_ok1      <= fwd_above[next_fwds];
      fwd_ok2      <= fwd_above[next_fwds+2'd1];
    end
  end

  // REFRESH, MITIGATION AND CLOSE COMMANDS
  // The refresh request still shows a refresh that sits in the issue registers, and the mitigation
  // request an RFM there, so each is dropped for that cycle. These commands come first in the row
  // search and are known early, so the banks they close are taken out of this cycle's column
  // search.
  logic       ref_masked;
  logic       ref_all_pending;
  logic       ref_bank_pending;
  logic       ref_urgent_any;
  logic       ref_urgent;
  bank_mask_t ref_close;
  logic       prea_ok;
  logic       ref_pre_now;
  logic       ref_bank_now;
  logic       rfm_pending;
  logic       rfm_pre_now;
  logic       rfm_bank_now;
  row_cmd_t   ref_row_cmd;
  row_cmd_t   rfm_row_cmd;
  row_cmd_t   close_row_cmd;
  row_cmd_t   early_row_cmd;

  assign ref_masked       = issue_refpb || issue_refab;
  assign ref_all_pending  = refresh_req.valid && refresh_req.all_bank && !ref_masked;
  assign ref_bank_pending = refresh_req.valid && !refresh_req.all_bank && !ref_masked;
  assign ref_urgent_any   = |refresh_urgent;
  assign ref_urgent       = ref_all_pending ? ref_urgent_any :
      ref_bank_pending && |(refresh_req.bank_mask & refresh_urgent);
  assign prea_ok          = timing_prea_ok && !issue_any;
  assign ref_close        = ref_all_pending ? '1 : ref_bank_pending ? refresh_req.bank_mask : '0;
  assign ref_pre_now      = |(refresh_req.bank_mask & open_bank & pre_ok);
  assign ref_bank_now     = |(refresh_req.bank_mask & ~open_bank & ref_ok);

  // An urgent all-bank refresh holds back the RFM, because an RFM would keep its bank refreshing
  // for tRFM while the refresh waits for the other pseudo-channel. Below the urgent level this
  // channel offers no REFAB while an RFM is owed, so the peer never refreshes alone. At the debt
  // limit only the RFM itself waits, and the PRE of its bank goes on.
  assign rfm_pending  = rh_rfm_req.valid && !issue_rfm && !(ref_all_pending && ref_urgent_any);
  assign rfm_pre_now  = |(rh_rfm_req.bank_mask & open_bank & pre_ok);
  assign rfm_bank_now = |(rh_rfm_req.bank_mask & ~open_bank & ref_ok);

  assign sched_refab_ready = ref_all_pending && !any_open && timing_refab_ok && !issue_any &&
      (!rh_rfm_req.valid || ref_urgent_any);

  always_comb begin
    ref_row_cmd = '{cmd: ROW_NOP, bank: '0, row: '0};
    if (ref_all_pending) begin
      if (any_open) begin
        if (prea_ok) ref_row_cmd.cmd = ROW_PREA;
      end else if (sched_refab_ready && peer_refab_ready) begin
        ref_row_cmd.cmd = ROW_REFAB;
      end
    end else if (ref_bank_pending) begin
      ref_row_cmd.bank = refresh_req.bank;
      if (ref_pre_now) ref_row_cmd.cmd = ROW_PRE;
      else if (ref_bank_now) ref_row_cmd.cmd = ROW_REFPB;
    end
  end

  always_comb begin
    rfm_row_cmd = '{cmd: ROW_NOP, bank: '0, row: '0};
    if (rfm_pending) begin
      if (rfm_pre_now) begin
        rfm_row_cmd = '{cmd: ROW_PRE, bank: rh_rfm_req.bank, row: '0};
      end else if (rfm_bank_now && !refresh_limit) begin
        rfm_row_cmd = '{cmd: ROW_RFM, bank: rh_rfm_req.bank, row: rh_rfm_req.row};
      end
    end
  end

  always_comb begin
    close_row_cmd = '{cmd: ROW_NOP, bank: '0, row: '0};
    if (pwr_pc_ctrl.close_all && any_open) begin
      if (prea_ok) begin
        close_row_cmd.cmd = ROW_PREA;
      end else if (|pre_ok) begin
        close_row_cmd.cmd  = ROW_PRE;
        close_row_cmd.bank = first_bank(pre_ok);
      end
    end
  end

  // Urgent refresh, then the mitigation, then a due refresh, then the closes
  always_comb begin
    if (ref_urgent && ref_row_cmd.cmd != ROW_NOP) begin
      early_row_cmd = ref_row_cmd;
    end else if (rfm_row_cmd.cmd != ROW_NOP) begin
      early_row_cmd = rfm_row_cmd;
    end else if (ref_row_cmd.cmd != ROW_NOP) begin
      early_row_cmd = ref_row_cmd;
    end else begin
      early_row_cmd = close_row_cmd;
    end
  end

  // Columns are blocked from the same terms as the commands above, formed per bank. The block
  // drops a candidate after the per-cell search rather than before it, so the refresh and
  // mitigation requests stay off the front of the search. A close for power-down blocks every
  // column.
  logic       col_block_all;
  bank_mask_t ref_col_block;

  assign col_block_all = pwr_pc_ctrl.hold || pwr_pc_ctrl.close_all || (ref_all_pending &&
      (any_open ? prea_ok : sched_refab_ready && peer_refab_ready));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_col_block
    assign ref_col_block[b] = (open_bank[b] ? pre_ok[b] : ref_ok[b]) &&
        ((ref_bank_pending && refresh_req.bank_mask[b]) ||
         (rfm_pending && rh_rfm_req.bank_mask[b]));
  end

  // COMPLETIONS
  // A write that leaves without a DRAM write takes column slot 1 with no command, in a batch of
  // either direction, and the column search leaves that slot free in its cycle.
  logic  [ DEPTH-1:0] cpl_elig;
  logic  [ DEPTH-1:0] cpl_below;
  logic  [ DEPTH-1:0] cpl_first;
  logic               cpl_valid;
  logic  [QIDX_W-1:0] cpl_ptr;
  logic  [PORT_W-1:0] cpl_port;
  bank_t              cpl_bank;
  col_t               cpl_col;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      cpl_elig[i] = wq_complete[i] && !wq_taken[i];
    end
    cpl_below = cpl_elig;
    for (int step = 1; step < DEPTH; step = step * 2) begin
      cpl_below = cpl_below | (cpl_below << step);
    end
    cpl_first = cpl_elig & ~(cpl_below << 1);
    cpl_valid = |cpl_elig;
    cpl_ptr   = '0;
    cpl_port  = '0;
    cpl_bank  = '0;
    cpl_col   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (cpl_first[i]) begin
        cpl_ptr  = cpl_ptr | wq_view[i].ptr;
        cpl_port = cpl_port | wq_view[i].port;
        cpl_bank = cpl_bank | wq_view[i].bank;
        cpl_col  = cpl_col | wq_view[i].col;
      end
    end
  end

  // WRITES READY TO ISSUE
  logic [DEPTH-1:0] wr_issuable;

  for (genvar i = 0; i < DEPTH; i++) begin : g_wr_issuable
    assign wr_issuable[i] = wq_view[i].valid && wq_view[i].ready && !wq_taken[i];
  end

  // BATCHING
  logic [2:0] batch_end;
  logic       last_write;
  logic [1:0] pick_count;

  sbm_sched_batch #(
      .DEPTH(DEPTH)
  ) u_batch (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .rq_view    (rq_view),
      .col_issue_q(col_issue_q),
      .wr_insert  (wr_insert),
      .rq_raw_wait(rq_raw_wait),
      .rq_taken   (rq_taken),
      .rq_count   (rq_count),
      .wr_issuable(wr_issuable),
      .rmw_wait   (arb_rmw_wait),
      .hold       (pwr_pc_ctrl.hold),
      .pick_count (pick_count),
      .dir_write  (dir_write_q),
      .end_now    (batch_end[0]),
      .end_one    (batch_end[1]),
      .end_two    (batch_end[2]),
      .last_write (last_write)
  );

  assign sched_dir_write = dir_write_q;

  // COLUMN SEARCH
  logic  [COL_SLOTS-1:0]                    wbuf_busy;
  logic  [COL_SLOTS-1:0]                    slot_valid;
  logic  [COL_SLOTS-1:0][       QIDX_W-1:0] slot_ptr;
  logic  [COL_SLOTS-1:0]                    slot_fwd;
  logic  [COL_SLOTS-1:0][       PORT_W-1:0] slot_port;
  bank_t [COL_SLOTS-1:0]                    slot_bank;
  row_t  [COL_SLOTS-1:0]                    slot_row;
  col_t  [COL_SLOTS-1:0]                    slot_col;
  logic  [COL_SLOTS-1:0]                    slot_ap;
  logic  [COL_SLOTS-1:0]                    pick_valid;
  logic  [COL_SLOTS-1:0][$clog2(DEPTH)-1:0] pick_idx;

  sbm_sched_col_pick #(
      .DEPTH(DEPTH)
  ) u_col_pick (
      .dir_write          (dir_write_q),
      .two_columns_ok     (two_columns_ok),
      .rq_view            (rq_view),
      .wq_view            (wq_view),
      .rq_taken           (rq_taken),
      .wq_taken           (wq_taken),
      .bank_rd_ok         (bank_rd_ok),
      .bank_wr_ok         (bank_wr_ok),
      .policy_blocked     (policy_blocked),
      .policy_near_blocked(policy_near_blocked),
      .issue_hit_bank     (issue_hit_bank),
      .ref_col_block      (ref_col_block),
      .policy_ap_bank     (policy_ap_bank),
      .policy_ap_switch   (policy_ap_switch),
      .col_block_all      (col_block_all),
      .wbuf_busy          (wbuf_busy),
      .tag_ok1            (tag_ok1),
      .tag_ok2            (tag_ok2),
      .fwd_ok1            (fwd_ok1),
      .fwd_ok2            (fwd_ok2),
      .end_now            (batch_end[0]),
      .end_one            (batch_end[1]),
      .end_two            (batch_end[2]),
      .last_write         (last_write),
      .slot1_claimed      (cpl_valid),
      .slot_valid         (slot_valid),
      .slot_ptr           (slot_ptr),
      .slot_fwd           (slot_fwd),
      .slot_port          (slot_port),
      .slot_bank          (slot_bank),
      .slot_row           (slot_row),
      .slot_col           (slot_col),
      .slot_ap            (slot_ap),
      .pick_count         (pick_count),
      .pick_valid         (pick_valid),
      .pick_idx           (pick_idx)
  );

  sbm_sched_held #(
      .DEPTH(DEPTH)
  ) u_held (
      .clk       (clk),
      .rst_n     (rst_n),
      .rq_view   (rq_view),
      .wq_view   (wq_view),
      .dir_write (dir_write_q),
      .pick_valid(pick_valid),
      .pick_idx  (pick_idx),
      .cpl_first (cpl_first),
      .rq_taken  (rq_taken),
      .wq_taken  (wq_taken)
  );

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_col_issue
    always_comb begin
      col_issue_d[s] = '{
          valid: slot_valid[s],
          write: dir_write_q,
          fwd: slot_fwd[s],
          ptr: slot_ptr[s],
          port: slot_port[s],
          bank: slot_bank[s],
          col: slot_col[s],
          ap: slot_ap[s]
      };
      if (s == COL_SLOTS - 1 && cpl_valid) begin
        col_issue_d[s] = '{
            valid: 1'b1,
            write: 1'b1,
            fwd: 1'b1,
            ptr: cpl_ptr,
            port: cpl_port,
            bank: cpl_bank,
            col: cpl_col,
            ap: 1'b0
        };
      end
    end
  end

  assign col_row_d = slot_row;

  // ROW SEARCH
  q_view_t    [DEPTH-1:0] cur_view;
  logic       [DEPTH-1:0] cur_taken;
  logic       [DEPTH-1:0] act_elig;
  logic       [DEPTH-1:0] act_below;
  logic       [DEPTH-1:0] act_first;
  row_cmd_t               act_cmd;
  logic                   act_valid;
  bank_mask_t             act_bank_ok;
  bank_mask_t             pre_cand;
  bank_mask_t             hold_cand;
  logic                   hold_pre_q;

  assign cur_view  = dir_write_q ? wq_view : rq_view;
  assign cur_taken = dir_write_q ? wq_taken : rq_taken;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_act_ok
    assign act_bank_ok[b] = act_ok[b] && !refresh_urgent[b] && !ref_close[b] && !rh_act_block[b];
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      act_elig[i] = cur_view[i].valid && cur_view[i].ready && !cur_taken[i] &&
          !cur_view[i].hit && !(cur_view[i].fwd && !dir_write_q) && act_bank_ok[cur_view[i].bank];
    end
    act_below = act_elig;
    for (int step = 1; step < DEPTH; step = step * 2) begin
      act_below = act_below | (act_below << step);
    end
    act_first = act_elig & ~(act_below << 1);
    act_valid = (|act_elig) && !pwr_pc_ctrl.hold && !pwr_pc_ctrl.close_all && !ref_all_pending;
    act_cmd   = '{cmd: ROW_ACT, bank: '0, row: '0};
    for (int i = 0; i < DEPTH; i++) begin
      if (act_first[i]) begin
        act_cmd.bank = act_cmd.bank | cur_view[i].bank;
        act_cmd.row  = act_cmd.row | cur_view[i].row;
      end
    end
  end

  assign pre_cand  = policy_pre_want & pre_ok;
  assign hold_cand = policy_hold_close & pre_ok;

  always_comb begin
    if (early_row_cmd.cmd != ROW_NOP) begin
      row_issue_d = early_row_cmd;
    end else if (|hold_cand) begin
      row_issue_d = '{cmd: ROW_PRE, bank: first_bank(hold_cand), row: '0};
    end else if (act_valid) begin
      row_issue_d = act_cmd;
    end else if (|pre_cand) begin
      row_issue_d = '{cmd: ROW_PRE, bank: first_bank(pre_cand), row: '0};
    end else begin
      row_issue_d = '{cmd: ROW_NOP, bank: '0, row: '0};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_issue_q <= '0;
      col_row_q   <= '0;
      row_issue_q <= '{cmd: ROW_NOP, bank: '0, row: '0};
      hold_pre_q  <= 1'b0;
    end else begin
      col_issue_q <= col_issue_d;
      col_row_q   <= col_row_d;
      row_issue_q <= row_issue_d;
      hold_pre_q  <= early_row_cmd.cmd == ROW_NOP && |hold_cand;
    end
  end

  assign sched_hold_pre_event = hold_pre_q;

  // COMMAND AND WRITE-DATA PIPELINE
  logic [COL_SLOTS-1:0] fire_write;
  logic [COL_SLOTS-1:0] fwd_s1;
  logic                 issue_pipe_empty;
  logic                 row_pipe_empty;

  sbm_sched_issue_pipe #(
      .PC_ID          (PC_ID),
      .WDATA_DELAY_MAX(WDATA_DELAY_MAX)
  ) u_issue_pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wl                  (cfg.timing.wl),
      .rl                  (cfg.timing.rl),
      .sched_col_issue     (col_issue_q),
      .sched_col_row       (col_row_q),
      .sched_row_issue     (row_issue_q),
      .rq_issue            (rq_issue),
      .wq_issue            (wq_issue),
      .wq_wbuf_data        (wq_wbuf_data),
      .rmw_wbuf_data       (rmw_wbuf_data),
      .rmw_wbuf_strb       (rmw_wbuf_strb),
      .rmw_wbuf_poison     (rmw_wbuf_poison),
      .wbuf_busy           (wbuf_busy),
      .sched_wbuf_read     (sched_wbuf_read),
      .sched_rmw_read      (sched_rmw_read),
      .sched_rmw_free      (sched_rmw_free),
      .sched_rmw_free_entry(sched_rmw_free_entry),
      .sched_scrub_read    (sched_scrub_read),
      .sched_scrub_wb      (sched_scrub_wb),
      .fire_write          (fire_write),
      .fwd_s1              (fwd_s1),
      .pc_row_cmd          (pc_row_cmd),
      .pc_col_cmd          (pc_col_cmd),
      .pc_wrdata           (pc_wrdata),
      .pc_rd_issue         (pc_rd_issue),
      .pc_fwd_data         (pc_fwd_data),
      .pipe_empty          (issue_pipe_empty),
      .row_pipe_empty      (row_pipe_empty)
  );

  // STATUS
  logic [1:0] closed_history_q;

  assign sched_idle = rq_count == '0 && wq_count == '0;

  // Row commands stay out of the empty status, as they do in the issue pipe, so that refresh does
  // not restart the idle count of power-down.
  assign sched_pipe_empty = issue_pipe_empty && !(|issue_read) && !(|issue_write);

  // The DFI sees an issued command two cycles later but a power command only one cycle later,
  // so the banks must have been closed for the last two cycles as well.
  assign sched_closed = timing_all_closed && (&closed_history_q) && row_pipe_empty && !issue_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_history_q <= '0;
    end else begin
      closed_history_q <= {closed_history_q[0], timing_all_closed};
    end
  end

endmodule
