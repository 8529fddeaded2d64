// Write reorder queue with its CAM, payload, write data buffer and RAW lookup.
module sbm_write_queue
  import sbm_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  wr_insert_t  [INSERT_LANES-1:0]                       wr_insert,
    input  rd_insert_t  [INSERT_LANES-1:0]                       rd_insert,
    output raw_resp_t   [INSERT_LANES-1:0]                       wq_raw_resp,
    input  fwd_pin_t    [INSERT_LANES-1:0]                       rq_fwd_pin,
    output wr_tag_t     [   COL_SLOTS-1:0]                       wq_wr_tag,
    input  bank_ready_t [   NUM_BANKS-1:0]                       timing_bank_ready,
    input  hit_update_t [ HIT_UPDATES-1:0]                       policy_hit_update,
    input  logic        [ QUEUE_DEPTH-1:0]                       policy_bypass_inc,
    input  q_pick_t     [   COL_SLOTS-1:0]                       sched_pick,
    output q_view_t     [ QUEUE_DEPTH-1:0]                       wq_view,
    output q_issue_t    [   COL_SLOTS-1:0]                       wq_issue,
    input  wbuf_read_t  [   COL_SLOTS-1:0]                       sched_wbuf_read,
    output logic        [   COL_SLOTS-1:0][AXI_DATA_W-1:0]       wq_wbuf_data,   // one cycle after sched_wbuf_read
    output logic        [   COL_SLOTS-1:0][AXI_STRB_W-1:0]       wq_wbuf_strb,
    output logic        [             1:0]                       wq_credit,
    output logic        [             1:0]                       wq_wbuf_even_credit,
    output logic        [             1:0]                       wq_wbuf_odd_credit,
    output logic        [    QCOUNT_W-1:0]                       wq_count
);
endmodule
