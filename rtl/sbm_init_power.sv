// Init table sequencer, idle power-down and self-refresh control.
module sbm_init_power
  import sbm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  cfg_t                              cfg,
    input  init_entry_t    [INIT_ENTRIES-1:0] init_table,
    input  logic                              regs_init_start,
    input  logic                              init_auto_start,
    input  logic                              dfi_init_complete,
    output logic                              pwr_dfi_reset_n,
    output logic                              pwr_dfi_cke,
    output logic                              pwr_dfi_init_start,
    output row_cmd_t       [      NUM_PC-1:0] pwr_row_cmd,
    output logic                              pwr_bus_own,
    output pwr_pc_ctrl_t                      pwr_pc_ctrl,
    input  pc_pwr_status_t [      NUM_PC-1:0] pc_pwr_status,
    input  logic           [   NUM_PORTS-1:0] port_active,
    input  logic           [      NUM_PC-1:0] scrub_due,
    output logic                              pwr_scrub_pause,
    output logic                              pwr_arb_hold,
    output logic                              pwr_init_started,
    output logic                              pwr_init_done,
    output logic                              pwr_pd_active,
    output logic                              pwr_sr_active
);

  // Wait after the hold before the closed status counts, because commands picked just before the
  // hold are still in the pipeline. Read data of the last read (RL + 2 CK) is waited for on top.
  localparam logic [INIT_WAIT_W-1:0] SETTLE_CYCLES = 16'd4;

  // A port granted in the cycle that raises the arbiter hold shows in the queue counts two cycles
  // later. The drain skips its first cycle to avoid holding the pseudo-channels on a request that
  // is still on its way in, which would then never issue.
  localparam logic [INIT_WAIT_W-1:0] DRAIN_SKIP_CYCLES = 16'd1;

  typedef enum logic [3:0] {
    ST_RESET,
    ST_PHY_INIT,
    ST_TABLE,
    ST_TABLE_END,
    ST_RUN,
    ST_PD_CLOSE,
    ST_PD,
    ST_PD_EXIT,
    ST_SR_DRAIN,
    ST_SR_CLOSE,
    ST_SR,
    ST_SR_EXIT
  } state_e;

  typedef logic [INIT_WAIT_W-1:0] wait_t;
  typedef logic [INIT_WAIT_W:0] ck_t;

  // Distance in CK from phase 0 of the current cycle to the time at which the next init entry may
  // be placed, or to the refresh start T0. It is kept in CK rather than cycles so that rounding
  // does not pile up over the entries.
  localparam int unsigned ANCHOR_W = INIT_WAIT_W + 3;

  typedef logic signed [ANCHOR_W-1:0] anchor_t;

  localparam anchor_t CK_PER_CYCLE = anchor_t'(4);

  // A channel that sees the restart pulse in cycle t puts its first command on the DFI two cycles
  // after our own commands of cycle t-1, so the pulse goes out while T0 is 4 to 7 CK away. The
  // release waits a cycle past T0 because the status outputs skip the DFI register.
  localparam anchor_t RESTART_LEAD_CK = anchor_t'(7);

  // CK to whole cycles, rounded up
  function automatic wait_t ck_cycles(ck_t ck);
    logic [INIT_WAIT_W+1:0] sum;
    sum = {1'b0, ck} + (INIT_WAIT_W + 2)'(3);
    return wait_t'(sum >> 2);
  endfunction

  // Countdown load that spaces two commands of this unit by at least ck
  function automatic wait_t ck_spacing(ck_t ck);
    wait_t cycles;
    cycles = ck_cycles(ck);
    return (cycles == '0) ? '0 : cycles - 1'b1;
  endfunction

  // PSEUDO-CHANNEL STATUS
  logic all_empty;
  logic all_closed;
  logic any_refresh_due;
  logic any_port_active;
  logic any_scrub_due;
  logic any_rh_busy;

  always_comb begin
    all_empty = 1'b1;
    all_closed = 1'b1;
    any_refresh_due = 1'b0;
    any_rh_busy = 1'b0;
    for (int c = 0; c < NUM_PC; c++) begin
      all_empty &= pc_pwr_status[c].empty;
      all_closed &= pc_pwr_status[c].closed;
      any_refresh_due |= pc_pwr_status[c].refresh_due;
      any_rh_busy |= pc_pwr_status[c].rh_busy;
    end
  end

  assign any_port_active = |port_active;
  assign any_scrub_due   = |scrub_due;

  // STATE
  state_e state_q;
  state_e state_d;
  wait_t wait_q;
  wait_t wait_d;
  logic [15:0] idle_q;
  logic [15:0] idle_d;
  logic [INIT_IDX_W-1:0] entry_q;
  logic [INIT_IDX_W-1:0] entry_d;
  anchor_t anchor_q;
  anchor_t anchor_d;
  logic restart_sent_q;
  logic restart_sent_d;

  // Command-stage outputs: registered with the command they belong to
  row_cmd_t [NUM_PC-1:0] cmd_q;
  row_cmd_t [NUM_PC-1:0] cmd_d;
  logic cke_level_q;
  logic cke_level_d;
  logic pd_level_q;
  logic pd_level_d;
  logic sr_level_q;
  logic sr_level_d;

  pwr_pc_ctrl_t pc_ctrl_q;
  pwr_pc_ctrl_t pc_ctrl_d;
  logic bus_own_q;
  logic bus_own_d;
  logic arb_hold_q;
  logic arb_hold_d;
  logic reset_n_q;
  logic reset_n_d;
  logic init_start_q;
  logic init_start_d;
  logic started_q;
  logic started_d;
  logic done_q;
  logic done_d;

  init_entry_t entry;
  logic wake;
  logic [INIT_WAIT_W:0] idle_next;
  logic [INIT_WAIT_W-1:0] close_wait;

  assign entry = init_table[entry_q];

  // Anchor after the current entry: a command resets it to the entry's wait, counted from the
  // command's own phase (PC1 alone is at phase 2); a NOP entry adds its wait to the running one.
  logic entry_places_cmd;
  anchor_t entry_anchor;

  assign entry_places_cmd = (entry.cmd != ROW_NOP) && (entry.pc_mask != '0);
  assign entry_anchor = entry_places_cmd ?
      anchor_t'(entry.wait_ck) + ((entry.pc_mask == 2'b10) ? anchor_t'(2) : anchor_t'(0)) :
      anchor_q + anchor_t'(entry.wait_ck);
  assign idle_next = {1'b0, idle_q} + 1'b1;
  assign close_wait = SETTLE_CYCLES + ck_cycles(ck_t'(cfg.timing.rl) + ck_t'(2));

  // Power-down entry is abandoned, or power-down left, for any of these
  assign wake = any_port_active || !all_empty || any_refresh_due || any_scrub_due ||
      cfg.sr_request || !cfg.pd_enable;

  // Sets the pseudo-channel controls for the power states
  function automatic pwr_pc_ctrl_t pc_ctrl(logic hold, logic close_all, logic refresh_stop);
    pwr_pc_ctrl_t ctrl;
    ctrl.hold = hold;
    ctrl.close_all = close_all;
    ctrl.refresh_stop = refresh_stop;
    ctrl.refresh_restart = 1'b0;
    return ctrl;
  endfunction

  function automatic row_cmd_t channel_cmd(row_cmd_e cmd);
    row_cmd_t command;
    command = '0;
    command.cmd = cmd;
    return command;
  endfunction

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    wait_d = (wait_q != '0) ? wait_q - 1'b1 : wait_q;
    idle_d = '0;
    entry_d = entry_q;
    anchor_d = anchor_q;
    restart_sent_d = restart_sent_q;
    cmd_d = '0;
    cke_level_d = cke_level_q;
    pd_level_d = pd_level_q;
    sr_level_d = sr_level_q;
    pc_ctrl_d = pc_ctrl_q;
    pc_ctrl_d.refresh_restart = 1'b0;
    bus_own_d = bus_own_q;
    arb_hold_d = arb_hold_q;
    reset_n_d = reset_n_q;
    init_start_d = init_start_q;
    started_d = started_q;
    done_d = done_q;

    unique case (state_q)
      ST_RESET: begin
        if (regs_init_start || init_auto_start) begin
          state_d = ST_PHY_INIT;
          reset_n_d = 1'b1;
          init_start_d = 1'b1;
          started_d = 1'b1;
        end
      end

      ST_PHY_INIT: begin
        if (dfi_init_complete) begin
          state_d = ST_TABLE;
          init_start_d = 1'b0;
          cke_level_d = 1'b1;
          entry_d = '0;
          anchor_d = anchor_t'(cfg.timing.xs) - CK_PER_CYCLE;
        end
      end

      // INIT TABLE
      ST_TABLE: begin
        anchor_d = anchor_q - CK_PER_CYCLE;
        if (anchor_q <= 0) begin
          for (int c = 0; c < NUM_PC; c++) begin
            if (entry.pc_mask[c] && (entry.cmd != ROW_NOP)) begin
              cmd_d[c].cmd  = entry.cmd;
              cmd_d[c].bank = entry.bank;
              cmd_d[c].row  = entry.addr;
            end
          end
          anchor_d = entry_anchor - CK_PER_CYCLE;
          entry_d  = entry_q + 1'b1;
          if (entry.last || (entry_q == INIT_IDX_W'(INIT_ENTRIES - 1))) begin
            state_d = ST_TABLE_END;
            restart_sent_d = (entry_anchor <= RESTART_LEAD_CK);
            pc_ctrl_d.refresh_restart = restart_sent_d;
          end
        end
      end

      ST_TABLE_END: begin
        anchor_d = anchor_q - CK_PER_CYCLE;
        if (!restart_sent_q && (anchor_q <= RESTART_LEAD_CK)) begin
          restart_sent_d = 1'b1;
          pc_ctrl_d.refresh_restart = 1'b1;
        end
        if (anchor_q <= -CK_PER_CYCLE) begin
          state_d = ST_RUN;
          done_d = 1'b1;
          pc_ctrl_d = pc_ctrl(1'b0, 1'b0, 1'b0);
          bus_own_d = 1'b0;
          arb_hold_d = 1'b0;
        end
      end

      // NORMAL OPERATION
      ST_RUN: begin
        if (cfg.sr_request) begin
          state_d = ST_SR_DRAIN;
          arb_hold_d = 1'b1;
          wait_d = DRAIN_SKIP_CYCLES;
        end else if (!any_port_active && all_empty && !any_refresh_due && !any_scrub_due) begin
          idle_d = idle_next[INIT_WAIT_W] ? idle_q : idle_next[INIT_WAIT_W-1:0];
          if (cfg.pd_enable && (idle_next >= {1'b0, cfg.pd_idle_cycles})) begin
            state_d = ST_PD_CLOSE;
            idle_d = '0;
            wait_d = close_wait;
            pc_ctrl_d = pc_ctrl(1'b1, 1'b1, 1'b1);
          end
        end
      end

      // POWER-DOWN
      // An owed mitigation is not activity, so the entry goes on closing and PDE waits for it.
      ST_PD_CLOSE: begin
        if (wake) begin
          state_d   = ST_RUN;
          pc_ctrl_d = pc_ctrl(1'b0, 1'b0, 1'b0);
        end else if (any_rh_busy) begin
          state_d = ST_PD_CLOSE;
        end else if ((wait_q == '0) && all_closed) begin
          state_d = ST_PD;
          cmd_d[0] = channel_cmd(ROW_PDE);
          cke_level_d = 1'b0;
          bus_own_d = 1'b1;
          pd_level_d = 1'b1;
          wait_d = ck_spacing(ck_t'(cfg.timing.cke));
        end
      end

      ST_PD: begin
        if (wake && (wait_q == '0)) begin
          state_d = ST_PD_EXIT;
          cmd_d[0] = channel_cmd(ROW_PDX);
          cke_level_d = 1'b1;
          pd_level_d = 1'b0;
          wait_d = ck_cycles(ck_t'(cfg.timing.xp));
        end
      end

      ST_PD_EXIT: begin
        if (wait_q == '0) begin
          state_d   = ST_RUN;
          pc_ctrl_d = pc_ctrl(1'b0, 1'b0, 1'b0);
          bus_own_d = 1'b0;
        end
      end

      // SELF-REFRESH
      ST_SR_DRAIN: begin
        if ((wait_q == '0) && all_empty) begin
          state_d = ST_SR_CLOSE;
          wait_d = close_wait;
          pc_ctrl_d = pc_ctrl(1'b1, 1'b1, 1'b1);
        end
      end

      ST_SR_CLOSE: begin
        if (any_rh_busy) begin
          state_d = ST_SR_CLOSE;
        end else if ((wait_q == '0) && all_closed && all_empty) begin
          state_d = ST_SR;
          cmd_d[0] = channel_cmd(ROW_SRE);
          cke_level_d = 1'b0;
          bus_own_d = 1'b1;
          sr_level_d = 1'b1;
          wait_d = ck_spacing(ck_t'(cfg.timing.cke));
        end
      end

      ST_SR: begin
        if (!cfg.sr_request && (wait_q == '0)) begin
          state_d = ST_SR_EXIT;
          cmd_d[0] = channel_cmd(ROW_SRX);
          cke_level_d = 1'b1;
          sr_level_d = 1'b0;
          anchor_d = anchor_t'(cfg.timing.xs) - CK_PER_CYCLE;
          restart_sent_d = 1'b0;
        end
      end

      ST_SR_EXIT: begin
        anchor_d = anchor_q - CK_PER_CYCLE;
        if (!restart_sent_q && (anchor_q <= RESTART_LEAD_CK)) begin
          restart_sent_d = 1'b1;
          pc_ctrl_d.refresh_restart = 1'b1;
        end
        if (anchor_q <= -CK_PER_CYCLE) begin
          state_d = ST_RUN;
          pc_ctrl_d = pc_ctrl(1'b0, 1'b0, 1'b0);
          bus_own_d = 1'b0;
          arb_hold_d = 1'b0;
        end
      end

      default: state_d = ST_RESET;
    endcase
  end

  // REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_RESET;
      wait_q <= '0;
      idle_q <= '0;
      entry_q <= '0;
      anchor_q <= '0;
      restart_sent_q <= 1'b0;
      cmd_q <= '0;
      cke_level_q <= 1'b0;
      pd_level_q <= 1'b0;
      sr_level_q <= 1'b0;
      pc_ctrl_q <= pc_ctrl(1'b1, 1'b0, 1'b1);
      bus_own_q <= 1'b1;
      arb_hold_q <= 1'b1;
      reset_n_q <= 1'b0;
      init_start_q <= 1'b0;
      started_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      state_q <= state_d;
      wait_q <= wait_d;
      idle_q <= idle_d;
      entry_q <= entry_d;
      anchor_q <= anchor_d;
      restart_sent_q <= restart_sent_d;
      cmd_q <= cmd_d;
      cke_level_q <= cke_level_d;
      pd_level_q <= pd_level_d;
      sr_level_q <= sr_level_d;
      pc_ctrl_q <= pc_ctrl_d;
      bus_own_q <= bus_own_d;
      arb_hold_q <= arb_hold_d;
      reset_n_q <= reset_n_d;
      init_start_q <= init_start_d;
      started_q <= started_d;
      done_q <= done_d;
    end
  end

  // DFI stage: the mux registers commands once more, so CKE and the power status follow by a
  // cycle. CKE is low in the cycle that carries PDE or SRE and high in the one with PDX or SRX.
  logic cke_q;
  logic pd_active_q;
  logic sr_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cke_q <= 1'b0;
      pd_active_q <= 1'b0;
      sr_active_q <= 1'b0;
    end else begin
      cke_q <= cke_level_q;
      pd_active_q <= pd_level_q;
      sr_active_q <= sr_level_q;
    end
  end

  // OUTPUTS
  assign pwr_dfi_reset_n = reset_n_q;
  assign pwr_dfi_cke = cke_q;
  assign pwr_dfi_init_start = init_start_q;
  assign pwr_row_cmd = cmd_q;
  assign pwr_bus_own = bus_own_q;
  assign pwr_pc_ctrl = pc_ctrl_q;
  assign pwr_arb_hold = arb_hold_q;
  assign pwr_init_started = started_q;
  assign pwr_init_done = done_q;
  assign pwr_pd_active = pd_active_q;
  assign pwr_sr_active = sr_active_q;

  // Scrub runs only while the DRAM is initialized and out of self-refresh. It stops as soon as
  // self-refresh is requested, so that the drain ends.
  assign pwr_scrub_pause = cfg.sr_request ||
      !(state_q inside {ST_RUN, ST_PD_CLOSE, ST_PD, ST_PD_EXIT});

endmodule
