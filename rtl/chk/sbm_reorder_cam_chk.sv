// Checker for the reorder CAM: age order, conservation of entries and pointers, pick and pop rules.
// The assertions sample rst_n as their disable, which lint reports against the asynchronous reset.
/* verilator lint_off SYNCASYNCNET */
module sbm_reorder_cam_chk
  import sbm_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH,
    parameter int unsigned AUX_W = 1,
    parameter bit RAW_WAIT = 1'b0,
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic    [INSERT_LANES-1:0]             push_valid,
    input logic    [INSERT_LANES-1:0][PORT_W-1:0] push_port,
    input bank_t   [INSERT_LANES-1:0]             push_bank,
    input row_t    [INSERT_LANES-1:0]             push_row,
    input col_t    [INSERT_LANES-1:0]             push_col,
    input logic    [INSERT_LANES-1:0][ AUX_W-1:0] push_aux,
    input logic    [INSERT_LANES-1:0][ IDX_W-1:0] cam_push_ptr,
    input q_pick_t [   COL_SLOTS-1:0]             pick,
    input logic    [       DEPTH-1:0]             valid_q,
    input logic    [       DEPTH-1:0]             ready_q,
    input logic    [       DEPTH-1:0]             wait_q,
    input logic    [       DEPTH-1:0]             hold_q,
    input logic    [       DEPTH-1:0]             done_q,
    input logic    [       DEPTH-1:0]             done_ready_q,
    input logic    [       DEPTH-1:0]             issued,
    input logic    [   COL_SLOTS-1:0][ DEPTH-1:0] issued_by_q,
    input logic    [       DEPTH-1:0]             free_q,
    input logic    [     COUNT_W-1:0]             count_q,
    input logic    [       DEPTH-1:0][ IDX_W-1:0] cam_ptr,
    input q_view_t [       DEPTH-1:0]             cam_view,
    input logic    [       DEPTH-1:0][ AUX_W-1:0] cam_aux,
    input logic    [             1:0]             cam_pop_count
);

  typedef struct packed {
    logic [PORT_W-1:0] port;
    bank_t             bank;
    row_t              row;
    col_t              col;
    logic [AUX_W-1:0]  aux;
  } record_t;

  // SHADOW OF LIVE ENTRIES, BY POINTER
  logic            [  DEPTH-1:0] live_q;
  longint unsigned               stamp_q                                 [DEPTH];
  record_t         [  DEPTH-1:0] record_q;
  longint unsigned               next_stamp_q;

  logic            [  DEPTH-1:0] used;  // pointers held by valid entries
  logic            [  DEPTH-1:0] used_twice;
  logic            [  DEPTH-1:0] issued_ptrs;
  logic                          ordered;
  logic                          contiguous;
  logic                          records_match;
  logic            [COUNT_W-1:0] valid_count;
  int unsigned                   issued_count;
  int unsigned                   free_count;

  always_comb begin
    used          = '0;
    used_twice    = '0;
    issued_ptrs   = '0;
    ordered       = 1'b1;
    contiguous    = 1'b1;
    records_match = 1'b1;
    valid_count   = '0;
    issued_count  = 0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (valid_q[i]) begin
        if (used[cam_ptr[i]]) used_twice[cam_ptr[i]] = 1'b1;
        used[cam_ptr[i]] = 1'b1;
        if (issued[i]) issued_ptrs[cam_ptr[i]] = 1'b1;
        valid_count = valid_count + COUNT_W'(1);
        if (record_q[cam_ptr[i]] != record_t
'{
                port: cam_view[i].port,
                bank: cam_view[i].bank,
                row: cam_view[i].row,
                col: cam_view[i].col,
                aux: cam_aux[i]
            }
            ) begin
          records_match = 1'b0;
        end
      end
      if (valid_q[i] && issued[i]) issued_count++;
      if (i > 0 && valid_q[i] && !valid_q[i-1]) contiguous = 1'b0;
      if (i > 0 && valid_q[i] && valid_q[i-1] && stamp_q[cam_ptr[i]] <= stamp_q[cam_ptr[i-1]]) begin
        ordered = 1'b0;
      end
    end
    free_count = 0;
    for (int unsigned p = 0; p < DEPTH; p++) begin
      if (free_q[p]) free_count++;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q       <= '0;
      next_stamp_q <= 0;
    end else begin
      automatic logic [DEPTH-1:0] live_next = live_q & ~issued_ptrs;
      automatic longint unsigned stamp = next_stamp_q;
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        if (push_valid[l]) begin
          live_next[cam_push_ptr[l]] = 1'b1;
          stamp_q[cam_push_ptr[l]] <= stamp;
          record_q[cam_push_ptr[l]] <= '{
              port: push_port[l],
              bank: push_bank[l],
              row: push_row[l],
              col: push_col[l],
              aux: push_aux[l]
          };
          stamp++;
        end
      end
      live_q       <= live_next;
      next_stamp_q <= stamp;
    end
  end

  // AGE ORDER
  a_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) contiguous)
  else $error("reorder CAM: valid entries not packed from position 0");

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) ordered)
  else $error("reorder CAM: entries out of age order");

  // NOTHING LOST OR DUPLICATED
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) used_twice == '0)
  else $error("reorder CAM: payload pointer held by two entries (%h)", used_twice);

  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) used == live_q)
  else $error("reorder CAM: live entries %h, held pointers %h", live_q, used);

  a_fields_kept :
  assert property (@(posedge clk) disable iff (!rst_n) records_match)
  else $error("reorder CAM: an entry's fields changed after insert");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == valid_count)
  else $error("reorder CAM: count %0d, valid entries %0d", count_q, valid_count);

  // FREE LIST CONSERVATION
  a_free_list :
  assert property (@(posedge clk) disable iff (!rst_n) free_q == ~used)
  else $error("reorder CAM: free list %h, held pointers %h", free_q, used);

  // PUSHES
  a_push_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count_q) - 32'(cam_pop_count) + 32'(push_valid[0]) + 32'(push_valid[1]) <= DEPTH)
  else $error("reorder CAM: push into a full CAM");

  a_push_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(push_valid[0]) + 32'(push_valid[1]) <= free_count)
  else $error("reorder CAM: push with no free pointer");

  // PICKS AND POPS
  // A pick is an issue register and names its entry by payload pointer. Exactly one valid entry
  // that is not yet marked must hold it, and that entry must be ready.
  logic [COL_SLOTS-1:0][DEPTH-1:0] pick_match;

  always_comb begin
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        pick_match[k][i] = valid_q[i] && !issued[i] && QIDX_W'(cam_ptr[i]) == pick[k].ptr;
      end
    end
  end

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_pick
    a_pick_one_entry :
    assert property (@(posedge clk) disable iff (!rst_n) pick[k].valid |-> $onehot(pick_match[k]))
    else
      $error(
          "reorder CAM: pick %0d names pointer %0d, held by %0d unmarked entries",
          k,
          pick[k].ptr,
          $countones(
              pick_match[k]
          )
      );

    a_pick_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick[k].valid |-> (pick_match[k] & ~ready_q & ~done_ready_q) == '0)
    else $error("reorder CAM: pick %0d of pointer %0d, whose entry is not ready", k, pick[k].ptr);
  end

  a_pick_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pick[0].valid && pick[1].valid && pick[0].ptr == pick[1].ptr))
  else $error("reorder CAM: both picks name pointer %0d", pick[0].ptr);

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_q == (valid_q & ~issued & (RAW_WAIT ? ~wait_q : '1) & ~hold_q & ~done_q))
  else $error("reorder CAM: ready bits disagree with valid, issued, wait, hold and done");

  // An entry that leaves without a command is ready for that once nothing holds it.
  a_done_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_ready_q == (valid_q & ~issued & (RAW_WAIT ? ~wait_q : '1) & ~hold_q & done_q))
  else $error("reorder CAM: completion bits disagree with valid, issued, wait, hold and done");

  a_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ((hold_q | done_q) & ~valid_q) == '0)
  else $error("reorder CAM: hold or done on an empty position");

  a_issued_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      issued_count <= 2 && 32'(cam_pop_count) == issued_count)
  else $error("reorder CAM: %0d issued entries, %0d popped", issued_count, cam_pop_count);

  // ISSUED MARKS PER SLOT
  // The entries pop between the search and the issue register, so a mark that landed by position
  // would sit on a neighbour. The marked entry must hold the pointer of its pick.
  q_pick_t [COL_SLOTS-1:0] pick_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= '0;
    end else begin
      pick_q <= pick;
    end
  end

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_issued_slot
    logic [IDX_W-1:0] marked_ptr;

    always_comb begin
      marked_ptr = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (issued_by_q[k][i]) marked_ptr = marked_ptr | cam_ptr[i];
      end
    end

    a_issued_valid :
    assert property (@(posedge clk) disable iff (!rst_n) (issued_by_q[k] & ~valid_q) == '0)
    else $error("reorder CAM: slot %0d marks an empty entry issued", k);

    a_issued_one_per_slot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issued_by_q[k]))
    else $error("reorder CAM: slot %0d marks more than one entry issued", k);

    a_mark_follows_pick :
    assert property (@(posedge clk) disable iff (!rst_n) (issued_by_q[k] != '0) == pick_q[k].valid)
    else
      $error(
          "reorder CAM: slot %0d mark %0d, pick of the previous cycle %0d",
          k,
          issued_by_q[k] != '0,
          pick_q[k].valid
      );

    a_mark_pointer :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_q[k].valid |-> QIDX_W'(marked_ptr) == pick_q[k].ptr)
    else
      $error("reorder CAM: slot %0d marked pointer %0d, picked %0d", k, marked_ptr, pick_q[k].ptr);
  end

  a_issued_slots_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (issued_by_q[0] & issued_by_q[1]) == '0)
  else $error("reorder CAM: an entry is marked issued by both slots");

  logic [DEPTH-1:0] kept_ptrs_q;  // held last cycle and not issued
  logic [DEPTH-1:0] issued_ptrs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_ptrs_q   <= '0;
      issued_ptrs_q <= '0;
    end else begin
      kept_ptrs_q   <= used & ~issued_ptrs;
      issued_ptrs_q <= issued_ptrs;
    end
  end

  a_pop_only_issued :
  assert property (@(posedge clk) disable iff (!rst_n) (kept_ptrs_q & ~used) == '0)
  else $error("reorder CAM: an entry left without being issued");

  a_issued_leave :
  assert property (@(posedge clk) disable iff (!rst_n) (issued_ptrs_q & used) == '0)
  else $error("reorder CAM: an issued entry stayed past the next cycle");

  for (genvar i = 0; i < DEPTH; i++) begin : g_view
    a_view_valid :
    assert property (@(posedge clk) disable iff (!rst_n) cam_view[i].valid == valid_q[i]);

    a_view_ptr :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[i] |-> cam_view[i].ptr == QIDX_W'(cam_ptr[i]));
  end

endmodule

bind sbm_reorder_cam sbm_reorder_cam_chk #(
    .DEPTH   (DEPTH),
    .AUX_W   (AUX_W),
    .RAW_WAIT(RAW_WAIT)
) u_reorder_cam_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_valid   (push_valid),
    .push_port    (push_port),
    .push_bank    (push_bank),
    .push_row     (push_row),
    .push_col     (push_col),
    .push_aux     (push_aux),
    .cam_push_ptr (cam_push_ptr),
    .pick         (pick),
    .valid_q      (valid_q),
    .ready_q      (ready_q),
    .wait_q       (wait_q),
    .hold_q       (hold_q),
    .done_q       (done_q),
    .done_ready_q (done_ready_q),
    .issued       (issued),
    .issued_by_q  (issued_by_q),
    .free_q       (free_q),
    .count_q      (count_q),
    .cam_ptr      (cam_ptr),
    .cam_view     (cam_view),
    .cam_aux      (cam_aux),
    .cam_pop_count(cam_pop_count)
);
/* verilator lint_on SYNCASYNCNET */
