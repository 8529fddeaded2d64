// One pseudo-channel engine: queues, page policy, bank timing, scheduler and refresh.
module sbm_pc
  import sbm_pkg::*;
#(
    parameter int unsigned PC_ID = 0
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  cfg_t                                                cfg,
    input  rd_insert_t     [INSERT_LANES-1:0]                   rd_insert,
    input  wr_insert_t     [INSERT_LANES-1:0]                   wr_insert,
    output queue_credit_t                                       pc_queue_credit,
    output row_cmd_t                                            pc_row_cmd,
    output col_cmd_t       [   COL_SLOTS-1:0]                   pc_col_cmd,
    output wrdata_phase_t  [  NUM_PHASES-1:0]                   pc_wrdata,
    output rd_issue_t      [   COL_SLOTS-1:0]                   pc_rd_issue,
    output logic           [   COL_SLOTS-1:0][AXI_DATA_W-1:0]   pc_fwd_data,
    input  logic           [             1:0]                   rr_tag_credit,
    input  logic           [             1:0]                   rr_fwd_credit,
    input  pwr_pc_ctrl_t                                        pwr_pc_ctrl,
    output pc_pwr_status_t                                      pc_pwr_status,
    output logic                                                pc_refab_ready,
    input  logic                                                peer_refab_ready,
    output pc_event_t                                           pc_events
);
endmodule
