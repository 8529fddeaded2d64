// Random testbench of the patrol scrub requester: interval, hold until grant, pause and walk.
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
  // Scrub runs with ECC on, a nonzero interval and no pause. A request is owed once the engine has
  // run for an interval since the last one was raised (or since it was turned on). It is raised
  // when owed and none is waiting, or in the cycle after a waiting one is granted, and it waits
  // until granted. A pause withdraws a waiting request and holds the count, and turning scrub
  // off withdraws it and restarts the count. The walk moves on only at a grant.
  bit              model_pending;
  int unsigned     model_ticks;  // running cycles since the last raise
  longint unsigned model_blocks;  // grants since reset

  // Scenario counters, required to be nonzero at the end
  int unsigned     grants;
  int unsigned     waits_past_interval;  // a request still waiting when the next fell due
  int unsigned     withdrawn;
  int unsigned     back_to_back;  // raised in the cycle after a grant
  int unsigned     row_steps;

  function automatic scrub_req_t expected_request();
    scrub_req_t request;
    longint unsigned n;
    n = model_blocks;
    request.valid = model_pending;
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
    granted  = model_pending && arb_scrub_grant;
    if (granted) begin
      grants++;
      if (model_blocks % 512 == 511) row_steps++;
      model_blocks++;
    end
    if (!enabled) begin
      if (model_pending && !granted) withdrawn++;
      model_pending = 1'b0;
      model_ticks   = 0;
    end else if (!running) begin
      if (model_pending && !granted) withdrawn++;
      model_pending = 1'b0;
    end else begin
      model_ticks++;
      if (model_ticks >= interval && model_pending && !granted) waits_past_interval++;
      if (model_ticks >= interval && (!model_pending || granted)) begin
        if (granted) back_to_back++;
        model_pending = 1'b1;
        model_ticks   = 0;
      end else if (granted) begin
        model_pending = 1'b0;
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

  // SEQUENCE
  initial begin
    int unsigned seed;
    int unsigned pause_left;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    pwr_scrub_pause = 1'b0;
    arb_scrub_grant = 1'b0;
    model_pending = 1'b0;
    model_ticks = 0;
    model_blocks = 0;
    grants = 0;
    waits_past_interval = 0;
    withdrawn = 0;
    back_to_back = 0;
    row_steps = 0;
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
      scrub_req_t due;
      if (cycle % SEGMENT == 0 && cycle != 0) new_segment();

      // reset in mid-walk: the walk starts again at block 0
      if (cycle == RESET_CYCLE) begin
        rst_n = 1'b0;
        arb_scrub_grant = 1'b0;
        repeat (2) @(negedge clk);
        model_pending = 1'b0;
        model_ticks = 0;
        model_blocks = 0;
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

      #1;
      due = expected_request();
      check(scrub_req == due, $sformatf(
            "request %p, expected %p (block %0d)", scrub_req, due, model_blocks));
      check(scrub_due == due.valid, $sformatf("scrub_due %0b with request %0b", scrub_due, due.valid
            ));
      model_step();
      @(negedge clk);
    end

    check(grants > 10000 && row_steps > 10, $sformatf(
          "only %0d grants, %0d row steps", grants, row_steps));
    check(waits_past_interval > 100 && withdrawn > 10 && back_to_back > 100, $sformatf(
          "late grants %0d, withdrawn requests %0d, back-to-back raises %0d",
          waits_past_interval,
          withdrawn,
          back_to_back
          ));
    $display("scrub: %0d grants, %0d row steps, %0d late, %0d withdrawn, %0d back to back", grants,
             row_steps, waits_past_interval, withdrawn, back_to_back);
    $display("scrub: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "scrub: FAILED");
    $finish;
  end

endmodule
