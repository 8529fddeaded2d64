// Read reorder queue: CAM, payload RAM and free list, RAW wait and forward flags.
module sbm_read_queue
  import sbm_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  rd_insert_t  [INSERT_LANES-1:0]         rd_insert,
    input  raw_resp_t   [INSERT_LANES-1:0]         wq_raw_resp,     // same cycle as rd_insert
    output fwd_pin_t    [INSERT_LANES-1:0]         rq_fwd_pin,
    input  wr_tag_t     [   COL_SLOTS-1:0]         wq_wr_tag,       // writes picked this cycle
    input  bank_ready_t [   NUM_BANKS-1:0]         timing_bank_ready,
    input  hit_update_t [ HIT_UPDATES-1:0]         policy_hit_update,
    input  logic        [ QUEUE_DEPTH-1:0]         policy_bypass_inc,
    input  q_pick_t     [   COL_SLOTS-1:0]         sched_pick,
    output q_view_t     [ QUEUE_DEPTH-1:0]         rq_view,
    output q_issue_t    [   COL_SLOTS-1:0]         rq_issue,        // one cycle after sched_pick
    output logic        [             1:0]         rq_credit,       // entries freed this cycle
    output logic        [    QCOUNT_W-1:0]         rq_count
);
endmodule
