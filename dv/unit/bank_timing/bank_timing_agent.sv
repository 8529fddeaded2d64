// Random commands searched one cycle before they issue, checked against the rule model.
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

  localparam int ROW_PHASE = 2 * PC_ID;

  // Issue registers driven into the engine, and the search result for the next cycle
  row_cmd_t row_now;
  col_issue_t [COL_SLOTS-1:0] col_now;
  row_cmd_t row_next;
  col_issue_t [COL_SLOTS-1:0] col_next;

  bank_ready_t [NUM_BANKS-1:0] ready;
  logic faw_after_act;
  logic prea_ok;
  logic refab_ok;
  logic all_closed;

  sbm_bank_timing #(
      .PC_ID(PC_ID)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .sched_row_issue        (row_now),
      .sched_col_issue        (col_now),
      .timing_bank_ready      (ready),
      .timing_faw_ok_after_act(faw_after_act),
      .timing_prea_ok         (prea_ok),
      .timing_refab_ok        (refab_ok),
      .timing_all_closed      (all_closed)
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
  int fwd_rate;
  int switch_rate;
  int refresh_rate;
  bit write_dir;

  // Cover counts, so a run that never reaches a case is seen
  int issued[cmd_kind_e];
  bit picked_before;
  int dual_columns;
  int auto_precharges;
  int forwards;
  int row_after_row;  // row commands in two cycles in a row
  int column_after_column;  // DRAM columns to one bank group in two cycles in a row
  int act_after_activate;
  int corrected[string];  // readiness said yes, the correction for the cycle in between said no
  longint last_row_cycle;
  longint last_activate_cycle;
  longint last_column_cycle[NUM_BG];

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

  function automatic bit dram_column(input col_issue_t col);
    return col.valid && !col.fwd;
  endfunction

  // READINESS AGAINST THE RULES
  // The model holds the commands up to the previous cycle, and the readiness is for the next one.
  task automatic compare_readiness();
    longint base;
    longint row_ck;
    base   = 4 * (cycle + 1);
    row_ck = base + longint'(ROW_PHASE);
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
    expect_bit(faw_after_act, model.faw_legal_after(row_ck - 4, row_ck), "faw_ok_after_act", -1,
               -1);
    expect_bit(prea_ok, model.legal(CMD_PREA, 0, row_ck), "prea_ok", -1, -1);
    expect_bit(refab_ok, model.legal(CMD_REFAB, 0, row_ck), "refab_ok", -1, -1);
    // The closed flag is for the start of this cycle and stays low for a cycle after any command.
    expect_bit(all_closed, model.all_idle(4 * cycle) && !picked_before, "all_closed", -1, -1);
  endtask

  // CORRECTION FOR THE COMMANDS ISSUED THIS CYCLE
  // The search of this cycle picks for the next one, with readiness that does not include the
  // commands issued now. These are the scheduler's rules: blocked banks, and the spacing of the
  // two commands at CK resolution from the timing registers.
  function automatic bit spaced(input bit ok, input string rule);
    if (!ok) corrected[rule]++;
    return ok;
  endfunction

  function automatic bit bank_touched(input int b, input bit with_refresh);
    if (row_now.cmd == ROW_PREA) return 1;
    if (with_refresh && row_now.cmd == ROW_REFAB) return 1;
    if (int'(row_now.bank) == b) begin
      if (row_now.cmd inside {ROW_ACT, ROW_PRE}) return 1;
      if (with_refresh && row_now.cmd inside {ROW_REFPB, ROW_RFM}) return 1;
    end
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (dram_column(col_now[s]) && col_now[s].ap && int'(col_now[s].bank) == b) return 1;
    end
    return 0;
  endfunction

  function automatic bit activate_allowed(input int b, input bit ready_bit);
    bit ok;
    ok = ready_bit;
    if (!ok) return 0;
    if (!spaced(!bank_touched(b, 1), "bank addressed")) return 0;
    if (row_now.cmd inside {ROW_ACT, ROW_REFPB, ROW_RFM}) begin
      bit same_group;
      same_group = timing_checker::group_of(int'(row_now.bank)) == timing_checker::group_of(b);
      ok &= spaced(
          same_group ? model.rrd_l <= 4 : model.rrd_s <= 4, same_group ? "tRRD_L" : "tRRD_S"
      );
      ok &= spaced(faw_after_act, "tFAW");
    end
    return ok;
  endfunction

  function automatic bit precharge_allowed(input int b);
    bit ok;
    ok = ready[b].pre_ok;
    if (!ok) return 0;
    if (!spaced(!bank_touched(b, 0), "bank addressed")) return 0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      longint gap;
      gap = longint'(4) + longint'(ROW_PHASE) - longint'(2 * s) - longint'(PC_ID);
      if (!dram_column(col_now[s]) || int'(col_now[s].bank) != b) continue;
      if (col_now[s].write) ok &= spaced(model.wl + 2 + model.wr <= gap, "tWR");
      else ok &= spaced(model.rtp <= gap, "tRTP");
    end
    return ok;
  endfunction

  function automatic bit column_allowed(input int b, input int slot, input bit write);
    bit ok;
    ok = write ? ready[b].wr_ok[slot] : ready[b].rd_ok[slot];
    if (!ok) return 0;
    if (!spaced(!bank_touched(b, 0), "bank addressed")) return 0;
    for (int s = 0; s < COL_SLOTS; s++) begin
      longint gap;
      bit same_group;
      if (!dram_column(col_now[s])) continue;
      gap = longint'(4) + longint'(2 * slot) - longint'(2 * s);
      same_group = timing_checker::group_of(int'(col_now[s].bank)) == timing_checker::group_of(b);
      ok &= spaced(
          same_group ? model.ccd_l <= gap : model.ccd_s <= gap, same_group ? "tCCD_L" : "tCCD_S"
      );
      if (col_now[s].write && !write)
        ok &= spaced(
            model.wl + 2 + (same_group ? model.wtr_l : model.wtr_s) <= gap,
            same_group ? "tWTR_L" : "tWTR_S"
        );
      if (!col_now[s].write && write) ok &= spaced(model.rtw <= gap, "tRTW");
    end
    return ok;
  endfunction

  // RANDOM SEARCH
  task automatic choose_commands();
    bit [NUM_BANKS-1:0] act_mask;
    bit [NUM_BANKS-1:0] pre_mask;
    bit [NUM_BANKS-1:0] ref_mask;
    bit any_now;
    bit prea_allowed;
    bit refab_allowed;
    int row_bank;
    int roll;
    bit draining;

    row_next = '0;
    col_next = '0;
    row_bank = -1;
    any_now  = row_now.cmd != ROW_NOP || dram_column(col_now[0]) || dram_column(col_now[1]);
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_mask[b] = activate_allowed(b, ready[b].act_ok);
      ref_mask[b] = activate_allowed(b, ready[b].ref_ok);
      pre_mask[b] = precharge_allowed(b);
    end
    prea_allowed = prea_ok && spaced(!any_now, "command before PREA");
    refab_allowed = refab_ok && spaced(!any_now, "command before REFAB");

    // Every few hundred cycles the banks are left to close, so that PREA and REFAB get their turn.
    draining = (cycle % 400) >= 340;
    if (draining) begin
      act_mask = '0;
      ref_mask = '0;
    end

    if (draining && refab_allowed && $urandom_range(1) == 0) begin
      row_next.cmd = ROW_REFAB;
    end else if ($urandom_range(99) < row_rate) begin
      roll = $urandom_range(99);
      if (roll < (draining ? 30 : 2) && prea_allowed) begin
        row_next.cmd = ROW_PREA;
      end else if (roll < refresh_rate && refab_allowed && $urandom_range(3) == 0) begin
        row_next.cmd = ROW_REFAB;
      end else if (roll < refresh_rate && ref_mask != '0) begin
        row_bank = pick_from(ref_mask);
        row_next.cmd = ($urandom_range(1) == 0) ? ROW_REFPB : ROW_RFM;
        if (row_next.cmd == ROW_RFM) row_next.row = row_t'($urandom);
      end else if (roll < 55 && act_mask != '0) begin
        row_bank = pick_from(act_mask);
        row_next.cmd = ROW_ACT;
        // few rows, so that reopening the same row happens too
        row_next.row = row_t'($urandom_range(3));
      end else if (pre_mask != '0) begin
        row_bank = pick_from(pre_mask);
        row_next.cmd = ROW_PRE;
      end
      if (row_bank >= 0) row_next.bank = bank_t'(row_bank);
    end

    if ($urandom_range(99) < switch_rate) write_dir = !write_dir;
    if (row_next.cmd != ROW_PREA && row_next.cmd != ROW_REFAB && (cycle % 400) < 370) begin
      int first_group;
      first_group = -1;
      for (int s = 0; s < COL_SLOTS; s++) begin
        bit [NUM_BANKS-1:0] col_mask;
        int b;
        // A second DRAM column needs tCCD_S of two, exactly as the scheduler allows it.
        if (s == 1 && first_group >= 0 && cfg.timing.ccd_s > 2) break;
        if ($urandom_range(99) < fwd_rate) begin
          // A forwarded read sends no DRAM command, whatever its bank and bits say.
          col_next[s].valid = 1;
          col_next[s].fwd = 1;
          col_next[s].bank = bank_t'($urandom_range(NUM_BANKS - 1));
          col_next[s].ap = $urandom_range(1) == 1;
          continue;
        end
        if ($urandom_range(99) >= col_rate) continue;
        for (int i = 0; i < NUM_BANKS; i++) begin
          col_mask[i] = 0;
          if (i == row_bank || timing_checker::group_of(i) == first_group) continue;
          col_mask[i] = column_allowed(i, s, write_dir);
        end
        b = pick_from(col_mask);
        if (b < 0) continue;
        col_next[s].valid = 1;
        col_next[s].write = write_dir;
        col_next[s].bank = bank_t'(b);
        col_next[s].col = col_t'($urandom_range(31));
        col_next[s].ptr = QIDX_W'($urandom_range(QUEUE_DEPTH - 1));
        col_next[s].ap = $urandom_range(99) < ap_rate;
        first_group = timing_checker::group_of(b);
      end
    end
  endtask

  // Hands the commands issued this cycle to the rule model in CK order.
  task automatic check_commands();
    longint base;
    string  why;
    base = 4 * cycle;
    for (int phase = 0; phase < 4; phase++) begin
      if (row_now.cmd != ROW_NOP && phase == ROW_PHASE) begin
        cmd_kind_e kind;
        case (row_now.cmd)
          ROW_ACT:   kind = CMD_ACT;
          ROW_PRE:   kind = CMD_PRE;
          ROW_PREA:  kind = CMD_PREA;
          ROW_REFPB: kind = CMD_REFPB;
          ROW_RFM:   kind = CMD_RFM;
          default:   kind = CMD_REFAB;
        endcase
        if (last_row_cycle == cycle - 1) row_after_row++;
        if (kind inside {CMD_ACT, CMD_REFPB, CMD_RFM} && last_activate_cycle == cycle - 1)
          act_after_activate++;
        why = model.issue(kind, int'(row_now.bank), int'(row_now.row), 0, base + longint'(phase));
        checks++;
        issued[kind]++;
        if (why != "")
          fail(
              $sformatf(
              "%s bank %0d at CK %0d: %s", cmd_name(kind), row_now.bank, base + longint'(phase), why
              ));
      end
      for (int s = 0; s < COL_SLOTS; s++) begin
        if (dram_column(col_now[s]) && phase == 2 * s + PC_ID) begin
          cmd_kind_e kind;
          int group;
          kind  = col_now[s].write ? CMD_WR : CMD_RD;
          group = timing_checker::group_of(int'(col_now[s].bank));
          if (last_column_cycle[group] == cycle - 1) column_after_column++;
          why = model.issue(kind, int'(col_now[s].bank), 0, col_now[s].ap, base + longint'(phase));
          checks++;
          issued[kind]++;
          if (col_now[s].ap) auto_precharges++;
          if (why != "")
            fail($sformatf(
                 "%s bank %0d slot %0d at CK %0d: %s",
                 cmd_name(
                     kind
                 ),
                 col_now[s].bank,
                 s,
                 base + longint'(phase),
                 why
                 ));
        end
      end
    end
    if (dram_column(col_now[0]) && dram_column(col_now[1])) dual_columns++;
    for (int s = 0; s < COL_SLOTS; s++) begin
      if (col_now[s].valid && col_now[s].fwd) forwards++;
      if (dram_column(col_now[s]))
        last_column_cycle[timing_checker::group_of(int'(col_now[s].bank))] = cycle;
    end
    if (row_now.cmd != ROW_NOP) last_row_cycle = cycle;
    if (row_now.cmd inside {ROW_ACT, ROW_REFPB, ROW_RFM}) last_activate_cycle = cycle;
  endtask

  // A new model at each reset, with the rates of this run
  task automatic start_run();
    model = new(PC_ID, cfg.timing);
    cycle = 0;
    picked_before = 0;
    last_row_cycle = -10;
    last_activate_cycle = -10;
    for (int g = 0; g < NUM_BG; g++) last_column_cycle[g] = -10;
    row_rate = $urandom_range(40, 100);
    col_rate = $urandom_range(40, 100);
    ap_rate = $urandom_range(0, 60);
    fwd_rate = $urandom_range(0, 10);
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
    forwards = 0;
    row_after_row = 0;
    column_after_column = 0;
    act_after_activate = 0;
    row_now = '0;
    col_now = '0;
    row_next = '0;
    col_next = '0;
    forever begin
      @(posedge clk);
      #1;
      row_now  = row_next;
      col_now  = col_next;
      row_next = '0;
      col_next = '0;
      if (!rst_n) begin
        row_now = '0;
        col_now = '0;
        checks++;
        if (ready != '0 || faw_after_act || prea_ok || refab_ok || all_closed)
          fail("readiness high in reset");
        start_run();
        continue;
      end
      cycle++;
      compare_readiness();
      check_commands();
      if (run) choose_commands();
      picked_before = row_now.cmd != ROW_NOP || dram_column(col_now[0]) || dram_column(col_now[1]);
    end
  end

endmodule
