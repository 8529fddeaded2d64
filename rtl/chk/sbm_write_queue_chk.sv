// Checker for the write queue: slot parity and conservation, WAW order and the RAW lookup.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_write_queue_chk
  import sbm_pkg::*;
#(
    localparam int unsigned BANK_SLOTS = WBUF_SLOTS / 2
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input wr_insert_t [INSERT_LANES-1:0]                  wr_insert,
    input rd_insert_t [INSERT_LANES-1:0]                  rd_insert,
    input raw_resp_t  [INSERT_LANES-1:0]                  wq_raw_resp,
    input fwd_pin_t   [INSERT_LANES-1:0]                  rq_fwd_pin,
    input fwd_pin_t   [INSERT_LANES-1:0]                  fwd_pin_q,
    input q_pick_t    [   COL_SLOTS-1:0]                  sched_pick,
    input q_view_t    [ QUEUE_DEPTH-1:0]                  wq_view,
    input logic       [ QUEUE_DEPTH-1:0]                  cam_issued,
    input logic       [ QUEUE_DEPTH-1:0][     QIDX_W-1:0] cam_ptr,
    input logic       [ QUEUE_DEPTH-1:0][            0:0] cam_aux,
    input q_issue_t   [   COL_SLOTS-1:0]                  wq_issue,
    input wbuf_read_t [   COL_SLOTS-1:0]                  sched_wbuf_read,
    input logic       [INSERT_LANES-1:0][WBUF_SLOT_W-1:0] lane_slot,
    input logic       [             1:0][ BANK_SLOTS-1:0] slot_free_q,
    input logic       [  WBUF_SLOTS-1:0]                  released_q,
    input logic       [  WBUF_SLOTS-1:0][   QCOUNT_W-1:0] fwd_count_q,
    input logic       [ QUEUE_DEPTH-1:0][WBUF_SLOT_W-1:0] payload_slot_q,
    input logic       [             1:0]                  wq_wbuf_even_credit,
    input logic       [             1:0]                  wq_wbuf_odd_credit
);

  logic [QUEUE_DEPTH-1:0][BANK_W+ROW_W+COL_W-1:0] block;

  for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_block
    assign block[i] = {wq_view[i].bank, wq_view[i].row, wq_view[i].col};
  end

  // SLOT OWNERSHIP
  // Each write-buffer slot is exactly one of: free, held by a queued write, issued and waiting
  // for its data read, or sent and waiting for pending forwards.
  logic        [WBUF_SLOTS-1:0] in_flight_q;
  logic        [WBUF_SLOTS-1:0] free_slots;
  logic        [WBUF_SLOTS-1:0] queued_slots;
  logic        [WBUF_SLOTS-1:0] unissued_slots;
  logic        [WBUF_SLOTS-1:0] sent_slots;
  logic        [WBUF_SLOTS-1:0] owner_error;
  int unsigned                  freed_even;
  int unsigned                  freed_odd;

  always_comb begin
    queued_slots   = '0;
    unissued_slots = '0;
    sent_slots     = '0;
    for (int unsigned j = 0; j < BANK_SLOTS; j++) begin
      free_slots[2*j]   = slot_free_q[0][j];
      free_slots[2*j+1] = slot_free_q[1][j];
    end
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      if (wq_view[i].valid) begin
        queued_slots[payload_slot_q[cam_ptr[i]]] = 1'b1;
        if (!cam_issued[i]) unissued_slots[payload_slot_q[cam_ptr[i]]] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      if (sched_wbuf_read[k].valid && !sched_wbuf_read[k].forward) begin
        sent_slots[sched_wbuf_read[k].slot] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < WBUF_SLOTS; s++) begin
      owner_error[s] = (32'(free_slots[s]) + 32'(queued_slots[s]) + 32'(in_flight_q[s])
                        + 32'(released_q[s])) != 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      automatic logic [WBUF_SLOTS-1:0] issued_slots = '0;
      for (int unsigned k = 0; k < COL_SLOTS; k++) begin
        if (wq_issue[k].valid) issued_slots[wq_issue[k].wbuf_slot] = 1'b1;
      end
      in_flight_q <= (in_flight_q | issued_slots) & ~sent_slots;
    end
  end

  a_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_n) owner_error == '0)
  else $error("write queue: write-buffer slot ownership broken (%h)", owner_error);

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_read
    a_send_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_wbuf_read[k].valid && !sched_wbuf_read[k].forward |->
        in_flight_q[sched_wbuf_read[k].slot] || (queued_slots[sched_wbuf_read[k].slot]
        && !unissued_slots[sched_wbuf_read[k].slot]))
    else
      $error(
          "write queue: data read of slot %0d, which has no issued write", sched_wbuf_read[k].slot
      );

    a_forward_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_wbuf_read[k].valid && sched_wbuf_read[k].forward |->
        fwd_count_q[sched_wbuf_read[k].slot] != '0 || (fwd_pin_q[0].valid
        && fwd_pin_q[0].slot == sched_wbuf_read[k].slot) || (fwd_pin_q[1].valid
        && fwd_pin_q[1].slot == sched_wbuf_read[k].slot))
    else
      $error(
          "write queue: forward read of slot %0d with no pending forward", sched_wbuf_read[k].slot
      );
  end

  // PARITY
  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_lane
    a_lane_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_insert[l].valid |-> lane_slot[l][0] == 1'(l) && slot_free_q[l] != '0)
    else $error("write queue: lane %0d insert with no free slot of its parity", l);

    a_pin_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_fwd_pin[l].valid |-> unissued_slots[rq_fwd_pin[l].slot])
    else
      $error(
          "write queue: forward pin on slot %0d, which no unissued write holds", rq_fwd_pin[l].slot
      );
  end

  logic [1:0][BANK_SLOTS-1:0] slot_free_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_prev_q <= '1;
    end else begin
      slot_free_prev_q <= slot_free_q;
    end
  end

  always_comb begin
    freed_even = 0;
    freed_odd  = 0;
    for (int unsigned j = 0; j < BANK_SLOTS; j++) begin
      if (slot_free_q[0][j] && !slot_free_prev_q[0][j]) freed_even++;
      if (slot_free_q[1][j] && !slot_free_prev_q[1][j]) freed_odd++;
    end
  end

  // A credit leaves in the cycle its slot is back on the free list.
  a_slot_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wq_wbuf_even_credit) == freed_even && 32'(wq_wbuf_odd_credit) == freed_odd)
  else $error("write queue: slot credits disagree with the free lists");

  // WAW ORDER
  // A write may issue only when no older write to its block is still unissued.
  logic [COL_SLOTS-1:0] waw_error;

  always_comb begin
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      waw_error[k] = 1'b0;
      if (sched_pick[k].valid) begin
        for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
          if (i < 32'(sched_pick[k].idx) && wq_view[i].valid && !cam_issued[i]
              && block[i] == block[sched_pick[k].idx]) begin
            waw_error[k] = 1'b1;
          end
        end
      end
    end
    if (sched_pick[0].valid && sched_pick[1].valid
        && block[sched_pick[0].idx] == block[sched_pick[1].idx]) begin
      waw_error[1] = 1'b1;
    end
  end

  a_waw_order :
  assert property (@(posedge clk) disable iff (!rst_n) waw_error == '0)
  else $error("write queue: write issued ahead of an older write to its block");

  // RAW LOOKUP
  // The lookup relies on stale marks; this recomputes the youngest match by a full search.
  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_raw
    logic youngest_found;
    logic youngest_full;
    logic [QIDX_W-1:0] youngest_tag;

    always_comb begin
      youngest_found = 1'b0;
      youngest_full  = 1'b0;
      youngest_tag   = '0;
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (wq_view[i].valid && !cam_issued[i] && wq_view[i].bank == rd_insert[l].bank
            && wq_view[i].row == rd_insert[l].row && wq_view[i].col == rd_insert[l].col) begin
          youngest_found = 1'b1;
          youngest_full  = cam_aux[i][0];
          youngest_tag   = cam_ptr[i];
        end
      end
    end

    a_raw_youngest :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_insert[l].valid |-> wq_raw_resp[l].match == youngest_found && (!youngest_found
        || (wq_raw_resp[l].full == youngest_full && wq_raw_resp[l].tag == youngest_tag
        && wq_raw_resp[l].wbuf_slot == payload_slot_q[youngest_tag])))
    else $error("write queue: RAW lookup of lane %0d is not the youngest match", l);
  end

endmodule

bind sbm_write_queue sbm_write_queue_chk u_write_queue_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .wr_insert          (wr_insert),
    .rd_insert          (rd_insert),
    .wq_raw_resp        (wq_raw_resp),
    .rq_fwd_pin         (rq_fwd_pin),
    .fwd_pin_q          (fwd_pin_q),
    .sched_pick         (sched_pick),
    .wq_view            (wq_view),
    .cam_issued         (cam_issued),
    .cam_ptr            (cam_ptr),
    .cam_aux            (cam_aux),
    .wq_issue           (wq_issue),
    .sched_wbuf_read    (sched_wbuf_read),
    .lane_slot          (lane_slot),
    .slot_free_q        (slot_free_q),
    .released_q         (released_q),
    .fwd_count_q        (fwd_count_q),
    .payload_slot_q     (payload_slot_q),
    .wq_wbuf_even_credit(wq_wbuf_even_credit),
    .wq_wbuf_odd_credit (wq_wbuf_odd_credit)
);
/* verilator lint_on SYNCASYNCNET */
