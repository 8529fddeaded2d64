// Checker of the row-hammer tracker's counts against its own count of every row's activates.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_rh_bound_chk
  import sbm_pkg::*;
#(
    parameter int unsigned ENTRIES = RH_ENTRIES
) (
    /* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
    input logic                                                       clk,
    input logic                                                       rst_n,
    input cfg_t                                                       cfg,
    input logic                                                       init_start,
    input row_cmd_t                                                   sched_row_issue,
    input rfm_req_t                                                   rh_rfm_req,
    input bank_mask_t                                                 rh_owed,
    input bank_mask_t                                                 rh_act_block,
    input logic                                                       rh_busy,
    input logic                                                       rh_overflow_event,
    input logic       [NUM_BANKS-1:0][   ENTRIES-1:0]                 table_valid_q,
    input row_t       [NUM_BANKS-1:0][   ENTRIES-1:0]                 table_row_q,
    input logic       [NUM_BANKS-1:0][   ENTRIES-1:0][RH_COUNT_W-1:0] table_count_q,
    input logic       [NUM_BANKS-1:0][RH_COUNT_W-1:0]                 spill_q
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned GHOST_W = RH_COUNT_W + 1;

  typedef logic [RH_COUNT_W-1:0] count_t;
  typedef logic [GHOST_W-1:0] ghost_t;

  typedef struct packed {
    logic  valid;
    bank_t bank;
    row_t  row;
  } act_t;

  // COMMANDS AND PIPELINE COPIES
  act_t       act;
  act_t       act_1_q;
  act_t       act_2_q;  // reaches the table update
  act_t       act_3_q;  // its mitigation, if any, is owed now
  logic       rfm;
  logic       rfm_1_q;
  bank_t      rfm_bank_1_q;
  act_t       request_q;  // RFM request seen by the search
  bank_mask_t owed_q;
  bank_mask_t act_block_q;
  logic       enable;

  assign enable = cfg.rh_enable;
  // ACTs issued with RH_CTRL.EN clear are not counted
  assign act = '{
          valid: sched_row_issue.cmd == ROW_ACT && enable,
          bank: sched_row_issue.bank,
          row: sched_row_issue.row
      };
  assign rfm = sched_row_issue.cmd == ROW_RFM;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_1_q      <= '0;
      act_2_q      <= '0;
      act_3_q      <= '0;
      rfm_1_q      <= 1'b0;
      rfm_bank_1_q <= '0;
      request_q    <= '0;
      owed_q       <= '0;
      act_block_q  <= '0;
    end else begin
      act_1_q      <= act;
      act_2_q      <= act_1_q;
      act_3_q      <= act_2_q;
      rfm_1_q      <= rfm;
      rfm_bank_1_q <= sched_row_issue.bank;
      request_q    <= '{valid: rh_rfm_req.valid, bank: rh_rfm_req.bank, row: rh_rfm_req.row};
      owed_q       <= rh_owed;
      act_block_q  <= rh_act_block;
    end
  end

  // WINDOW
  // Window k ends in the first cycle c with 4 (c + 1) >= k W tREFI, counted from the first
  // cycle of init_start.
  logic        running_q;
  logic [32:0] length;
  logic [32:0] elapsed_q;
  logic [32:0] elapsed;
  logic        window_end;
  logic        window_end_q;

  assign length     = 33'(cfg.rh_window) * 33'(cfg.timing.refi);
  assign elapsed    = (running_q ? elapsed_q : '0) + 33'd4;
  assign window_end = (running_q || init_start) && elapsed >= length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      elapsed_q    <= '0;
      window_end_q <= 1'b0;
    end else begin
      window_end_q <= window_end;
      if (running_q || init_start) begin
        running_q <= 1'b1;
        elapsed_q <= window_end ? elapsed - length : elapsed;
      end
    end
  end

  // INDEPENDENT COUNTS
  // Every row keeps its ACTs since its last owed mitigation or window clear. An ACT lands at the
  // end of its second cycle after the issue, where a window clear overrides it, and its
  // mitigation is owed when the owed bit of its bank rises a cycle later. A window clear moves
  // the epoch on, which empties every count at once. Reset sets every row to epoch 0, once per
  // reset, and the first cycle after it starts epoch 1, because Verilator gives even two-state
  // arrays random initial values.
  bit          [GHOST_W-1:0] ghost_count_q[NUM_BANKS][ROWS];
  int unsigned               ghost_epoch_q[NUM_BANKS][ROWS];

  localparam int unsigned IN_RESET = '1;

  int unsigned                 epoch_q;
  logic                        mitigated;
  row_t        [NUM_BANKS-1:0] owed_row_q;  // row of each owed mitigation
  logic                        overflow_q;  // overflow event in this window
  logic                        overflow_seen;

  function automatic ghost_t ghost_of(input bank_t bank, input row_t row);
    if (mitigated && bank == act_3_q.bank && row == act_3_q.row) return '0;
    if (ghost_epoch_q[bank][row] != epoch_q) return '0;
    return ghost_count_q[bank][row];
  endfunction

  assign mitigated = act_3_q.valid && rh_owed[act_3_q.bank] && !owed_q[act_3_q.bank];

  // The overflow event follows its ACT's table update by a cycle, so an event just after a window
  // end belongs to the window that ended.
  assign overflow_seen = overflow_q || (rh_overflow_event && !window_end_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (epoch_q != IN_RESET) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          for (int r = 0; r < ROWS; r++) ghost_epoch_q[b][r] <= 0;
        end
      end
      epoch_q    <= IN_RESET;
      overflow_q <= 1'b0;
    end else begin
      if (epoch_q == IN_RESET) epoch_q <= 1;
      else if (window_end) epoch_q <= epoch_q + 1;
      if (!window_end) begin
        if (mitigated) ghost_count_q[act_3_q.bank][act_3_q.row] <= '0;
        if (act_2_q.valid && enable) begin
          ghost_count_q[act_2_q.bank][act_2_q.row] <= ghost_of(act_2_q.bank, act_2_q.row) + 1'b1;
          ghost_epoch_q[act_2_q.bank][act_2_q.row] <= epoch_q;
        end
      end
      overflow_q <= overflow_seen && !window_end;
    end
  end

  always_ff @(posedge clk) begin
    if (mitigated) owed_row_q[act_3_q.bank] <= act_3_q.row;
  end

  // ROWS WHOSE STATE CAN CHANGE
  // A bank's table changes only by its own update, so each update is followed by a check of the
  // entries of its bank, of the row of its ACT and of every row that left the table.
  logic  [ENTRIES-1:0] prior_valid_q;
  row_t  [ENTRIES-1:0] prior_row_q;
  row_t                owed_row;
  logic                updated;
  bank_t               update_bank;

  assign owed_row    = mitigated && rh_rfm_req.bank == act_3_q.bank ? act_3_q.row
                                                                   : owed_row_q[rh_rfm_req.bank];
  assign updated = act_3_q.valid && enable;
  assign update_bank = act_3_q.bank;

  always_ff @(posedge clk) begin
    prior_valid_q <= table_valid_q[act_2_q.bank];
    prior_row_q   <= table_row_q[act_2_q.bank];
  end

  function automatic logic is_tracked(input bank_t bank, input row_t row);
    for (int e = 0; e < ENTRIES; e++) begin
      if (table_valid_q[bank][e] && table_row_q[bank][e] == row) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic count_covers_ghost;
  logic untracked_within_spill;
  logic ghost_below_threshold;
  logic spill_below_threshold;
  logic counts_in_range;
  logic one_entry_per_row;

  always_comb begin
    count_covers_ghost     = 1'b1;
    untracked_within_spill = 1'b1;
    ghost_below_threshold  = 1'b1;
    spill_below_threshold  = 1'b1;
    counts_in_range        = 1'b1;
    one_entry_per_row      = 1'b1;
    if (updated) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (table_valid_q[update_bank][e]) begin
          if (GHOST_W'(table_count_q[update_bank][e]) < ghost_of(
                  update_bank, table_row_q[update_bank][e]
              )) begin
            count_covers_ghost = 1'b0;
          end
          if (table_count_q[update_bank][e] < spill_q[update_bank] ||
              table_count_q[update_bank][e] >= cfg.rh_threshold) begin
            counts_in_range = 1'b0;
          end
          for (int f = e + 1; f < ENTRIES; f++) begin
            if (table_valid_q[update_bank][f] && table_row_q[update_bank][f] == table_row_q[update_bank][e]) begin
              one_entry_per_row = 1'b0;
            end
          end
        end
        if (prior_valid_q[e] && !is_tracked(
                update_bank, prior_row_q[e]
            ) && ghost_of(
                update_bank, prior_row_q[e]
            ) > GHOST_W'(spill_q[update_bank])) begin
          untracked_within_spill = 1'b0;
        end
      end
      if (!is_tracked(
              update_bank, act_3_q.row
          ) && ghost_of(
              update_bank, act_3_q.row
          ) > GHOST_W'(spill_q[update_bank])) begin
        untracked_within_spill = 1'b0;
      end
      if (ghost_of(update_bank, act_3_q.row) >= GHOST_W'(cfg.rh_threshold) && !overflow_seen) begin
        ghost_below_threshold = 1'b0;
      end
      spill_below_threshold = spill_q[update_bank] < cfg.rh_threshold;
    end
  end

  // OWED MITIGATIONS
  logic owed_rise_after_act;
  logic owed_fall_after_rfm;

  always_comb begin
    owed_rise_after_act = 1'b1;
    owed_fall_after_rfm = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rh_owed[b] && !owed_q[b] && !(act_3_q.valid && 32'(act_3_q.bank) == b)) begin
        owed_rise_after_act = 1'b0;
      end
      if (owed_q[b] && !rh_owed[b] && !(rfm_1_q && 32'(rfm_bank_1_q) == b)) begin
        owed_fall_after_rfm = 1'b0;
      end
    end
  end

  // ASSERTIONS
  a_count_covers_ghost :
  assert property (@(posedge clk) disable iff (!rst_n) count_covers_ghost);
  a_untracked_within_spill :
  assert property (@(posedge clk) disable iff (!rst_n) untracked_within_spill);
  a_ghost_below_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) ghost_below_threshold);
  a_spill_below_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) spill_below_threshold);
  a_counts_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) counts_in_range);
  a_one_entry_per_row :
  assert property (@(posedge clk) disable iff (!rst_n) one_entry_per_row);

  a_owed_rise_after_act :
  assert property (@(posedge clk) disable iff (!rst_n) owed_rise_after_act);
  a_owed_fall_after_rfm :
  assert property (@(posedge clk) disable iff (!rst_n) owed_fall_after_rfm);
  a_request_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      rh_rfm_req.valid |-> rh_rfm_req.row == owed_row);
  a_request_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rh_rfm_req.valid |-> rh_owed[rh_rfm_req.bank] &&
                           rh_rfm_req.bank_mask == bank_mask_t'(1) << rh_rfm_req.bank);

  a_no_act_to_owed_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(act_1_q.valid && rh_owed[act_1_q.bank]) && !(act_2_q.valid && rh_owed[act_2_q.bank]));
  a_block_covers_owed :
  assert property (@(posedge clk) disable iff (!rst_n) (rh_owed & ~rh_act_block) == '0);
  a_block_covers_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && (act_1_q.valid || act_2_q.valid) |->
      rh_busy && (!act_1_q.valid || rh_act_block[act_1_q.bank]) &&
      (!act_2_q.valid || rh_act_block[act_2_q.bank]));
  a_busy_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rh_owed != '0 |-> rh_busy);
  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enable |-> rh_owed == '0 && rh_act_block == '0 && !rh_rfm_req.valid && !rh_busy &&
                  !rh_overflow_event);
  a_overflow_after_act :
  assert property (@(posedge clk) disable iff (!rst_n) rh_overflow_event |-> act_3_q.valid);

  // ENVIRONMENT
  // The scheduler sends no ACT to a bank that the search saw blocked or that it opened in the
  // previous cycle, and an RFM only for the request that the search saw.
  env_act_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      act.valid |-> !act_block_q[act.bank] && !(act_1_q.valid && act_1_q.bank == act.bank));
  env_rfm_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      rfm |-> request_q.valid && !rfm_1_q && sched_row_issue.bank == request_q.bank &&
              sched_row_issue.row == request_q.row);

endmodule

bind sbm_rh_tracker sbm_rh_bound_chk #(
    .ENTRIES(ENTRIES)
) u_rh_bound_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (cfg),
    .init_start       (init_start),
    .sched_row_issue  (sched_row_issue),
    .rh_rfm_req       (rh_rfm_req),
    .rh_owed          (rh_owed),
    .rh_act_block     (rh_act_block),
    .rh_busy          (rh_busy),
    .rh_overflow_event(rh_overflow_event),
    .table_valid_q    (table_valid_q),
    .table_row_q      (table_row_q),
    .table_count_q    (table_count_q),
    .spill_q          (spill_q)
);
