// Refresh manager: per-bank and all-bank schedules, debt, postponement and pull-in.
module sbm_refresh
  import sbm_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // refresh fields, stop and restart, command and bank only
    input  cfg_t         cfg,
    input  pwr_pc_ctrl_t pwr_pc_ctrl,
    input  row_cmd_t     sched_row_cmd,    // picked this cycle
    /* verilator lint_on UNUSEDSIGNAL */
    input  bank_mask_t   policy_bank_hit,  // banks with queued hits
    input  logic         sched_idle,       // no queued request
    output ref_req_t     refresh_req,
    output bank_mask_t   refresh_urgent,   // policy-disabled, no new ACT
    output logic         refresh_due
);

  localparam int unsigned DEBT_W = REF_DEBT_W + 1;
  localparam int unsigned CK_PER_CYCLE = 4;

  typedef logic signed [DEBT_W-1:0] debt_t;

  localparam debt_t DEBT_MAX = debt_t'((1 << (DEBT_W - 1)) - 1);

  // Nothing runs between reset and the first restart, because the DRAM is not initialized yet.
  // The stop input only blocks issue: in power-down the debt keeps counting so that urgency can
  // wake the channel, and after self-refresh the restart clears whatever was counted.
  logic armed_q;
  logic running;
  logic restart;
  assign running = armed_q && !pwr_pc_ctrl.refresh_stop;
  assign restart = pwr_pc_ctrl.refresh_restart;

  // REFRESH MODE
  // A local copy of REFRESH.ALL_BANK, one cycle late, keeps the register's fan-out into both
  // pseudo-channels off the pick paths. The field only changes before init or in self-refresh,
  // when no refresh runs.
  logic all_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      all_bank_q <= 1'b0;
    end else begin
      all_bank_q <= cfg.ref_all_bank;
    end
  end

  // INTERVAL
  // One refresh is owed every interval CK. The remainder carries over, so the average rate is
  // exact for any tREFI.
  logic [TREFI_W-1:0] interval;
  logic [TREFI_W-1:0] remaining_q;
  logic [TREFI_W-1:0] remaining_d;
  logic tick;

  assign interval = all_bank_q ? cfg.timing.refi : (cfg.timing.refi >> 4);
  assign tick = armed_q && remaining_q <= TREFI_W'(CK_PER_CYCLE);

  always_comb begin
    remaining_d = remaining_q;
    if (restart) begin
      remaining_d = interval;
    end else if (tick) begin
      remaining_d = remaining_q + interval - TREFI_W'(CK_PER_CYCLE);
    end else if (armed_q) begin
      remaining_d = remaining_q - TREFI_W'(CK_PER_CYCLE);
    end
  end

  // DEBT
  // The refresh pick arrives late in the cycle, so every next value below is formed both as if
  // a refresh issues this cycle and as if not, from registers only, and the pick selects last.
  logic  issued;
  debt_t debt_q;
  debt_t debt_d;
  debt_t debt_if_issued;
  debt_t debt_if_not;

  assign issued = sched_row_cmd.cmd == ROW_REFPB || sched_row_cmd.cmd == ROW_REFAB;

  always_comb begin
    debt_if_issued = tick ? debt_q : debt_q - debt_t'(1);
    debt_if_not = (tick && debt_q != DEBT_MAX) ? debt_q + debt_t'(1) : debt_q;
  end

  always_comb begin
    if (restart) begin
      debt_d = '0;
    end else if (issued) begin
      debt_d = debt_if_issued;
    end else begin
      debt_d = debt_if_not;
    end
  end

  // ROUND OF PER-BANK REFRESHES
  // A REFPB always names the current target, so the refreshed bank is the target mask.
  bank_mask_t done_q;
  bank_mask_t done_d;
  bank_mask_t done_if_issued;
  bank_mask_t target_mask_q;
  logic       refpb_issued;

  function automatic bank_mask_t round_left(input bank_mask_t done);
    return &done ? '0 : done;
  endfunction

  assign refpb_issued   = sched_row_cmd.cmd == ROW_REFPB;
  assign done_if_issued = round_left(done_q | target_mask_q);

  always_comb begin
    if (restart) begin
      done_d = '0;
    end else if (refpb_issued) begin
      done_d = done_if_issued;
    end else begin
      done_d = done_q;
    end
  end

  // TARGET BANK
  // Prefer banks of the round with no queued hits. An urgent target is held until it is
  // refreshed, so that the bank it disables can drain and close. The target is kept both as a
  // bank number and as a one-hot mask, decoded before the late select.
  logic       urgent_q;
  bank_t      target_q;
  bank_t      target_d;
  bank_mask_t target_mask_d;
  bank_mask_t mask_after;
  bank_mask_t mask_stay;
  bank_mask_t mask_fresh;

  function automatic bank_mask_t lowest_bank(input bank_mask_t mask);
    return mask & (~mask + bank_mask_t'(1));
  endfunction

  function automatic bank_mask_t choose_mask(input bank_mask_t done, input bank_mask_t hit);
    bank_mask_t quiet;
    quiet = ~done & ~hit;
    return (quiet != '0) ? lowest_bank(quiet) : lowest_bank(~done);
  endfunction

  function automatic bank_t mask_bank(input bank_mask_t mask);
    bank_t bank;
    bank = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (mask[b]) bank |= bank_t'(b);
    end
    return bank;
  endfunction

  assign mask_after = choose_mask(done_if_issued, policy_bank_hit);
  assign mask_stay  = choose_mask(done_q, policy_bank_hit);
  assign mask_fresh = choose_mask('0, policy_bank_hit);

  always_comb begin
    if (restart) begin
      target_mask_d = mask_fresh;
    end else if (issued) begin
      target_mask_d = mask_after;
    end else if (urgent_q) begin
      target_mask_d = target_mask_q;
    end else begin
      target_mask_d = mask_stay;
    end
  end

  assign target_d = mask_bank(target_mask_d);

  // REQUEST
  // Below the urgent level a due refresh waits while every bank left in the round holds queued
  // hits (in all-bank mode, while any request is queued).
  debt_t pullin_floor;
  debt_t urgent_level;

  assign pullin_floor = -debt_t'(cfg.ref_pullin_limit);
  assign urgent_level = (cfg.ref_postpone_limit > REF_DEBT_W'(2)) ?
      debt_t'(cfg.ref_postpone_limit) - debt_t'(1) : debt_t'(1);

  // Request valid and urgency for a given next debt and round
  function automatic logic [1:0] request(
      input debt_t debt, input bank_mask_t done, input bank_mask_t hit, input logic idle,
      input logic all_bank, input debt_t level, input debt_t floor);
    logic owed;
    logic urgent;
    logic postpone;
    logic pull_in;
    owed = debt > debt_t'(0);
    urgent = owed && debt >= level;
    postpone = all_bank ? !idle : (~done & ~hit) == '0;
    pull_in = idle && !owed && debt > floor;
    return {(owed && (urgent || !postpone)) || pull_in, urgent};
  endfunction

  logic       [1:0] request_if_issued;
  logic       [1:0] request_if_not;
  logic       [1:0] request_restart;
  logic             req_valid_d;
  logic             urgent_d;
  bank_mask_t       urgent_mask_d;

  assign request_if_issued = request(
      debt_if_issued,
      done_if_issued,
      policy_bank_hit,
      sched_idle,
      all_bank_q,
      urgent_level,
      pullin_floor
  );
  assign request_if_not = request(
      debt_if_not, done_q, policy_bank_hit, sched_idle, all_bank_q, urgent_level, pullin_floor
  );
  assign request_restart = request(
      '0, '0, policy_bank_hit, sched_idle, all_bank_q, urgent_level, pullin_floor
  );

  always_comb begin
    if (restart) begin
      {req_valid_d, urgent_d} = request_restart;
    end else if (issued) begin
      {req_valid_d, urgent_d} = request_if_issued;
    end else begin
      {req_valid_d, urgent_d} = request_if_not;
    end
    urgent_mask_d = '0;
    if (urgent_d) urgent_mask_d = all_bank_q ? '1 : target_mask_d;
  end

  // REGISTERS
  logic       req_valid_q;
  bank_mask_t urgent_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q       <= 1'b0;
      remaining_q   <= '0;
      debt_q        <= '0;
      done_q        <= '0;
      target_q      <= '0;
      target_mask_q <= bank_mask_t'(1);
      urgent_q      <= 1'b0;
      urgent_mask_q <= '0;
      req_valid_q   <= 1'b0;
    end else begin
      armed_q       <= armed_q || restart;
      remaining_q   <= remaining_d;
      debt_q        <= debt_d;
      done_q        <= done_d;
      target_q      <= target_d;
      target_mask_q <= target_mask_d;
      urgent_q      <= urgent_d;
      urgent_mask_q <= urgent_mask_d;
      req_valid_q   <= req_valid_d;
    end
  end

  // OUTPUTS
  // The stop input gates the registered request at once, so no refresh is picked after it rises.
  assign refresh_req.valid    = req_valid_q && running;
  assign refresh_req.all_bank = all_bank_q;
  assign refresh_req.bank     = target_q;
  assign refresh_due          = urgent_q && armed_q;
  assign refresh_urgent       = running ? urgent_mask_q : '0;

endmodule
