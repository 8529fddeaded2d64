// Assertions on refresh debt and on the refreshes issued against the requests.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_refresh_chk
  import sbm_pkg::*;
#(
    parameter int unsigned DEBT_W = REF_DEBT_W + 1
) (
    /* verilator lint_off UNUSEDSIGNAL */  // a checker reads only the fields it checks
    input logic                     clk,
    input logic                     rst_n,
    input cfg_t                     cfg,
    input row_cmd_t                 sched_row_issue,
    input ref_req_t                 refresh_req,
    input bank_mask_t               refresh_urgent,
    input logic                     refresh_due,
    input logic                     refresh_limit,
    input logic signed [DEBT_W-1:0] debt_q,
    input bank_mask_t               done_q,
    input bank_mask_t               target_mask_q,
    input bank_mask_t               target_mask_d,
    input bank_mask_t               done_d,
    input bank_mask_t               busy_mask,
    input logic                     urgent_q,
    input logic                     urgent_d,
    input logic                     issued,
    input logic                     restart,
    input logic                     running
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic refpb;
  logic refab;
  assign refpb = sched_row_issue.cmd == ROW_REFPB;
  assign refab = sched_row_issue.cmd == ROW_REFAB;

  ref_req_t req_prev;
  logic running_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_prev     <= '0;
      running_prev <= 1'b0;
    end else begin
      req_prev     <= refresh_req;
      running_prev <= running;
    end
  end

  // DEBT BOUNDS
  // While stopped (power-down, self-refresh) the debt runs on, and urgency wakes the channel.
  debt_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && running_prev |-> debt_q <= $signed(
      {1'b0, cfg.ref_postpone_limit}
  ));
  pullin_limit :
  assert property (@(posedge clk) disable iff (!rst_n) debt_q >= -$signed(
      {1'b0, cfg.ref_pullin_limit}
  ));

  // ISSUED REFRESHES AGAINST REQUESTS
  // A refresh issues one cycle after the search that saw its request.
  refpb_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      refpb |-> req_prev.valid && !req_prev.all_bank && req_prev.bank == sched_row_issue.bank);
  refab_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      refab |-> req_prev.valid && req_prev.all_bank);
  refpb_once_per_round :
  assert property (@(posedge clk) disable iff (!rst_n) refpb |-> !done_q[sched_row_issue.bank]);

  // The scheduler masks a request of the bank being refreshed, so a request shown beside an
  // issued refresh must name that bank.
  request_matches_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      refpb && refresh_req.valid |-> refresh_req.bank == sched_row_issue.bank);
  no_refresh_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      refpb || refab |=> !(sched_row_issue.cmd inside {ROW_REFPB, ROW_REFAB}));

  // OUTPUTS
  // The request drops for a cycle when its bank moves, which may be the cycle urgency begins.
  urgent_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh_urgent != '0 |-> refresh_due && (refresh_req.valid
      || (req_prev.valid && !refresh_req.all_bank && refresh_req.bank != req_prev.bank)));
  urgent_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh_urgent != '0 && !refresh_req.all_bank
      |-> $onehot(
      refresh_urgent
  ) && refresh_urgent[refresh_req.bank]);
  target_mask_matches :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      target_mask_q
  ) && target_mask_q[refresh_req.bank]);
  bank_mask_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh_req.bank_mask == bank_mask_t'(1) << refresh_req.bank);
  limit_matches_debt :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh_limit == (running && debt_q > 0 && debt_q >= $signed(
      {1'b0, cfg.ref_postpone_limit}
  )));

  // TARGET
  // A new urgent target is not busy, unless every bank left in the round is.
  urgent_target_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg.ref_all_bank && urgent_d && !(urgent_q && !issued && !restart) &&
      (~done_d & ~busy_mask) != '0 |-> (target_mask_d & busy_mask) == '0);
  target_in_round :
  assert property (@(posedge clk) disable iff (!rst_n) (target_mask_d & done_d) == '0);
  stopped_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !running |-> !refresh_req.valid && refresh_urgent == '0);
  interval_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      running |-> (cfg.ref_all_bank ? cfg.timing.refi : (cfg.timing.refi >> 4)) >= TREFI_W'(4));

endmodule

bind sbm_refresh sbm_refresh_chk u_sbm_refresh_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (cfg),
    .sched_row_issue(sched_row_issue),
    .refresh_req    (refresh_req),
    .refresh_urgent (refresh_urgent),
    .refresh_due    (refresh_due),
    .refresh_limit  (refresh_limit),
    .debt_q         (debt_q),
    .done_q         (done_q),
    .target_mask_q  (target_mask_q),
    .target_mask_d  (target_mask_d),
    .done_d         (done_d),
    .busy_mask      (busy_mask),
    .urgent_q       (urgent_q),
    .urgent_d       (urgent_d),
    .issued         (issued),
    .restart        (restart),
    .running        (running)
);
/* verilator lint_on SYNCASYNCNET */
