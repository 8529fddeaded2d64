// Unit testbench of the bank timing engine: both pseudo-channel phases, random and directed.
module tb_bank_timing;
  import sbm_pkg::*;
  import timing_check_pkg::*;

  localparam int RANDOM_RUNS = 16;
  localparam int RUN_CYCLES = 3000;
  localparam int QUIET_CYCLES = 300;

  logic clk;
  logic rst_n;
  logic run;
  cfg_t cfg;

  int   checks;
  int   errors;

  initial begin
    clk = 0;
    forever #5 clk = !clk;
  end

  bank_timing_agent #(
      .PC_ID(0)
  ) u_pc0 (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .run  (run)
  );

  bank_timing_agent #(
      .PC_ID(1)
  ) u_pc1 (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .run  (run)
  );

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %s", what);
    end
  endfunction

  // RULE MODEL SELF-TEST
  // Each rule is set up alone, then a command one CK early must be flagged with that rule and
  // the same command on time must pass.
  function automatic void probe(input timing_checker model, input cmd_kind_e kind, input int bank,
                                input longint ck, input string rule);
    string early;
    string on_time;
    early   = model.violations(kind, bank, ck - 1);
    on_time = model.violations(kind, bank, ck);
    check(find(early, rule), $sformatf(
          "rule model let %s at CK %0d pass, %s expected", cmd_name(kind), ck - 1, rule));
    check(on_time == "", $sformatf(
          "rule model flagged %s at CK %0d: %s", cmd_name(kind), ck, on_time));
  endfunction

  function automatic bit find(input string text, input string part);
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  task automatic self_test();
    timing_checker m;
    timing_t t;
    string why;
    longint c;
    t = TIMING_DEFAULT;
    c = 1000;

    // ACT then column: tRCD
    m = new(0, t);
    void'(m.issue(CMD_ACT, 5, 1, 0, c));
    probe(m, CMD_RD, 5, c + m.rcd, "tRCD");

    // ACT then PRE: tRAS, then ACT: tRP and tRC
    m = new(0, t);
    void'(m.issue(CMD_ACT, 5, 1, 0, c));
    probe(m, CMD_PRE, 5, c + m.ras, "tRAS");
    void'(m.issue(CMD_PRE, 5, 0, 0, c + m.ras));
    probe(m, CMD_ACT, 5, c + m.ras + m.rp, "tRP");
    m = new(0, t);
    m.rc = m.ras + m.rp + 10;
    void'(m.issue(CMD_ACT, 5, 1, 0, c));
    void'(m.issue(CMD_PRE, 5, 0, 0, c + m.ras));
    probe(m, CMD_ACT, 5, c + m.rc, "tRC");

    // activate spacing: tRRD_S, tRRD_L, tFAW, and REFPB as an activate
    m = new(0, t);
    void'(m.issue(CMD_ACT, 0, 1, 0, c));
    probe(m, CMD_ACT, 4, c + m.rrd_s, "tRRD_S");
    probe(m, CMD_ACT, 1, c + m.rrd_l, "tRRD_L");
    m = new(0, t);
    void'(m.issue(CMD_REFPB, 0, 0, 0, c));
    probe(m, CMD_ACT, 1, c + m.rrd_l, "tRRD_L");
    m = new(0, t);
    for (int i = 0; i < 4; i++) void'(m.issue(CMD_ACT, 4 * i, 1, 0, c + 4 * i));
    probe(m, CMD_ACT, 1, c + m.faw, "tFAW");

    // column spacing: tCCD_S, tCCD_L, tWTR_S, tWTR_L, tRTW
    m = new(0, t);
    void'(m.issue(CMD_ACT, 0, 1, 0, c));
    void'(m.issue(CMD_ACT, 1, 1, 0, c + m.rrd_l));
    void'(m.issue(CMD_ACT, 4, 1, 0, c + m.rrd_l + m.rrd_s));
    void'(m.issue(CMD_RD, 0, 0, 0, c + 100));
    probe(m, CMD_RD, 4, c + 100 + m.ccd_s, "tCCD_S");
    probe(m, CMD_RD, 1, c + 100 + m.ccd_l, "tCCD_L");
    probe(m, CMD_WR, 4, c + 100 + m.rtw, "tRTW");
    void'(m.issue(CMD_WR, 0, 0, 0, c + 200));
    probe(m, CMD_RD, 4, c + 200 + m.wl + 2 + m.wtr_s, "tWTR_S");
    probe(m, CMD_RD, 1, c + 200 + m.wl + 2 + m.wtr_l, "tWTR_L");

    // column then PRE: tRTP and tWR from the end of write data
    m = new(0, t);
    void'(m.issue(CMD_ACT, 2, 1, 0, c));
    void'(m.issue(CMD_RD, 2, 0, 0, c + 100));
    probe(m, CMD_PRE, 2, c + 100 + m.rtp, "tRTP");
    void'(m.issue(CMD_WR, 2, 0, 0, c + 200));
    probe(m, CMD_PRE, 2, c + 200 + m.wl + 2 + m.wr, "tWR");
    probe(m, CMD_PREA, 0, c + 200 + m.wl + 2 + m.wr, "tWR");

    // auto-precharge: the point P, then tRP, and tRAS when the column comes early
    m = new(0, t);
    void'(m.issue(CMD_ACT, 3, 1, 0, c));
    void'(m.issue(CMD_RD, 3, 0, 1, c + 100));
    probe(m, CMD_ACT, 3, c + 100 + m.rtp + m.rp, "tRP");
    m = new(0, t);
    void'(m.issue(CMD_ACT, 3, 1, 0, c));
    void'(m.issue(CMD_RD, 3, 0, 1, c + m.rcd));
    probe(m, CMD_ACT, 3, c + m.ras + m.rp, "tRP");
    m = new(0, t);
    void'(m.issue(CMD_ACT, 3, 1, 0, c));
    void'(m.issue(CMD_WR, 3, 0, 1, c + 100));
    probe(m, CMD_REFPB, 3, c + 100 + m.wl + 2 + m.wr + m.rp, "tRP");

    // refresh: tRFCpb, tRFCab, and REFAB with a bank precharging
    m = new(0, t);
    void'(m.issue(CMD_REFPB, 7, 0, 0, c));
    probe(m, CMD_ACT, 7, c + m.rfcpb, "tRFCpb");
    m = new(0, t);
    void'(m.issue(CMD_REFAB, 0, 0, 0, c));
    probe(m, CMD_ACT, 9, c + m.rfcab, "tRFCab");
    m = new(0, t);
    void'(m.issue(CMD_RFM, 7, 0, 0, c));
    probe(m, CMD_REFPB, 7, c + m.rfm, "tRFM");
    probe(m, CMD_ACT, 6, c + m.rrd_l, "tRRD_L");
    m = new(0, t);
    void'(m.issue(CMD_ACT, 7, 1, 0, c));
    void'(m.issue(CMD_PRE, 7, 0, 0, c + m.ras));
    probe(m, CMD_RFM, 7, c + m.rc, "tRC");
    m = new(0, t);
    void'(m.issue(CMD_ACT, 9, 1, 0, c));
    void'(m.issue(CMD_PRE, 9, 0, 0, c + m.ras));
    probe(m, CMD_REFAB, 0, c + m.ras + m.rp, "bank 9 not idle");

    // bank state: column to a closed bank, ACT to an open one
    m = new(0, t);
    check(find(m.violations(CMD_RD, 6, c), "bank not open"),
          "rule model let RD to a closed bank pass");
    void'(m.issue(CMD_ACT, 6, 1, 0, c));
    check(find(m.violations(CMD_ACT, 6, 5000), "bank open"),
          "rule model let ACT to an open bank pass");

    // data bus: a write landing on read data is flagged when issued
    m = new(0, t);
    m.rtw = 0;
    void'(m.issue(CMD_ACT, 0, 1, 0, c));
    void'(m.issue(CMD_ACT, 4, 1, 0, c + m.rrd_s));
    void'(m.issue(CMD_RD, 0, 0, 0, c + 100));
    why = m.issue(CMD_WR, 4, 0, 0, c + 100 + m.rl - m.wl);
    check(find(why, "data bus"), "rule model let write data land on read data");
    check(m.errors == 1, $sformatf("rule model counted %0d errors for one bad command", m.errors));
  endtask

  // TIMING SETS
  function automatic timing_t random_timing();
    timing_t t;
    int turnaround;
    t = TIMING_DEFAULT;
    t.rcd = T_W'($urandom_range(1, 30));
    t.rp = T_W'($urandom_range(1, 30));
    t.ras = T_W'($urandom_range(1, 60));
    t.rrd_s = T_W'($urandom_range(1, 10));
    t.rrd_l = T_W'($urandom_range(1, 12));
    // tRC and tRFCpb cover tRRD_L on the same bank, as they do in any real part
    t.rc = T_W'($urandom_range(int'(t.rrd_l), 90));
    t.faw = T_W'($urandom_range(1, 40));
    t.ccd_s = T_W'($urandom_range(2, 4));
    t.ccd_l = T_W'($urandom_range(int'(t.ccd_s), 8));
    t.wtr_s = T_W'($urandom_range(0, 12));
    t.wtr_l = T_W'($urandom_range(0, 16));
    t.rtp = T_W'($urandom_range(1, 16));
    t.wr = T_W'($urandom_range(0, 30));
    t.rl = T_W'($urandom_range(2, 30));
    t.wl = T_W'($urandom_range(2, 12));
    turnaround = int'(t.rl) + 2 - int'(t.wl);
    t.rtw = T_W'($urandom_range((turnaround > 0) ? turnaround : 0, int'(t.rl) + 10));
    t.rfcpb = TLONG_W'($urandom_range(int'(t.rrd_l), 120));
    t.rfcab = TLONG_W'($urandom_range(1, 200));
    t.rfm = TLONG_W'($urandom_range(int'(t.rrd_l), 300));
    return t;
  endfunction

  // Every value from its minimum up to a little over two cycles, where a command of the cycle
  // between search and readiness is closest to the next one.
  function automatic timing_t short_timing();
    timing_t t;
    int turnaround;
    t = TIMING_DEFAULT;
    t.rcd = T_W'($urandom_range(1, 10));
    t.rp = T_W'($urandom_range(1, 10));
    t.ras = T_W'($urandom_range(1, 10));
    t.rrd_s = T_W'($urandom_range(1, 10));
    t.rrd_l = T_W'($urandom_range(1, 10));
    t.rc = T_W'($urandom_range(int'(t.rrd_l), 12));
    t.faw = T_W'($urandom_range(1, 20));
    t.ccd_s = T_W'($urandom_range(2, 6));
    t.ccd_l = T_W'($urandom_range(int'(t.ccd_s), 10));
    t.wtr_s = T_W'($urandom_range(0, 8));
    t.wtr_l = T_W'($urandom_range(0, 8));
    t.rtp = T_W'($urandom_range(1, 10));
    t.wr = T_W'($urandom_range(0, 8));
    t.rl = T_W'($urandom_range(2, 10));
    t.wl = T_W'($urandom_range(2, 8));
    turnaround = int'(t.rl) + 2 - int'(t.wl);
    t.rtw = T_W'($urandom_range((turnaround > 0) ? turnaround : 0, 12));
    t.rfcpb = TLONG_W'($urandom_range(int'(t.rrd_l), 12));
    t.rfcab = TLONG_W'($urandom_range(1, 12));
    t.rfm = TLONG_W'($urandom_range(int'(t.rrd_l), 12));
    return t;
  endfunction

  // The smallest legal set, and one near the top of every range for the timer widths
  function automatic timing_t minimum_timing();
    timing_t t;
    t = TIMING_DEFAULT;
    t.rcd = 1;
    t.rp = 1;
    t.ras = 1;
    t.rc = 1;
    t.rrd_s = 1;
    t.rrd_l = 1;
    t.faw = 1;
    t.ccd_s = 2;
    t.ccd_l = 2;
    t.wtr_s = 0;
    t.wtr_l = 0;
    t.rtp = 1;
    t.wr = 0;
    t.rl = 2;
    t.wl = 2;
    t.rtw = 2;
    t.rfcpb = 1;
    t.rfcab = 1;
    t.rfm = 1;
    return t;
  endfunction

  function automatic timing_t long_timing();
    timing_t t;
    t = TIMING_DEFAULT;
    t.rcd = T_W'($urandom_range(200, 255));
    t.rp = T_W'($urandom_range(200, 255));
    t.ras = T_W'($urandom_range(200, 255));
    t.rrd_s = T_W'($urandom_range(100, 255));
    t.rrd_l = T_W'($urandom_range(100, 255));
    t.rc = T_W'($urandom_range(int'(t.rrd_l), 255));
    t.faw = T_W'($urandom_range(200, 255));
    t.ccd_s = T_W'($urandom_range(2, 255));
    t.ccd_l = T_W'($urandom_range(int'(t.ccd_s), 255));
    t.wtr_s = T_W'($urandom_range(200, 255));
    t.wtr_l = T_W'($urandom_range(200, 255));
    t.rtp = T_W'($urandom_range(200, 255));
    t.wr = T_W'($urandom_range(200, 255));
    t.rl = T_W'($urandom_range(50, 63));
    t.wl = T_W'($urandom_range(20, 31));
    t.rtw = T_W'($urandom_range(int'(t.rl) + 2 - int'(t.wl), 255));
    t.rfcpb = TLONG_W'($urandom_range(int'(t.rrd_l), 1023));
    t.rfcab = TLONG_W'($urandom_range(900, 1023));
    t.rfm = TLONG_W'($urandom_range(900, 1023));
    return t;
  endfunction

  task automatic do_run(input timing_t t, input int cycles);
    rst_n = 0;
    run = 0;
    cfg.timing = t;
    repeat (3) @(posedge clk);
    #2 rst_n = 1;
    run = 1;
    repeat (cycles) @(posedge clk);
    // quiet tail: every timer must expire in step with the rules
    #2 run = 0;
    repeat (QUIET_CYCLES) @(posedge clk);
  endtask

  int seed;
  timing_t timing;
  string correction_rules[] = '{
      "bank addressed",
      "tRRD_S",
      "tRRD_L",
      "tFAW",
      "tWR",
      "tRTP",
      "tCCD_S",
      "tCCD_L",
      "tWTR_S",
      "tWTR_L",
      "tRTW",
      "command before PREA",
      "command before REFAB"
  };

  initial begin
    checks = 0;
    errors = 0;
    rst_n = 0;
    run = 0;
    cfg = '0;
    cfg.timing = TIMING_DEFAULT;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    self_test();

    do_run(TIMING_DEFAULT, RUN_CYCLES);
    do_run(minimum_timing(), RUN_CYCLES);
    for (int r = 0; r < RANDOM_RUNS; r++) begin
      timing = (r % 2 == 0) ? random_timing() : short_timing();
      do_run(timing, RUN_CYCLES);
    end
    do_run(long_timing(), 2 * RUN_CYCLES);
    #2 rst_n = 0;
    @(posedge clk);

    // every command kind must have been tried
    for (int k = int'(CMD_ACT); k <= int'(CMD_RFM); k++) begin
      check(u_pc0.issued[cmd_kind_e'(k)] > 0 && u_pc1.issued[cmd_kind_e'(k)] > 0, $sformatf(
            "no %s issued", cmd_name(cmd_kind_e'(k))));
    end
    check(u_pc0.dual_columns > 0 && u_pc1.dual_columns > 0, "no cycle with two columns");
    check(u_pc0.auto_precharges > 0 && u_pc1.auto_precharges > 0, "no auto-precharge");
    check(u_pc0.forwards > 0 && u_pc1.forwards > 0, "no forwarded read");
    check(u_pc0.row_after_row > 0 && u_pc1.row_after_row > 0, "no row commands in adjacent cycles");
    check(u_pc0.column_after_column > 0 && u_pc1.column_after_column > 0,
          "no columns to one bank group in adjacent cycles");
    check(u_pc0.act_after_activate > 0 && u_pc1.act_after_activate > 0,
          "no activates in adjacent cycles");
    // Each rule of the correction must have stopped a command that the readiness allowed.
    foreach (correction_rules[i]) begin
      check(u_pc0.corrected.exists(correction_rules[i]) && u_pc1.corrected.exists(
            correction_rules[i]), $sformatf("correction for %s never needed", correction_rules[i]));
    end

    $display("commands pc0 ACT %0d PRE %0d PREA %0d REFPB %0d REFAB %0d RFM %0d RD %0d WR %0d",
             u_pc0.issued[CMD_ACT], u_pc0.issued[CMD_PRE], u_pc0.issued[CMD_PREA],
             u_pc0.issued[CMD_REFPB], u_pc0.issued[CMD_REFAB], u_pc0.issued[CMD_RFM],
             u_pc0.issued[CMD_RD], u_pc0.issued[CMD_WR]);
    foreach (u_pc0.corrected[rule]) $display("pc0 correction %s: %0d", rule, u_pc0.corrected[rule]);
    checks += u_pc0.checks + u_pc1.checks;
    errors += u_pc0.errors + u_pc1.errors;
    $display("bank_timing: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "bank_timing failed");
    $finish;
  end

endmodule
