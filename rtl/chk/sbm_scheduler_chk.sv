// Checker for the scheduler: search results, bank groups, ports, credits, write order and pipeline.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_scheduler_chk
  import sbm_pkg::*;
#(
    parameter int unsigned PC_ID = 0,
    parameter int unsigned DEPTH = QUEUE_DEPTH,
    parameter int unsigned WDATA_DELAY_MAX = 16
) (
    /* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
    input logic                                        clk,
    input logic                                        rst_n,
    input cfg_t                                        cfg,
    input q_view_t      [    DEPTH-1:0]                rq_view,
    input q_view_t      [    DEPTH-1:0]                wq_view,
    input bank_ready_t  [NUM_BANKS-1:0]                timing_bank_ready,
    input col_issue_t   [COL_SLOTS-1:0]                col_issue_d,        // this cycle's search
    input row_cmd_t                                    row_issue_d,
    input col_issue_t   [COL_SLOTS-1:0]                col_issue_q,        // the issue registers
    input row_cmd_t                                    row_issue_q,
    input bank_mask_t   [COL_SLOTS-1:0]                col_bank_q,
    input bank_mask_t   [COL_SLOTS-1:0]                col_ap_q,
    input logic         [   NUM_BG-1:0][COL_SLOTS-1:0] group_rd_ok,
    input logic         [   NUM_BG-1:0][COL_SLOTS-1:0] group_wr_ok,
    input bank_mask_t                                  row_settle_q,
    input logic                                        activate_q,
    input bank_mask_t                                  event_act_q,
    input logic                                        event_rfm_q,
    input bank_mask_t                                  pre_ok,
    input bank_mask_t                                  ref_ok,
    input ref_req_t                                    refresh_req,
    input logic                                        refresh_limit,
    input rfm_req_t                                    rh_rfm_req,
    input bank_mask_t                                  rh_act_block,
    input bank_mask_t   [COL_SLOTS-1:0]                event_bank_q,
    input logic         [COL_SLOTS-1:0]                event_dram_q,
    input pwr_pc_ctrl_t                                pwr_pc_ctrl,
    input logic         [    DEPTH-1:0]                rq_taken,           // by view position
    input logic         [    DEPTH-1:0]                wq_taken,
    input logic         [ CREDIT_W-1:0]                tag_credit_q,
    input logic         [ CREDIT_W-1:0]                fwd_credit_q,
    input logic                                        tag_ok1,
    input logic                                        tag_ok2,
    input logic                                        fwd_ok1,
    input logic                                        fwd_ok2,
    input logic         [COL_SLOTS-1:0]                fire_write,
    input logic                                        col_s1_fwd0,
    input logic                                        col_s1_fwd1,
    input logic                                        dir_write_q,
    input logic         [    DEPTH-1:0]                wq_complete,
    input logic         [ QCOUNT_W-1:0]                rq_count,
    input col_cmd_t     [COL_SLOTS-1:0]                pc_col_cmd,
    input rd_issue_t    [COL_SLOTS-1:0]                pc_rd_issue
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ENTRIES IN THE ISSUE REGISTERS
  logic [DEPTH-1:0] rq_held;
  logic [DEPTH-1:0] wq_held;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      rq_held[i] = 1'b0;
      wq_held[i] = 1'b0;
      for (int s = 0; s < COL_SLOTS; s++) begin
        if (col_issue_q[s].valid && !col_issue_q[s].write && rq_view[i].valid &&
            rq_view[i].ptr == col_issue_q[s].ptr) begin
          rq_held[i] = 1'b1;
        end
        if (col_issue_q[s].valid && col_issue_q[s].write && wq_view[i].valid &&
            wq_view[i].ptr == col_issue_q[s].ptr) begin
          wq_held[i] = 1'b1;
        end
      end
    end
  end

  // The search finds the same entries by registered position, moved with the compaction.
  for (genvar i = 0; i < DEPTH; i++) begin : g_held
    rq_held_by_position :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_view[i].valid |-> rq_taken[i] == rq_held[i]);
    wq_held_by_position :
    assert property (@(posedge clk) disable iff (!rst_n)
        wq_view[i].valid |-> wq_taken[i] == wq_held[i]);
  end

  // SEARCH DECODE
  // Each search result is looked up in its queue by pointer.
  logic    [COL_SLOTS-1:0]             read_pick;
  logic    [COL_SLOTS-1:0]             write_pick;
  logic    [COL_SLOTS-1:0]             cpl_pick;  // a write leaving without a command
  logic    [COL_SLOTS-1:0]             fwd_pick;
  logic    [COL_SLOTS-1:0]             dram_pick;
  logic    [COL_SLOTS-1:0]             found;
  logic    [COL_SLOTS-1:0]             found_held;
  logic    [COL_SLOTS-1:0][QIDX_W-1:0] position;
  q_view_t [COL_SLOTS-1:0]             picked;
  logic    [          1:0]             reads;
  logic    [          1:0]             fwds;
  logic    [          1:0]             issue_reads;
  logic    [          1:0]             issue_fwds;

  always_comb begin
    for (int s = 0; s < COL_SLOTS; s++) begin
      read_pick[s]  = col_issue_d[s].valid && !col_issue_d[s].write;
      write_pick[s] = col_issue_d[s].valid && col_issue_d[s].write && !col_issue_d[s].fwd;
      cpl_pick[s]   = col_issue_d[s].valid && col_issue_d[s].write && col_issue_d[s].fwd;
      dram_pick[s]  = col_issue_d[s].valid && !col_issue_d[s].fwd;
      found[s]      = 1'b0;
      found_held[s] = 1'b0;
      position[s]   = '0;
      picked[s]     = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (read_pick[s] && rq_view[i].valid && rq_view[i].ptr == col_issue_d[s].ptr) begin
          found[s]      = 1'b1;
          found_held[s] = rq_held[i];
          position[s]   = QIDX_W'(i);
          picked[s]     = rq_view[i];
        end
        if ((write_pick[s] || cpl_pick[s]) && wq_view[i].valid &&
            wq_view[i].ptr == col_issue_d[s].ptr) begin
          found[s]      = 1'b1;
          found_held[s] = wq_held[i];
          position[s]   = QIDX_W'(i);
          picked[s]     = wq_view[i];
        end
      end
      fwd_pick[s] = read_pick[s] && picked[s].fwd;
    end
  end

  assign reads = {1'b0, read_pick[0]} + {1'b0, read_pick[1]};
  assign fwds = {1'b0, fwd_pick[0]} + {1'b0, fwd_pick[1]};
  assign issue_reads = {1'b0, col_issue_q[0].valid && !col_issue_q[0].write} +
      {1'b0, col_issue_q[1].valid && !col_issue_q[1].write};
  assign issue_fwds = {1'b0, col_issue_q[0].valid && !col_issue_q[0].write && col_issue_q[0].fwd} +
      {1'b0, col_issue_q[1].valid && !col_issue_q[1].write && col_issue_q[1].fwd};

  // BANKS THAT THE ISSUE REGISTERS CLOSE OR OPEN
  bank_mask_t settling;

  always_comb begin
    settling = '0;
    if (row_issue_q.cmd inside {ROW_PREA, ROW_REFAB}) settling = '1;
    if (row_issue_q.cmd inside {ROW_ACT, ROW_PRE, ROW_REFPB, ROW_RFM}) begin
      settling[row_issue_q.bank] = 1'b1;
    end
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (col_issue_q[s].valid && !col_issue_q[s].fwd && col_issue_q[s].ap) begin
        settling[col_issue_q[s].bank] = 1'b1;
      end
    end
  end

  // WRITE ORDER
  // A write must not pass an older write to the same block that has not issued.
  logic [COL_SLOTS-1:0] write_passes_older;

  always_comb begin
    for (int s = 0; s < COL_SLOTS; s++) begin
      write_passes_older[s] = 1'b0;
      for (int i = 0; i < DEPTH; i++) begin
        if (write_pick[s] && QIDX_W'(i) < position[s] && wq_view[i].valid &&
            !wq_view[i].issued && !wq_held[i] && wq_view[i].bank == picked[s].bank &&
            wq_view[i].row == picked[s].row && wq_view[i].col == picked[s].col) begin
          write_passes_older[s] = 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_slot
    /* verilator lint_off UNUSEDSIGNAL */
    bank_ready_t bank_state;
    logic [T_W:0] data_ck;
    /* verilator lint_on UNUSEDSIGNAL */
    assign data_ck    = (T_W + 1)'(cfg.timing.wl) + (T_W + 1)'(2 * s + PC_ID);
    assign bank_state = timing_bank_ready[col_issue_d[s].bank];

    pick_in_queue :
    assert property (@(posedge clk) disable iff (!rst_n)
        col_issue_d[s].valid && !cpl_pick[s] |-> found[s] && picked[s].ready && !picked[s].issued);
    if (s == COL_SLOTS - 1) begin : g_completion
      completion_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          cpl_pick[s] |-> cfg.ecc_enable && found[s] && wq_complete[position[s]] &&
          !picked[s].issued);
    end else begin : g_no_completion
      completion_in_last_slot :
      assert property (@(posedge clk) disable iff (!rst_n) !cpl_pick[s]);
    end
    pick_not_held :
    assert property (@(posedge clk) disable iff (!rst_n) col_issue_d[s].valid |-> !found_held[s]);
    pick_in_direction :
    assert property (@(posedge clk) disable iff (!rst_n)
        col_issue_d[s].valid && !cpl_pick[s] |-> col_issue_d[s].write == dir_write_q);
    pick_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        col_issue_d[s].valid && !cpl_pick[s] |-> col_issue_d[s].bank == picked[s].bank &&
        col_issue_d[s].col == picked[s].col && col_issue_d[s].port == picked[s].port &&
        col_issue_d[s].fwd == fwd_pick[s]);
    forward_has_no_precharge :
    assert property (@(posedge clk) disable iff (!rst_n) col_issue_d[s].fwd |-> !col_issue_d[s].ap);
    column_to_open_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        dram_pick[s] |-> picked[s].hit && bank_state.open && bank_state.row == picked[s].row);
    column_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        dram_pick[s] |-> (write_pick[s] ? bank_state.wr_ok[s] : bank_state.rd_ok[s]));
    column_bank_not_settling :
    assert property (@(posedge clk) disable iff (!rst_n)
        dram_pick[s] |-> !settling[col_issue_d[s].bank]);
    waw_order :
    assert property (@(posedge clk) disable iff (!rst_n) !write_passes_older[s]);
    row_bank_not_in_columns :
    assert property (@(posedge clk) disable iff (!rst_n)
        col_issue_q[s].valid && !col_issue_q[s].fwd &&
        row_issue_q.cmd inside {ROW_PRE, ROW_REFPB, ROW_ACT, ROW_RFM}
        |-> row_issue_q.bank != col_issue_q[s].bank);
    no_column_with_all_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_issue_q.cmd inside {ROW_PREA, ROW_REFAB} |-> !(col_issue_q[s].valid &&
        !col_issue_q[s].fwd));
    write_data_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_pick[s] |-> data_ck[T_W:2] <= (T_W - 1)'(WDATA_DELAY_MAX));
  end

  // PAIRS OF ONE CYCLE
  two_columns_two_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
      dram_pick[0] && dram_pick[1]
      |-> col_issue_d[0].bank[BANK_W-1:BA_W] != col_issue_d[1].bank[BANK_W-1:BA_W]);
  two_reads_two_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_pick[0] && read_pick[1] |-> picked[0].port != picked[1].port);

  // A completion beside a read names a write-queue pointer, which may equal the read's.
  two_picks_two_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_issue_d[0].valid && col_issue_d[1].valid && col_issue_d[0].write == col_issue_d[1].write
      |-> col_issue_d[0].ptr != col_issue_d[1].ptr);

  // ROW COMMANDS
  // One refresh is issued once: the request still shows it for a cycle after its issue.
  refresh_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_q.cmd inside {ROW_REFPB, ROW_REFAB} |-> !(row_issue_d.cmd inside {ROW_REFPB,
      ROW_REFAB}));
  activate_to_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_d.cmd == ROW_ACT |-> timing_bank_ready[row_issue_d.bank].act_ok &&
      !settling[row_issue_d.bank]);
  precharge_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_d.cmd == ROW_PRE |-> timing_bank_ready[row_issue_d.bank].open &&
      !settling[row_issue_d.bank]);

  // MITIGATION
  // The request still names the bank of an RFM in the issue registers, so one mitigation would be
  // sent twice if the search did not drop it.
  bank_t rfm_bank;
  logic  rfm_owed;  // requested and not in the issue registers
  logic  rfm_pre_ready;
  logic  rfm_ready;

  assign rfm_bank = rh_rfm_req.bank;
  assign rfm_owed = rh_rfm_req.valid && row_issue_q.cmd != ROW_RFM;
  assign rfm_pre_ready = rfm_owed && timing_bank_ready[rfm_bank].open && pre_ok[rfm_bank];
  assign rfm_ready = rfm_owed && !timing_bank_ready[rfm_bank].open && ref_ok[rfm_bank];

  request_mask_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rh_rfm_req.valid |-> rh_rfm_req.bank_mask == bank_mask_t'(1) << rh_rfm_req.bank);
  activate_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_d.cmd == ROW_ACT |-> !rh_act_block[row_issue_d.bank]);
  rfm_as_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_d.cmd == ROW_RFM |-> rh_rfm_req.valid && row_issue_d.bank == rh_rfm_req.bank &&
      row_issue_d.row == rh_rfm_req.row);
  rfm_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_q.cmd == ROW_RFM |-> row_issue_d.cmd != ROW_RFM);
  rfm_held_at_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh_limit |-> row_issue_d.cmd != ROW_RFM);
  rfm_to_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_d.cmd == ROW_RFM |-> !timing_bank_ready[row_issue_d.bank].open &&
      timing_bank_ready[row_issue_d.bank].ref_ok && !settling[row_issue_d.bank]);
  rfm_bank_not_in_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_d.cmd == ROW_RFM || (row_issue_d.cmd == ROW_PRE && rfm_pre_ready &&
      row_issue_d.bank == rfm_bank)
      |-> !(dram_pick[0] && col_issue_d[0].bank == row_issue_d.bank) &&
      !(dram_pick[1] && col_issue_d[1].bank == row_issue_d.bank));
  logic rfm_pre_q;  // the issue register holds the PRE of an owed mitigation

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfm_pre_q <= 1'b0;
    end else begin
      rfm_pre_q <= row_issue_d.cmd == ROW_PRE && rfm_pre_ready && row_issue_d.bank == rfm_bank;
    end
  end

  column_after_rfm :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_issue_q.cmd == ROW_RFM || rfm_pre_q
      |-> !(dram_pick[0] && col_issue_d[0].bank == row_issue_q.bank) &&
      !(dram_pick[1] && col_issue_d[1].bank == row_issue_q.bank));

  // With no refresh requested, an owed mitigation that can go now takes the row command.
  rfm_precharge_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rfm_pre_ready && !refresh_req.valid
      |-> row_issue_d.cmd == ROW_PRE && row_issue_d.bank == rfm_bank);
  rfm_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rfm_ready && !refresh_req.valid && !refresh_limit |-> row_issue_d.cmd == ROW_RFM);

  // HOLD
  hold_stops_columns :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_pc_ctrl.hold |-> !(col_issue_d[0].valid && !cpl_pick[0]) &&
      !(col_issue_d[1].valid && !cpl_pick[1]) && row_issue_d.cmd != ROW_ACT);

  // CREDITS
  // The counters are taken down by the issue registers, and the search spends what is left.
  tag_credit_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) CREDIT_W'(issue_reads) <= tag_credit_q);
  fwd_credit_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) CREDIT_W'(issue_fwds) <= fwd_credit_q);
  search_within_tag_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      CREDIT_W'(reads) + CREDIT_W'(issue_reads) <= tag_credit_q);
  search_within_fwd_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      CREDIT_W'(fwds) + CREDIT_W'(issue_fwds) <= fwd_credit_q);
  credit_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_ok1 == (tag_credit_q > CREDIT_W'(issue_reads)) &&
      tag_ok2 == (tag_credit_q > CREDIT_W'(issue_reads) + CREDIT_W'(1)) &&
      fwd_ok1 == (fwd_credit_q > CREDIT_W'(issue_fwds)) &&
      fwd_ok2 == (fwd_credit_q > CREDIT_W'(issue_fwds) + CREDIT_W'(1)));
  tag_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) tag_credit_q <= CREDIT_W'(RR_TAG_DEPTH));
  fwd_credit_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_credit_q <= CREDIT_W'(RR_FWD_DEPTH));

  // BATCH LENGTHS
  // The checker counts the columns of each batch itself, as the searches find them. A read batch
  // may end before MIN_READ_BATCH reads only when no read is eligible, and a write batch may pass
  // MAX_WRITE_BATCH writes only while no read is queued.
  logic [1:0] writes;
  logic       read_eligible;
  int         batch_reads_q;
  int         batch_writes_q;
  int         reads_now;
  int         writes_now;

  assign writes        = {1'b0, write_pick[0]} + {1'b0, write_pick[1]};
  assign read_eligible = |(rq_view_ready(rq_view) & ~rq_held);
  assign reads_now     = batch_reads_q + int'(reads);
  assign writes_now    = batch_writes_q + int'(writes);

  function automatic logic [DEPTH-1:0] rq_view_ready(input q_view_t [DEPTH-1:0] view);
    for (int i = 0; i < DEPTH; i++) rq_view_ready[i] = view[i].valid && view[i].ready;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_reads_q  <= 0;
      batch_writes_q <= 0;
    end else begin
      batch_reads_q  <= dir_write_q ? 0 : reads_now;
      batch_writes_q <= dir_write_q ? writes_now : 0;
    end
  end

  min_read_batch :
  assert property (@(posedge clk) disable iff (!rst_n) !dir_write_q ##1 dir_write_q |-> $past(
      reads_now >= int'(cfg.min_read_batch) || !read_eligible
  ));
  max_write_batch :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_write_q && writes != 2'd0 && rq_count != '0
      |-> writes_now <= int'(cfg.max_write_batch));

  // DECODED ISSUE REGISTERS
  bank_mask_t [COL_SLOTS-1:0] col_bank_expect;
  bank_mask_t [COL_SLOTS-1:0] col_ap_expect;
  bank_mask_t                 row_settle_expect;

  always_comb begin
    col_bank_expect = '0;
    col_ap_expect   = '0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (col_issue_q[s].valid && !col_issue_q[s].fwd) begin
        col_bank_expect[s][col_issue_q[s].bank] = 1'b1;
        if (col_issue_q[s].ap) col_ap_expect[s][col_issue_q[s].bank] = 1'b1;
      end
    end
    case (row_issue_q.cmd)
      ROW_PREA, ROW_REFAB: row_settle_expect = '1;
      ROW_ACT, ROW_PRE, ROW_REFPB, ROW_RFM: row_settle_expect = bank_mask_t'(1) << row_issue_q.bank;
      default: row_settle_expect = '0;
    endcase
  end

  col_bank_decode :
  assert property (@(posedge clk) disable iff (!rst_n) col_bank_q == col_bank_expect);
  col_ap_decode :
  assert property (@(posedge clk) disable iff (!rst_n) col_ap_q == col_ap_expect);

  row_settle_decode :
  assert property (@(posedge clk) disable iff (!rst_n) row_settle_q == row_settle_expect);
  activate_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      activate_q == (row_issue_q.cmd inside {ROW_ACT, ROW_REFPB, ROW_RFM}));

  // COLUMN GAPS TO THE ISSUE REGISTERS
  // A column of the search in slot s is 2 + 2 (s - p) CK after the column of the issue registers in
  // slot p. The unit registers these flags from the search, so they follow the timing registers
  // one cycle late, and the checker does the same.
  timing_t timing_q;
  logic [NUM_BG-1:0][COL_SLOTS-1:0] group_rd_expect;
  logic [NUM_BG-1:0][COL_SLOTS-1:0] group_wr_expect;

  always_ff @(posedge clk) timing_q <= cfg.timing;

  always_comb begin
    for (int g = 0; g < NUM_BG; g++) begin
      for (int s = 0; s < COL_SLOTS; s++) begin
        group_rd_expect[g][s] = 1'b1;
        group_wr_expect[g][s] = 1'b1;
        for (int p = 0; p < COL_SLOTS; p++) begin
          int   gap;
          int   wtr;
          logic same;
          gap  = 2 + 2 * (s - p + 1);
          same = col_issue_q[p].bank[BANK_W-1:BA_W] == BG_W'(g);
          wtr  = int'(timing_q.wl) + 2 + (same ? int'(timing_q.wtr_l) : int'(timing_q.wtr_s));
          if (col_issue_q[p].valid && !col_issue_q[p].fwd) begin
            if ((same ? int'(timing_q.ccd_l) : int'(timing_q.ccd_s)) > gap) begin
              group_rd_expect[g][s] = 1'b0;
              group_wr_expect[g][s] = 1'b0;
            end
            if (col_issue_q[p].write && wtr > gap) group_rd_expect[g][s] = 1'b0;
            if (!col_issue_q[p].write && int'(timing_q.rtw) > gap) group_wr_expect[g][s] = 1'b0;
          end
        end
      end
    end
  end

  group_gaps :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_rd_ok == group_rd_expect && group_wr_ok == group_wr_expect);

  // EVENT COPY OF THE ISSUE REGISTERS
  logic       [COL_SLOTS-1:0] dram_expect;
  bank_mask_t [COL_SLOTS-1:0] bank_expect;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_event_expect
    assign dram_expect[s] = col_issue_q[s].valid && !col_issue_q[s].fwd;
    assign bank_expect[s] = bank_mask_t'(1) << col_issue_q[s].bank;
  end

  event_act_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_act_q == ((row_issue_q.cmd == ROW_ACT) ? bank_mask_t'(1) << row_issue_q.bank : '0));
  event_rfm_copy :
  assert property (@(posedge clk) disable iff (!rst_n) event_rfm_q == (row_issue_q.cmd == ROW_RFM));
  event_bank_copy :
  assert property (@(posedge clk) disable iff (!rst_n) event_bank_q == bank_expect);
  event_dram_copy :
  assert property (@(posedge clk) disable iff (!rst_n) event_dram_q == dram_expect);

  // WRITE-BUFFER READ PORTS
  port0_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(col_s1_fwd0 && fire_write[0]));
  port1_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) !(col_s1_fwd1 && fire_write[1]));

  // READ ISSUE BEHIND ITS COLUMN
  // The read issue leaves two cycles after the issue registers, and the commands skip two command
  // stages when WL and RL are both 8 CK or more, one when the smaller is 4 CK or more and none
  // below, so a RD and its read issue are that many cycles apart in the same slot.
  typedef struct packed {
    logic  read;
    bank_t bank;
    col_t  col;
  } column_seen_t;

  logic         [          1:0]      lag_d;
  logic         [          1:0]      lag_q;
  logic                              lag_steady_q;  // unchanged for the last two cycles
  logic                              lag_held_q;
  column_seen_t [COL_SLOTS-1:0]      seen_now;
  column_seen_t [COL_SLOTS-1:0][2:1] seen_q;
  column_seen_t [COL_SLOTS-1:0]      seen_lagged;

  logic [T_W-1:0] latency_min;

  assign latency_min = (cfg.timing.rl < cfg.timing.wl) ? cfg.timing.rl : cfg.timing.wl;
  assign lag_d = (latency_min >= T_W'(8)) ? 2'd2 : (latency_min >= T_W'(4)) ? 2'd1 : 2'd0;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_seen
    assign seen_now[s] = '{
            read: pc_col_cmd[s].cmd == COL_RD,
            bank: pc_col_cmd[s].bank,
            col: pc_col_cmd[s].col
        };
    assign seen_lagged[s] = (lag_q == 2'd0) ? seen_now[s] :
        (lag_q == 2'd1) ? seen_q[s][1] : seen_q[s][2];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_q        <= '0;
      lag_held_q   <= 1'b0;
      lag_steady_q <= 1'b0;
      seen_q       <= '0;
    end else begin
      lag_q        <= lag_d;
      lag_held_q   <= lag_d == lag_q;
      lag_steady_q <= lag_d == lag_q && lag_held_q;
      for (int s = 0; s < COL_SLOTS; s++) begin
        seen_q[s][1] <= seen_now[s];
        seen_q[s][2] <= seen_q[s][1];
      end
    end
  end

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_read_issue
    logic dram_read;
    assign dram_read = pc_rd_issue[s].valid && !pc_rd_issue[s].fwd;

    read_issue_behind_column :
    assert property (@(posedge clk) disable iff (!rst_n)
        lag_steady_q |-> dram_read == seen_lagged[s].read);
    read_issue_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        lag_steady_q && dram_read |-> pc_rd_issue[s].bank == seen_lagged[s].bank &&
        pc_rd_issue[s].col == seen_lagged[s].col);
  end

endmodule

bind sbm_scheduler sbm_scheduler_chk #(
    .PC_ID          (PC_ID),
    .DEPTH          (DEPTH),
    .WDATA_DELAY_MAX(WDATA_DELAY_MAX)
) u_sbm_scheduler_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (cfg),
    .rq_view          (rq_view),
    .wq_view          (wq_view),
    .timing_bank_ready(timing_bank_ready),
    .col_issue_d      (col_issue_d),
    .row_issue_d      (row_issue_d),
    .col_issue_q      (col_issue_q),
    .row_issue_q      (row_issue_q),
    .col_bank_q       (u_issue_decode.col_bank_q),
    .col_ap_q         (u_issue_decode.col_ap_q),
    .group_rd_ok      (u_issue_decode.group_rd_ok),
    .group_wr_ok      (u_issue_decode.group_wr_ok),
    .row_settle_q     (u_issue_decode.row_settle_q),
    .activate_q       (u_issue_decode.activate_q),
    .event_act_q      (u_issue_decode.event_act_q),
    .event_rfm_q      (u_issue_decode.event_rfm_q),
    .pre_ok           (pre_ok),
    .ref_ok           (ref_ok),
    .refresh_req      (refresh_req),
    .refresh_limit    (refresh_limit),
    .rh_rfm_req       (rh_rfm_req),
    .rh_act_block     (rh_act_block),
    .event_bank_q     (u_issue_decode.event_bank_q),
    .event_dram_q     (u_issue_decode.event_dram_q),
    .pwr_pc_ctrl      (pwr_pc_ctrl),
    .rq_taken         (rq_taken),
    .wq_taken         (wq_taken),
    .tag_credit_q     (tag_credit_q),
    .fwd_credit_q     (fwd_credit_q),
    .tag_ok1          (tag_ok1),
    .tag_ok2          (tag_ok2),
    .fwd_ok1          (fwd_ok1),
    .fwd_ok2          (fwd_ok2),
    .fire_write       (fire_write),
    .col_s1_fwd0      (fwd_s1[0]),
    .col_s1_fwd1      (fwd_s1[1]),
    .dir_write_q      (dir_write_q),
    .wq_complete      (wq_complete),
    .rq_count         (rq_count),
    .pc_col_cmd       (pc_col_cmd),
    .pc_rd_issue      (pc_rd_issue)
);
/* verilator lint_on SYNCASYNCNET */
