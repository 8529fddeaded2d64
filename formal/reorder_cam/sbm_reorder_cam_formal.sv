// Formal harness of the reorder CAM at four entries.
module sbm_reorder_cam_formal
  import sbm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        [INSERT_LANES-1:0]             push_valid,
    input logic        [INSERT_LANES-1:0][PORT_W-1:0] push_port,
    input bank_t       [INSERT_LANES-1:0]             push_bank,
    input row_t        [INSERT_LANES-1:0]             push_row,
    input col_t        [INSERT_LANES-1:0]             push_col,
    input logic        [INSERT_LANES-1:0]             push_hit,
    input logic        [INSERT_LANES-1:0]             push_wait,
    input logic        [INSERT_LANES-1:0][QIDX_W-1:0] push_wait_tag,
    input logic        [INSERT_LANES-1:0]             push_stale,
    input logic        [INSERT_LANES-1:0][       1:0] push_aux,
    input hit_update_t [ HIT_UPDATES-1:0]             hit_update,
    input logic        [             3:0]             bypass_inc,
    input logic        [             3:0]             stale_set,
    input wr_tag_t     [   COL_SLOTS-1:0]             wr_tag,

    // search of this cycle, by position, for the issue registers of the next
    input logic [COL_SLOTS-1:0]      search_valid,
    input logic [COL_SLOTS-1:0][1:0] search_position,

    // choice of the two tracked entries
    input logic track_older,
    input logic track_older_lane,
    input logic track_younger,
    input logic track_younger_lane
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned AUX_W = 2;

  logic    [INSERT_LANES-1:0][IDX_W-1:0] cam_push_ptr;
  q_view_t [       DEPTH-1:0]            cam_view;
  logic    [       DEPTH-1:0]            cam_issued;
  logic    [       DEPTH-1:0]            cam_stale;
  logic    [       DEPTH-1:0][IDX_W-1:0] cam_ptr;
  logic    [       DEPTH-1:0][AUX_W-1:0] cam_aux;
  logic    [     COUNT_W-1:0]            cam_count;
  logic    [             1:0]            cam_pop_count;

  // ISSUE REGISTERS
  // The search names entries by position in this cycle's view, and the issue registers name
  // them by pointer in the next cycle, after the entries marked now have popped.
  q_pick_t [   COL_SLOTS-1:0]            pick;
  q_pick_t [   COL_SLOTS-1:0]            pick_q;  // issue registers of the previous cycle
  logic    [   COL_SLOTS-1:0][      1:0] pick_searched_at;  // position at the search

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick   <= '0;
      pick_q <= '0;
    end else begin
      for (int k = 0; k < COL_SLOTS; k++) begin
        pick[k].valid <= search_valid[k];
        pick[k].ptr <= QIDX_W'(cam_ptr[search_position[k]]);
        pick_searched_at[k] <= search_position[k];
      end
      pick_q <= pick;
    end
  end

  sbm_reorder_cam #(
      .DEPTH          (DEPTH),
      .AUX_W          (AUX_W),
      .RAW_WAIT       (1'b1),
      .TRACK_STALE    (1'b1),
      .AUX0_BLOCKS_HIT(1'b1)
  ) u_cam (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push_valid),
      .push_port     (push_port),
      .push_bank     (push_bank),
      .push_row      (push_row),
      .push_col      (push_col),
      .push_hit      (push_hit),
      .push_wait     (push_wait),
      .push_wait_tag (push_wait_tag),
      .push_stale    (push_stale),
      .push_aux      (push_aux),
      .push_hold     ('0),
      .push_done     ('0),
      .push_key      ('0),
      .cam_push_ptr  (cam_push_ptr),
      .hit_update    (hit_update),
      .bypass_inc    (bypass_inc),
      .stale_set     (stale_set),
      .wr_tag        (wr_tag),
      .pick          (pick),
      .release_valid ('0),
      .release_key   ('0),
      .release_undone('0),
      .cam_view      (cam_view),
      .cam_issued    (cam_issued),
      .cam_stale     (cam_stale),
      .cam_ptr       (cam_ptr),
      .cam_aux       (cam_aux),
      .cam_done      (),
      .cam_count     (cam_count),
      .cam_pop_count (cam_pop_count)
  );

  // ENVIRONMENT
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (32'(push_valid[0]) + 32'(push_valid[1]) + 32'(cam_count) <= DEPTH);
    for (int k = 0; k < COL_SLOTS; k++) begin
      if (search_valid[k]) begin
        assume (cam_view[search_position[k]].ready);
        for (int j = 0; j < COL_SLOTS; j++) begin
          if (pick[j].valid) assume (cam_view[search_position[k]].ptr != pick[j].ptr);
        end
      end
    end
    if (search_valid[0] && search_valid[1]) assume (search_position[0] != search_position[1]);
  end

  // ENTRY INVARIANTS
  logic        [DEPTH-1:0] valid;
  logic        [DEPTH-1:0] used;
  logic                    unique_ptrs;
  logic                    packed_entries;
  int unsigned             valid_count;

  always_comb begin
    used           = '0;
    unique_ptrs    = 1'b1;
    packed_entries = 1'b1;
    valid_count    = 0;
    for (int i = 0; i < DEPTH; i++) begin
      valid[i] = cam_view[i].valid;
      if (valid[i]) begin
        if (used[cam_ptr[i]]) unique_ptrs = 1'b0;
        used[cam_ptr[i]] = 1'b1;
        valid_count++;
      end
      if (i > 0 && valid[i] && !valid[i-1]) packed_entries = 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (packed_entries);
      assert (unique_ptrs);
      assert (u_cam.free_q == ~used);
      assert (32'(cam_count) == valid_count);
      assert ((u_cam.issued_by_q[0] & ~valid) == '0);
      assert ((u_cam.issued_by_q[1] & ~valid) == '0);
      assert ((u_cam.issued_by_q[0] & u_cam.issued_by_q[1]) == '0);
      for (int k = 0; k < COL_SLOTS; k++) begin
        assert ((u_cam.issued_by_q[k] & (u_cam.issued_by_q[k] - DEPTH'(1))) == '0);
      end
      assert (u_cam.ready_q == (valid & ~cam_issued & ~u_cam.wait_q));
    end
  end

  // PICKS BY POINTER
  // Every issue register names exactly one valid entry that is not yet marked, and that entry is
  // ready. The entry marked one cycle later holds the pointer of its pick.
  int                               pick_match_count [COL_SLOTS];
  int                               pick_position    [COL_SLOTS];
  logic [COL_SLOTS-1:0]             pick_match_ready;
  logic [COL_SLOTS-1:0][QIDX_W-1:0] marked_ptr;

  always_comb begin
    for (int k = 0; k < COL_SLOTS; k++) begin
      pick_match_count[k] = 0;
      pick_position[k] = 0;
      pick_match_ready[k] = 1'b1;
      marked_ptr[k] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        if (valid[i] && !cam_issued[i] && QIDX_W'(cam_ptr[i]) == pick[k].ptr) begin
          pick_match_count[k]++;
          pick_position[k] = i;
          if (!cam_view[i].ready) pick_match_ready[k] = 1'b0;
        end
        if (u_cam.issued_by_q[k][i]) marked_ptr[k] = marked_ptr[k] | QIDX_W'(cam_ptr[i]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < COL_SLOTS; k++) begin
        if (pick[k].valid) assert (pick_match_count[k] == 1 && pick_match_ready[k]);
        assert ((u_cam.issued_by_q[k] != '0) == pick_q[k].valid);
        if (pick_q[k].valid) assert (marked_ptr[k] == pick_q[k].ptr);
      end
      if (pick[0].valid && pick[1].valid) assert (pick[0].ptr != pick[1].ptr);
    end
  end

  // Issue registers whose entries moved down between search and issue: both slots at once, and
  // one slot in two cycles running
  always_comb begin
    if (rst_n && started_q) begin
      cover (pick[0].valid && pick[1].valid && pick_position[0] != 32'(pick_searched_at[0])
             && pick_position[1] != 32'(pick_searched_at[1]));
      cover (pick_q[0].valid && pick[0].valid && pick_position[0] != 32'(pick_searched_at[0]));
    end
  end

  // TRACKED ENTRIES
  // Two entries chosen freely, the older pushed no later than the younger, are followed
  // through the CAM by their payload pointers.
  typedef struct packed {
    logic [PORT_W-1:0] port;
    bank_t             bank;
    row_t              row;
    col_t              col;
    logic [AUX_W-1:0]  aux;
  } record_t;

  logic                older_live_q;
  logic                younger_live_q;
  logic    [IDX_W-1:0] older_ptr_q;
  logic    [IDX_W-1:0] younger_ptr_q;
  record_t             older_rec_q;
  record_t             younger_rec_q;
  logic                older_left_q;  // issued last cycle
  logic                younger_left_q;

  logic                older_take;
  logic                younger_take;
  logic                older_found;
  logic                younger_found;
  logic                older_issued;
  logic                younger_issued;
  logic                older_fields_kept;
  logic                younger_fields_kept;
  int                  older_pos;
  int                  younger_pos;
  int                  older_copies;
  int                  younger_copies;

  function automatic record_t lane_record(input int l);
    return
    '{
        port: push_port[l],
        bank: push_bank[l],
        row: push_row[l],
        col: push_col[l],
        aux: push_aux[l]
    }
    ;
  endfunction

  assign older_take = !older_live_q && !younger_live_q && track_older
      && push_valid[track_older_lane];
  assign younger_take = !younger_live_q && track_younger && push_valid[track_younger_lane]
      && ((older_live_q && !older_issued) || (older_take && !track_older_lane
      && track_younger_lane));

  always_comb begin
    older_found = 1'b0;
    younger_found = 1'b0;
    older_issued = 1'b0;
    younger_issued = 1'b0;
    older_fields_kept = 1'b1;
    younger_fields_kept = 1'b1;
    older_pos = 0;
    younger_pos = 0;
    older_copies = 0;
    younger_copies = 0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid[i] && cam_ptr[i] == older_ptr_q) begin
        older_found = 1'b1;
        older_pos   = i;
        older_copies++;
        if (cam_issued[i]) older_issued = 1'b1;
        if (record_t
'{cam_view[i].port, cam_view[i].bank, cam_view[i].row, cam_view[i].col, cam_aux[i]}
            != older_rec_q)
          older_fields_kept = 1'b0;
      end
      if (valid[i] && cam_ptr[i] == younger_ptr_q) begin
        younger_found = 1'b1;
        younger_pos   = i;
        younger_copies++;
        if (cam_issued[i]) younger_issued = 1'b1;
        if (record_t
'{cam_view[i].port, cam_view[i].bank, cam_view[i].row, cam_view[i].col, cam_aux[i]}
            != younger_rec_q)
          younger_fields_kept = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_live_q   <= 1'b0;
      younger_live_q <= 1'b0;
      older_left_q   <= 1'b0;
      younger_left_q <= 1'b0;
      older_ptr_q    <= '0;
      younger_ptr_q  <= '0;
      older_rec_q    <= '0;
      younger_rec_q  <= '0;
    end else begin
      older_left_q   <= older_live_q && older_issued;
      younger_left_q <= younger_live_q && younger_issued;
      if (older_take) begin
        older_live_q <= 1'b1;
        older_ptr_q  <= cam_push_ptr[track_older_lane];
        older_rec_q  <= lane_record(32'(track_older_lane));
      end else if (older_live_q && older_issued) begin
        older_live_q <= 1'b0;
      end
      if (younger_take) begin
        younger_live_q <= 1'b1;
        younger_ptr_q  <= cam_push_ptr[track_younger_lane];
        younger_rec_q  <= lane_record(32'(track_younger_lane));
      end else if (younger_live_q && younger_issued) begin
        younger_live_q <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // nothing lost or duplicated
      if (older_live_q) assert (older_copies == 1 && older_fields_kept);
      if (younger_live_q) assert (younger_copies == 1 && younger_fields_kept);
      // age order kept
      if (older_live_q && younger_live_q) assert (older_pos < younger_pos);
      // issued entries leave in the next cycle
      if (older_left_q) assert (!older_found);
      if (younger_left_q) assert (!younger_found);
    end
  end

endmodule
