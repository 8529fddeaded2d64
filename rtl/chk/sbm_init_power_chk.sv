// Invariants of the init and power sequencer.
module sbm_init_power_chk
  import sbm_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input row_cmd_t       [NUM_PC-1:0] pwr_row_cmd,
    input logic                        pwr_bus_own,
    input pwr_pc_ctrl_t                pwr_pc_ctrl,
    input pc_pwr_status_t [NUM_PC-1:0] pc_pwr_status,
    input logic                        pwr_arb_hold,
    input logic                        pwr_dfi_reset_n,
    input logic                        pwr_dfi_init_start,
    input logic                        pwr_init_started,
    input logic                        pwr_init_done,
    input logic                        pwr_pd_active,
    input logic                        pwr_sr_active
);

  logic all_closed_empty;
  logic all_empty;
  logic any_rh_busy;

  always_comb begin
    all_closed_empty = 1'b1;
    all_empty = 1'b1;
    any_rh_busy = 1'b0;
    for (int c = 0; c < NUM_PC; c++) begin
      all_closed_empty &= pc_pwr_status[c].closed && pc_pwr_status[c].empty;
      all_empty &= pc_pwr_status[c].empty;
      any_rh_busy |= pc_pwr_status[c].rh_busy;
    end
  end

  // BUS OWNERSHIP
  for (genvar c = 0; c < NUM_PC; c++) begin : g_pc
    a_cmd_needs_bus :
    assert property (@(posedge clk) disable iff (!rst_n)
        (pwr_row_cmd[c].cmd != ROW_NOP) |-> pwr_bus_own)
    else $error("init_power: command %0d on PC%0d without the bus", pwr_row_cmd[c].cmd, c);
  end

  a_channel_cmd_phase0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pwr_row_cmd[1].cmd inside {ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX}))
  else $error("init_power: channel command on the PC1 slot");

  a_bus_own_holds_pcs :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_bus_own |-> pwr_pc_ctrl.hold)
  else $error("init_power: bus taken while the pseudo-channels run");

  // POWER ENTRY
  a_entry_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pwr_row_cmd[0].cmd inside {ROW_PDE, ROW_SRE}) |-> $past(
      all_closed_empty
  ))
  else $error("init_power: PDE or SRE with a bank open or work queued");

  a_entry_without_mitigation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pwr_row_cmd[0].cmd inside {ROW_PDE, ROW_SRE}) |-> $past(
      !any_rh_busy
  ))
  else $error("init_power: PDE or SRE with a mitigation owed or an ACT in the tracker pipeline");

  a_sr_holds_arbiters :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_sr_active |-> pwr_arb_hold)
  else $error("init_power: arbiters released in self-refresh");

  a_one_power_state :
  assert property (@(posedge clk) disable iff (!rst_n) !(pwr_pd_active && pwr_sr_active))
  else $error("init_power: power-down and self-refresh at once");

  // SELF-REFRESH ENTRY
  // The pseudo-channels issue nothing while held, so a request that reaches a queue after the
  // close has begun is never served and SRE never comes.
  a_sr_close_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pwr_arb_hold && pwr_pc_ctrl.close_all) |-> all_empty)
  else $error("init_power: work queued while closing for self-refresh");

  // The close waits at most for read data, a write recovery and a precharge, for a refresh in
  // progress, or for the RFMs still owed, which is a few hundred cycles at most with the widest
  // timing registers.
  localparam int unsigned CLOSE_COUNT_W = 11;
  localparam logic [CLOSE_COUNT_W-1:0] SR_CLOSE_LIMIT = 11'd1024;

  logic sr_closing;
  logic [CLOSE_COUNT_W-1:0] close_cycles_q;

  assign sr_closing = pwr_arb_hold && pwr_pc_ctrl.close_all && !pwr_bus_own;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_cycles_q <= '0;
    end else if (!sr_closing) begin
      close_cycles_q <= '0;
    end else if (close_cycles_q < SR_CLOSE_LIMIT) begin
      close_cycles_q <= close_cycles_q + 1'b1;
    end
  end

  a_sr_close_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) close_cycles_q < SR_CLOSE_LIMIT)
  else $error("init_power: no SRE %0d cycles after the close began", SR_CLOSE_LIMIT);

  // INIT
  a_init_start_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_dfi_init_start |-> pwr_dfi_reset_n)
  else $error("init_power: DFI init start with the DRAM in reset");

  a_started_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_init_started |=> pwr_init_started)
  else $error("init_power: INIT_STARTED fell");

  a_done_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_init_done |=> pwr_init_done)
  else $error("init_power: INIT_DONE fell");

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_init_done |-> pwr_init_started)
  else $error("init_power: INIT_DONE without INIT_STARTED");

  a_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      pwr_pc_ctrl.refresh_restart |=> !pwr_pc_ctrl.refresh_restart)
  else $error("init_power: refresh restart longer than one cycle");

endmodule

bind sbm_init_power sbm_init_power_chk u_init_power_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pwr_row_cmd       (pwr_row_cmd),
    .pwr_bus_own       (pwr_bus_own),
    .pwr_pc_ctrl       (pwr_pc_ctrl),
    .pc_pwr_status     (pc_pwr_status),
    .pwr_arb_hold      (pwr_arb_hold),
    .pwr_dfi_reset_n   (pwr_dfi_reset_n),
    .pwr_dfi_init_start(pwr_dfi_init_start),
    .pwr_init_started  (pwr_init_started),
    .pwr_init_done     (pwr_init_done),
    .pwr_pd_active     (pwr_pd_active),
    .pwr_sr_active     (pwr_sr_active)
);
