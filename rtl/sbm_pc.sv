// One pseudo-channel engine: queues, policy, timing, scheduler, refresh and row-hammer tracker.
module sbm_pc
  import sbm_pkg::*;
#(
    parameter int unsigned PC_ID = 0
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  cfg_t                                              cfg,
    input  logic                                              init_start,
    input  rd_insert_t     [INSERT_LANES-1:0]                 rd_insert,
    input  wr_insert_t     [INSERT_LANES-1:0]                 wr_insert,
    input  pend_tag_t      [   PEND_TAGS-1:0]                 rd_pend_tag,
    input  pend_tag_t      [   PEND_TAGS-1:0]                 wr_pend_tag,
    input  bank_mask_t                                        rd_ahead_mask,
    output queue_credit_t                                     pc_queue_credit,
    output row_cmd_t                                          pc_row_cmd,
    output col_cmd_t       [   COL_SLOTS-1:0]                 pc_col_cmd,
    output wrdata_phase_t  [  NUM_PHASES-1:0]                 pc_wrdata,
    output rd_issue_t      [   COL_SLOTS-1:0]                 pc_rd_issue,
    output logic           [   COL_SLOTS-1:0][AXI_DATA_W-1:0] pc_fwd_data,
    input  logic           [             1:0]                 rr_tag_credit,
    input  logic           [             1:0]                 rr_fwd_credit,
    input  rmw_fill_t      [   COL_SLOTS-1:0]                 rr_rmw_fill,
    input  logic                                              arb_rmw_wait,
    output logic           [             1:0]                 pc_rd_lanes_taken,
    input  pwr_pc_ctrl_t                                      pwr_pc_ctrl,
    output pc_pwr_status_t                                    pc_pwr_status,
    output logic                                              pc_refab_ready,
    input  logic                                              peer_refab_ready,
    output pc_event_t                                         pc_events
);

  // QUEUES
  raw_resp_t   [INSERT_LANES-1:0]                      wq_raw_resp;
  fwd_pin_t    [INSERT_LANES-1:0]                      rq_fwd_pin;
  wr_tag_t     [INSERT_LANES-1:0]                      rq_raw_wait;
  wr_tag_t     [   COL_SLOTS-1:0]                      wq_wr_tag;
  q_view_t     [ QUEUE_DEPTH-1:0]                      rq_view;
  q_view_t     [ QUEUE_DEPTH-1:0]                      wq_view;
  q_issue_t    [   COL_SLOTS-1:0]                      rq_issue;
  q_issue_t    [   COL_SLOTS-1:0]                      wq_issue;
  logic        [             1:0]                      rq_credit;
  logic        [             1:0]                      wq_credit;
  logic        [             1:0]                      wq_wbuf_even_credit;
  logic        [             1:0]                      wq_wbuf_odd_credit;
  logic        [    QCOUNT_W-1:0]                      rq_count;
  logic        [    QCOUNT_W-1:0]                      wq_count;
  logic        [   COL_SLOTS-1:0][     AXI_DATA_W-1:0] wq_wbuf_data;
  logic        [   COL_SLOTS-1:0][     AXI_STRB_W-1:0] wq_wbuf_strb;
  logic        [ QUEUE_DEPTH-1:0]                      wq_complete;
  logic        [ QUEUE_DEPTH-1:0]                      wq_no_column;
  rmw_insert_t [INSERT_LANES-1:0]                      wq_rmw_insert;
  logic        [             1:0]                      wq_rmw_lanes;
  logic        [             1:0]                      wq_rmw_credit;

  // READ-MODIFY-WRITE
  rmw_read_t   [   COL_SLOTS-1:0]                      sched_rmw_read;
  logic        [   COL_SLOTS-1:0][     AXI_DATA_W-1:0] rmw_wbuf_data;
  logic        [   COL_SLOTS-1:0][     AXI_STRB_W-1:0] rmw_wbuf_strb;
  logic        [   COL_SLOTS-1:0][ECC_BLOCK_WORDS-1:0] rmw_wbuf_poison;
  logic        [   COL_SLOTS-1:0]                      sched_rmw_free;
  logic        [   COL_SLOTS-1:0][      RMW_IDX_W-1:0] sched_rmw_free_entry;
  logic        [             1:0]                      sched_scrub_read;
  logic        [             1:0]                      sched_scrub_wb;

  // SCHEDULER, POLICY, TIMING AND REFRESH
  bank_ready_t [   NUM_BANKS-1:0]                      timing_bank_ready;
  logic                                                timing_prea_ok;
  logic                                                timing_refab_ok;
  logic                                                timing_all_closed;
  hit_update_t [ HIT_UPDATES-1:0]                      policy_hit_update;
  logic        [ QUEUE_DEPTH-1:0]                      policy_rq_bypass_inc;
  logic        [ QUEUE_DEPTH-1:0]                      policy_wq_bypass_inc;
  logic                                                timing_faw_ok_after_act;
  logic        [ QUEUE_DEPTH-1:0]                      policy_blocked;
  logic        [ QUEUE_DEPTH-1:0]                      policy_near_blocked;
  bank_mask_t                                          policy_ap_bank;
  bank_mask_t                                          policy_ap_switch;
  bank_mask_t                                          policy_pre_want;
  bank_mask_t                                          policy_hold_close;
  bank_mask_t                                          policy_bank_hit;
  bank_mask_t                                          policy_bank_wanted;
  logic                                                policy_bypass_event;
  logic                                                policy_disable_event;
  col_issue_t  [   COL_SLOTS-1:0]                      sched_col_issue;
  row_cmd_t                                            sched_row_issue;
  wbuf_read_t  [   COL_SLOTS-1:0]                      sched_wbuf_read;
  logic                                                sched_dir_write;
  logic                                                sched_idle;
  logic                                                sched_pipe_empty;
  logic                                                sched_closed;
  bank_mask_t                                          sched_act_event;
  logic                                                sched_rfm_event;
  bank_mask_t                                          sched_hit_event;
  logic                                                sched_hold_pre_event;
  logic        [             2:0]                      sched_busy_phases;
  ref_req_t                                            refresh_req;
  bank_mask_t                                          refresh_urgent;
  logic                                                refresh_due;
  logic                                                refresh_limit;
  bank_mask_t                                          timing_refreshing;

  // ROW-HAMMER TRACKER
  rfm_req_t                                            rh_rfm_req;
  bank_mask_t                                          rh_owed;
  bank_mask_t                                          rh_act_block;
  logic                                                rh_busy;
  logic                                                rh_overflow_event;
  bank_mask_t                                          urgent_bank;  // refresh or mitigation owed

  sbm_read_queue u_read_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_insert        (rd_insert),
      .wq_raw_resp      (wq_raw_resp),
      .wq_rmw_insert    (wq_rmw_insert),
      .rq_fwd_pin       (rq_fwd_pin),
      .rq_raw_wait      (rq_raw_wait),
      .wq_wr_tag        (wq_wr_tag),
      .timing_bank_ready(timing_bank_ready),
      .policy_hit_update(policy_hit_update),
      .policy_bypass_inc(policy_rq_bypass_inc),
      .sched_col_issue  (sched_col_issue),
      .rq_view          (rq_view),
      .rq_issue         (rq_issue),
      .rq_credit        (rq_credit),
      .rq_count         (rq_count)
  );

  sbm_write_queue u_write_queue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ecc_enable          (cfg.ecc_enable),
      .wr_insert           (wr_insert),
      .rd_insert           (rd_insert),
      .wq_raw_resp         (wq_raw_resp),
      .rq_fwd_pin          (rq_fwd_pin),
      .wq_wr_tag           (wq_wr_tag),
      .timing_bank_ready   (timing_bank_ready),
      .policy_hit_update   (policy_hit_update),
      .policy_bypass_inc   (policy_wq_bypass_inc),
      .sched_col_issue     (sched_col_issue),
      .wq_view             (wq_view),
      .wq_issue            (wq_issue),
      .sched_wbuf_read     (sched_wbuf_read),
      .wq_wbuf_data        (wq_wbuf_data),
      .wq_wbuf_strb        (wq_wbuf_strb),
      .wq_credit           (wq_credit),
      .wq_wbuf_even_credit (wq_wbuf_even_credit),
      .wq_wbuf_odd_credit  (wq_wbuf_odd_credit),
      .wq_count            (wq_count),
      .wq_complete         (wq_complete),
      .wq_no_column        (wq_no_column),
      .rr_rmw_fill         (rr_rmw_fill),
      .sched_rmw_free      (sched_rmw_free),
      .sched_rmw_free_entry(sched_rmw_free_entry),
      .wq_rmw_insert       (wq_rmw_insert),
      .wq_rmw_lanes        (wq_rmw_lanes),
      .wq_rmw_credit       (wq_rmw_credit)
  );

  sbm_rmw_buffer u_rmw_buffer (
      .clk            (clk),
      .rst_n          (rst_n),
      .rr_rmw_fill    (rr_rmw_fill),
      .sched_rmw_read (sched_rmw_read),
      .wq_wbuf_data   (wq_wbuf_data),
      .wq_wbuf_strb   (wq_wbuf_strb),
      .rmw_wbuf_data  (rmw_wbuf_data),
      .rmw_wbuf_strb  (rmw_wbuf_strb),
      .rmw_wbuf_poison(rmw_wbuf_poison)
  );

  sbm_page_policy u_page_policy (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg                 (cfg),
      .rq_view             (rq_view),
      .wq_view             (wq_view),
      .wq_no_column        (wq_no_column),
      .refresh_urgent      (urgent_bank),
      .sched_dir_write     (sched_dir_write),
      .sched_col_issue     (sched_col_issue),
      .sched_row_issue     (sched_row_issue),
      .rd_pend_tag         (rd_pend_tag),
      .wr_pend_tag         (wr_pend_tag),
      .timing_bank_ready   (timing_bank_ready),
      .policy_hit_update   (policy_hit_update),
      .policy_rq_bypass_inc(policy_rq_bypass_inc),
      .policy_wq_bypass_inc(policy_wq_bypass_inc),
      .policy_blocked      (policy_blocked),
      .policy_near_blocked (policy_near_blocked),
      .policy_ap_bank      (policy_ap_bank),
      .policy_ap_switch    (policy_ap_switch),
      .policy_pre_want     (policy_pre_want),
      .policy_hold_close   (policy_hold_close),
      .policy_bank_hit     (policy_bank_hit),
      .policy_bank_wanted  (policy_bank_wanted),
      .policy_bypass_event (policy_bypass_event),
      .policy_disable_event(policy_disable_event)
  );

  sbm_bank_timing #(
      .PC_ID(PC_ID)
  ) u_bank_timing (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .sched_row_issue        (sched_row_issue),
      .sched_col_issue        (sched_col_issue),
      .timing_bank_ready      (timing_bank_ready),
      .timing_faw_ok_after_act(timing_faw_ok_after_act),
      .timing_prea_ok         (timing_prea_ok),
      .timing_refab_ok        (timing_refab_ok),
      .timing_all_closed      (timing_all_closed),
      .timing_refreshing      (timing_refreshing)
  );

  sbm_refresh u_refresh (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg               (cfg),
      .pwr_pc_ctrl       (pwr_pc_ctrl),
      .sched_row_issue   (sched_row_issue),
      .policy_bank_hit   (policy_bank_hit),
      .policy_bank_wanted(policy_bank_wanted),
      .port_bank_ahead   (rd_ahead_mask),
      .sched_idle        (sched_idle),
      .timing_refreshing (timing_refreshing),
      .rh_owed           (rh_owed),
      .refresh_req       (refresh_req),
      .refresh_urgent    (refresh_urgent),
      .refresh_due       (refresh_due),
      .refresh_limit     (refresh_limit)
  );

  sbm_rh_tracker u_rh_tracker (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .init_start       (init_start),
      .sched_row_issue  (sched_row_issue),
      .rh_rfm_req       (rh_rfm_req),
      .rh_owed          (rh_owed),
      .rh_act_block     (rh_act_block),
      .rh_busy          (rh_busy),
      .rh_overflow_event(rh_overflow_event)
  );

  assign urgent_bank = refresh_urgent | rh_owed;

  sbm_scheduler #(
      .PC_ID(PC_ID)
  ) u_scheduler (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg                    (cfg),
      .rq_view                (rq_view),
      .wq_view                (wq_view),
      .rq_issue               (rq_issue),
      .wq_issue               (wq_issue),
      .wr_insert              (wr_insert),
      .rq_raw_wait            (rq_raw_wait),
      .timing_bank_ready      (timing_bank_ready),
      .pwr_pc_ctrl            (pwr_pc_ctrl),
      .refresh_req            (refresh_req),
      .rq_count               (rq_count),
      .wq_count               (wq_count),
      .sched_wbuf_read        (sched_wbuf_read),
      .wq_wbuf_data           (wq_wbuf_data),
      .wq_complete            (wq_complete),
      .arb_rmw_wait           (arb_rmw_wait),
      .sched_rmw_read         (sched_rmw_read),
      .rmw_wbuf_data          (rmw_wbuf_data),
      .rmw_wbuf_strb          (rmw_wbuf_strb),
      .rmw_wbuf_poison        (rmw_wbuf_poison),
      .sched_rmw_free         (sched_rmw_free),
      .sched_rmw_free_entry   (sched_rmw_free_entry),
      .sched_scrub_read       (sched_scrub_read),
      .sched_scrub_wb         (sched_scrub_wb),
      .timing_faw_ok_after_act(timing_faw_ok_after_act),
      .timing_prea_ok         (timing_prea_ok),
      .timing_refab_ok        (timing_refab_ok),
      .timing_all_closed      (timing_all_closed),
      .refresh_urgent         (refresh_urgent),
      .refresh_limit          (refresh_limit),
      .rh_rfm_req             (rh_rfm_req),
      .rh_act_block           (rh_act_block),
      .sched_idle             (sched_idle),
      .policy_blocked         (policy_blocked),
      .policy_near_blocked    (policy_near_blocked),
      .policy_ap_bank         (policy_ap_bank),
      .policy_ap_switch       (policy_ap_switch),
      .policy_pre_want        (policy_pre_want),
      .policy_hold_close      (policy_hold_close),
      .sched_col_issue        (sched_col_issue),
      .sched_row_issue        (sched_row_issue),
      .sched_dir_write        (sched_dir_write),
      .pc_row_cmd             (pc_row_cmd),
      .pc_col_cmd             (pc_col_cmd),
      .pc_wrdata              (pc_wrdata),
      .pc_rd_issue            (pc_rd_issue),
      .pc_fwd_data            (pc_fwd_data),
      .rr_tag_credit          (rr_tag_credit),
      .rr_fwd_credit          (rr_fwd_credit),
      .peer_refab_ready       (peer_refab_ready),
      .sched_refab_ready      (pc_refab_ready),
      .sched_pipe_empty       (sched_pipe_empty),
      .sched_closed           (sched_closed),
      .sched_act_event        (sched_act_event),
      .sched_rfm_event        (sched_rfm_event),
      .sched_hit_event        (sched_hit_event),
      .sched_hold_pre_event   (sched_hold_pre_event),
      .sched_busy_phases      (sched_busy_phases)
  );

  // CREDITS, STATUS AND EVENTS
  assign pc_queue_credit = '{
          rq_entries: rq_credit,
          wq_entries: wq_credit,
          wbuf_even: wq_wbuf_even_credit,
          wbuf_odd: wq_wbuf_odd_credit,
          rmw_entries: wq_rmw_credit
      };

  assign pc_rd_lanes_taken = wq_rmw_lanes;

  // A scrub sits in the insert lanes for a cycle before the write queue counts it.
  logic scrub_inserting;

  assign scrub_inserting = (wr_insert[0].valid && wr_insert[0].scrub) ||
      (wr_insert[1].valid && wr_insert[1].scrub);

  assign pc_pwr_status = '{
          empty: rq_count == '0 && wq_count == '0 && sched_pipe_empty && !scrub_inserting,
          closed: sched_closed,
          refresh_due: refresh_due,
          rh_busy: rh_busy
      };

  assign pc_events = '{
          act: sched_act_event,
          hit: sched_hit_event,
          bypass: policy_bypass_event,
          policy_disable: policy_disable_event,
          hold_pre: sched_hold_pre_event,
          busy_phases: sched_busy_phases,
          scrub_read: sched_scrub_read,
          scrub_wb: sched_scrub_wb,
          rfm: sched_rfm_event,
          rh_overflow: rh_overflow_event
      };

endmodule
