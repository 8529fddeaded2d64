// Random command picks gated by one timing engine's readiness, checked against the rule model.
module bank_timing_agent
  import sbm_pkg::*;
  import timing_check_pkg::*;
#(
    parameter int unsigned PC_ID = 0
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input logic run
);

  row_cmd_t row_cmd;
  col_cmd_t [COL_SLOTS-1:0] col_cmd;
  bank_ready_t [NUM_BANKS-1:0] ready;
  logic prea_ok;
  logic refab_ok;
  logic all_closed;

  sbm_bank_timing #(
      .PC_ID(PC_ID)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .sched_row_cmd    (row_cmd),
      .sched_col_cmd    (col_cmd),
      .timing_bank_ready(ready),
      .timing_prea_ok   (prea_ok),
      .timing_refab_ok  (refab_ok),
      .timing_all_closed(all_closed)
  );

  timing_checker model;
  int checks;
  int errors;
  int reported;
  longint cycle;

  // Pick weights of the current run, in percent
  int row_rate;
  int col_rate;
  int ap_rate;
  int switch_rate;
  int refresh_rate;
  bit write_dir;

  // Cover counts, so a run that never reaches a case is seen
  int issued[cmd_kind_e];
  bit picked_before;
  int dual_columns;
  int auto_precharges;

  task automatic fail(input string what);
    errors++;
    if (reported < 20) begin
      reported++;
      $display("[pc%0d cycle %0d] ERROR %s", PC_ID, cycle, what);
    end
  endtask

  // bank and slot are -1 where they do not apply
  function automatic void expect_bit(input bit got, input bit want, input string what,
                                     input int bank, input int slot);
    checks++;
    if (got !== want) begin
      errors++;
      if (reported < 20) begin
        reported++;
        $display("[pc%0d cycle %0d] ERROR bank %0d %s slot %0d: ready=%0b, rules say %0b (%s)",
                 PC_ID, cycle, bank, what, slot, got, want, want ? "late" : "early");
      end
    end
  endfunction

  function automatic int pick_from(input bit [NUM_BANKS-1:0] mask);
    int candidates[$];
    for (int b = 0; b < NUM_BANKS; b++) if (mask[b]) candidates.push_back(b);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // READINESS AGAINST THE RULES
  task automatic compare_readiness();
    longint base;
    longint row_ck;
    base   = 4 * cycle;
    row_ck = base + 2 * longint'(PC_ID);
    for (int b = 0; b < NUM_BANKS; b++) begin
      expect_bit(ready[b].open, model.open[b], "open", b, -1);
      if (model.open[b]) begin
        checks++;
        if (ready[b].row != row_t'(model.row[b]))
          fail($sformatf("bank %0d row %0h, expected %0h", b, ready[b].row, model.row[b]));
      end
      expect_bit(ready[b].act_ok, model.legal(CMD_ACT, b, row_ck), "act_ok", b, -1);
      expect_bit(ready[b].pre_ok, model.legal(CMD_PRE, b, row_ck), "pre_ok", b, -1);
      expect_bit(ready[b].ref_ok, model.legal(CMD_REFPB, b, row_ck), "ref_ok", b, -1);
      for (int s = 0; s < COL_SLOTS; s++) begin
        longint col_ck;
        col_ck = base + longint'(2 * s) + longint'(PC_ID);
        expect_bit(ready[b].rd_ok[s], model.legal(CMD_RD, b, col_ck), "rd_ok", b, s);
        expect_bit(ready[b].wr_ok[s], model.legal(CMD_WR, b, col_ck), "wr_ok", b, s);
      end
    end
    // The channel-wide flags stay low for a cycle after any command.
    expect_bit(prea_ok, model.legal(CMD_PREA, 0, row_ck) && !picked_before, "prea_ok", -1, -1);
    expect_bit(refab_ok, model.legal(CMD_REFAB, 0, row_ck) && !picked_before, "refab_ok", -1, -1);
    expect_bit(all_closed, model.all_idle(base) && !picked_before, "all_closed", -1, -1);
  endtask

  // RANDOM PICKS
  task automatic choose_commands();
    bit [NUM_BANKS-1:0] act_mask;
    bit [NUM_BANKS-1:0] pre_mask;
    bit [NUM_BANKS-1:0] ref_mask;
    int row_bank;
    int roll;
    bit draining;

    row_cmd  = '0;
    col_cmd  = '0;
    row_bank = -1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_mask[b] = ready[b].act_ok;
      pre_mask[b] = ready[b].pre_ok;
      ref_mask[b] = ready[b].ref_ok;
    end

    // Every few hundred cycles the banks are left to close, so that PREA and REFAB get their turn.
    draining = (cycle % 400) >= 340;
    if (draining) begin
      act_mask = '0;
      ref_mask = '0;
    end

    if (draining && refab_ok && $urandom_range(1) == 0) begin
      row_cmd.cmd = ROW_REFAB;
    end else if ($urandom_range(99) < row_rate) begin
      roll = $urandom_range(99);
      if (roll < (draining ? 30 : 2) && prea_ok) begin
        row_cmd.cmd = ROW_PREA;
      end else if (roll < refresh_rate && refab_ok && $urandom_range(3) == 0) begin
        row_cmd.cmd = ROW_REFAB;
      end else if (roll < refresh_rate && ref_mask != '0) begin
        row_bank = pick_from(ref_mask);
        row_cmd.cmd = ROW_REFPB;
      end else if (roll < 55 && act_mask != '0) begin
        row_bank = pick_from(act_mask);
        row_cmd.cmd = ROW_ACT;
        // few rows, so that reopening the same row happens too
        row_cmd.row = row_t'($urandom_range(3));
      end else if (pre_mask != '0) begin
        row_bank = pick_from(pre_mask);
        row_cmd.cmd = ROW_PRE;
      end
      if (row_bank >= 0) row_cmd.bank = bank_t'(row_bank);
    end

    if ($urandom_range(99) < switch_rate) write_dir = !write_dir;
    if (row_cmd.cmd != ROW_PREA && row_cmd.cmd != ROW_REFAB && (cycle % 400) < 370) begin
      int first_group;
      first_group = -1;
      for (int s = 0; s < COL_SLOTS; s++) begin
        bit [NUM_BANKS-1:0] col_mask;
        int b;
        // A second column needs tCCD_S of two, exactly as the scheduler allows it.
        if (s == 1 && cfg.timing.ccd_s > 2) break;
        if ($urandom_range(99) >= col_rate) continue;
        for (int i = 0; i < NUM_BANKS; i++) begin
          col_mask[i] = write_dir ? ready[i].wr_ok[s] : ready[i].rd_ok[s];
          if (i == row_bank || timing_checker::group_of(i) == first_group) col_mask[i] = 0;
        end
        b = pick_from(col_mask);
        if (b < 0) continue;
        col_cmd[s].cmd = write_dir ? COL_WR : COL_RD;
        col_cmd[s].bank = bank_t'(b);
        col_cmd[s].col = col_t'($urandom_range(31));
        col_cmd[s].ap = $urandom_range(99) < ap_rate;
        first_group = timing_checker::group_of(b);
      end
    end
  endtask

  // Hands the picks of this cycle to the rule model in CK order.
  task automatic check_commands();
    longint base;
    string  why;
    base = 4 * cycle;
    for (int phase = 0; phase < 4; phase++) begin
      if (row_cmd.cmd != ROW_NOP && phase == 2 * PC_ID) begin
        cmd_kind_e kind;
        case (row_cmd.cmd)
          ROW_ACT:   kind = CMD_ACT;
          ROW_PRE:   kind = CMD_PRE;
          ROW_PREA:  kind = CMD_PREA;
          ROW_REFPB: kind = CMD_REFPB;
          default:   kind = CMD_REFAB;
        endcase
        why = model.issue(kind, int'(row_cmd.bank), int'(row_cmd.row), 0, base + longint'(phase));
        checks++;
        issued[kind]++;
        if (why != "")
          fail(
              $sformatf(
              "%s bank %0d at CK %0d: %s", cmd_name(kind), row_cmd.bank, base + longint'(phase), why
              ));
      end
      for (int s = 0; s < COL_SLOTS; s++) begin
        if (col_cmd[s].cmd != COL_NOP && phase == 2 * s + PC_ID) begin
          cmd_kind_e kind;
          kind = (col_cmd[s].cmd == COL_WR) ? CMD_WR : CMD_RD;
          why  = model.issue(kind, int'(col_cmd[s].bank), 0, col_cmd[s].ap, base + longint'(phase));
          checks++;
          issued[kind]++;
          if (col_cmd[s].ap) auto_precharges++;
          if (why != "")
            fail($sformatf(
                 "%s bank %0d slot %0d at CK %0d: %s",
                 cmd_name(
                     kind
                 ),
                 col_cmd[s].bank,
                 s,
                 base + longint'(phase),
                 why
                 ));
        end
      end
    end
    if (col_cmd[0].cmd != COL_NOP && col_cmd[1].cmd != COL_NOP) dual_columns++;
  endtask

  // A new model at each reset, with the rates of this run
  task automatic start_run();
    model = new(PC_ID, cfg.timing);
    cycle = 0;
    picked_before = 0;
    row_rate = $urandom_range(40, 100);
    col_rate = $urandom_range(40, 100);
    ap_rate = $urandom_range(0, 60);
    switch_rate = $urandom_range(1, 20);
    refresh_rate = $urandom_range(3, 15);
    write_dir = 0;
  endtask

  initial begin
    checks = 0;
    errors = 0;
    reported = 0;
    dual_columns = 0;
    auto_precharges = 0;
    row_cmd = '0;
    col_cmd = '0;
    forever begin
      @(posedge clk);
      #1;
      row_cmd = '0;
      col_cmd = '0;
      if (!rst_n) begin
        checks++;
        if (ready != '0 || prea_ok || refab_ok || all_closed) fail("readiness high in reset");
        start_run();
        continue;
      end
      cycle++;
      compare_readiness();
      if (run) begin
        choose_commands();
        check_commands();
      end
      picked_before = row_cmd.cmd != ROW_NOP || col_cmd[0].cmd != COL_NOP ||
          col_cmd[1].cmd != COL_NOP;
    end
  end

endmodule
