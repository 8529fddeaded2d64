// Assertions on the commands seen by the bank timing engine and on its bank state.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_bank_timing_chk
  import sbm_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
    input logic                        clk,
    input logic                        rst_n,
    input cfg_t                        cfg,
    input row_cmd_t                    sched_row_issue,
    input col_issue_t  [COL_SLOTS-1:0] sched_col_issue,
    input bank_ready_t [NUM_BANKS-1:0] timing_bank_ready,
    input logic                        timing_faw_ok_after_act,
    input logic                        timing_prea_ok,
    input logic                        timing_refab_ok,
    input logic                        timing_all_closed,
    input logic        [NUM_BANKS-1:0] open_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  // COMMANDS OF THIS AND THE PREVIOUS CYCLE
  // A command was searched one cycle before it issues, with the readiness of that cycle and
  // corrected by the commands issued then.
  row_cmd_e row_cmd;
  bank_t row_bank;
  logic [COL_SLOTS-1:0] col_dram;
  logic any_cmd;
  bank_mask_t act_banks;  // ACT this cycle
  bank_mask_t closing_banks;  // PRE, PREA or a column with auto-precharge this cycle
  bank_mask_t refresh_banks;  // REFPB, REFAB or RFM this cycle
  bank_mask_t rfm_banks;  // RFM this cycle

  assign row_cmd  = sched_row_issue.cmd;
  assign row_bank = sched_row_issue.bank;
  assign any_cmd  = row_cmd != ROW_NOP || col_dram != '0;

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_dram
    assign col_dram[s] = sched_col_issue[s].valid && !sched_col_issue[s].fwd;
  end

  always_comb begin
    act_banks = '0;
    closing_banks = '0;
    refresh_banks = '0;
    rfm_banks = '0;
    if (row_cmd == ROW_ACT) act_banks[row_bank] = 1'b1;
    if (row_cmd == ROW_PRE) closing_banks[row_bank] = 1'b1;
    if (row_cmd == ROW_PREA) closing_banks = '1;
    if (row_cmd == ROW_REFPB) refresh_banks[row_bank] = 1'b1;
    if (row_cmd == ROW_REFAB) refresh_banks = '1;
    if (row_cmd == ROW_RFM) begin
      refresh_banks[row_bank] = 1'b1;
      rfm_banks[row_bank] = 1'b1;
    end
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (col_dram[s] && sched_col_issue[s].ap) closing_banks[sched_col_issue[s].bank] = 1'b1;
    end
  end

  bank_ready_t [NUM_BANKS-1:0] ready_prev;
  logic faw_after_prev;
  logic prea_prev;
  logic refab_prev;
  logic activate_prev;
  logic any_prev;
  bank_mask_t act_prev;
  bank_mask_t closing_prev;
  bank_mask_t refresh_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_prev     <= '0;
      faw_after_prev <= 1'b0;
      prea_prev      <= 1'b0;
      refab_prev     <= 1'b0;
      activate_prev  <= 1'b0;
      any_prev       <= 1'b0;
      act_prev       <= '0;
      closing_prev   <= '0;
      refresh_prev   <= '0;
    end else begin
      ready_prev     <= timing_bank_ready;
      faw_after_prev <= timing_faw_ok_after_act;
      prea_prev      <= timing_prea_ok;
      refab_prev     <= timing_refab_ok;
      activate_prev  <= row_cmd inside {ROW_ACT, ROW_REFPB, ROW_RFM};
      any_prev       <= any_cmd;
      act_prev       <= act_banks;
      closing_prev   <= closing_banks;
      refresh_prev   <= refresh_banks;
    end
  end

  // ROW COMMANDS AGAINST READINESS
  act_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd == ROW_ACT |-> ready_prev[row_bank].act_ok);
  pre_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd == ROW_PRE |-> ready_prev[row_bank].pre_ok);
  refpb_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd == ROW_REFPB |-> ready_prev[row_bank].ref_ok);
  rfm_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd == ROW_RFM |-> ready_prev[row_bank].ref_ok);
  faw_after_activate :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd inside {ROW_ACT, ROW_REFPB, ROW_RFM} && activate_prev |-> faw_after_prev);
  prea_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd == ROW_PREA |-> prea_prev && !any_prev);
  refab_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd == ROW_REFAB |-> refab_prev && !any_prev);
  row_cmd_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd inside {ROW_NOP, ROW_ACT, ROW_PRE, ROW_PREA, ROW_REFPB, ROW_REFAB, ROW_RFM});

  // The readiness does not see the commands of the previous cycle, so a bank addressed then must
  // be left alone by the commands below.
  act_after_bank_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd inside {ROW_ACT, ROW_REFPB, ROW_RFM}
      |-> !act_prev[row_bank] && !closing_prev[row_bank] && !refresh_prev[row_bank]);
  pre_after_bank_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd == ROW_PRE |-> !act_prev[row_bank] && !closing_prev[row_bank]);

  // COLUMNS AGAINST READINESS
  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_slot
    bank_t col_bank;
    logic  col_rd;
    logic  col_wr;
    assign col_bank = sched_col_issue[s].bank;
    assign col_rd   = col_dram[s] && !sched_col_issue[s].write;
    assign col_wr   = col_dram[s] && sched_col_issue[s].write;

    rd_ready :
    assert property (@(posedge clk) disable iff (!rst_n) col_rd |-> ready_prev[col_bank].rd_ok[s]);
    wr_ready :
    assert property (@(posedge clk) disable iff (!rst_n) col_wr |-> ready_prev[col_bank].wr_ok[s]);
    column_after_bank_command :
    assert property (@(posedge clk) disable iff (!rst_n)
        col_dram[s] |-> !act_prev[col_bank] && !closing_prev[col_bank]);
    // A write that leaves without a command closes no page. A forwarded read sends no command,
    // so its other bits are ignored.
    completion_no_precharge :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_issue[s].valid && sched_col_issue[s].fwd && sched_col_issue[s].write |->
        !sched_col_issue[s].ap);

    // The row command removes its bank from the columns of the cycle.
    col_not_row_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        col_dram[s] && row_cmd inside {ROW_ACT, ROW_PRE, ROW_REFPB, ROW_RFM}
        |-> col_bank != row_bank);
    col_not_prea :
    assert property (@(posedge clk) disable iff (!rst_n)
        col_dram[s] |-> !(row_cmd inside {ROW_PREA, ROW_REFAB}));
  end

  // Readiness of slot 1 ignores slot 0 of the same cycle. That holds because both columns have
  // one direction and different bank groups, and slot 1 lies two CK after slot 0.
  dual_column_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      col_dram == '1
      |-> sched_col_issue[0].write == sched_col_issue[1].write
          && sched_col_issue[0].bank[BANK_W-1:BA_W] != sched_col_issue[1].bank[BANK_W-1:BA_W]
          && cfg.timing.ccd_s <= T_W'(2));

  // BANK STATE
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    open_matches_state :
    assert property (@(posedge clk) disable iff (!rst_n) timing_bank_ready[b].open == open_q[b]);
    closed_bank_no_column :
    assert property (@(posedge clk) disable iff (!rst_n)
        !timing_bank_ready[b].open |-> timing_bank_ready[b].rd_ok == '0
        && timing_bank_ready[b].wr_ok == '0 && !timing_bank_ready[b].pre_ok);
    open_bank_no_act :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_bank_ready[b].open |-> !timing_bank_ready[b].act_ok && !timing_bank_ready[b].ref_ok);
    // An ACT opens its bank, a PRE or a column with auto-precharge closes it.
    act_opens :
    assert property (@(posedge clk) disable iff (!rst_n)
        act_banks[b] |=> open_q[b] && timing_bank_ready[b].row == $past(
        sched_row_issue.row
    ));
    closing_closes :
    assert property (@(posedge clk) disable iff (!rst_n) closing_banks[b] |=> !open_q[b]);
    all_closed_idle :
    assert property (@(posedge clk) disable iff (!rst_n) timing_all_closed |-> !open_q[b]);
  end

  // RFM
  // The checker keeps its own count of cycles since each bank's RFM. Row commands of one
  // pseudo-channel share a phase, so a gap of n cycles is 4n CK.
  localparam int RFM_SINCE_MAX = 1 << TLONG_W;

  int since_rfm_q[NUM_BANKS];
  logic [NUM_BANKS-1:0] rfm_wait;  // still within tRFM of the bank's RFM

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) since_rfm_q[b] <= RFM_SINCE_MAX;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rfm_banks[b]) since_rfm_q[b] <= 1;
        else if (since_rfm_q[b] < RFM_SINCE_MAX) since_rfm_q[b] <= since_rfm_q[b] + 1;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rfm_wait
    assign rfm_wait[b] = NUM_PHASES * since_rfm_q[b] < int'(cfg.timing.rfm);
  end

  rfm_to_closed_bank :
  assert property (@(posedge clk) disable iff (!rst_n) row_cmd == ROW_RFM |-> !open_q[row_bank]);
  rfm_busy_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd inside {ROW_ACT, ROW_PRE, ROW_REFPB, ROW_RFM} |-> !rfm_wait[row_bank]);
  rfm_busy_all_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd inside {ROW_PREA, ROW_REFAB} |-> rfm_wait == '0);

  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_rfm_column
    rfm_busy_column :
    assert property (@(posedge clk) disable iff (!rst_n)
        col_dram[s] |-> !rfm_wait[sched_col_issue[s].bank]);
  end

  all_closed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) any_cmd |=> !timing_all_closed);

endmodule

bind sbm_bank_timing sbm_bank_timing_chk u_sbm_bank_timing_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cfg                    (cfg),
    .sched_row_issue        (sched_row_issue),
    .sched_col_issue        (sched_col_issue),
    .timing_bank_ready      (timing_bank_ready),
    .timing_faw_ok_after_act(timing_faw_ok_after_act),
    .timing_prea_ok         (timing_prea_ok),
    .timing_refab_ok        (timing_refab_ok),
    .timing_all_closed      (timing_all_closed),
    .open_q                 (open_q)
);
/* verilator lint_on SYNCASYNCNET */
