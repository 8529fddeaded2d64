// Directed and random cases of the scheduler with the bank timing engine, both pseudo-channels.
module tb_pc_timing;
  import sbm_pkg::*;
  import timing_check_pkg::*;

  localparam int DRAIN_LIMIT = 20000;

  logic clk;
  logic rst_n;
  logic restart;
  cfg_t cfg;
  logic pc0_refab_ready;
  logic pc1_refab_ready;

  int checks;
  int errors;
  string scenario;

  initial begin
    clk = 0;
    forever #5 clk = !clk;
  end

  pc_timing_agent #(
      .PC_ID(0)
  ) u_pc0 (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .restart         (restart),
      .peer_refab_ready(pc1_refab_ready),
      .pc_refab_ready  (pc0_refab_ready)
  );

  pc_timing_agent #(
      .PC_ID(1)
  ) u_pc1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .restart         (restart),
      .peer_refab_ready(pc0_refab_ready),
      .pc_refab_ready  (pc1_refab_ready)
  );

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR [%s] %s", scenario, what);
    end
  endfunction

  function automatic cfg_t default_cfg();
    cfg_t c;
    c = '0;
    c.timing = TIMING_DEFAULT;
    c.map = ADDR_MAP_DEFAULT;
    c.policy_mode = POLICY_ADAPTIVE;
    c.bypass_limit = BYPASS_LIMIT_DEFAULT;
    c.wq_high = WQ_HIGH_DEFAULT;
    c.wq_low = WQ_LOW_DEFAULT;
    c.min_read_batch = MIN_READ_BATCH_DEFAULT;
    c.max_write_batch = MAX_WRITE_BATCH_DEFAULT;
    for (int p = 0; p < NUM_PORTS; p++) c.port_weight[p] = 4'd1;
    c.qos_high = QOS_HIGH_DEFAULT;
    c.ref_postpone_limit = REF_POSTPONE_DEFAULT;
    c.ref_pullin_limit = REF_PULLIN_DEFAULT;
    c.pd_idle_cycles = PD_IDLE_DEFAULT;
    return c;
  endfunction

  // Reset with a new configuration; refresh runs only when asked for.
  task automatic begin_case(input string name, input cfg_t c, input bit refresh);
    scenario = name;
    rst_n = 0;
    restart = 0;
    cfg = c;
    repeat (3) @(posedge clk);
    #2 rst_n = 1;
    repeat (2) @(posedge clk);
    if (refresh) begin
      #2 restart = 1;
      @(posedge clk);
      #2 restart = 0;
    end
  endtask

  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while (!(u_pc0.drained() && u_pc1.drained()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(u_pc0.drained() && u_pc1.drained(), $sformatf(
          "requests left after %0d cycles: pc0 %0d/%0d reads %0d/%0d writes, pc1 %0d/%0d reads",
          limit,
          u_pc0.reads_out,
          u_pc0.reads_in,
          u_pc0.writes_out,
          u_pc0.writes_in,
          u_pc1.reads_out,
          u_pc1.reads_in
          ));
    repeat (20) @(posedge clk);
  endtask

  // First slot of the command's kind at or after CK ck
  function automatic longint slot_at(input int pc, input cmd_kind_e kind, input longint ck);
    longint offset;
    longint step;
    if (kind == CMD_RD || kind == CMD_WR) begin
      offset = longint'(pc);
      step   = 2;
    end else begin
      offset = 2 * longint'(pc);
      step   = 4;
    end
    return ck + ((offset - ck) % step + step) % step;
  endfunction

  // Every command after the first is placed in the first slot its bank allows.
  task automatic check_prompt(input int pc, input issued_t log[$]);
    for (int i = 1; i < log.size(); i++) begin
      longint want;
      if (log[i].earliest < 0) continue;
      want = slot_at(pc, log[i].kind, log[i].earliest);
      check(log[i].ck == want, $sformatf(
            "pc%0d %s bank %0d at CK %0d, first legal slot CK %0d",
            pc,
            cmd_name(
                log[i].kind
            ),
            log[i].bank,
            log[i].ck,
            want
            ));
    end
  endtask

  function automatic int count_kind(input issued_t log[$], input cmd_kind_e kind, input int bank);
    int n;
    n = 0;
    foreach (log[i]) if (log[i].kind == kind && (bank < 0 || log[i].bank == bank)) n++;
    return n;
  endfunction

  // CASES
  // One read to an idle bank: RD at the first column slot tRCD after the ACT.
  task automatic case_single_read();
    begin_case("single_read", default_cfg(), 0);
    u_pc0.measure = 1;
    u_pc1.measure = 1;
    u_pc0.push_read(5, 7, 1);
    u_pc1.push_read(5, 7, 1);
    wait_drained(500);
    check(count_kind(u_pc0.log, CMD_ACT, 5) == 1 && count_kind(u_pc0.log, CMD_RD, 5) == 1,
          "pc0 did not issue exactly one ACT and one RD");
    check_prompt(0, u_pc0.log);
    check_prompt(1, u_pc1.log);
    u_pc0.measure = 0;
    u_pc1.measure = 0;
  endtask

  // Two rows of one bank: the second ACT follows the close of the first row as soon as tRP allows.
  task automatic case_row_conflict();
    begin_case("row_conflict", default_cfg(), 0);
    u_pc0.measure = 1;
    u_pc1.measure = 1;
    u_pc0.push_read(3, 1, 0);
    u_pc0.push_read(3, 2, 0);
    u_pc1.push_read(3, 1, 0);
    u_pc1.push_read(3, 2, 0);
    wait_drained(1000);
    check(count_kind(u_pc0.log, CMD_ACT, 3) == 2, "pc0 did not open bank 3 twice");
    check_prompt(0, u_pc0.log);
    check_prompt(1, u_pc1.log);
    u_pc0.measure = 0;
    u_pc1.measure = 0;
  endtask

  // Eight banks at once: tRRD_S, tRRD_L and tFAW between the activates.
  task automatic case_activate_window();
    cfg_t c;
    c = default_cfg();
    c.timing.faw = 8'd40;
    begin_case("activate_window", c, 0);
    for (int i = 0; i < 8; i++) begin
      int bank;
      bank = (i % 4) * BANKS_PER_BG + i / 4;
      u_pc0.push_read(bank, 10 + i, 0);
      u_pc1.push_read(bank, 20 + i, 0);
    end
    wait_drained(2000);
    check(count_kind(u_pc0.log, CMD_ACT, -1) == 8, "pc0 did not issue eight activates");
  endtask

  // Writes then reads across bank groups: tWTR_S, tWTR_L and tRTW.
  task automatic case_turnaround();
    begin_case("turnaround", default_cfg(), 0);
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 24; i++) begin
        u_pc0.push_write(i % 8, 4, i % 32);
        u_pc1.push_write(i % 8, 4, i % 32);
      end
      for (int i = 0; i < 24; i++) begin
        u_pc0.push_read((i + 3) % 8, 4, i % 32);
        u_pc1.push_read((i + 3) % 8, 4, i % 32);
      end
      wait_drained(3000);
    end
    check(count_kind(u_pc0.log, CMD_WR, -1) == 96, "pc0 did not issue 96 writes");
  endtask

  // A run of hits on one bank with refresh due every 16 cycles: the bank must still be refreshed.
  task automatic case_refresh_mid_run();
    cfg_t c;
    int   cycles;
    int   expected;
    c = default_cfg();
    c.timing.refi = 16'd1024;
    begin_case("refresh_mid_run", c, 1);
    cycles = 0;
    while (cycles < 4000) begin
      if (u_pc0.pending.size() < 8) begin
        for (int i = 0; i < 4; i++) begin
          u_pc0.push_read(6, 9, (cycles + i) % 32);
          u_pc1.push_read(6, 9, (cycles + i) % 32);
        end
      end
      @(posedge clk);
      cycles++;
    end
    wait_drained(3000);
    // one REFPB is owed every 64 CK, minus what the postponement limit lets slip
    expected = (4 * cycles) / 64 - int'(c.ref_postpone_limit);
    for (int pc = 0; pc < 2; pc++) begin
      issued_t log[$];
      log = (pc == 0) ? u_pc0.log : u_pc1.log;
      check(count_kind(log, CMD_REFPB, -1) >= expected, $sformatf(
            "pc%0d issued %0d REFPB in %0d cycles, at least %0d expected",
            pc,
            count_kind(
                log, CMD_REFPB, -1
            ),
            cycles,
            expected
            ));
      check(count_kind(log, CMD_REFPB, 6) >= expected / 16 - 1, $sformatf(
            "pc%0d refreshed the busy bank %0d times", pc, count_kind(log, CMD_REFPB, 6)));
    end
  endtask

  // All-bank refresh: both pseudo-channels refresh in the same cycle.
  task automatic case_all_bank();
    cfg_t   c;
    longint refab0[$];
    longint refab1[$];
    c = default_cfg();
    c.timing.refi = 16'd1024;
    c.ref_all_bank = 1;
    begin_case("all_bank", c, 1);
    repeat (4000) begin
      if (u_pc0.pending.size() < 8) begin
        u_pc0.push_read($urandom_range(15), $urandom_range(3), $urandom_range(31));
        u_pc1.push_read($urandom_range(15), $urandom_range(3), $urandom_range(31));
      end
      @(posedge clk);
    end
    wait_drained(3000);
    foreach (u_pc0.log[i])
      if (u_pc0.log[i].kind == CMD_REFAB) refab0.push_back(u_pc0.log[i].ck / 4);
    foreach (u_pc1.log[i])
      if (u_pc1.log[i].kind == CMD_REFAB) refab1.push_back(u_pc1.log[i].ck / 4);
    // one REFAB is owed every 256 cycles
    check(refab0.size() >= 4000 / 256 - int'(c.ref_postpone_limit), $sformatf(
          "only %0d REFAB issued", refab0.size()));
    check(refab0 == refab1, $sformatf("REFAB cycles differ: pc0 %p, pc1 %p", refab0, refab1));
  endtask

  // Random traffic with locality under random timing sets
  task automatic case_random(input int index);
    cfg_t c;
    int   turnaround;
    c = default_cfg();
    if (index > 0) begin
      c.timing.rcd = T_W'($urandom_range(4, 30));
      c.timing.rp = T_W'($urandom_range(4, 30));
      c.timing.ras = T_W'($urandom_range(8, 50));
      c.timing.rrd_s = T_W'($urandom_range(1, 8));
      c.timing.rrd_l = T_W'($urandom_range(int'(c.timing.rrd_s), 12));
      c.timing.rc = T_W'($urandom_range(int'(c.timing.ras) + int'(c.timing.rp), 100));
      c.timing.faw = T_W'($urandom_range(4, 40));
      c.timing.ccd_s = T_W'($urandom_range(2, 3));
      c.timing.ccd_l = T_W'($urandom_range(int'(c.timing.ccd_s), 8));
      c.timing.wtr_s = T_W'($urandom_range(0, 8));
      c.timing.wtr_l = T_W'($urandom_range(0, 16));
      c.timing.rtp = T_W'($urandom_range(2, 12));
      c.timing.wr = T_W'($urandom_range(4, 30));
      c.timing.rl = T_W'($urandom_range(8, 30));
      c.timing.wl = T_W'($urandom_range(2, 10));
      turnaround = int'(c.timing.rl) + 2 - int'(c.timing.wl);
      c.timing.rtw = T_W'($urandom_range(turnaround, turnaround + 8));
      c.timing.rfcpb = TLONG_W'($urandom_range(40, 200));
      c.timing.rfcab = TLONG_W'($urandom_range(100, 400));
      c.timing.refi = TREFI_W'($urandom_range(1600, 6000));
      c.policy_mode = policy_mode_e'($urandom_range(2));
    end
    begin_case($sformatf("random_%0d", index), c, 1);
    for (int i = 0; i < 1000; i++) begin
      int bank;
      int row;
      int length;
      bank = $urandom_range(15);
      row = $urandom_range(7);
      length = ($urandom_range(3) == 0) ? $urandom_range(4, 12) : 1;
      for (int k = 0; k < length; k++) begin
        if ($urandom_range(3) == 0) u_pc0.push_write(bank, row, $urandom_range(31));
        else u_pc0.push_read(bank, row, $urandom_range(31));
        if ($urandom_range(3) == 0) u_pc1.push_write(bank, row, $urandom_range(31));
        else u_pc1.push_read(bank, row, $urandom_range(31));
      end
    end
    wait_drained(DRAIN_LIMIT);
  endtask

  // ROW-HAMMER CASES
  // Protection on at a small threshold and window, so that RFMs are owed in ordinary traffic. The
  // agents replay the ACTs through their own tracker and check every RFM and every blocked ACT.
  function automatic cfg_t rh_cfg(input int index);
    cfg_t c;
    int   turnaround;
    c = default_cfg();
    c.rh_enable = 1'b1;
    c.rh_threshold = RH_COUNT_W'($urandom_range(2, 6));
    c.rh_window = RH_WINDOW_W'($urandom_range(1, 3));
    c.timing.refi = TREFI_W'($urandom_range(1024, 2048));
    c.timing.rfm = TLONG_W'($urandom_range(20, 230));
    if (index > 0) begin
      c.timing.rcd = T_W'($urandom_range(4, 30));
      c.timing.rp = T_W'($urandom_range(4, 30));
      c.timing.ras = T_W'($urandom_range(8, 50));
      c.timing.rrd_s = T_W'($urandom_range(1, 8));
      c.timing.rrd_l = T_W'($urandom_range(int'(c.timing.rrd_s), 12));
      c.timing.rc = T_W'($urandom_range(int'(c.timing.ras) + int'(c.timing.rp), 100));
      c.timing.faw = T_W'($urandom_range(4, 40));
      c.timing.rtp = T_W'($urandom_range(2, 12));
      c.timing.wr = T_W'($urandom_range(4, 30));
      c.timing.rl = T_W'($urandom_range(8, 30));
      c.timing.wl = T_W'($urandom_range(2, 10));
      turnaround = int'(c.timing.rl) + 2 - int'(c.timing.wl);
      c.timing.rtw = T_W'($urandom_range(turnaround, turnaround + 8));
      c.timing.rfcpb = TLONG_W'($urandom_range(40, 200));
      c.timing.rfcab = TLONG_W'($urandom_range(100, 400));
      c.policy_mode = policy_mode_e'($urandom_range(2));
      c.ref_all_bank = $urandom_range(3) == 0;
    end
    return c;
  endfunction

  // Few rows per bank, so that rows reach T in a window, mixed with runs of hits
  task automatic case_rh_random(input int index);
    cfg_t c;
    c = rh_cfg(index);
    begin_case($sformatf("rh_random_%0d", index), c, 1);
    for (int i = 0; i < 800; i++) begin
      int bank;
      int row;
      int length;
      bank = $urandom_range(15);
      row = $urandom_range(3);
      length = ($urandom_range(3) == 0) ? $urandom_range(2, 6) : 1;
      for (int k = 0; k < length; k++) begin
        if ($urandom_range(3) == 0) u_pc0.push_write(bank, row, $urandom_range(31));
        else u_pc0.push_read(bank, row, $urandom_range(31));
        if ($urandom_range(3) == 0) u_pc1.push_write(bank, row ^ 1, $urandom_range(31));
        else u_pc1.push_read(bank, row ^ 1, $urandom_range(31));
      end
    end
    wait_drained(DRAIN_LIMIT);
    u_pc0.rh_settled();
    u_pc1.rh_settled();
    $display("%s: T %0d, window %0d x %0d CK, RFMs pc0 %0d pc1 %0d, mitigations %0d %0d", scenario,
             c.rh_threshold, c.rh_window, c.timing.refi, u_pc0.rfms, u_pc1.rfms,
             u_pc0.rh_mitigations, u_pc1.rh_mitigations);
    check(u_pc0.rfms > 0 && u_pc1.rfms > 0, $sformatf(
          "no RFM at T = %0d: pc0 %0d, pc1 %0d", c.rh_threshold, u_pc0.rfms, u_pc1.rfms));
  endtask

  // Two banks hammered with more rows than entries, in turn, past the overflow point
  task automatic case_rh_overflow();
    cfg_t c;
    c = default_cfg();
    c.rh_enable = 1'b1;
    c.rh_threshold = 14'd3;
    c.rh_window = 16'd32;
    c.timing.refi = 16'd1024;
    c.timing.rfm = 10'd40;
    begin_case("rh_overflow", c, 1);
    for (int i = 0; i < 3 * RH_ENTRIES; i++) begin
      u_pc0.push_read(2, i, 0);
      u_pc0.push_read(9, i, 0);
      u_pc1.push_read(4, i, 0);
      u_pc1.push_read(13, i, 0);
    end
    wait_drained(DRAIN_LIMIT);
    u_pc0.rh_settled();
    u_pc1.rh_settled();
    $display("%s: RFMs pc0 %0d pc1 %0d, overflows %0d %0d", scenario, u_pc0.rfms, u_pc1.rfms,
             u_pc0.rh_overflows, u_pc1.rh_overflows);
    check(u_pc0.rh_overflows >= 2 && u_pc1.rh_overflows >= 2, $sformatf(
          "overflows pc0 %0d, pc1 %0d, two or more expected each", u_pc0.rh_overflows,
          u_pc1.rh_overflows));
  endtask

  // Hammering at a threshold of three with tRRD_S and tRRD_L at one CK and per-bank refresh
  // running, so an RFM, a due REFPB and ACTs to other banks meet in adjacent cycles.
  task automatic case_row_hammer();
    cfg_t c;
    c = default_cfg();
    c.timing.rrd_s = T_W'(1);
    c.timing.rrd_l = T_W'(1);
    c.timing.faw = T_W'(4);
    c.timing.rfm = TLONG_W'($urandom_range(20, 300));
    c.timing.refi = TREFI_W'(1600);
    c.rh_enable = 1'b1;
    c.rh_threshold = RH_COUNT_W'(3);
    c.rh_window = '1;
    begin_case("row_hammer", c, 1);
    for (int i = 0; i < 600; i++) begin
      int bank;
      bank = (i % 4 == 3) ? $urandom_range(15) : i % 3;
      u_pc0.push_read(bank, $urandom_range(3), $urandom_range(31));
      u_pc1.push_read(bank + 4, $urandom_range(3), $urandom_range(31));
    end
    wait_drained(DRAIN_LIMIT);
    u_pc0.rh_settled();
    u_pc1.rh_settled();
    check(u_pc0.rfms > 0 && u_pc1.rfms > 0, "no RFM in the hammer case");
    $display("row_hammer: %0d RFMs and %0d REFPBs in pc0, %0d RFMs in pc1", u_pc0.rfms,
             count_kind(u_pc0.log, CMD_REFPB, -1), u_pc1.rfms);
  endtask

  // Mitigations beside per-bank refresh at a postponement limit of 2, with tRFM + tFAW + 16 CK
  // = 496 CK just inside two intervals of 256 CK. Every read goes to one of three adjacent rows in
  // a random bank, and T = 2 makes every second ACT to a row owe an RFM.
  task automatic case_rfm_refresh_debt();
    cfg_t c;
    int   sent;
    c = default_cfg();
    c.timing.refi = 16'd4096;
    c.timing.rfm = 10'd456;
    c.rh_enable = 1'b1;
    c.rh_threshold = 14'd2;
    c.rh_window = 16'd4;
    c.ref_postpone_limit = 5'd2;
    c.ref_pullin_limit = 5'd0;
    c.policy_mode = POLICY_CLOSED;
    begin_case("rfm_refresh_debt", c, 1);
    u_pc0.debt_check = 1;
    u_pc1.debt_check = 1;
    sent = 0;
    while (sent < 1200) begin
      if (u_pc0.pending.size() + u_pc0.reads_in - u_pc0.reads_out < 48) begin
        u_pc0.push_read($urandom_range(15), 100 + $urandom_range(2), $urandom_range(31));
        u_pc1.push_read($urandom_range(15), 100 + $urandom_range(2), $urandom_range(31));
        sent++;
      end
      @(posedge clk);
    end
    wait_drained(DRAIN_LIMIT);
    u_pc0.rh_settled();
    u_pc1.rh_settled();
    $display("%s: RFMs pc0 %0d pc1 %0d, REFPBs %0d %0d, largest debt %0d %0d", scenario,
             u_pc0.rfms, u_pc1.rfms, count_kind(u_pc0.log, CMD_REFPB, -1),
             count_kind(u_pc1.log, CMD_REFPB, -1), u_pc0.debt_max, u_pc1.debt_max);
    check(u_pc0.rfms > 0 && u_pc1.rfms > 0, "no RFM in the refresh debt case");
    u_pc0.debt_check = 0;
    u_pc1.debt_check = 0;
  endtask

  int seed;

  initial begin
    checks = 0;
    errors = 0;
    rst_n = 0;
    restart = 0;
    cfg = default_cfg();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    case_single_read();
    case_row_conflict();
    case_activate_window();
    case_turnaround();
    case_refresh_mid_run();
    case_all_bank();
    for (int i = 0; i < 3; i++) case_random(i);
    case_rh_overflow();
    for (int i = 0; i < 3; i++) case_rh_random(i);
    case_row_hammer();
    case_rfm_refresh_debt();

    checks += u_pc0.checks + u_pc1.checks;
    errors += u_pc0.errors + u_pc1.errors;
    $display("pc_timing: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "pc_timing failed");
    $finish;
  end

endmodule
