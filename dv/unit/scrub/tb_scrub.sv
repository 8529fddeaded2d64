// Random testbench of the patrol scrub requester: pace, owed scrubs, hold until grant, pause and walk.
module tb_scrub;
  import sbm_pkg::*;

  localparam int unsigned CYCLES = 200000;
  localparam int unsigned RESET_CYCLE = 123457;
  localparam int unsigned SEGMENT = 5000;  // cycles between changes of the settings

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  cfg_t       cfg;
  logic       pwr_scrub_pause;
  scrub_req_t scrub_req;
  logic       arb_scrub_grant;
  logic       scrub_due;

  sbm_scrub u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .pwr_scrub_pause(pwr_scrub_pause),
      .scrub_req      (scrub_req),
      .arb_scrub_grant(arb_scrub_grant),
      .scrub_due      (scrub_due)
  );

  // CHECK BOOKKEEPING
  int unsigned checks = 0;
  int unsigned errors = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR t=%0t: %s", $time, what);
    end
  endfunction

  // MODEL
  // Scrub runs with ECC on, a nonzero interval and no pause. A scrub falls due once the engine has
  // run for an interval since the last one fell due (or since it was turned on), whatever is owed,
  // until OWED_MAX are owed. With that many owed the next falls due in the cycle one is granted.
  // A pause withdraws every owed scrub and holds the count, and turning scrub off withdraws them
  // and restarts the count. The walk moves on only at a grant.
  localparam int unsigned OWED_MAX = 16;

  int unsigned     model_owed;
  int unsigned     model_ticks;  // running cycles since the last scrub fell due
  longint unsigned model_blocks;  // grants since reset

  // Scenario counters, required to be nonzero at the end
  int unsigned     grants;
  int unsigned     owed_several;  // a scrub fell due with another still owed
  int unsigned     held;  // cycles with an interval used up and OWED_MAX owed
  int unsigned     withdrawn;  // owed scrubs dropped by a pause or by turning scrub off
  int unsigned     back_to_back;  // grants in consecutive cycles
  int unsigned     changed_while_owed;
  int unsigned     row_steps;
  bit              granted_last;

  function automatic scrub_req_t expected_request();
    scrub_req_t request;
    longint unsigned n;
    n = model_blocks;
    request.valid = model_owed != 0;
    request.col = col_t'(n % 32);
    request.bank = bank_t'((n / 32) % 16);
    request.row = row_t'((n / 512) % 32768);
    return request;
  endfunction

  function automatic void model_step();
    bit enabled;
    bit running;
    bit granted;
    int unsigned interval;
    interval = int'(cfg.scrub_interval);
    enabled  = cfg.ecc_enable && interval != 0;
    running  = enabled && !pwr_scrub_pause;
    granted  = model_owed != 0 && arb_scrub_grant;
    if (granted) begin
      grants++;
      if (granted_last) back_to_back++;
      if (model_blocks % 512 == 511) row_steps++;
      model_blocks++;
      model_owed--;
    end
    granted_last = granted;
    if (!enabled) begin
      withdrawn += model_owed;
      model_owed  = 0;
      model_ticks = 0;
    end else if (!running) begin
      withdrawn += model_owed;
      model_owed = 0;
    end else begin
      model_ticks++;
      if (model_ticks >= interval && model_owed < OWED_MAX) begin
        if (model_owed != 0) owed_several++;
        model_owed++;
        model_ticks = 0;
      end else if (model_ticks >= interval) begin
        held++;
      end
    end
  endfunction

  // SETTINGS OF THE CURRENT SEGMENT
  int unsigned grant_pct;
  int unsigned pause_pct;
  int unsigned stall_cycles;  // grants withheld for this long now and then

  function automatic void new_segment();
    case ($urandom_range(
        0, 5
    ))
      0: cfg.scrub_interval = SCRUB_INTERVAL_W'(1);
      1: cfg.scrub_interval = SCRUB_INTERVAL_W'($urandom_range(2, 8));
      2: cfg.scrub_interval = SCRUB_INTERVAL_W'($urandom_range(9, 300));
      3: cfg.scrub_interval = '0;
      default: cfg.scrub_interval = SCRUB_INTERVAL_W'($urandom_range(1, 40));
    endcase
    cfg.ecc_enable = $urandom_range(0, 7) != 0;
    grant_pct = ($urandom_range(0, 2) == 0) ? 100 : $urandom_range(5, 100);
    pause_pct = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(1, 3);
  endfunction

  // CYCLE CHECK
  // Called with the inputs of the cycle set, before its rising edge
  task automatic compare_and_step();
    scrub_req_t due;
    #1;
    due = expected_request();
    check(scrub_req == due, $sformatf(
          "request %p, expected %p (block %0d)", scrub_req, due, model_blocks));
    check(scrub_due == due.valid, $sformatf("scrub_due %0b with request %0b", scrub_due, due.valid
          ));
    model_step();
    @(negedge clk);
  endtask

  // PACE ROUNDS
  // Each round starts from reset, turns the scrub on at one interval and withholds grants in runs
  // short enough that every scrub is granted within OWED_MAX intervals of falling due. The grants
  // over the round must then be within OWED_MAX of the scrubs that fell due, floor(T / interval)
  // for T cycles, and never above it. The wait of each scrub is timed from the model's fall cycles.
  task automatic pace_rounds();
    int unsigned intervals[4] = '{3, 10, 37, 50};
    foreach (intervals[round]) begin
      int unsigned interval;
      int unsigned round_cycles;
      int unsigned stall_left;
      int unsigned free_left;  // grants are not withheld again before the owed scrubs are taken
      int unsigned longest_stall;
      int unsigned round_grants;
      int unsigned fall_count;
      int unsigned longest_wait;
      int unsigned falls[$];  // cycles in which the owed scrubs fell due
      interval = intervals[round];
      round_cycles = 200 * interval + $urandom_range(0, interval - 1);
      longest_stall = (OWED_MAX - 1) * interval - OWED_MAX;

      rst_n = 1'b0;
      arb_scrub_grant = 1'b0;
      pwr_scrub_pause = 1'b0;
      cfg.ecc_enable = 1'b1;
      cfg.scrub_interval = '0;
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      model_owed = 0;
      model_ticks = 0;
      model_blocks = 0;
      granted_last = 1'b0;

      cfg.scrub_interval = SCRUB_INTERVAL_W'(interval);
      stall_left = 0;
      free_left = 0;
      round_grants = 0;
      longest_wait = 0;
      for (int unsigned cycle = 0; cycle < round_cycles; cycle++) begin
        int unsigned owed_before;
        if (stall_left != 0) begin
          stall_left--;
          if (stall_left == 0) free_left = 2 * OWED_MAX;
        end else if (free_left != 0) begin
          free_left--;
        end else if ($urandom_range(0, 3 * interval) == 0) begin
          stall_left = $urandom_range(1, longest_stall);
        end
        arb_scrub_grant = scrub_req.valid && stall_left == 0;
        if (model_owed != 0 && arb_scrub_grant) begin
          longest_wait = max_int(longest_wait, int'(cycle - falls.pop_front()));
          round_grants++;
        end
        owed_before = model_owed - int'(model_owed != 0 && arb_scrub_grant);
        compare_and_step();
        if (model_owed > owed_before) falls.push_back(cycle);
      end
      foreach (falls[k]) longest_wait = max_int(longest_wait, int'(round_cycles - falls[k]));

      fall_count = round_cycles / interval;
      check(longest_wait < OWED_MAX * interval, $sformatf(
            "interval %0d: a scrub waited %0d cycles, so the round does not meet its condition",
            interval,
            longest_wait
            ));
      check(round_grants <= fall_count && round_grants + OWED_MAX >= fall_count, $sformatf(
            "interval %0d: %0d grants in %0d cycles, expected %0d to %0d",
            interval,
            round_grants,
            round_cycles,
            fall_count - OWED_MAX,
            fall_count
            ));
      $display("scrub: interval %0d, %0d grants in %0d cycles, longest wait %0d", interval,
               round_grants, round_cycles, longest_wait);
    end
  endtask

  function automatic int unsigned max_int(input int unsigned a, input int unsigned b);
    return a > b ? a : b;
  endfunction

  // SEQUENCE
  initial begin
    int unsigned seed;
    int unsigned pause_left;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    pwr_scrub_pause = 1'b0;
    arb_scrub_grant = 1'b0;
    model_owed = 0;
    model_ticks = 0;
    model_blocks = 0;
    grants = 0;
    owed_several = 0;
    held = 0;
    withdrawn = 0;
    back_to_back = 0;
    changed_while_owed = 0;
    row_steps = 0;
    granted_last = 1'b0;
    stall_cycles = 0;
    pause_left = 0;
    new_segment();
    // the first segment runs at full rate, so the walk crosses rows early
    cfg.scrub_interval = SCRUB_INTERVAL_W'(1);
    cfg.ecc_enable = 1'b1;
    grant_pct = 100;
    pause_pct = 0;
    $display("scrub: seed %0d", seed);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % SEGMENT == 0 && cycle != 0) begin
        if (model_owed != 0 && cfg.ecc_enable && cfg.scrub_interval != '0) changed_while_owed++;
        new_segment();
      end

      // reset in mid-walk: the walk starts again at block 0
      if (cycle == RESET_CYCLE) begin
        rst_n = 1'b0;
        arb_scrub_grant = 1'b0;
        repeat (2) @(negedge clk);
        model_owed = 0;
        model_ticks = 0;
        model_blocks = 0;
        granted_last = 1'b0;
        rst_n = 1'b1;
      end

      // self-refresh requests come in runs of cycles
      if (pause_left != 0) begin
        pause_left--;
      end else if ($urandom_range(0, 999) < pause_pct) begin
        pause_left = $urandom_range(1, 200);
      end
      pwr_scrub_pause = pause_left != 0;

      if (stall_cycles != 0) stall_cycles--;
      else if ($urandom_range(0, 499) == 0) stall_cycles = $urandom_range(1, 400);
      arb_scrub_grant = scrub_req.valid && stall_cycles == 0 && $urandom_range(0, 99) < grant_pct;

      compare_and_step();
    end

    check(grants > 10000 && row_steps > 10, $sformatf(
          "only %0d grants, %0d row steps", grants, row_steps));
    check(
        owed_several > 100 && held > 100 && withdrawn > 20 && back_to_back > 100 &&
          changed_while_owed > 2,
        $sformatf(
        "%0d falls with scrubs owed, %0d held cycles, %0d withdrawn, %0d back-to-back grants, %0d %s",
        owed_several,
        held,
        withdrawn,
        back_to_back,
        changed_while_owed,
        "settings changed with scrubs owed"
        ));
    $display("scrub: %0d grants, %0d row steps, %0d falls with scrubs owed, %0d held cycles",
             grants, row_steps, owed_several, held);
    $display("scrub: %0d withdrawn, %0d back-to-back grants", withdrawn, back_to_back);

    pace_rounds();
    $display("scrub: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "scrub: FAILED");
    $finish;
  end

endmodule
