// Testbench of the init and power sequencer with a PHY stub and pseudo-channel stubs.
module tb_init_power;
  import sbm_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT AND DFI MUX
  cfg_t cfg;
  init_entry_t [INIT_ENTRIES-1:0] init_table;
  logic regs_init_start = 1'b0;
  logic init_auto_start = 1'b0;
  logic dfi_init_complete = 1'b0;
  logic dfi_reset_n;
  logic dfi_cke;
  logic dfi_init_start;
  row_cmd_t [NUM_PC-1:0] pwr_row_cmd;
  logic pwr_bus_own;
  pwr_pc_ctrl_t pwr_pc_ctrl;
  pc_pwr_status_t [NUM_PC-1:0] pc_pwr_status;
  logic [NUM_PORTS-1:0] port_active = '0;
  logic [NUM_PC-1:0] scrub_due = '0;
  logic pwr_scrub_pause;
  logic pwr_arb_hold;
  logic init_started;
  logic init_done;
  logic pd_active;
  logic sr_active;

  sbm_init_power u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .init_table        (init_table),
      .regs_init_start   (regs_init_start),
      .init_auto_start   (init_auto_start),
      .dfi_init_complete (dfi_init_complete),
      .pwr_dfi_reset_n   (dfi_reset_n),
      .pwr_dfi_cke       (dfi_cke),
      .pwr_dfi_init_start(dfi_init_start),
      .pwr_row_cmd       (pwr_row_cmd),
      .pwr_bus_own       (pwr_bus_own),
      .pwr_pc_ctrl       (pwr_pc_ctrl),
      .pc_pwr_status     (pc_pwr_status),
      .port_active       (port_active),
      .scrub_due         (scrub_due),
      .pwr_scrub_pause   (pwr_scrub_pause),
      .pwr_arb_hold      (pwr_arb_hold),
      .pwr_init_started  (init_started),
      .pwr_init_done     (init_done),
      .pwr_pd_active     (pd_active),
      .pwr_sr_active     (sr_active)
  );

  logic [NUM_PHASES-1:0][3:0] dfi_row_cmd;
  logic [NUM_PHASES-1:0][BANK_W-1:0] dfi_row_bank;
  logic [NUM_PHASES-1:0][ROW_W-1:0] dfi_row_addr;
  logic [NUM_PHASES-1:0][1:0] dfi_col_cmd;
  logic [NUM_PHASES-1:0][BANK_W-1:0] dfi_col_bank;
  logic [NUM_PHASES-1:0][COL_W-1:0] dfi_col_addr;
  logic [NUM_PHASES-1:0] dfi_col_ap;
  logic [NUM_PC-1:0][NUM_PHASES-1:0] dfi_wrdata_en;
  logic [NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0] dfi_wrdata;
  logic [NUM_PC-1:0][NUM_PHASES-1:0][DFI_MASK_W-1:0] dfi_wrdata_mask;
  logic [NUM_PC-1:0][NUM_PHASES-1:0] mux_rddata_valid;
  logic [NUM_PC-1:0][NUM_PHASES-1:0][DFI_DATA_W-1:0] mux_rddata;

  // The pseudo-channels issue nothing here, so every DFI command comes from the sequencer.
  sbm_dfi_mux u_dfi_mux (
      .clk             (clk),
      .rst_n           (rst_n),
      .pc_row_cmd      ('0),
      .pc_col_cmd      ('0),
      .pc_wrdata       ('0),
      .pwr_row_cmd     (pwr_row_cmd),
      .pwr_bus_own     (pwr_bus_own),
      .dfi_row_cmd     (dfi_row_cmd),
      .dfi_row_bank    (dfi_row_bank),
      .dfi_row_addr    (dfi_row_addr),
      .dfi_col_cmd     (dfi_col_cmd),
      .dfi_col_bank    (dfi_col_bank),
      .dfi_col_addr    (dfi_col_addr),
      .dfi_col_ap      (dfi_col_ap),
      .dfi_wrdata_en   (dfi_wrdata_en),
      .dfi_wrdata      (dfi_wrdata),
      .dfi_wrdata_mask (dfi_wrdata_mask),
      .dfi_rddata_valid('0),
      .dfi_rddata      ('0),
      .mux_rddata_valid(mux_rddata_valid),
      .mux_rddata      (mux_rddata)
  );

  // CYCLE COUNT
  // Cycle n runs from rising edge n to rising edge n+1, and its phase k is CK 4n+k. Everything is
  // sampled at the falling edge inside the cycle.
  int cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // CHECK BOOKKEEPING
  int checks = 0;
  int errors = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // PHY STUB
  int phy_delay = 10;
  int phy_count = 0;

  always @(posedge clk) begin
    if (!dfi_reset_n) begin
      dfi_init_complete <= 1'b0;
      phy_count <= 0;
    end else if (dfi_init_start && !dfi_init_complete) begin
      phy_count <= phy_count + 1;
      if (phy_count + 1 >= phy_delay) dfi_init_complete <= 1'b1;
    end
  end

  // PSEUDO-CHANNEL STUBS
  // Each holds a count of queued requests and a page-open flag. Work drains while not held, and a
  // held and closing channel closes its pages a few cycles later. A port with work is granted in
  // every cycle the arbiters are not held, and like the insert lane of the design its request is
  // counted two cycles after the grant.
  int queued[NUM_PC];
  bit pages_open[NUM_PC];
  int close_delay[NUM_PC];
  bit refresh_due[NUM_PC];
  int refresh_left[NUM_PC];  // cycles of a refresh still in progress, queues stay empty
  bit rh_busy[NUM_PC];  // mitigation owed or an ACT in the tracker pipeline
  bit port_work = 1'b0;
  bit granted[NUM_PC];
  int held_inserts = 0;  // requests counted while the arbiters were held

  always_comb begin
    for (int c = 0; c < NUM_PC; c++) begin
      pc_pwr_status[c].empty = (queued[c] == 0);
      pc_pwr_status[c].closed = !pages_open[c] && (refresh_left[c] == 0);
      pc_pwr_status[c].refresh_due = refresh_due[c];
      pc_pwr_status[c].rh_busy = rh_busy[c];
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < NUM_PC; c++) begin
      granted[c] <= port_work && !pwr_arb_hold && rst_n;
      if (granted[c]) begin
        queued[c] <= queued[c] + 1;
        if (pwr_arb_hold) held_inserts++;
      end else if (queued[c] > 0 && !pwr_pc_ctrl.hold) begin
        queued[c] <= queued[c] - 1;
        pages_open[c] <= 1'b1;
      end
      if (refresh_left[c] > 0) refresh_left[c] <= refresh_left[c] - 1;
      if (pwr_pc_ctrl.hold && pwr_pc_ctrl.close_all && pages_open[c]) begin
        if (close_delay[c] == 0) begin
          pages_open[c]  <= 1'b0;
          close_delay[c] <= $urandom_range(2, 9);
        end else begin
          close_delay[c] <= close_delay[c] - 1;
        end
      end
    end
  end

  // DFI MONITOR
  // Records the CK of every power command and checks the CKE rules of the specification.
  int last_pde_ck = -1;
  int last_sre_ck = -1;
  int last_pdx_ck = -1;
  int last_srx_ck = -1;
  int pde_count = 0;
  int pdx_count = 0;
  int sre_count = 0;
  int srx_count = 0;
  int cke_rise_ck = -1;
  int restart_count = 0;
  bit prev_cke = 1'b0;
  bit monitor_on = 1'b1;

  typedef struct {
    int ck;
    row_cmd_e cmd;
    bank_t bank;
    row_t addr;
    int pc;
  } seen_cmd_t;
  seen_cmd_t seen[$];

  always @(negedge clk) begin
    if (monitor_on && rst_n) begin
      bit quiet;
      bit entry;
      quiet = (dfi_wrdata_en == '0);
      for (int k = 0; k < NUM_PHASES; k++) begin
        quiet &= (dfi_row_cmd[k] == ROW_NOP) && (dfi_col_cmd[k] == COL_NOP);
      end
      entry = dfi_row_cmd[0] inside {ROW_PDE, ROW_SRE};
      if (!dfi_cke && !entry) check(quiet, "DFI command while CKE is low");
      if (!dfi_reset_n) check(!dfi_cke && quiet, "DFI active while the DRAM is in reset");

      for (int k = 1; k < NUM_PHASES; k++) begin
        check(!(dfi_row_cmd[k] inside {ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX}),
              $sformatf("power command on phase %0d", k));
      end
      for (int k = 0; k < NUM_PHASES; k++) begin
        if (k % 2 == 1) check(dfi_row_cmd[k] == ROW_NOP, $sformatf("row command on phase %0d", k));
      end

      // CKE edges
      if (prev_cke && !dfi_cke) check(entry, "CKE fell without PDE or SRE in its cycle");
      if (!prev_cke && dfi_cke) begin
        if (cke_rise_ck < 0) cke_rise_ck = 4 * cycle;
        else check(dfi_row_cmd[0] inside {ROW_PDX, ROW_SRX}, "CKE rose without PDX or SRX");
      end
      if (dfi_row_cmd[0] inside {ROW_PDX, ROW_SRX}) begin
        check(!prev_cke && dfi_cke, "exit command without CKE rising in its cycle");
      end
      if (entry) check(prev_cke && !dfi_cke, "entry command without CKE falling in its cycle");

      unique case (dfi_row_cmd[0])
        ROW_PDE: begin
          pde_count++;
          last_pde_ck = 4 * cycle;
        end
        ROW_PDX: begin
          pdx_count++;
          check(last_pde_ck >= 0 && 4 * cycle - last_pde_ck >= int'(cfg.timing.cke),
                $sformatf("PDX %0d CK after PDE, tCKE %0d", 4 * cycle - last_pde_ck,
                          cfg.timing.cke));
          last_pdx_ck = 4 * cycle;
        end
        ROW_SRE: begin
          sre_count++;
          last_sre_ck = 4 * cycle;
        end
        ROW_SRX: begin
          srx_count++;
          check(last_sre_ck >= 0 && 4 * cycle - last_sre_ck >= int'(cfg.timing.cke),
                $sformatf("SRX %0d CK after SRE, tCKE %0d", 4 * cycle - last_sre_ck,
                          cfg.timing.cke));
          last_srx_ck = 4 * cycle;
        end
        default: ;
      endcase

      // init table commands, PC c on phase 2c
      for (int c = 0; c < NUM_PC; c++) begin
        row_cmd_e command;
        command = row_cmd_e'(dfi_row_cmd[2*c]);
        if (command inside {ROW_PREA, ROW_REFAB, ROW_MRS, ROW_ACT, ROW_PRE, ROW_REFPB}) begin
          seen.push_back('{4 * cycle + 2 * c, command, dfi_row_bank[2*c], dfi_row_addr[2*c], c});
        end
      end

      if (pwr_pc_ctrl.refresh_restart) restart_count++;

      prev_cke = dfi_cke;
    end
  end

  // REFRESH RESTART
  // The schedule starts at T0 (after the last init wait, or tXS after SRX). A channel that sees
  // the restart pulse at cycle r picks commands that reach the DFI at cycle r+2 at the earliest,
  // so the restart must come no later than T0 in those terms and less than one interval before.
  int last_restart_cycle = -1;

  always @(negedge clk) begin
    if (rst_n && pwr_pc_ctrl.refresh_restart) last_restart_cycle = cycle;
  end

  task automatic check_restart(input int t0);
    int start_ck;
    int interval;
    start_ck = 4 * (last_restart_cycle + 2);
    interval = int'(cfg.timing.refi) / 16;
    check(start_ck <= t0 && start_ck > t0 - interval,
          $sformatf("refresh restart counts from CK %0d, T0 %0d, interval %0d", start_ck, t0,
                    interval));
  endtask

  // HELPERS
  // CK from an entry command to the earliest exit command, both on phase 0
  function automatic int exit_spacing_ck(input int cke);
    return 4 * ((cke + 3) / 4);
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  typedef enum {
    WATCH_RESET_N,
    WATCH_INIT_COMPLETE,
    WATCH_CKE,
    WATCH_INIT_DONE,
    WATCH_RELEASE,
    WATCH_SR_ACTIVE
  } watch_e;

  function automatic bit watched(watch_e watch);
    unique case (watch)
      WATCH_RESET_N: return dfi_reset_n;
      WATCH_INIT_COMPLETE: return dfi_init_complete;
      WATCH_CKE: return dfi_cke;
      WATCH_INIT_DONE: return init_done;
      WATCH_RELEASE: return !pwr_pc_ctrl.hold;
      default: return sr_active;
    endcase
  endfunction

  task automatic wait_for(input string what, input int limit, input watch_e watch);
    int waited = 0;
    while (!watched(watch) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(watched(watch), $sformatf("%s not seen within %0d cycles", what, limit));
  endtask

  function automatic init_entry_t make_entry(row_cmd_e cmd, logic [1:0] pc_mask, bank_t bank,
                                             row_t addr, logic last, logic [15:0] wait_ck);
    init_entry_t entry;
    entry.cmd = cmd;
    entry.pc_mask = pc_mask;
    entry.bank = bank;
    entry.addr = addr;
    entry.last = last;
    entry.wait_ck = wait_ck;
    return entry;
  endfunction

  task automatic set_default_table();
    for (int e = 0; e < INIT_ENTRIES; e++) init_table[e] = make_entry(ROW_NOP, 0, 0, 0, 0, 0);
    init_table[0] = make_entry(ROW_NOP, 3, 0, 0, 0, 16);
    init_table[1] = make_entry(ROW_PREA, 3, 0, 0, 0, 20);
    for (int mr = 0; mr < 4; mr++) init_table[2+mr] = make_entry(ROW_MRS, 3, bank_t'(mr), 0, 0, 12);
    init_table[6] = make_entry(ROW_REFAB, 3, 0, 0, 0, 504);
    init_table[7] = make_entry(ROW_REFAB, 3, 0, 0, 1, 504);
  endtask

  task automatic set_random_table();
    int last;
    last = $urandom_range(0, 16);  // 16: no LAST flag, the table runs to entry 15
    for (int e = 0; e < INIT_ENTRIES; e++) begin
      row_cmd_e cmds[4] = '{ROW_NOP, ROW_PREA, ROW_REFAB, ROW_MRS};
      // The last wait of a legal table covers at least tRFCab, so it is never below 8 CK.
      init_table[e] = make_entry(cmds[$urandom_range(0, 3)], 2'($urandom_range(0, 3)),
                                 bank_t'($urandom()), row_t'($urandom()), e == last,
                                 16'($urandom_range((e == last || e == 15) ? 8 : 0, 70)));
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    regs_init_start = 1'b0;
    init_auto_start = 1'b0;
    port_work = 1'b0;
    port_active = '0;
    for (int c = 0; c < NUM_PC; c++) begin
      queued[c] = 0;
      pages_open[c] = 1'b0;
      close_delay[c] = 0;
      refresh_due[c] = 1'b0;
      refresh_left[c] = 0;
      rh_busy[c] = 1'b0;
    end
    seen.delete();
    cke_rise_ck = -1;
    restart_count = 0;
    pde_count = 0;
    pdx_count = 0;
    sre_count = 0;
    srx_count = 0;
    last_pde_ck = -1;
    last_sre_ck = -1;
    prev_cke = 1'b0;
    idle(3);
    check(!dfi_reset_n && !dfi_cke && !dfi_init_start, "DFI control not low in reset");
    check(!init_started && !init_done && !pd_active && !sr_active, "status not clear in reset");
    rst_n = 1'b1;
    idle(1);
  endtask

  // INIT SEQUENCE CHECK
  // Runs an init from a start request and checks the handshake, CKE, tXS and the table against
  // the entries of init_table.
  task automatic run_init(input bit auto_start);
    int start_cycle;
    int complete_cycle;
    int bound_ck;
    int entry_cycle;
    int index;
    int expected_cmds;
    int release_cycle;

    idle($urandom_range(5, 20));
    check(!dfi_reset_n && !init_started, "init started without a request");
    if (auto_start) init_auto_start = 1'b1;
    else regs_init_start = 1'b1;
    idle(1);
    regs_init_start = 1'b0;
    start_cycle = cycle;
    wait_for("dfi_reset_n", 4, WATCH_RESET_N);
    check(dfi_init_start && init_started, "reset_n, init_start and INIT_STARTED not together");

    wait_for("dfi_init_complete", 100, WATCH_INIT_COMPLETE);
    complete_cycle = cycle;
    check(dfi_init_start, "init_start fell before complete");
    idle(1);
    check(!dfi_init_start, "init_start high in the cycle after complete");
    wait_for("CKE", 10, WATCH_CKE);
    check(seen.size() == 0, "command before CKE rose");

    wait_for("INIT_DONE", 20000, WATCH_INIT_DONE);
    release_cycle = cycle;
    check(!pwr_pc_ctrl.hold && !pwr_pc_ctrl.refresh_stop && !pwr_arb_hold && !pwr_bus_own,
          "pseudo-channels not released at INIT_DONE");
    idle(1);
    check(restart_count == 1, $sformatf("%0d refresh restarts at init, expected 1",
                                        restart_count));

    // expected commands and their earliest CK
    bound_ck = cke_rise_ck + int'(cfg.timing.xs);
    entry_cycle = cke_rise_ck / 4;
    index = 0;
    expected_cmds = 0;
    for (int e = 0; e < INIT_ENTRIES; e++) begin
      int entry_ck;
      entry_ck = -1;
      // Entries, NOPs included, take one cycle each, and an entry starts in the first such
      // cycle whose phase 0 is at or after its bound.
      entry_cycle = (entry_cycle + 1 > (bound_ck + 3) / 4) ? entry_cycle + 1 : (bound_ck + 3) / 4;
      if (init_table[e].cmd != ROW_NOP) begin
        for (int c = 0; c < NUM_PC; c++) begin
          if (init_table[e].pc_mask[c]) begin
            expected_cmds++;
            if (index < seen.size()) begin
              seen_cmd_t got;
              got = seen[index];
              check(got.pc == c && got.cmd == init_table[e].cmd,
                    $sformatf("entry %0d: got %s on PC%0d, expected %s on PC%0d", e,
                              got.cmd.name(), got.pc, init_table[e].cmd.name(), c));
              check(got.bank == init_table[e].bank && got.addr == init_table[e].addr,
                    $sformatf("entry %0d: bank or opcode wrong", e));
              check(got.ck >= bound_ck,
                    $sformatf("entry %0d at CK %0d, earliest %0d", e, got.ck, bound_ck));
              check(got.ck / 4 == entry_cycle,
                    $sformatf("entry %0d in cycle %0d, expected %0d (bound CK %0d)", e,
                              got.ck / 4, entry_cycle, bound_ck));
              if (entry_ck < 0) entry_ck = got.ck;
              check(got.ck / 4 == entry_ck / 4, $sformatf("entry %0d split over cycles", e));
            end
            index++;
          end
        end
      end
      if (entry_ck >= 0) bound_ck = entry_ck;
      bound_ck += int'(init_table[e].wait_ck);
      if (init_table[e].last) break;
    end
    check(seen.size() == expected_cmds, $sformatf("%0d init commands, expected %0d", seen.size(),
                                                  expected_cmds));
    check(4 * release_cycle >= bound_ck,
          $sformatf("INIT_DONE at CK %0d before the last wait ends at %0d", 4 * release_cycle,
                    bound_ck));
    // A channel released at cycle r can have a command on the DFI at cycle r+1 at the earliest.
    check(4 * (release_cycle + 1) >= bound_ck, "pseudo-channels released before the last wait");
    check_restart(bound_ck);
    init_auto_start = 1'b0;
  endtask

  // POWER-DOWN
  task automatic wait_pd_entry(input int limit);
    int waited = 0;
    while (pde_count == 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(pde_count == 1, $sformatf("%0d PDE within %0d cycles, expected 1", pde_count, limit));
  endtask

  task automatic test_power_down(input int wake_kind);
    int idle_start;
    int hold_cycle;
    int waited;

    cfg.pd_enable = 1'b1;
    cfg.pd_idle_cycles = 16'($urandom_range(0, 40));
    for (int c = 0; c < NUM_PC; c++) pages_open[c] = 1'b1;
    pde_count = 0;
    pdx_count = 0;
    port_work = 1'b0;
    port_active = 4'b0001;
    idle(1);
    port_active = '0;
    idle_start = cycle;
    hold_cycle = -1;
    waited = 0;
    while (!pwr_pc_ctrl.hold && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    hold_cycle = cycle;
    check(pwr_pc_ctrl.hold && pwr_pc_ctrl.close_all, "power-down entry never held the channels");
    check(hold_cycle - idle_start >= int'(cfg.pd_idle_cycles),
          $sformatf("entry after %0d idle cycles, PD_IDLE %0d", hold_cycle - idle_start,
                    cfg.pd_idle_cycles));
    wait_pd_entry(200);
    check(!pages_open[0] && !pages_open[1], "PDE with pages open");
    idle(1);
    check(pd_active && !dfi_cke, "not in power-down after PDE");

    // stays down while idle
    idle($urandom_range(1, 60));
    check(pdx_count == 0 && !dfi_cke, "left power-down while idle");

    unique case (wake_kind)
      0: port_active[$urandom_range(0, 3)] = 1'b1;
      1: queued[$urandom_range(0, 1)] = 1;
      2: refresh_due[$urandom_range(0, 1)] = 1'b1;
      default: scrub_due[$urandom_range(0, 1)] = 1'b1;
    endcase
    waited = 0;
    while (pdx_count == 0 && waited < 40) begin
      @(negedge clk);
      waited++;
    end
    check(pdx_count == 1, $sformatf("no PDX after wake-up %0d", wake_kind));
    port_active = '0;
    scrub_due = '0;
    refresh_due[0] = 1'b0;
    refresh_due[1] = 1'b0;
    wait_for("release after PDX", 40, WATCH_RELEASE);
    check(4 * (cycle + 1) >= last_pdx_ck + int'(cfg.timing.xp),
          $sformatf("released at CK %0d, PDX at %0d, tXP %0d", 4 * (cycle + 1), last_pdx_ck,
                    cfg.timing.xp));
    check(!pd_active, "PD_ACTIVE after exit");
    for (int c = 0; c < NUM_PC; c++) queued[c] = 0;
    cfg.pd_enable = 1'b0;
    idle(4);
  endtask

  task automatic test_pd_abort();
    int waited = 0;
    cfg.pd_enable = 1'b1;
    cfg.pd_idle_cycles = 16'd5;
    cfg.timing.rl = 8'd60;  // a long settle time keeps the entry open for the abort
    for (int c = 0; c < NUM_PC; c++) pages_open[c] = 1'b1;
    pde_count = 0;
    while (!pwr_pc_ctrl.hold && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(pwr_pc_ctrl.hold, "no power-down entry for the abort test");
    idle(2);
    port_active[2] = 1'b1;
    idle(1);
    port_active[2] = 1'b0;
    wait_for("release after abort", 5, WATCH_RELEASE);
    idle(3);
    check(pde_count == 0, "PDE after the entry was abandoned");
    cfg.pd_enable = 1'b0;
    cfg.timing.rl = 8'd24;
    idle(60);
    check(pde_count == 0, "PDE with PD_ENABLE clear");
  endtask

  // POWER-DOWN RULES, ONE DIRECTED CASE EACH
  // Refresh work is not activity: a refresh during the idle count neither restarts the count nor
  // leaves power-down entry early, but PDE waits until the refresh has finished.
  task automatic test_pd_refresh_not_activity();
    int idle_start;
    int refresh_end;
    int waited;

    cfg.pd_enable = 1'b1;
    cfg.pd_idle_cycles = 16'd30;
    pde_count = 0;
    pdx_count = 0;
    port_active = 4'b0100;
    idle(1);
    port_active = '0;
    idle_start = cycle;
    idle(10);
    refresh_left[1] = 60;
    waited = 0;
    while (!pwr_pc_ctrl.hold && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    check(pwr_pc_ctrl.hold && pwr_pc_ctrl.close_all && pwr_pc_ctrl.refresh_stop,
          "no power-down entry with a refresh in progress");
    check(cycle - idle_start <= int'(cfg.pd_idle_cycles) + 2,
          $sformatf("entry %0d cycles after the last activity, PD_IDLE %0d: refresh counted",
                    cycle - idle_start, cfg.pd_idle_cycles));
    refresh_end = -1;
    waited = 0;
    while (pde_count == 0 && waited < 200) begin
      if (refresh_left[1] == 0 && refresh_end < 0) refresh_end = cycle;
      @(negedge clk);
      waited++;
    end
    check(pde_count == 1, "no PDE after the refresh finished");
    check(refresh_end >= 0 && 4 * refresh_end <= last_pde_ck,
          "PDE placed while a refresh was in progress");
    idle(1);
    check(pd_active && !dfi_cke, "not in power-down after PDE");
    leave_power_down();
  endtask

  // Activity restarts the count, so entry follows the last active cycle by PD_IDLE cycles.
  task automatic test_pd_idle_count();
    int last_active;
    int waited;

    cfg.pd_enable = 1'b1;
    cfg.pd_idle_cycles = 16'($urandom_range(8, 40));
    pde_count = 0;
    pdx_count = 0;
    // Idle cycles count while PD_ENABLE is clear too, so the first gap is measured from an activity.
    port_active[$urandom_range(0, 3)] = 1'b1;
    idle(1);
    port_active = '0;
    for (int burst = 0; burst < 4; burst++) begin
      idle($urandom_range(1, int'(cfg.pd_idle_cycles) - 2));
      check(!pwr_pc_ctrl.hold, "entry before PD_IDLE idle cycles");
      if (burst % 2 == 0) port_active[$urandom_range(0, 3)] = 1'b1;
      else queued[$urandom_range(0, 1)] = 1;
      idle(1);
      port_active = '0;
    end
    last_active = cycle;
    waited = 0;
    while (!pwr_pc_ctrl.hold && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(pwr_pc_ctrl.hold, "no power-down entry after the last activity");
    check(cycle - last_active >= int'(cfg.pd_idle_cycles) &&
          cycle - last_active <= int'(cfg.pd_idle_cycles) + 3,
          $sformatf("entry %0d cycles after the last activity, PD_IDLE %0d", cycle - last_active,
                    cfg.pd_idle_cycles));
    wait_pd_entry(200);
    leave_power_down();
  endtask

  // Refresh stays stopped from the entry until the channels are released after PDX and tXP.
  task automatic leave_power_down();
    int waited;
    waited = 0;
    while (waited < 20) begin
      check(pwr_pc_ctrl.refresh_stop && pwr_pc_ctrl.hold, "refresh or channels running in power-down");
      @(negedge clk);
      waited++;
    end
    refresh_due[0] = 1'b1;
    waited = 0;
    while (pdx_count == 0 && waited < 40) begin
      check(pwr_pc_ctrl.refresh_stop, "refresh running before PDX");
      @(negedge clk);
      waited++;
    end
    check(pdx_count == 1, "urgent refresh did not end power-down");
    refresh_due[0] = 1'b0;
    while (pwr_pc_ctrl.hold && waited < 80) begin
      check(pwr_pc_ctrl.refresh_stop, "refresh running before the release after PDX");
      @(negedge clk);
      waited++;
    end
    check(!pwr_pc_ctrl.hold && !pwr_pc_ctrl.refresh_stop, "channels not released after PDX");
    check(4 * (cycle + 1) >= last_pdx_ck + int'(cfg.timing.xp), "released before tXP");
    cfg.pd_enable = 1'b0;
    idle(4);
  endtask

  // A waiting scrub is activity: power-down is not entered while one waits.
  task automatic test_pd_blocked_by_scrub();
    cfg.pd_enable = 1'b1;
    cfg.pd_idle_cycles = 16'd4;
    pde_count = 0;
    pdx_count = 0;
    scrub_due[1] = 1'b1;
    idle(100);
    check(pde_count == 0 && !pwr_pc_ctrl.hold, "power-down entry while a scrub waits");
    scrub_due = '0;
    wait_pd_entry(100);
    leave_power_down();
  endtask

  // SCRUB PAUSE
  // Scrub runs only once initialization is done and stops for self-refresh from the request on.
  always @(negedge clk) begin
    if (rst_n) begin
      if (!init_done || cfg.sr_request || sr_active) begin
        check(pwr_scrub_pause, $sformatf("scrub not paused (INIT_DONE %0b, SR_REQ %0b, SR_ACTIVE %0b)",
                                         init_done, cfg.sr_request, sr_active));
      end
      if (pd_active && !cfg.sr_request) check(!pwr_scrub_pause, "scrub paused in power-down");
    end
  end

  // SR_REQ wins over power-down, and power-down is not entered while it is set.
  task automatic test_pd_blocked_by_sr();
    cfg.pd_enable = 1'b1;
    cfg.pd_idle_cycles = 16'd4;
    pde_count = 0;
    sre_count = 0;
    srx_count = 0;
    cfg.sr_request = 1'b1;
    idle(300);
    check(pde_count == 0, "PDE while SR_REQ is set");
    check(sre_count == 1 && sr_active, "no self-refresh on an idle channel");
    cfg.sr_request = 1'b0;
    cfg.pd_enable = 1'b0;
    wait_for("release after self-refresh", 400, WATCH_RELEASE);
    idle(10);
    check(!pwr_arb_hold && !sr_active, "arbiters held after self-refresh");
  endtask

  // EXIT SPACING
  // The wake-up or the SR_REQ clear is given in the cycle the sequencer puts out the entry
  // command, so the exit must land exactly in the first cycle that tCKE allows.
  task automatic test_exit_at_tcke(input bit self_refresh, input int cke);
    int waited;

    cfg.timing.cke = 8'(cke);
    pde_count = 0;
    pdx_count = 0;
    sre_count = 0;
    srx_count = 0;
    if (self_refresh) cfg.sr_request = 1'b1;
    else begin
      cfg.pd_enable = 1'b1;
      cfg.pd_idle_cycles = 16'd4;
    end

    waited = 0;
    while (pwr_row_cmd[0].cmd != (self_refresh ? ROW_SRE : ROW_PDE) && waited < 300) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 300, $sformatf("no %s for the exit spacing test", self_refresh ? "SRE" : "PDE"));
    if (self_refresh) cfg.sr_request = 1'b0;
    else port_active[$urandom_range(0, 3)] = 1'b1;

    waited = 0;
    while ((self_refresh ? srx_count : pdx_count) == 0 && waited < 40) begin
      @(negedge clk);
      waited++;
    end
    if (self_refresh) begin
      check(srx_count == 1 && last_srx_ck - last_sre_ck == exit_spacing_ck(cke),
            $sformatf("SRX %0d CK after SRE, expected %0d (tCKE %0d)", last_srx_ck - last_sre_ck,
                      exit_spacing_ck(cke), cke));
      wait_for("release after SRX", 400, WATCH_RELEASE);
    end else begin
      check(pdx_count == 1 && last_pdx_ck - last_pde_ck == exit_spacing_ck(cke),
            $sformatf("PDX %0d CK after PDE, expected %0d (tCKE %0d)", last_pdx_ck - last_pde_ck,
                      exit_spacing_ck(cke), cke));
      port_active = '0;
      cfg.pd_enable = 1'b0;
      wait_for("release after PDX", 40, WATCH_RELEASE);
    end
    cfg.timing.cke = TIMING_DEFAULT.cke;
    idle(10);
  endtask

  // SELF-REFRESH
  task automatic test_self_refresh(input bit clear_early);
    int request_cycle;
    int waited;

    sre_count = 0;
    srx_count = 0;
    restart_count = 0;
    for (int c = 0; c < NUM_PC; c++) queued[c] = $urandom_range(0, 30);
    port_work = 1'b1;
    idle(3);
    cfg.sr_request = 1'b1;
    request_cycle = cycle;
    idle(1);
    check(pwr_arb_hold, "arbiters not held in the cycle after SR_REQ");
    if (clear_early) begin
      idle(1);
      cfg.sr_request = 1'b0;
    end

    waited = 0;
    while (sre_count == 0 && waited < 500) begin
      @(negedge clk);
      check(pwr_arb_hold, "arbiters released before SRE");
      waited++;
    end
    check(sre_count == 1, "no SRE");
    check(queued[0] == 0 && queued[1] == 0, "SRE with work queued");
    check(!pages_open[0] && !pages_open[1], "SRE with pages open");
    check(pwr_pc_ctrl.refresh_stop, "refresh not stopped at SRE");
    idle(1);
    if (!clear_early) check(sr_active && !dfi_cke, "not in self-refresh after SRE");

    idle($urandom_range(1, 50));
    check(srx_count == 0 || clear_early, "SRX while SR_REQ is set");
    cfg.sr_request = 1'b0;
    waited = 0;
    while (srx_count == 0 && waited < 40) begin
      @(negedge clk);
      waited++;
    end
    check(srx_count == 1, "no SRX after SR_REQ cleared");
    if (clear_early) begin
      check(last_srx_ck - last_sre_ck == exit_spacing_ck(int'(cfg.timing.cke)),
            $sformatf("SRX %0d CK after SRE with SR_REQ already clear, expected %0d",
                      last_srx_ck - last_sre_ck, exit_spacing_ck(int'(cfg.timing.cke))));
    end
    waited = 0;
    while (!pwr_pc_ctrl.refresh_restart && waited < 400) begin
      check(pwr_arb_hold && pwr_pc_ctrl.hold, "released before the refresh restart");
      @(negedge clk);
      waited++;
    end
    check(pwr_pc_ctrl.refresh_restart, "no refresh restart after SRX");
    idle(1);
    check_restart(last_srx_ck + int'(cfg.timing.xs));
    wait_for("release after SRX", 4, WATCH_RELEASE);
    check(4 * (cycle + 1) >= last_srx_ck + int'(cfg.timing.xs), "released before tXS");
    idle(1);
    check(!pwr_arb_hold && !sr_active, "arbiters held after self-refresh");
    port_work = 1'b0;
    idle(40);
  endtask

  // A request granted in the cycle that raises the arbiter hold reaches an empty queue after the
  // hold. It is tried in normal operation and on a request set again inside tXS after SRX, where
  // the arbiters are released for a single cycle.
  task automatic test_sr_late_grant(input bit after_exit);
    int waited;

    waited = 0;
    while ((queued[0] != 0 || queued[1] != 0 || pwr_arb_hold) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(queued[0] == 0 && queued[1] == 0 && !pwr_arb_hold, "queues busy before the late grant");
    held_inserts = 0;

    if (after_exit) begin
      cfg.sr_request = 1'b1;
      wait_for("SRE before the late grant", 300, WATCH_SR_ACTIVE);
      port_work = 1'b1;
      srx_count = 0;
      cfg.sr_request = 1'b0;
      waited = 0;
      while (srx_count == 0 && waited < 40) begin
        @(negedge clk);
        waited++;
      end
      check(srx_count == 1, "no SRX before the late grant");
      idle($urandom_range(1, int'(cfg.timing.xs) / 8));
      check(pwr_arb_hold, "arbiters released before tXS");
      sre_count = 0;
      cfg.sr_request = 1'b1;
      waited = 0;
      while (held_inserts == 0 && waited < 400) begin
        @(negedge clk);
        waited++;
      end
      port_work = 1'b0;
    end else begin
      sre_count = 0;
      port_work = 1'b1;
      cfg.sr_request = 1'b1;
      idle(3);
      port_work = 1'b0;
    end
    check(held_inserts == NUM_PC, $sformatf("%0d requests counted after the hold, expected %0d",
                                            held_inserts, NUM_PC));

    waited = 0;
    while (sre_count == 0 && waited < 300) begin
      @(negedge clk);
      waited++;
    end
    check(sre_count == 1, "no SRE after a request granted in the cycle of the hold");
    check(queued[0] == 0 && queued[1] == 0, "SRE with work queued");
    cfg.sr_request = 1'b0;
    wait_for("release after SRX", 400, WATCH_RELEASE);
    idle(10);
  endtask

  // ROW-HAMMER HOLD-OFF
  // PDE and SRE wait while a pseudo-channel reports rh_busy. The mitigation is not activity, so an
  // entry under way keeps its hold and simply waits, and the command follows once rh_busy falls.
  int rh_clear_cycle;

  task automatic hold_rh_busy(input int pc, input int cycles, input bit self_refresh);
    int entries;
    rh_busy[pc] = 1'b1;
    repeat (cycles) begin
      @(negedge clk);
      entries = self_refresh ? sre_count : pde_count;
      check(entries == 0, $sformatf("%s while PC%0d reports rh_busy",
                                    self_refresh ? "SRE" : "PDE", pc));
    end
    rh_busy[pc] = 1'b0;
    rh_clear_cycle = cycle;
  endtask

  task automatic test_pd_held_by_rh_busy(input bit during_entry);
    int pc;
    int waited;

    pc = $urandom_range(0, NUM_PC - 1);
    cfg.pd_enable = 1'b1;
    cfg.pd_idle_cycles = 16'd6;
    for (int c = 0; c < NUM_PC; c++) pages_open[c] = 1'b1;
    pde_count = 0;
    pdx_count = 0;
    port_active = 4'b0010;
    idle(1);
    port_active = '0;

    if (during_entry) begin
      waited = 0;
      while (!pwr_pc_ctrl.hold && waited < 100) begin
        @(negedge clk);
        waited++;
      end
      check(pwr_pc_ctrl.hold && pwr_pc_ctrl.close_all, "no power-down entry before rh_busy");
      idle($urandom_range(0, 8));
      fork
        hold_rh_busy(pc, $urandom_range(30, 90), 1'b0);
        while (rh_busy[pc]) begin
          check(pwr_pc_ctrl.hold && pwr_pc_ctrl.close_all,
                "power-down entry abandoned while rh_busy was high");
          @(negedge clk);
        end
      join
    end else begin
      hold_rh_busy(pc, $urandom_range(60, 120), 1'b0);
    end

    wait_pd_entry(100);
    check(last_pde_ck / 4 > rh_clear_cycle, $sformatf(
          "PDE in cycle %0d, rh_busy low from cycle %0d", last_pde_ck / 4, rh_clear_cycle));
    check(!pages_open[0] && !pages_open[1], "PDE with pages open");
    idle(1);
    check(pd_active && !dfi_cke, "not in power-down after PDE");
    leave_power_down();
  endtask

  task automatic test_sr_held_by_rh_busy();
    int pc;

    pc = $urandom_range(0, NUM_PC - 1);
    sre_count = 0;
    srx_count = 0;
    for (int c = 0; c < NUM_PC; c++) begin
      queued[c] = $urandom_range(0, 10);
      pages_open[c] = 1'b1;
    end
    cfg.sr_request = 1'b1;
    idle($urandom_range(0, 20));
    hold_rh_busy(pc, $urandom_range(80, 150), 1'b1);
    check(pwr_arb_hold, "arbiters released while self-refresh entry waits");

    wait_for("SRE after rh_busy fell", 100, WATCH_SR_ACTIVE);
    idle(1);
    check(sre_count == 1 && last_sre_ck / 4 > rh_clear_cycle, $sformatf(
          "SRE in cycle %0d, rh_busy low from cycle %0d", last_sre_ck / 4, rh_clear_cycle));
    check(queued[0] == 0 && queued[1] == 0 && !pages_open[0] && !pages_open[1],
          "SRE with work queued or pages open");
    cfg.sr_request = 1'b0;
    wait_for("release after self-refresh", 400, WATCH_RELEASE);
    idle(10);
    check(srx_count == 1 && !pwr_arb_hold && !sr_active, "self-refresh did not end");
  endtask

  // TESTS
  localparam int EXIT_CKE[8] = '{1, 3, 4, 5, 8, 9, 12, 60};

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg = '0;
    cfg.timing = TIMING_DEFAULT;
    cfg.pd_enable = 1'b0;
    cfg.pd_idle_cycles = 16'd256;
    set_default_table();

    // default table from a register start
    reset_dut();
    run_init(1'b0);
    check(seen.size() == 14, $sformatf("default table gave %0d commands, expected 14",
                                       seen.size()));

    // power-down, woken by each cause, and with a long tCKE
    check(!pwr_scrub_pause, "scrub paused after initialization");
    for (int kind = 0; kind < 4; kind++) test_power_down(kind);
    test_pd_blocked_by_scrub();
    cfg.timing.cke = 8'd60;
    test_power_down(0);
    cfg.timing.cke = TIMING_DEFAULT.cke;
    test_pd_abort();
    test_pd_refresh_not_activity();
    test_pd_idle_count();
    test_pd_blocked_by_sr();
    test_pd_held_by_rh_busy(1'b0);
    test_pd_held_by_rh_busy(1'b1);
    test_sr_held_by_rh_busy();

    // self-refresh, and a request cleared during the drain
    test_self_refresh(1'b0);
    test_self_refresh(1'b1);
    test_sr_late_grant(1'b0);
    test_sr_late_grant(1'b1);

    // exits at exactly tCKE, rounded up to a cycle
    foreach (EXIT_CKE[i]) begin
      test_exit_at_tcke(1'b0, EXIT_CKE[i]);
      test_exit_at_tcke(1'b1, EXIT_CKE[i]);
    end
    for (int run = 0; run < 4; run++) test_exit_at_tcke(run % 2 == 1, $urandom_range(1, 80));

    // SR_REQ set before the start takes effect after INIT_DONE
    phy_delay = 25;
    reset_dut();
    cfg.sr_request = 1'b1;
    set_random_table();
    run_init(1'b1);
    wait_for("SRE after init", 200, WATCH_SR_ACTIVE);
    cfg.sr_request = 1'b0;
    idle(200);
    check(!sr_active && !pwr_arb_hold, "self-refresh after init did not end");

    // random tables and a reset in the middle of power-down
    for (int run = 0; run < 6; run++) begin
      phy_delay = $urandom_range(1, 30);
      reset_dut();
      set_random_table();
      run_init(run % 2 == 1);
      cfg.pd_enable = 1'b1;
      cfg.pd_idle_cycles = 16'd3;
      idle(60);
      rst_n = 1'b0;
      idle(1);
      check(!dfi_cke && !dfi_reset_n && !pd_active, "reset in power-down did not clear the DFI");
      cfg.pd_enable = 1'b0;
    end

    idle(2);
    $display("init_power: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "init_power: failed");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "init_power: timeout");
  end

endmodule
