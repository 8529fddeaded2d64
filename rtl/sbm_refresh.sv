// Refresh manager: per-bank and all-bank schedules, debt, postponement and pull-in.
module sbm_refresh
  import sbm_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  cfg_t                        cfg,
    input  pwr_pc_ctrl_t                pwr_pc_ctrl,
    input  row_cmd_t                    sched_row_cmd,      // picked this cycle
    input  bank_mask_t                  policy_bank_hit,    // banks with queued hits
    input  logic                        sched_idle,         // no queued request
    output ref_req_t                    refresh_req,
    output bank_mask_t                  refresh_urgent,     // policy-disabled, no new ACT
    output logic                        refresh_due
);
endmodule
