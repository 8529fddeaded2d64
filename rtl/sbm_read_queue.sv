// Read reorder queue: CAM, payload RAM and free list, RAW wait and forward flags.
module sbm_read_queue
  import sbm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  rd_insert_t  [INSERT_LANES-1:0] rd_insert,
    input  raw_resp_t   [INSERT_LANES-1:0] wq_raw_resp,        // same cycle as rd_insert
    output fwd_pin_t    [INSERT_LANES-1:0] rq_fwd_pin,
    input  wr_tag_t     [   COL_SLOTS-1:0] wq_wr_tag,          // writes picked this cycle
    input  bank_ready_t [   NUM_BANKS-1:0] timing_bank_ready,
    input  hit_update_t [ HIT_UPDATES-1:0] policy_hit_update,
    input  logic        [ QUEUE_DEPTH-1:0] policy_bypass_inc,
    input  q_pick_t     [   COL_SLOTS-1:0] sched_pick,
    output q_view_t     [ QUEUE_DEPTH-1:0] rq_view,
    output q_issue_t    [   COL_SLOTS-1:0] rq_issue,           // one cycle after sched_pick
    output logic        [             1:0] rq_credit,          // entries freed this cycle
    output logic        [    QCOUNT_W-1:0] rq_count
);

  localparam int unsigned AUX_W = 1;  // forward flag

  q_view_t [ QUEUE_DEPTH-1:0]             cam_view;
  logic    [ QUEUE_DEPTH-1:0]             cam_issued;
  logic    [ QUEUE_DEPTH-1:0][ AUX_W-1:0] cam_aux;
  logic    [INSERT_LANES-1:0][QIDX_W-1:0] cam_push_ptr;
  logic    [   COL_SLOTS-1:0]             cam_issue_valid;
  logic    [   COL_SLOTS-1:0][QIDX_W-1:0] cam_issue_ptr;
  logic    [   COL_SLOTS-1:0][PORT_W-1:0] cam_issue_port;
  col_t    [   COL_SLOTS-1:0]             cam_issue_col;
  logic    [   COL_SLOTS-1:0][ AUX_W-1:0] cam_issue_aux;
  // The read queue has no stale marks and finds its payload through the issue pointers.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ QUEUE_DEPTH-1:0]             cam_stale;
  logic    [ QUEUE_DEPTH-1:0][QIDX_W-1:0] cam_ptr;
  /* verilator lint_on UNUSEDSIGNAL */

  // WRITE TAGS
  // Tags are registered before they release waiting reads, which keeps the pick path of the
  // write queue out of this queue's next-state logic. A read whose write was picked in its own
  // insert cycle is released one cycle later by the registered tag.
  wr_tag_t [   COL_SLOTS-1:0]             wr_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_tag_q <= '0;
    end else begin
      wr_tag_q <= wq_wr_tag;
    end
  end

  // OLDER READS OF THE SAME BLOCK
  // A read must not forward while an older unissued read of its block is queued, because the
  // older read may then see a later write from the DRAM and the values would run backwards.
  logic [INSERT_LANES-1:0] older_same_block;

  always_comb begin
    for (int unsigned l = 0; l < INSERT_LANES; l++) begin
      older_same_block[l] = 1'b0;
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (cam_view[i].valid && !cam_issued[i] && cam_view[i].bank == rd_insert[l].bank
            && cam_view[i].row == rd_insert[l].row && cam_view[i].col == rd_insert[l].col) begin
          older_same_block[l] = 1'b1;
        end
      end
    end
    if (rd_insert[0].valid && rd_insert[0].bank == rd_insert[1].bank
        && rd_insert[0].row == rd_insert[1].row && rd_insert[0].col == rd_insert[1].col) begin
      older_same_block[1] = 1'b1;
    end
  end

  // INSERT DECISIONS
  logic [INSERT_LANES-1:0] lane_fwd;
  logic [INSERT_LANES-1:0] lane_wait;
  logic [INSERT_LANES-1:0] lane_hit;
  logic [INSERT_LANES-1:0][AUX_W-1:0] lane_aux;
  logic [INSERT_LANES-1:0][PORT_W-1:0] lane_port;
  bank_t [INSERT_LANES-1:0] lane_bank;
  row_t [INSERT_LANES-1:0] lane_row;
  col_t [INSERT_LANES-1:0] lane_col;
  logic [INSERT_LANES-1:0][QIDX_W-1:0] lane_tag;
  logic [INSERT_LANES-1:0] lane_valid;

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_lane
    logic bank_open;
    row_t bank_row;

    assign bank_open = timing_bank_ready[rd_insert[l].bank].open;
    assign bank_row = timing_bank_ready[rd_insert[l].bank].row;
    assign lane_valid[l] = rd_insert[l].valid;
    assign lane_fwd[l] = wq_raw_resp[l].match && wq_raw_resp[l].full && !older_same_block[l];
    assign lane_wait[l] = wq_raw_resp[l].match && !lane_fwd[l];
    assign lane_hit[l] = !lane_fwd[l] && bank_open && bank_row == rd_insert[l].row;
    assign lane_aux[l] = lane_fwd[l];
    assign lane_port[l] = rd_insert[l].port;
    assign lane_bank[l] = rd_insert[l].bank;
    assign lane_row[l] = rd_insert[l].row;
    assign lane_col[l] = rd_insert[l].col;
    assign lane_tag[l] = wq_raw_resp[l].tag;

    assign rq_fwd_pin[l].valid = rd_insert[l].valid && lane_fwd[l];
    assign rq_fwd_pin[l].slot = wq_raw_resp[l].wbuf_slot;
  end

  // CAM
  sbm_reorder_cam #(
      .DEPTH          (QUEUE_DEPTH),
      .AUX_W          (AUX_W),
      .RAW_WAIT       (1'b1),
      .TRACK_STALE    (1'b0),
      .AUX0_BLOCKS_HIT(1'b1)
  ) u_cam (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (lane_valid),
      .push_port      (lane_port),
      .push_bank      (lane_bank),
      .push_row       (lane_row),
      .push_col       (lane_col),
      .push_hit       (lane_hit),
      .push_wait      (lane_wait),
      .push_wait_tag  (lane_tag),
      .push_stale     ('0),
      .push_aux       (lane_aux),
      .cam_push_ptr   (cam_push_ptr),
      .hit_update     (policy_hit_update),
      .bypass_inc     (policy_bypass_inc),
      .stale_set      ('0),
      .wr_tag         (wr_tag_q),
      .pick           (sched_pick),
      .cam_view       (cam_view),
      .cam_issued     (cam_issued),
      .cam_stale      (cam_stale),
      .cam_ptr        (cam_ptr),
      .cam_aux        (cam_aux),
      .cam_count      (rq_count),
      .cam_issue_valid(cam_issue_valid),
      .cam_issue_ptr  (cam_issue_ptr),
      .cam_issue_port (cam_issue_port),
      .cam_issue_col  (cam_issue_col),
      .cam_issue_aux  (cam_issue_aux),
      .cam_pop_count  (rq_credit)
  );

  // PAYLOAD
  logic [QUEUE_DEPTH-1:0][RBUF_SLOT_W-1:0] payload_slot_q;
  logic [QUEUE_DEPTH-1:0][WBUF_SLOT_W-1:0] payload_wbuf_q;

  for (genvar p = 0; p < QUEUE_DEPTH; p++) begin : g_payload
    logic [INSERT_LANES-1:0] write_lane;

    assign write_lane[0] = rd_insert[0].valid && cam_push_ptr[0] == QIDX_W'(p);
    assign write_lane[1] = rd_insert[1].valid && cam_push_ptr[1] == QIDX_W'(p);

    always_ff @(posedge clk) begin
      if (write_lane[0]) begin
        payload_slot_q[p] <= rd_insert[0].slot;
        payload_wbuf_q[p] <= wq_raw_resp[0].wbuf_slot;
      end else if (write_lane[1]) begin
        payload_slot_q[p] <= rd_insert[1].slot;
        payload_wbuf_q[p] <= wq_raw_resp[1].wbuf_slot;
      end
    end
  end

  // ISSUE
  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_issue
    assign rq_issue[k] = '{
            valid: cam_issue_valid[k],
            fwd: cam_issue_aux[k][0],
            port: cam_issue_port[k],
            col: cam_issue_col[k],
            slot: payload_slot_q[cam_issue_ptr[k]],
            wbuf_slot: payload_wbuf_q[cam_issue_ptr[k]]
        };
  end

  // VIEW
  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_view
    always_comb begin
      rq_view[i]     = cam_view[i];
      rq_view[i].fwd = cam_aux[i][0];
    end
  end

endmodule
