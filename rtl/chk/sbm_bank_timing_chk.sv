// Assertions on the picks seen by the bank timing engine and on its bank state.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_bank_timing_chk
  import sbm_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
    input logic                             clk,
    input logic                             rst_n,
    input cfg_t                             cfg,
    input row_cmd_t                         sched_row_cmd,
    input col_cmd_t    [COL_SLOTS-1:0]      sched_col_cmd,
    input bank_ready_t [NUM_BANKS-1:0]      timing_bank_ready,
    input logic                             timing_prea_ok,
    input logic                             timing_refab_ok,
    input logic                             timing_all_closed,
    input logic        [NUM_BANKS-1:0][1:0] state_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateOpen = 2'd1;

  row_cmd_e row_cmd;
  bank_t row_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  bank_ready_t row_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  assign row_cmd   = sched_row_cmd.cmd;
  assign row_bank  = sched_row_cmd.bank;
  assign row_ready = timing_bank_ready[row_bank];

  // ROW PICKS AGAINST READINESS
  act_ready :
  assert property (@(posedge clk) disable iff (!rst_n) row_cmd == ROW_ACT |-> row_ready.act_ok);
  pre_ready :
  assert property (@(posedge clk) disable iff (!rst_n) row_cmd == ROW_PRE |-> row_ready.pre_ok);
  refpb_ready :
  assert property (@(posedge clk) disable iff (!rst_n) row_cmd == ROW_REFPB |-> row_ready.ref_ok);
  prea_ready :
  assert property (@(posedge clk) disable iff (!rst_n) row_cmd == ROW_PREA |-> timing_prea_ok);
  refab_ready :
  assert property (@(posedge clk) disable iff (!rst_n) row_cmd == ROW_REFAB |-> timing_refab_ok);
  row_cmd_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_cmd inside {ROW_NOP, ROW_ACT, ROW_PRE, ROW_PREA, ROW_REFPB, ROW_REFAB});

  // COLUMN PICKS AGAINST READINESS
  for (genvar s = 0; s < COL_SLOTS; s++) begin : g_slot
    bank_t col_bank;
    assign col_bank = sched_col_cmd[s].bank;

    rd_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_cmd[s].cmd == COL_RD |-> timing_bank_ready[col_bank].rd_ok[s]);
    wr_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_cmd[s].cmd == COL_WR |-> timing_bank_ready[col_bank].wr_ok[s]);
    col_cmd_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_cmd[s].cmd inside {COL_NOP, COL_RD, COL_WR});

    // The row pick removes its bank from the column picks of the cycle.
    col_not_row_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_cmd[s].cmd != COL_NOP && row_cmd inside {ROW_ACT, ROW_PRE, ROW_REFPB}
        |-> col_bank != row_bank);
    col_not_prea :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_col_cmd[s].cmd != COL_NOP |-> !(row_cmd inside {ROW_PREA, ROW_REFAB}));
  end

  // Readiness of slot 1 ignores slot 0 of the same cycle. That holds because both columns have
  // one direction and different bank groups, and slot 1 lies two CK after slot 0.
  dual_column_safe :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_col_cmd[0].cmd != COL_NOP && sched_col_cmd[1].cmd != COL_NOP
      |-> sched_col_cmd[0].cmd == sched_col_cmd[1].cmd
          && sched_col_cmd[0].bank[BANK_W-1:BA_W] != sched_col_cmd[1].bank[BANK_W-1:BA_W]
          && cfg.timing.ccd_s <= T_W'(2));

  // BANK STATE
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    open_matches_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_bank_ready[b].open == (state_q[b] == StateOpen));
    closed_bank_no_column :
    assert property (@(posedge clk) disable iff (!rst_n)
        !timing_bank_ready[b].open |-> timing_bank_ready[b].rd_ok == '0
        && timing_bank_ready[b].wr_ok == '0 && !timing_bank_ready[b].pre_ok);
    open_bank_no_act :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_bank_ready[b].open |-> !timing_bank_ready[b].act_ok && !timing_bank_ready[b].ref_ok);
    // An ACT opens its bank, a column with auto-precharge closes it.
    act_opens :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_cmd == ROW_ACT && row_bank == bank_t'(b)
        |=> state_q[b] == StateOpen && timing_bank_ready[b].row == $past(
        sched_row_cmd.row
    ));
    all_closed_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        timing_all_closed |-> state_q[b] != StateOpen);
    for (genvar s = 0; s < COL_SLOTS; s++) begin : g_ap
      ap_closes :
      assert property (@(posedge clk) disable iff (!rst_n)
          sched_col_cmd[s].cmd != COL_NOP && sched_col_cmd[s].ap && sched_col_cmd[s].bank == bank_t'(b)
          |=> state_q[b] == StateIdle);
    end
    pre_closes :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_cmd == ROW_PRE && row_bank == bank_t'(b) |=> state_q[b] == StateIdle);
  end

endmodule

bind sbm_bank_timing sbm_bank_timing_chk u_sbm_bank_timing_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (cfg),
    .sched_row_cmd    (sched_row_cmd),
    .sched_col_cmd    (sched_col_cmd),
    .timing_bank_ready(timing_bank_ready),
    .timing_prea_ok   (timing_prea_ok),
    .timing_refab_ok  (timing_refab_ok),
    .timing_all_closed(timing_all_closed),
    .state_q          (state_q)
);
/* verilator lint_on SYNCASYNCNET */
