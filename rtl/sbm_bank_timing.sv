// Per-bank state and every inter-command timing constraint of one pseudo-channel.
module sbm_bank_timing
  import sbm_pkg::*;
#(
    parameter int unsigned PC_ID = 0
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  cfg_t                                 cfg,
    input  row_cmd_t                             sched_row_cmd,     // picked this cycle
    input  col_cmd_t    [COL_SLOTS-1:0]          sched_col_cmd,     // picked this cycle, DRAM columns only
    output bank_ready_t [NUM_BANKS-1:0]          timing_bank_ready, // for the next cycle
    output logic                                 timing_prea_ok,
    output logic                                 timing_refab_ok,
    output logic                                 timing_all_closed
);
endmodule
