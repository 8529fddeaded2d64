// Refresh manager: per-bank and all-bank schedules, debt, postponement and pull-in.
module sbm_refresh
  import sbm_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // refresh fields, stop and restart, command and bank only
    input  cfg_t         cfg,
    input  pwr_pc_ctrl_t pwr_pc_ctrl,
    input  row_cmd_t     sched_row_issue,     // issued this cycle
    /* verilator lint_on UNUSEDSIGNAL */
    input  bank_mask_t   policy_bank_hit,     // banks with queued hits
    input  bank_mask_t   policy_bank_wanted,  // banks with any queued request or pending beat
    input  bank_mask_t   port_bank_ahead,     // banks that read streams enter next
    input  logic         sched_idle,          // no queued request
    input  bank_mask_t   timing_refreshing,   // after REFPB or RFM
    input  bank_mask_t   rh_owed,             // mitigation owed, RFM to follow
    output ref_req_t     refresh_req,
    output bank_mask_t   refresh_urgent,      // policy-disabled, no new ACT
    output logic         refresh_due,
    output logic         refresh_limit        // debt at POSTPONE_LIMIT, no RFM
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
  // pseudo-channels off the search paths. The field only changes before init or in self-refresh,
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
  logic  issued;
  debt_t debt_q;
  debt_t debt_d;

  assign issued = sched_row_issue.cmd == ROW_REFPB || sched_row_issue.cmd == ROW_REFAB;

  always_comb begin
    if (restart) begin
      debt_d = '0;
    end else if (issued) begin
      debt_d = tick ? debt_q : debt_q - debt_t'(1);
    end else begin
      debt_d = (tick && debt_q != DEBT_MAX) ? debt_q + debt_t'(1) : debt_q;
    end
  end

  // ROUND OF PER-BANK REFRESHES
  // The refreshed bank is taken from the command, because the target may have moved on in the
  // cycle between the search and the issue.
  bank_mask_t done_q;
  bank_mask_t done_d;
  bank_mask_t issued_mask;
  bank_mask_t done_after;

  assign issued_mask = bank_mask_t'(1) << sched_row_issue.bank;
  assign done_after  = done_q | issued_mask;

  always_comb begin
    if (restart) begin
      done_d = '0;
    end else if (sched_row_issue.cmd == ROW_REFPB) begin
      done_d = &done_after ? '0 : done_after;
    end else begin
      done_d = done_q;
    end
  end

  // TARGET BANK
  // Prefer banks of the round that are not busy (Refreshing, owing an RFM or refreshed by the
  // issue register) and have no queued hits. Among them, those that no queued request or pending
  // beat wants come first, and of these the banks that no read stream enters next. An urgent
  // refresh passes over busy banks before banks with hits, because an RFM could hold its bank past
  // the limit. An urgent target is held until a refresh issues, so that the bank it disables can
  // drain and close.
  logic       urgent_q;
  logic       urgent_d;
  bank_t      target_q;
  bank_t      target_d;
  bank_mask_t target_mask_q;
  bank_mask_t target_mask_d;
  bank_mask_t busy_mask;

  assign busy_mask = timing_refreshing | rh_owed |
      ((sched_row_issue.cmd inside {ROW_REFPB, ROW_RFM}) ? issued_mask : '0);

  function automatic bank_mask_t lowest_bank(input bank_mask_t mask);
    return mask & (~mask + bank_mask_t'(1));
  endfunction

  function automatic bank_mask_t choose_mask(input bank_mask_t done, input bank_mask_t hit,
                                             input bank_mask_t wanted, input bank_mask_t ahead,
                                             input bank_mask_t busy, input logic urgent);
    bank_mask_t left;
    bank_mask_t ready;
    bank_mask_t quiet;
    bank_mask_t unwanted;
    bank_mask_t first;
    bank_mask_t second;
    left     = ~done;
    ready    = left & ~busy;
    quiet    = left & ~hit;
    unwanted = ready & quiet & ~wanted;
    first    = urgent ? ready : quiet;
    second   = urgent ? quiet : ready;
    if ((unwanted & ~ahead) != '0) return lowest_bank(unwanted & ~ahead);
    if (unwanted != '0) return lowest_bank(unwanted);
    if ((ready & quiet) != '0) return lowest_bank(ready & quiet);
    if (first != '0) return lowest_bank(first);
    if (second != '0) return lowest_bank(second);
    return lowest_bank(left);
  endfunction

  function automatic bank_t mask_bank(input bank_mask_t mask);
    bank_t bank;
    bank = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (mask[b]) bank |= bank_t'(b);
    end
    return bank;
  endfunction

  always_comb begin
    if (urgent_q && !issued && !restart) begin
      target_mask_d = target_mask_q;
    end else begin
      target_mask_d = choose_mask(done_d, policy_bank_hit, policy_bank_wanted, port_bank_ahead,
                                  busy_mask, urgent_d);
    end
  end

  assign target_d = mask_bank(target_mask_d);

  // REQUEST
  // Below the urgent level a due refresh waits while every bank left in the round holds queued
  // hits (in all-bank mode, while any request is queued).
  debt_t pullin_floor;
  debt_t urgent_level;
  logic  owed;
  logic  postpone;
  logic  pull_in;
  logic  due_d;
  logic  limit_d;

  assign pullin_floor = -debt_t'(cfg.ref_pullin_limit);
  assign urgent_level = (cfg.ref_postpone_limit > REF_DEBT_W'(2)) ?
      debt_t'(cfg.ref_postpone_limit) - debt_t'(1) : debt_t'(1);

  assign owed = debt_d > debt_t'(0);
  assign urgent_d = owed && debt_d >= urgent_level;
  assign postpone = all_bank_q ? !sched_idle : (~done_d & ~policy_bank_hit) == '0;
  assign pull_in = sched_idle && !owed && debt_d > pullin_floor;
  assign due_d = (owed && (urgent_d || !postpone)) || pull_in;

  // RFMs stop while the debt is at the limit. An RFM then could keep the next target Refreshing
  // past the following interval, when a late refresh leaves the debt at the urgent level.
  assign limit_d = owed && debt_d >= debt_t'(cfg.ref_postpone_limit);

  // A refresh picked this cycle issues in the next one, when the scheduler masks the request if
  // its bank matches. If the target moves now (also at a restart), that mask would miss, so the
  // request is withheld for a cycle. A request shown while a refresh issues was already masked.
  logic       req_valid_q;
  logic       req_valid_d;
  logic       resteer;
  bank_mask_t urgent_mask_d;

  assign resteer = refresh_req.valid && !all_bank_q && !issued && target_mask_d != target_mask_q;
  assign req_valid_d = due_d && !resteer;

  always_comb begin
    urgent_mask_d = '0;
    if (urgent_d) urgent_mask_d = all_bank_q ? '1 : target_mask_d;
  end

  // REGISTERS
  bank_mask_t urgent_mask_q;
  logic       limit_q;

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
      limit_q       <= 1'b0;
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
      limit_q       <= limit_d;
      req_valid_q   <= req_valid_d;
    end
  end

  // OUTPUTS
  // The stop input gates the registered request at once, so no refresh is picked after it rises.
  assign refresh_req.valid     = req_valid_q && running;
  assign refresh_req.all_bank  = all_bank_q;
  assign refresh_req.bank      = target_q;
  assign refresh_req.bank_mask = target_mask_q;
  assign refresh_due           = urgent_q && armed_q;
  assign refresh_urgent        = running ? urgent_mask_q : '0;
  assign refresh_limit         = running && limit_q;

endmodule
