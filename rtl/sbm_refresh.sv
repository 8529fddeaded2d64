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

  function automatic bank_t first_bank(input bank_mask_t mask);
    first_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (mask[b]) first_bank = bank_t'(b);
    end
  endfunction

  // Nothing runs between reset and the first restart, because the DRAM is not initialized yet.
  // The stop input only blocks issue: in power-down the debt keeps counting so that urgency can
  // wake the channel, and after self-refresh the restart clears whatever was counted.
  logic armed_q;
  logic running;
  logic restart;
  assign running = armed_q && !pwr_pc_ctrl.refresh_stop;
  assign restart = pwr_pc_ctrl.refresh_restart;

  // INTERVAL
  // One refresh is owed every interval CK. The remainder carries over, so the average rate is
  // exact for any tREFI.
  logic [TREFI_W-1:0] interval;
  logic [TREFI_W-1:0] remaining_q;
  logic [TREFI_W-1:0] remaining_d;
  logic tick;

  assign interval = cfg.ref_all_bank ? cfg.timing.refi : (cfg.timing.refi >> 4);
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
  logic  issued;
  debt_t debt_q;
  debt_t debt_d;

  assign issued = sched_row_cmd.cmd == ROW_REFPB || sched_row_cmd.cmd == ROW_REFAB;

  always_comb begin
    debt_d = debt_q;
    if (restart) begin
      debt_d = '0;
    end else begin
      case ({
        tick, issued
      })
        2'b10:   debt_d = (debt_q == DEBT_MAX) ? debt_q : debt_q + debt_t'(1);
        2'b01:   debt_d = debt_q - debt_t'(1);
        default: debt_d = debt_q;
      endcase
    end
  end

  // ROUND OF PER-BANK REFRESHES
  bank_mask_t refreshed;
  bank_mask_t done_q;
  bank_mask_t done_d;

  function automatic bank_mask_t round_left(input bank_mask_t done);
    return &done ? '0 : done;
  endfunction

  assign refreshed = (sched_row_cmd.cmd == ROW_REFPB) ? bank_mask_t'(1) << sched_row_cmd.bank : '0;
  assign done_d    = restart ? '0 : round_left(done_q | refreshed);

  // TARGET BANK
  // Prefer banks of the round with no queued hits. An urgent target is held until it is
  // refreshed, so that the bank it disables can drain and close. The next target is chosen
  // both as if the current one were refreshed this cycle and as if not, because the refresh
  // pick arrives late. A REFPB always names the current target.
  logic  urgent_q;
  bank_t target_q;
  bank_t target_d;
  bank_t target_after;
  bank_t target_stay;
  bank_t target_fresh;

  function automatic bank_t choose_bank(input bank_mask_t done, input bank_mask_t hit);
    bank_mask_t quiet;
    quiet = ~done & ~hit;
    return (quiet != '0) ? first_bank(quiet) : first_bank(~done);
  endfunction

  assign target_after = choose_bank(
      round_left(done_q | (bank_mask_t'(1) << target_q)), policy_bank_hit
  );
  assign target_stay = choose_bank(done_q, policy_bank_hit);
  assign target_fresh = choose_bank('0, policy_bank_hit);

  always_comb begin
    if (restart) begin
      target_d = target_fresh;
    end else if (issued) begin
      target_d = target_after;
    end else if (urgent_q) begin
      target_d = target_q;
    end else begin
      target_d = target_stay;
    end
  end

  // REQUEST
  // Below the urgent level a due refresh waits while every bank left in the round holds queued
  // hits (in all-bank mode, while any request is queued).
  debt_t pullin_floor;
  debt_t urgent_level;
  logic  pull_in;
  logic  owed;
  logic  urgent_d;
  logic  quiet_left;
  logic  postpone;

  assign pullin_floor = -debt_t'(cfg.ref_pullin_limit);
  assign urgent_level = (cfg.ref_postpone_limit > REF_DEBT_W'(2)) ?
      debt_t'(cfg.ref_postpone_limit) - debt_t'(1) : debt_t'(1);
  assign owed         = debt_d > debt_t'(0);
  assign pull_in      = sched_idle && !owed && debt_d > pullin_floor;
  assign urgent_d     = owed && debt_d >= urgent_level;
  assign quiet_left   = (~done_d & ~policy_bank_hit) != '0;
  assign postpone     = cfg.ref_all_bank ? !sched_idle : !quiet_left;

  logic req_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q     <= 1'b0;
      remaining_q <= '0;
      debt_q      <= '0;
      done_q      <= '0;
      target_q    <= '0;
      urgent_q    <= 1'b0;
      req_valid_q <= 1'b0;
    end else begin
      armed_q     <= armed_q || restart;
      remaining_q <= remaining_d;
      debt_q      <= debt_d;
      done_q      <= done_d;
      target_q    <= target_d;
      urgent_q    <= urgent_d;
      req_valid_q <= (owed && (urgent_d || !postpone)) || pull_in;
    end
  end

  // The stop input gates the registered request at once, so no refresh is picked after it rises.
  assign refresh_req.valid    = req_valid_q && running;
  assign refresh_req.all_bank = cfg.ref_all_bank;
  assign refresh_req.bank     = target_q;
  assign refresh_due          = urgent_q && armed_q;

  always_comb begin
    refresh_urgent = '0;
    if (urgent_q && running) begin
      refresh_urgent = cfg.ref_all_bank ? '1 : bank_mask_t'(1) << target_q;
    end
  end

endmodule
