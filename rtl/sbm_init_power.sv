// Init table sequencer, idle power-down and self-refresh control.
module sbm_init_power
  import sbm_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  cfg_t                               cfg,
    input  init_entry_t    [INIT_ENTRIES-1:0]  init_table,
    input  logic                               regs_init_start,
    input  logic                               init_auto_start,
    input  logic                               dfi_init_complete,
    output logic                               pwr_dfi_reset_n,
    output logic                               pwr_dfi_cke,
    output logic                               pwr_dfi_init_start,
    output row_cmd_t       [      NUM_PC-1:0]  pwr_row_cmd,
    output logic                               pwr_bus_own,
    output pwr_pc_ctrl_t                       pwr_pc_ctrl,
    input  pc_pwr_status_t [      NUM_PC-1:0]  pc_pwr_status,
    input  logic           [   NUM_PORTS-1:0]  port_active,
    output logic                               pwr_arb_hold,
    output logic                               pwr_init_started,
    output logic                               pwr_init_done,
    output logic                               pwr_pd_active,
    output logic                               pwr_sr_active
);
endmodule
