// Checker for the write queue: slot and RMW entry conservation, WAW order and the RAW lookup.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_write_queue_chk
  import sbm_pkg::*;
#(
    parameter  int unsigned DEPTH      = QUEUE_DEPTH,
    parameter  int unsigned SLOTS      = WBUF_SLOTS,
    localparam int unsigned IDX_W      = $clog2(DEPTH),
    localparam int unsigned SLOT_W     = $clog2(SLOTS),
    localparam int unsigned BANK_SLOTS = SLOTS / 2
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          ecc_enable,
    input wr_insert_t [INSERT_LANES-1:0]                 wr_insert,
    input rd_insert_t [INSERT_LANES-1:0]                 rd_insert,
    input raw_resp_t  [INSERT_LANES-1:0]                 wq_raw_resp,
    input fwd_pin_t   [INSERT_LANES-1:0]                 rq_fwd_pin,
    input col_issue_t [   COL_SLOTS-1:0]                 sched_col_issue,
    input q_view_t    [       DEPTH-1:0]                 wq_view,
    input logic       [       DEPTH-1:0]                 cam_issued,
    input logic       [       DEPTH-1:0][     IDX_W-1:0] cam_ptr,
    input logic       [       DEPTH-1:0][           1:0] cam_aux,
    input logic       [INSERT_LANES-1:0][     IDX_W-1:0] cam_push_ptr,
    input q_issue_t   [   COL_SLOTS-1:0]                 wq_issue,
    input wbuf_read_t [   COL_SLOTS-1:0]                 sched_wbuf_read,
    input logic       [INSERT_LANES-1:0][    SLOT_W-1:0] lane_slot,
    input logic       [             1:0][BANK_SLOTS-1:0] slot_free_q,
    input logic       [       SLOTS-1:0]                 released_q,
    input logic       [       SLOTS-1:0][  QCOUNT_W-1:0] fwd_count_q,
    input logic       [             1:0]                 wq_wbuf_even_credit,
    input logic       [             1:0]                 wq_wbuf_odd_credit,
    input logic       [INSERT_LANES-1:0]                 lane_rmw,
    input logic       [INSERT_LANES-1:0][ RMW_IDX_W-1:0] lane_rmw_entry,
    input logic       [ RMW_ENTRIES-1:0]                 rmw_free_q,
    input rmw_fill_t  [   COL_SLOTS-1:0]                 rr_rmw_fill,
    input logic       [   COL_SLOTS-1:0]                 sched_rmw_free,
    input logic       [   COL_SLOTS-1:0][ RMW_IDX_W-1:0] sched_rmw_free_entry,
    input logic       [       DEPTH-1:0]                 cam_done,
    input fwd_pin_t   [INSERT_LANES-1:0]                 rmw_pin
);

  logic [DEPTH-1:0][BANK_W+ROW_W+COL_W-1:0] block;

  for (genvar i = 0; i < DEPTH; i++) begin : g_block
    assign block[i] = {wq_view[i].bank, wq_view[i].row, wq_view[i].col};
  end

  // SLOT AND RMW ENTRY OF EACH POINTER, RECORDED AT INSERT
  logic [DEPTH-1:0][   SLOT_W-1:0] shadow_slot_q;
  logic [DEPTH-1:0]                shadow_scrub_q;
  logic [DEPTH-1:0]                shadow_rmw_q;
  logic [DEPTH-1:0][RMW_IDX_W-1:0] shadow_entry_q;

  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < INSERT_LANES; l++) begin
      if (rst_n && wr_insert[l].valid) begin
        shadow_slot_q[cam_push_ptr[l]]  <= lane_slot[l];
        shadow_scrub_q[cam_push_ptr[l]] <= wr_insert[l].scrub;
        shadow_rmw_q[cam_push_ptr[l]]   <= lane_rmw[l];
        shadow_entry_q[cam_push_ptr[l]] <= lane_rmw_entry[l];
      end
    end
  end

  // SLOT OWNERSHIP
  // Each write-buffer slot is exactly one of: free, held by a queued write, issued and waiting
  // for its data read, or sent and waiting for pending forwards.
  logic        [SLOTS-1:0] in_flight_q;
  logic        [SLOTS-1:0] free_slots;
  logic        [SLOTS-1:0] queued_slots;
  logic        [SLOTS-1:0] unissued_slots;
  logic        [SLOTS-1:0] unissued_slots_q;
  logic        [SLOTS-1:0] sent_slots;
  logic        [SLOTS-1:0] owner_error;
  int unsigned             freed_even;
  int unsigned             freed_odd;

  always_comb begin
    queued_slots   = '0;
    unissued_slots = '0;
    sent_slots     = '0;
    for (int unsigned j = 0; j < BANK_SLOTS; j++) begin
      free_slots[2*j]   = slot_free_q[0][j];
      free_slots[2*j+1] = slot_free_q[1][j];
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (wq_view[i].valid && !shadow_scrub_q[cam_ptr[i]]) begin
        queued_slots[shadow_slot_q[cam_ptr[i]]] = 1'b1;
        if (!cam_issued[i]) unissued_slots[shadow_slot_q[cam_ptr[i]]] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      if (sched_wbuf_read[k].valid && !sched_wbuf_read[k].forward) begin
        sent_slots[sched_wbuf_read[k].slot[SLOT_W-1:0]] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      owner_error[s] = (32'(free_slots[s]) + 32'(queued_slots[s]) + 32'(in_flight_q[s])
                        + 32'(released_q[s])) != 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q      <= '0;
      unissued_slots_q <= '0;
    end else begin
      automatic logic [SLOTS-1:0] issued_slots = '0;
      for (int unsigned k = 0; k < COL_SLOTS; k++) begin
        if (wq_issue[k].valid && !wq_issue[k].scrub) begin
          issued_slots[wq_issue[k].wbuf_slot[SLOT_W-1:0]] = 1'b1;
        end
      end
      in_flight_q      <= (in_flight_q | issued_slots) & ~sent_slots;
      unissued_slots_q <= unissued_slots;
    end
  end

  a_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_n) owner_error == '0)
  else $error("write queue: write-buffer slot ownership broken (%h)", owner_error);

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_read
    a_send_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_wbuf_read[k].valid && !sched_wbuf_read[k].forward |->
        in_flight_q[sched_wbuf_read[k].slot[SLOT_W-1:0]]
        || (queued_slots[sched_wbuf_read[k].slot[SLOT_W-1:0]]
        && !unissued_slots[sched_wbuf_read[k].slot[SLOT_W-1:0]]))
    else
      $error(
          "write queue: data read of slot %0d, which has no issued write", sched_wbuf_read[k].slot
      );

    a_forward_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_wbuf_read[k].valid && sched_wbuf_read[k].forward |->
        fwd_count_q[sched_wbuf_read[k].slot[SLOT_W-1:0]] != '0 || (rq_fwd_pin[0].valid
        && rq_fwd_pin[0].slot == sched_wbuf_read[k].slot) || (rq_fwd_pin[1].valid
        && rq_fwd_pin[1].slot == sched_wbuf_read[k].slot) || (rmw_pin[0].valid
        && rmw_pin[0].slot == sched_wbuf_read[k].slot) || (rmw_pin[1].valid
        && rmw_pin[1].slot == sched_wbuf_read[k].slot))
    else
      $error(
          "write queue: forward read of slot %0d with no pending forward", sched_wbuf_read[k].slot
      );
  end

  // PARITY
  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_lane
    a_lane_parity :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_insert[l].valid && !wr_insert[l].scrub |-> lane_slot[l][0] == 1'(l)
        && slot_free_q[l] != '0)
    else $error("write queue: lane %0d insert with no free slot of its parity", l);

    // The pin arrives one cycle after the lookup, whose write was unissued then.
    a_pin_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_fwd_pin[l].valid |-> unissued_slots_q[rq_fwd_pin[l].slot[SLOT_W-1:0]]
        && queued_slots[rq_fwd_pin[l].slot[SLOT_W-1:0]])
    else
      $error(
          "write queue: forward pin on slot %0d, which no unissued write held", rq_fwd_pin[l].slot
      );

    // An RMW pin follows its lookup by one cycle, like a host pin, and may name the lane 0 write
    // of the lookup cycle, queued since.
    a_rmw_pin_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rmw_pin[l].valid |-> queued_slots[rmw_pin[l].slot[SLOT_W-1:0]]
        && (unissued_slots_q[rmw_pin[l].slot[SLOT_W-1:0]]
            || unissued_slots[rmw_pin[l].slot[SLOT_W-1:0]]))
    else $error("write queue: RMW pin on slot %0d, which no unissued write held", rmw_pin[l].slot);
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
  // A write may issue only when no older write to its block is still unissued. The write in an
  // issue register is found in the view by its pointer.
  logic [COL_SLOTS-1:0]            waw_error;
  logic [COL_SLOTS-1:0][DEPTH-1:0] issue_match;
  logic [COL_SLOTS-1:0]            issue_write;

  always_comb begin
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      issue_write[k] = sched_col_issue[k].valid && sched_col_issue[k].write;
      waw_error[k]   = 1'b0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        issue_match[k][i] = wq_view[i].valid && !cam_issued[i]
            && wq_view[i].ptr == sched_col_issue[k].ptr;
      end
      if (issue_write[k]) begin
        for (int unsigned p = 0; p < DEPTH; p++) begin
          if (issue_match[k][p]) begin
            for (int unsigned i = 0; i < p; i++) begin
              if (wq_view[i].valid && !cam_issued[i] && block[i] == block[p]) waw_error[k] = 1'b1;
            end
          end
        end
      end
    end
    for (int unsigned p = 0; p < DEPTH; p++) begin
      for (int unsigned q = 0; q < DEPTH; q++) begin
        if (issue_write[0] && issue_write[1] && issue_match[0][p] && issue_match[1][q]
            && block[p] == block[q]) begin
          waw_error[1] = 1'b1;
        end
      end
    end
  end

  a_waw_order :
  assert property (@(posedge clk) disable iff (!rst_n) waw_error == '0)
  else $error("write queue: write issued ahead of an older write to its block");

  // ISSUE
  logic    [COL_SLOTS-1:0]            issue_q;
  logic    [COL_SLOTS-1:0][IDX_W-1:0] issue_ptr_q;
  q_view_t [COL_SLOTS-1:0]            issue_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q       <= '0;
      issue_ptr_q   <= '0;
      issue_entry_q <= '0;
    end else begin
      for (int unsigned k = 0; k < COL_SLOTS; k++) begin
        issue_q[k] <= issue_write[k];
        if (issue_write[k]) begin
          issue_ptr_q[k] <= sched_col_issue[k].ptr[IDX_W-1:0];
          for (int unsigned i = 0; i < DEPTH; i++) begin
            if (issue_match[k][i]) issue_entry_q[k] <= wq_view[i];
          end
        end
      end
    end
  end

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_issue
    // A completion takes the last slot and names an entry that is ready to leave without a write.
    a_issue_names_entry :
    assert property (@(posedge clk) disable iff (!rst_n) issue_write[k] |-> $onehot(
        issue_match[k]
    ) && (!sched_col_issue[k].fwd ||
          (ecc_enable && k == COL_SLOTS - 1 && |(issue_match[k] & cam_done))))
    else
      $error(
          "write queue: issue register %0d names pointer %0d, which no unissued entry holds",
          k,
          sched_col_issue[k].ptr
      );

    a_issue_payload :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_q[k] |-> wq_issue[k].valid && !wq_issue[k].fwd
        && wq_issue[k].port == issue_entry_q[k].port && wq_issue[k].col == issue_entry_q[k].col
        && (shadow_scrub_q[issue_ptr_q[k]]
            || wq_issue[k].wbuf_slot == WBUF_SLOT_W'(shadow_slot_q[issue_ptr_q[k]]))
        && wq_issue[k].rmw == shadow_rmw_q[issue_ptr_q[k]]
        && wq_issue[k].scrub == shadow_scrub_q[issue_ptr_q[k]]
        && (!wq_issue[k].rmw || wq_issue[k].rmw_entry == shadow_entry_q[issue_ptr_q[k]]))
    else
      $error(
          "write queue: issue %0d carries slot %0d, pointer %0d holds slot %0d",
          k,
          wq_issue[k].wbuf_slot,
          issue_ptr_q[k],
          shadow_slot_q[issue_ptr_q[k]]
      );

    a_issue_only_after_register :
    assert property (@(posedge clk) disable iff (!rst_n) wq_issue[k].valid |-> issue_q[k])
    else $error("write queue: issue %0d without an issue register", k);
  end

  // RMW ENTRY OWNERSHIP
  // Each RMW entry is exactly one of: free, held by a queued write, or issued and waiting for
  // its data to leave. Its old data arrive once, while its write waits for them, and a write that
  // holds an entry never issues or completes before they have arrived.
  logic [RMW_ENTRIES-1:0] rmw_queued;
  logic [RMW_ENTRIES-1:0] rmw_in_flight_q;
  logic [RMW_ENTRIES-1:0] rmw_filled_q;
  logic [RMW_ENTRIES-1:0] rmw_owner_error;
  logic [RMW_ENTRIES-1:0] rmw_freed;
  logic [  COL_SLOTS-1:0] rmw_early_issue;

  always_comb begin
    rmw_queued = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (wq_view[i].valid && shadow_rmw_q[cam_ptr[i]]) begin
        rmw_queued[shadow_entry_q[cam_ptr[i]]] = 1'b1;
      end
    end
    rmw_freed = '0;
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      if (sched_rmw_free[k]) rmw_freed[sched_rmw_free_entry[k]] = 1'b1;
    end
    for (int unsigned e = 0; e < RMW_ENTRIES; e++) begin
      rmw_owner_error[e] = (32'(rmw_free_q[e]) + 32'(rmw_queued[e]) + 32'(rmw_in_flight_q[e])) != 1;
    end
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      rmw_early_issue[k] = 1'b0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (issue_write[k] && issue_match[k][i] && shadow_rmw_q[cam_ptr[i]]
            && !rmw_filled_q[shadow_entry_q[cam_ptr[i]]]) begin
          rmw_early_issue[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_in_flight_q <= '0;
      rmw_filled_q    <= '0;
    end else begin
      automatic logic [RMW_ENTRIES-1:0] issued_entries = '0;
      automatic logic [RMW_ENTRIES-1:0] filled = '0;
      automatic logic [RMW_ENTRIES-1:0] allocated = '0;
      for (int unsigned k = 0; k < COL_SLOTS; k++) begin
        if (wq_issue[k].valid && wq_issue[k].rmw) issued_entries[wq_issue[k].rmw_entry] = 1'b1;
        if (rr_rmw_fill[k].valid) filled[rr_rmw_fill[k].entry] = 1'b1;
      end
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        if (lane_rmw[l]) allocated[lane_rmw_entry[l]] = 1'b1;
      end
      rmw_in_flight_q <= (rmw_in_flight_q | issued_entries) & ~rmw_freed;
      rmw_filled_q    <= (rmw_filled_q | filled) & ~allocated;
    end
  end

  a_rmw_owner :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_owner_error == '0)
  else $error("write queue: RMW entry ownership broken (%b)", rmw_owner_error);

  a_rmw_issue_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_early_issue == '0)
  else $error("write queue: a write left before the old data of its RMW entry arrived");

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_rmw_alloc
    a_rmw_alloc_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_rmw[l] |-> rmw_free_q[lane_rmw_entry[l]]
        && !(l == 1 && lane_rmw[0] && lane_rmw_entry[0] == lane_rmw_entry[1]))
    else
      $error("write queue: lane %0d took RMW entry %0d, which is not free", l, lane_rmw_entry[l]);

    a_rmw_only_with_ecc :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_insert[l].valid && wr_insert[l].scrub |-> ecc_enable && wr_insert[l].strb == '0)
    else $error("write queue: scrub insert on lane %0d with ECC off or with strobes", l);
  end

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_rmw_fill
    a_rmw_fill_waited :
    assert property (@(posedge clk) disable iff (!rst_n)
        rr_rmw_fill[k].valid |-> rmw_queued[rr_rmw_fill[k].entry]
        && !rmw_filled_q[rr_rmw_fill[k].entry]
        && !(k == 1 && rr_rmw_fill[0].valid && rr_rmw_fill[0].entry == rr_rmw_fill[1].entry))
    else
      $error(
          "write queue: old data for RMW entry %0d, whose write does not wait for them",
          rr_rmw_fill[k].entry
      );

    a_rmw_free_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_rmw_free[k] |-> rmw_in_flight_q[sched_rmw_free_entry[k]]
        || (wq_issue[0].valid && wq_issue[0].rmw && wq_issue[0].rmw_entry == sched_rmw_free_entry[k])
        || (wq_issue[1].valid && wq_issue[1].rmw && wq_issue[1].rmw_entry == sched_rmw_free_entry[k]))
    else $error("write queue: RMW entry %0d freed with no issued write", sched_rmw_free_entry[k]);
  end

  // RAW LOOKUP
  // The lookup relies on stale marks; this recomputes the youngest match by a full search. The
  // slot of the match follows one cycle later.
  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_raw
    logic             youngest_found;
    logic             youngest_full;
    logic [IDX_W-1:0] youngest_tag;
    logic             forward_q;
    logic [IDX_W-1:0] forward_tag_q;

    always_comb begin
      youngest_found = 1'b0;
      youngest_full  = 1'b0;
      youngest_tag   = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (wq_view[i].valid && !cam_issued[i] && wq_view[i].bank == rd_insert[l].bank
            && wq_view[i].row == rd_insert[l].row && wq_view[i].col == rd_insert[l].col) begin
          youngest_found = 1'b1;
          youngest_full  = cam_aux[i][0];
          youngest_tag   = cam_ptr[i];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forward_q     <= 1'b0;
        forward_tag_q <= '0;
      end else begin
        forward_q     <= rd_insert[l].valid && youngest_found && youngest_full;
        forward_tag_q <= youngest_tag;
      end
    end

    a_raw_youngest :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_insert[l].valid |-> wq_raw_resp[l].match == youngest_found && (!youngest_found
        || (wq_raw_resp[l].full == youngest_full && wq_raw_resp[l].tag == QIDX_W'(youngest_tag))))
    else $error("write queue: RAW lookup of lane %0d is not the youngest match", l);

    a_raw_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        forward_q |-> wq_raw_resp[l].wbuf_slot == WBUF_SLOT_W'(shadow_slot_q[forward_tag_q]))
    else
      $error(
          "write queue: RAW lookup of lane %0d gave slot %0d, the match holds %0d",
          l,
          wq_raw_resp[l].wbuf_slot,
          shadow_slot_q[forward_tag_q]
      );
  end

endmodule

bind sbm_write_queue sbm_write_queue_chk #(
    .DEPTH(DEPTH),
    .SLOTS(SLOTS)
) u_write_queue_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ecc_enable          (ecc_enable),
    .wr_insert           (wr_insert),
    .rd_insert           (rd_insert),
    .wq_raw_resp         (wq_raw_resp),
    .rq_fwd_pin          (rq_fwd_pin),
    .sched_col_issue     (sched_col_issue),
    .wq_view             (wq_view),
    .cam_issued          (cam_issued),
    .cam_ptr             (cam_ptr),
    .cam_aux             (cam_aux),
    .cam_push_ptr        (cam_push_ptr),
    .wq_issue            (wq_issue),
    .sched_wbuf_read     (sched_wbuf_read),
    .lane_slot           (lane_slot),
    .slot_free_q         (slot_free_q),
    .released_q          (released_q),
    .fwd_count_q         (fwd_count_q),
    .wq_wbuf_even_credit (wq_wbuf_even_credit),
    .wq_wbuf_odd_credit  (wq_wbuf_odd_credit),
    .lane_rmw            (lane_rmw),
    .lane_rmw_entry      (lane_rmw_entry),
    .rmw_free_q          (u_rmw.rmw_free_q),
    .rr_rmw_fill         (rr_rmw_fill),
    .sched_rmw_free      (sched_rmw_free),
    .sched_rmw_free_entry(sched_rmw_free_entry),
    .cam_done            (cam_done),
    .rmw_pin             (rmw_pin)
);
/* verilator lint_on SYNCASYNCNET */
