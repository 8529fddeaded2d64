// Assertions on the row-hammer tracker, its owed mitigations and the commands issued against them.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_rh_tracker_chk
  import sbm_pkg::*;
#(
    parameter int unsigned ENTRIES = RH_ENTRIES
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input cfg_t                                                       cfg,
    input row_cmd_t                                                   sched_row_issue,
    input rfm_req_t                                                   rh_rfm_req,
    input bank_mask_t                                                 rh_owed,
    input bank_mask_t                                                 rh_act_block,
    input logic                                                       rh_busy,
    input logic                                                       rh_overflow_event,
    input logic                                                       window_running,
    input logic                                                       window_armed_q,
    input logic                                                       window_end,
    input logic                                                       window_clear_q,
    input logic                                                       act_valid_s1,
    input bank_mask_t                                                 act_bank_mask_s1,
    input logic                                                       act_valid_s2,
    input bank_mask_t                                                 act_bank_mask_s2,
    input logic       [  ENTRIES-1:0]                                 lookup_match_s2,
    input logic       [NUM_BANKS-1:0][   ENTRIES-1:0]                 table_valid_q,
    input logic       [NUM_BANKS-1:0][   ENTRIES-1:0][RH_COUNT_W-1:0] table_count_q,
    input logic       [NUM_BANKS-1:0][RH_COUNT_W-1:0]                 spill_q,
    input bank_mask_t                                                 owed_q,
    input bank_mask_t                                                 owed_set,
    input row_t       [NUM_BANKS-1:0]                                 owed_row_q
);

  logic       act;
  logic       rfm;
  bank_mask_t issue_mask;
  assign act        = sched_row_issue.cmd == ROW_ACT;
  assign rfm        = sched_row_issue.cmd == ROW_RFM;
  assign issue_mask = bank_mask_t'(1) << sched_row_issue.bank;

  logic [RH_COUNT_W-1:0] limit;
  assign limit = cfg.rh_threshold - RH_COUNT_W'(1);

  rfm_req_t                   req_prev;
  bank_mask_t                 block_prev;
  logic                       rfm_prev;
  row_t       [NUM_BANKS-1:0] owed_row_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_prev   <= '0;
      block_prev <= '0;
      rfm_prev   <= 1'b0;
    end else begin
      req_prev   <= rh_rfm_req;
      block_prev <= rh_act_block;
      rfm_prev   <= rfm;
    end
  end

  always_ff @(posedge clk) begin
    owed_row_prev <= owed_row_q;
  end

  // CONFIGURATION
  config_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.rh_enable && window_running |-> cfg.timing.refi >= TREFI_W'(4)
      && cfg.rh_window != '0 && cfg.rh_threshold >= RH_THRESHOLD_MIN);

  // WINDOW
  // The registered clear leaves out only the first cycle, which no ACT can reach.
  clear_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_armed_q |-> window_clear_q == window_end);
  act_after_init_start :
  assert property (@(posedge clk) disable iff (!rst_n) act |-> window_running);

  // DISABLED
  disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg.rh_enable |-> rh_rfm_req == '0 && rh_owed == '0 && rh_act_block == '0
      && !rh_busy && !rh_overflow_event);

  // COUNT AND SPILLOVER BOUNDS
  logic [NUM_BANKS-1:0] counts_in_range;

  always_comb begin
    counts_in_range = '1;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        if (table_valid_q[b][i] && (table_count_q[b][i] < spill_q[b]
            || table_count_q[b][i] > limit)) begin
          counts_in_range[b] = 1'b0;
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    count_bounds :
    assert property (@(posedge clk) disable iff (!rst_n) counts_in_range[b]);
    spill_bound :
    assert property (@(posedge clk) disable iff (!rst_n) spill_q[b] <= limit);

    // An owed bank keeps its row until its RFM.
    owed_until_rfm :
    assert property (@(posedge clk) disable iff (!rst_n)
        owed_q[b] && !(rfm && issue_mask[b]) |=> owed_q[b] && owed_row_q[b] == owed_row_prev[b]);
  end

  one_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_valid_s2 |-> (lookup_match_s2 & (lookup_match_s2 - 1'b1)) == '0);

  // OWED MITIGATIONS
  one_owed_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (owed_set & owed_q) == '0);

  // RFM REQUEST
  request_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      rh_rfm_req.valid |-> (rh_owed & rh_rfm_req.bank_mask) != '0
      && owed_row_q[rh_rfm_req.bank] == rh_rfm_req.row
      && rh_rfm_req.bank_mask == bank_mask_t'(1) << rh_rfm_req.bank);
  request_while_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rh_owed != '0 |-> rh_rfm_req.valid);
  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_prev.valid && !rfm_prev |-> rh_rfm_req == req_prev);

  // SCHEDULER OBLIGATIONS
  // The search of one cycle sees the block and the request, and its pick issues in the next.
  // The search also masks the request while an RFM is in the issue register.
  act_not_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
      act |-> ((block_prev | rh_act_block) & issue_mask) == '0);
  rfm_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      rfm |-> req_prev.valid && req_prev.bank == sched_row_issue.bank
      && req_prev.row == sched_row_issue.row && (rh_owed & issue_mask) != '0);
  no_rfm_twice :
  assert property (@(posedge clk) disable iff (!rst_n) rfm |=> !rfm);

  // BUSY AND BLOCK
  busy_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.rh_enable && (owed_q != '0 || act_valid_s1 || act_valid_s2 || act) |-> rh_busy);
  block_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.rh_enable |-> ((owed_q | act_bank_mask_s1 | act_bank_mask_s2) & ~rh_act_block) == '0);
  stage_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!act_valid_s1 || act_bank_mask_s1 == (act_bank_mask_s1 & -act_bank_mask_s1))
      && (act_valid_s1 == (act_bank_mask_s1 != '0))
      && (!act_valid_s2 || act_bank_mask_s2 == (act_bank_mask_s2 & -act_bank_mask_s2))
      && (act_valid_s2 == (act_bank_mask_s2 != '0)));

endmodule

bind sbm_rh_tracker sbm_rh_tracker_chk #(
    .ENTRIES(ENTRIES)
) u_sbm_rh_tracker_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg              (cfg),
    .sched_row_issue  (sched_row_issue),
    .rh_rfm_req       (rh_rfm_req),
    .rh_owed          (rh_owed),
    .rh_act_block     (rh_act_block),
    .rh_busy          (rh_busy),
    .rh_overflow_event(rh_overflow_event),
    .window_running   (window_running),
    .window_armed_q   (window_armed_q),
    .window_end       (window_end),
    .window_clear_q   (window_clear_q),
    .act_valid_s1     (act_valid_s1),
    .act_bank_mask_s1 (act_bank_mask_s1),
    .act_valid_s2     (act_valid_s2),
    .act_bank_mask_s2 (act_bank_mask_s2),
    .lookup_match_s2  (lookup_s2.match),
    .table_valid_q    (table_valid_q),
    .table_count_q    (table_count_q),
    .spill_q          (spill_q),
    .owed_q           (owed_q),
    .owed_set         (owed_set),
    .owed_row_q       (owed_row_q)
);
/* verilator lint_on SYNCASYNCNET */
