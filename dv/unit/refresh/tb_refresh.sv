// Unit testbench of the refresh manager against a model of the refresh schedule.
module tb_refresh;
  import sbm_pkg::*;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  pwr_pc_ctrl_t pwr_pc_ctrl;
  row_cmd_t row_issue;  // issue register, picked in the previous cycle
  row_cmd_t row_search;  // picked this cycle
  bank_mask_t bank_hit;
  bank_mask_t bank_wanted;
  bank_mask_t bank_ahead;
  logic idle;
  bank_mask_t bank_refreshing;
  bank_mask_t owed;
  ref_req_t req;
  bank_mask_t urgent;
  logic due;
  logic limit;

  sbm_refresh u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .pwr_pc_ctrl    (pwr_pc_ctrl),
      .sched_row_issue(row_issue),
      .policy_bank_hit(bank_hit),
      .policy_bank_wanted(bank_wanted),
      .port_bank_ahead(bank_ahead),
      .sched_idle     (idle),
      .timing_refreshing(bank_refreshing),
      .rh_owed          (owed),
      .refresh_req    (req),
      .refresh_urgent (urgent),
      .refresh_due    (due),
      .refresh_limit  (limit)
  );

  initial begin
    clk = 0;
    forever #5 clk = !clk;
  end

  int checks;
  int errors;
  int reported;
  longint cycle;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (reported < 30) begin
        reported++;
        $display("[cycle %0d] ERROR %s", cycle, what);
      end
    end
  endtask

  // SCHEDULE MODEL
  // Debt at a cycle is the refreshes owed by the cycles since the last restart, one per interval
  // CK, minus the refreshes issued since then. It is counted while stopped too and saturates at
  // DEBT_MAX, which is reached only in long stops with nothing issued.
  localparam longint DEBT_MAX = 31;

  bit armed;
  longint running_cycles;
  longint issued;
  bit [NUM_BANKS-1:0] done;
  bit idle_before;
  bit [NUM_BANKS-1:0] hit_before;
  bit [NUM_BANKS-1:0] wanted_before;
  bit [NUM_BANKS-1:0] ahead_before;
  bit urgent_before;
  int bank_before;
  bit refreshed_before;
  bit restart_before;
  bit valid_before;
  bit [NUM_BANKS-1:0] busy_before;  // Refreshing, owing an RFM, or refreshed by the issue register
  int busy_left[NUM_BANKS];  // cycles of tRFCpb or tRFM still to run

  function automatic longint interval_ck();
    return cfg.ref_all_bank ? longint'(cfg.timing.refi) : longint'(cfg.timing.refi) / 16;
  endfunction

  function automatic longint model_debt();
    longint debt;
    debt = (4 * running_cycles) / interval_ck() - issued;
    return (debt > DEBT_MAX) ? DEBT_MAX : debt;
  endfunction

  // Urgent from POSTPONE_LIMIT - 1, but never below a debt of one
  function automatic bit model_urgent(input longint debt);
    longint level;
    level = longint'(cfg.ref_postpone_limit) - 1;
    if (level < 1) level = 1;
    return debt >= level;
  endfunction

  // A new target comes from the first class that holds a bank of the round. Among the banks that
  // are neither busy nor hold hits, those that no request wants come first, and of these the banks
  // ahead of no port. A busy bank is passed over before a bank with hits when the refresh is
  // urgent, and after it otherwise.
  function automatic bit [NUM_BANKS-1:0] target_class(input bit [NUM_BANKS-1:0] hit,
                                                      input bit [NUM_BANKS-1:0] wanted,
                                                      input bit [NUM_BANKS-1:0] ahead,
                                                      input bit [NUM_BANKS-1:0] busy,
                                                      input bit urgent_now);
    bit [NUM_BANKS-1:0] left;
    bit [NUM_BANKS-1:0] ready;
    bit [NUM_BANKS-1:0] quiet;
    bit [NUM_BANKS-1:0] order[6];
    left = ~done;
    ready = left & ~busy;
    quiet = left & ~hit;
    order[0] = ready & quiet & ~wanted & ~ahead;
    order[1] = ready & quiet & ~wanted;
    order[2] = ready & quiet;
    order[3] = urgent_now ? ready : quiet;
    order[4] = urgent_now ? quiet : ready;
    order[5] = left;
    foreach (order[k]) if (order[k] != '0) return order[k];
    return '0;
  endfunction

  // Cover counts
  int urgent_seen;
  int urgent_at_step;
  int pulled_in;
  int steered;
  int wanted_passed;
  int ahead_passed;
  int restarts;
  int refreshes;
  int held;
  int postponed;
  int masked;
  int resteered;
  int busy_passed;
  int busy_forced;
  int limit_cycles;
  int rfms;

  // STIMULUS SETTINGS OF A PHASE
  int issue_rate;  // percent per cycle while requested
  bit lazy;  // wait for urgency
  bit at_limit;  // lazy, and wait for the debt limit too
  int idle_rate;
  int hit_density;
  int wanted_density;
  int ahead_density;
  int stop_rate;
  int urgent_delay;  // cycles a lazy scheduler takes to serve an urgent refresh
  int urgent_wait;
  bit restart_enable;  // restarts in mid-run
  int rfm_rate;  // percent per cycle, RFM in a row slot with no refresh
  int rfm_cycles;  // tRFM in cycles
  int refpb_cycles;  // tRFCpb in cycles
  int owed_density;

  // One cycle: inputs, output checks against the model, the search, then the model update.
  // A refresh picked in one cycle is in the issue register of the next.
  task automatic step();
    longint debt;
    bit running;
    bit restart;
    bit want_valid;
    bit wait_for_quiet;
    bit resteer;
    bit refreshing;
    bit issue;
    bit [NUM_BANKS-1:0] busy_now;
    @(posedge clk);
    #1;
    cycle++;
    row_issue = row_search;
    row_search = '0;
    pwr_pc_ctrl = '0;

    // power control for this cycle
    // A short stop is released once refresh is urgent, as the power controller leaves
    // power-down then. A stop for good (self-refresh) ends with a restart instead.
    if (stop_rate > 0 && ($urandom_range(999) < stop_rate) &&
        (stop_rate >= 1000 || !model_urgent(model_debt())))
      pwr_pc_ctrl.refresh_stop = 1;
    restart = restart_enable && ($urandom_range(1999) == 0);
    pwr_pc_ctrl.refresh_restart = restart;
    #1;

    running = armed && !pwr_pc_ctrl.refresh_stop;
    debt = model_debt();

    // outputs
    // A due refresh below the urgent level waits while every bank left in the round has queued
    // hits, or in all-bank mode while requests are queued.
    wait_for_quiet = cfg.ref_all_bank ? !idle_before : ((~done & ~hit_before) == '0);
    want_valid = running && ((debt > 0 && (model_urgent(debt) || !wait_for_quiet)) ||
                             (idle_before && debt <= 0 && debt > -longint'(cfg.ref_pullin_limit)));
    if (running && debt > 0 && !model_urgent(debt) && wait_for_quiet) postponed++;
    // A request shown in the previous cycle, when no refresh issued, is withheld for a cycle if
    // its bank moves, because a refresh picked from it would no longer match the mask.
    resteer = valid_before && !refreshed_before && !cfg.ref_all_bank &&
        int'(req.bank) != bank_before;
    if (resteer && want_valid) resteered++;
    check(u_dut.debt_q == 6'(debt), $sformatf("debt %0d, model %0d", u_dut.debt_q, debt));
    check(req.valid == (want_valid && !resteer), $sformatf(
          "refresh_req.valid %0b, model %0b (debt %0d, bank moved %0b)", req.valid, want_valid,
          debt, resteer));
    check(req.bank_mask == bank_mask_t'(1) << req.bank, $sformatf(
          "refresh_req.bank_mask %h for bank %0d", req.bank_mask, req.bank));
    check(due == (armed && model_urgent(debt)), $sformatf("refresh_due %0b with debt %0d", due,
                                                           debt));
    check(req.all_bank == cfg.ref_all_bank, "refresh_req.all_bank differs from the mode");
    check(limit == (running && debt > 0 && debt >= longint'(cfg.ref_postpone_limit)), $sformatf(
          "refresh_limit %0b with debt %0d, limit %0d", limit, debt, cfg.ref_postpone_limit));
    if (limit) limit_cycles++;
    if (running && model_urgent(debt)) begin
      urgent_seen++;
      if (debt == longint'(cfg.ref_postpone_limit) - 1) urgent_at_step++;
      check(urgent == (cfg.ref_all_bank ? '1 : bank_mask_t'(1) << req.bank), $sformatf(
            "refresh_urgent %h with debt %0d, bank %0d", urgent, debt, req.bank));
    end else begin
      check(urgent == '0, $sformatf("refresh_urgent %h with debt %0d", urgent, debt));
    end
    if (running)
      check(debt <= longint'(cfg.ref_postpone_limit), $sformatf("debt %0d above the limit", debt));

    // steering among the banks not yet refreshed in the round
    if (!cfg.ref_all_bank && armed) begin
      bit [NUM_BANKS-1:0] allowed;
      check(!done[req.bank], $sformatf("bank %0d asked twice in one round", req.bank));
      if (urgent_before && !refreshed_before && !restart_before) begin
        held++;
        check(int'(req.bank) == bank_before, $sformatf(
              "urgent bank moved from %0d to %0d", bank_before, req.bank));
      end else begin
        allowed = target_class(hit_before, wanted_before, ahead_before, busy_before,
                               model_urgent(debt));
        check(allowed[req.bank], $sformatf(
              "target bank %0d, allowed %h (hits %h, wanted %h, ahead %h, busy %h, done %h, urgent %0b)",
              req.bank, allowed, hit_before, wanted_before, ahead_before, busy_before, done,
              model_urgent(debt)));
        if ((~done & hit_before) != '0 && (~done & hit_before) < (bank_mask_t'(1) << req.bank))
          steered++;
        if ((~done & ~hit_before & wanted_before) != '0 && !wanted_before[req.bank] &&
            (~done & ~hit_before & wanted_before) < (bank_mask_t'(1) << req.bank))
          wanted_passed++;
        if ((~done & ~busy_before & ~hit_before & ~wanted_before & ahead_before &
             ((bank_mask_t'(1) << req.bank) - bank_mask_t'(1))) != '0 && !ahead_before[req.bank])
          ahead_passed++;
        if ((~done & busy_before) != '0 && (~done & busy_before) < (bank_mask_t'(1) << req.bank))
          busy_passed++;
        if (model_urgent(debt) && busy_before[req.bank]) busy_forced++;
      end
    end

    // the scheduler side: a request is masked while its refresh is in the issue register
    refreshing = row_issue.cmd inside {ROW_REFPB, ROW_REFAB};
    if (refreshing && req.valid) begin
      masked++;
      if (row_issue.cmd == ROW_REFPB)
        check(req.bank == row_issue.bank, $sformatf(
              "request for bank %0d beside a refresh of bank %0d", req.bank, row_issue.bank));
    end
    issue = 0;
    if (req.valid && !(row_issue.cmd == ROW_REFAB ||
                       (row_issue.cmd == ROW_REFPB && row_issue.bank == req.bank))) begin
      if (lazy) begin
        bit waiting;
        waiting = at_limit ? limit : (urgent != '0);
        issue = waiting && (urgent_wait >= urgent_delay);
        urgent_wait = (waiting && !issue) ? urgent_wait + 1 : 0;
      end else begin
        issue = ($urandom_range(99) < issue_rate) || (urgent != '0);
      end
    end
    if (issue) begin
      row_search.cmd  = cfg.ref_all_bank ? ROW_REFAB : ROW_REFPB;
      row_search.bank = req.bank;
      refreshes++;
      if (debt <= 0) pulled_in++;
    end else if (!limit && owed != '0 && $urandom_range(99) < rfm_rate) begin
      // RFM to an owed bank that is not Refreshing, as the scheduler sends it
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (owed[b] && busy_left[b] == 0 && !(row_issue.cmd == ROW_RFM && row_issue.bank == b)) begin
          row_search.cmd  = ROW_RFM;
          row_search.bank = bank_t'(b);
          rfms++;
          break;
        end
      end
    end
    idle = $urandom_range(99) < idle_rate;
    if ($urandom_range(15) == 0) begin
      for (int b = 0; b < NUM_BANKS; b++) bank_hit[b] = $urandom_range(99) < hit_density;
      for (int b = 0; b < NUM_BANKS; b++) bank_wanted[b] = $urandom_range(99) < wanted_density;
    end
    if ($urandom_range(31) == 0) begin
      for (int b = 0; b < NUM_BANKS; b++) owed[b] = $urandom_range(99) < owed_density;
    end
    if ($urandom_range(7) == 0) begin
      for (int b = 0; b < NUM_BANKS; b++) bank_ahead[b] = $urandom_range(99) < ahead_density;
    end

    // Busy banks as the bank timing and the tracker report them in this cycle
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (busy_left[b] > 0) busy_left[b]--;
      bank_refreshing[b] = busy_left[b] > 0;
    end
    busy_now = bank_refreshing | owed;
    if (row_issue.cmd inside {ROW_REFPB, ROW_RFM}) begin
      busy_now[row_issue.bank] = 1;
      busy_left[row_issue.bank] = ((row_issue.cmd == ROW_RFM) ? rfm_cycles : refpb_cycles) + 1;
    end
    if (row_issue.cmd == ROW_RFM) owed[row_issue.bank] = 0;

    // model update at the end of the cycle
    urgent_before = model_urgent(debt);
    bank_before = int'(req.bank);
    valid_before = req.valid;
    refreshed_before = refreshing;
    restart_before = restart;
    if (restart) begin
      armed = 1;
      running_cycles = 0;
      issued = 0;
      done = '0;
      restarts++;
    end else begin
      if (armed) running_cycles++;
      if (refreshing) begin
        issued++;
        if (row_issue.cmd == ROW_REFPB) begin
          done[row_issue.bank] = 1;
          if (&done) done = '0;
        end
      end
    end
    idle_before = idle;
    hit_before  = bank_hit;
    wanted_before = bank_wanted;
    ahead_before = bank_ahead;
    busy_before = busy_now;
  endtask

  task automatic reset_dut();
    rst_n = 0;
    row_issue = '0;
    row_search = '0;
    pwr_pc_ctrl = '0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1;
    armed = 0;
    running_cycles = 0;
    issued = 0;
    done = '0;
    idle_before = 0;
    hit_before = '0;
    wanted_before = '0;
    ahead_before = '0;
    urgent_before = 0;
    restart_before = 0;
    refreshed_before = 0;
    valid_before = 0;
    bank_before = 0;
    busy_before = '0;
    bank_refreshing = '0;
    owed = '0;
    foreach (busy_left[b]) busy_left[b] = 0;
  endtask

  // Restart pulse as at the end of initialization
  task automatic start_refresh();
    @(posedge clk);
    #1;
    cycle++;
    pwr_pc_ctrl = '0;
    pwr_pc_ctrl.refresh_restart = 1;
    row_issue = row_search;
    row_search = '0;
    armed = 1;
    running_cycles = 0;
    issued = 0;
    done = '0;
    restart_before = 1;
    refreshed_before = row_issue.cmd inside {ROW_REFPB, ROW_REFAB};
    valid_before = req.valid;
    bank_before = int'(req.bank);
    idle_before = idle;
    hit_before = bank_hit;
    wanted_before = bank_wanted;
    ahead_before = bank_ahead;
    busy_before = bank_refreshing | owed;
  endtask

  task automatic phase(input int cycles);
    repeat (cycles) step();
  endtask

  int seed;

  initial begin
    checks = 0;
    errors = 0;
    reported = 0;
    cycle = 0;
    urgent_seen = 0;
    urgent_at_step = 0;
    pulled_in = 0;
    steered = 0;
    wanted_passed = 0;
    ahead_passed = 0;
    restarts = 0;
    refreshes = 0;
    held = 0;
    postponed = 0;
    masked = 0;
    resteered = 0;
    busy_passed = 0;
    busy_forced = 0;
    limit_cycles = 0;
    rfms = 0;
    cfg = '0;
    cfg.timing = TIMING_DEFAULT;
    cfg.ref_postpone_limit = REF_POSTPONE_DEFAULT;
    cfg.ref_pullin_limit = REF_PULLIN_DEFAULT;
    urgent_wait = 0;
    idle = 0;
    bank_hit = '0;
    bank_wanted = '0;
    bank_ahead = '0;
    wanted_density = 30;
    ahead_density = 20;
    rfm_rate = 0;
    rfm_cycles = 58;
    refpb_cycles = 58;
    owed_density = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Nothing is owed or asked for before the first restart.
    reset_dut();
    stop_rate = 0;
    issue_rate = 50;
    lazy = 0;
    at_limit = 0;
    idle_rate = 50;
    hit_density = 30;
    urgent_delay = 4;
    restart_enable = 0;
    phase(2000);
    check(refreshes == 0, "refresh issued before the first restart");
    restart_enable = 1;

    // Default settings, per-bank mode: prompt, lazy up to urgency, then idle for pull-in.
    start_refresh();
    phase(20000);
    lazy = 1;
    phase(20000);
    lazy = 0;
    idle_rate = 100;
    issue_rate = 100;
    phase(5000);

    // Stopped as in self-refresh: nothing is asked while the debt runs on, then a restart.
    stop_rate = 1000;
    idle_rate = 0;
    phase(3000);
    stop_rate = 0;
    start_refresh();
    phase(3000);

    // RFMs beside a lazy scheduler at a postponement limit of 2, so that the debt reaches the limit
    // and urgent targets are chosen while banks of the round are held by RFMs
    reset_dut();
    cfg.timing.refi = 16'd2048;
    cfg.ref_postpone_limit = 5'd2;
    cfg.ref_pullin_limit = 5'd0;
    lazy = 1;
    at_limit = 1;
    urgent_delay = 12;
    idle_rate = 0;
    hit_density = 40;
    rfm_rate = 30;
    rfm_cycles = 114;
    refpb_cycles = 58;
    owed_density = 50;
    restart_enable = 0;
    start_refresh();
    phase(20000);
    at_limit = 0;
    restart_enable = 1;

    // Random settings in both modes, with stops and restarts in between
    for (int r = 0; r < 16; r++) begin
      reset_dut();
      cfg.ref_all_bank = (r % 4) == 3;
      cfg.timing.refi = TREFI_W'($urandom_range(1024, 8000));
      cfg.ref_postpone_limit = REF_DEBT_W'($urandom_range(1, 16));
      cfg.ref_pullin_limit = REF_DEBT_W'($urandom_range(0, 16));
      issue_rate = $urandom_range(5, 100);
      lazy = $urandom_range(2) == 0;
      idle_rate = $urandom_range(0, 100);
      hit_density = $urandom_range(0, 100);
      wanted_density = $urandom_range(0, 100);
      ahead_density = $urandom_range(0, 100);
      stop_rate = ($urandom_range(3) == 0) ? 20 : 0;
      urgent_delay = $urandom_range(0, 3);
      rfm_rate = $urandom_range(0, 30);
      rfm_cycles = $urandom_range(1, 256);
      refpb_cycles = $urandom_range(1, 256);
      owed_density = $urandom_range(0, 60);
      start_refresh();
      phase(cfg.ref_all_bank ? 30000 : 8000);
    end

    check(urgent_at_step > 0, "urgency never seen one step before the limit");
    check(pulled_in > 0, "no refresh pulled in");
    check(steered > 0, "steering never passed a bank with hits");
    check(wanted_passed > 0, "steering never passed a wanted bank");
    check(ahead_passed > 0, "steering never passed a bank ahead of a port");
    check(held > 0, "urgent bank never held");
    check(postponed > 0, "no due refresh postponed");
    check(restarts > 0, "no restart in mid-run");
    check(masked > 0, "no request masked by an issued refresh");
    check(resteered > 0, "no request withheld after its bank moved");
    check(rfms > 0, "no RFM sent");
    check(busy_passed > 0, "no target chosen past a busy bank");
    check(limit_cycles > 0, "debt never at the limit");
    $display("refreshes %0d, pulled in %0d, urgent cycles %0d, steered %0d, restarts %0d, postponed %0d",
             refreshes, pulled_in, urgent_seen, steered, restarts, postponed);
    $display("masked %0d, withheld after a move %0d, passed a wanted bank %0d, passed an ahead bank %0d",
             masked, resteered, wanted_passed, ahead_passed);
    $display("RFMs %0d, targets past a busy bank %0d, busy urgent targets %0d, cycles at the limit %0d",
             rfms, busy_passed, busy_forced, limit_cycles);
    $display("refresh: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "refresh failed");
    $finish;
  end

endmodule
