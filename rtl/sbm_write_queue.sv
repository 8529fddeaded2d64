// Write reorder queue with its CAM, payload, write data buffer and RAW lookup.
module sbm_write_queue
  import sbm_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input wr_insert_t [INSERT_LANES-1:0] wr_insert,
    input rd_insert_t [INSERT_LANES-1:0] rd_insert,
    output raw_resp_t [INSERT_LANES-1:0] wq_raw_resp,
    input fwd_pin_t [INSERT_LANES-1:0] rq_fwd_pin,
    output wr_tag_t [COL_SLOTS-1:0] wq_wr_tag,
    input bank_ready_t [NUM_BANKS-1:0] timing_bank_ready,
    input hit_update_t [HIT_UPDATES-1:0] policy_hit_update,
    input logic [QUEUE_DEPTH-1:0] policy_bypass_inc,
    input q_pick_t [COL_SLOTS-1:0] sched_pick,
    output q_view_t [QUEUE_DEPTH-1:0] wq_view,
    output q_issue_t [COL_SLOTS-1:0] wq_issue,
    input wbuf_read_t [COL_SLOTS-1:0] sched_wbuf_read,
    output logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] wq_wbuf_data,  // one cycle after sched_wbuf_read
    output logic [COL_SLOTS-1:0][AXI_STRB_W-1:0] wq_wbuf_strb,
    output logic [1:0] wq_credit,
    output logic [1:0] wq_wbuf_even_credit,
    output logic [1:0] wq_wbuf_odd_credit,
    output logic [QCOUNT_W-1:0] wq_count
);

  localparam int unsigned BANK_SLOTS = WBUF_SLOTS / 2;  // slots of one parity
  localparam int unsigned BANK_IDX_W = WBUF_SLOT_W - 1;
  localparam int unsigned AUX_W = 1;  // full-mask bit
  localparam int unsigned FWD_COUNT_W = QCOUNT_W;

  q_view_t [ QUEUE_DEPTH-1:0]             cam_view;
  logic    [ QUEUE_DEPTH-1:0]             cam_issued;
  logic    [ QUEUE_DEPTH-1:0]             cam_stale;
  logic    [ QUEUE_DEPTH-1:0][QIDX_W-1:0] cam_ptr;
  logic    [ QUEUE_DEPTH-1:0][ AUX_W-1:0] cam_aux;
  logic    [INSERT_LANES-1:0][QIDX_W-1:0] cam_push_ptr;
  logic    [   COL_SLOTS-1:0][QIDX_W-1:0] cam_issue_ptr;
  logic    [   COL_SLOTS-1:0]             cam_issue_valid;
  logic    [   COL_SLOTS-1:0][PORT_W-1:0] cam_issue_port;
  col_t    [   COL_SLOTS-1:0]             cam_issue_col;
  // The full-mask bit is not part of the issue payload.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [   COL_SLOTS-1:0][ AUX_W-1:0] cam_issue_aux;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [BANK_SLOTS-1:0] lowest_bit(input logic [BANK_SLOTS-1:0] bits);
    logic [BANK_SLOTS-1:0] below;  // a set bit at this position or below, in log depth
    below = bits;
    for (int unsigned step = 1; step < BANK_SLOTS; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~(below << 1);
  endfunction

  function automatic logic [BANK_IDX_W-1:0] slot_index(input logic [BANK_SLOTS-1:0] onehot);
    logic [BANK_IDX_W-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < BANK_SLOTS; i++) begin
      index = index | ({BANK_IDX_W{onehot[i]}} & BANK_IDX_W'(i));
    end
    return index;
  endfunction

  // WRITE-BUFFER SLOT ALLOCATION
  // Lane 0 always takes an even slot and lane 1 an odd one, so each RAM bank sees one write
  // per cycle. The arbiter grants a lane only with credit for its parity.
  logic [1:0][BANK_SLOTS-1:0] slot_free_q;  // [parity][slot / 2]
  logic [1:0][BANK_SLOTS-1:0] alloc_onehot;
  logic [INSERT_LANES-1:0][WBUF_SLOT_W-1:0] lane_slot;

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_alloc
    assign alloc_onehot[l] = lowest_bit(slot_free_q[l]);
    assign lane_slot[l]    = {slot_index(alloc_onehot[l]), 1'(l)};
  end

  // STALE MARKS
  // A write is stale once a younger write to its block is queued. With writes of one block
  // issuing in queue order, the only unissued, non-stale match is the youngest one, so the RAW
  // lookup needs no priority search.
  logic [ QUEUE_DEPTH-1:0] stale_set;
  logic [INSERT_LANES-1:0] lane_stale;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      stale_set[i] = 1'b0;
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        if (wr_insert[l].valid && cam_view[i].valid && cam_view[i].bank == wr_insert[l].bank
            && cam_view[i].row == wr_insert[l].row && cam_view[i].col == wr_insert[l].col) begin
          stale_set[i] = 1'b1;
        end
      end
    end
  end

  assign lane_stale[0] = wr_insert[1].valid && wr_insert[0].bank == wr_insert[1].bank
      && wr_insert[0].row == wr_insert[1].row && wr_insert[0].col == wr_insert[1].col;
  assign lane_stale[1] = 1'b0;

  // INSERT FIELDS
  logic  [INSERT_LANES-1:0]             lane_valid;
  logic  [INSERT_LANES-1:0]             lane_hit;
  logic  [INSERT_LANES-1:0][PORT_W-1:0] lane_port;
  bank_t [INSERT_LANES-1:0]             lane_bank;
  row_t  [INSERT_LANES-1:0]             lane_row;
  col_t  [INSERT_LANES-1:0]             lane_col;
  logic  [INSERT_LANES-1:0][ AUX_W-1:0] lane_aux;

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_lane
    logic bank_open;
    row_t bank_row;

    assign bank_open     = timing_bank_ready[wr_insert[l].bank].open;
    assign bank_row      = timing_bank_ready[wr_insert[l].bank].row;
    assign lane_valid[l] = wr_insert[l].valid;
    assign lane_hit[l]   = bank_open && bank_row == wr_insert[l].row;
    assign lane_port[l]  = wr_insert[l].port;
    assign lane_bank[l]  = wr_insert[l].bank;
    assign lane_row[l]   = wr_insert[l].row;
    assign lane_col[l]   = wr_insert[l].col;
    assign lane_aux[l]   = &wr_insert[l].strb;
  end

  // CAM
  sbm_reorder_cam #(
      .DEPTH          (QUEUE_DEPTH),
      .AUX_W          (AUX_W),
      .RAW_WAIT       (1'b0),
      .TRACK_STALE    (1'b1),
      .AUX0_BLOCKS_HIT(1'b0)
  ) u_cam (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (lane_valid),
      .push_port      (lane_port),
      .push_bank      (lane_bank),
      .push_row       (lane_row),
      .push_col       (lane_col),
      .push_hit       (lane_hit),
      .push_wait      ('0),
      .push_wait_tag  ('0),
      .push_stale     (lane_stale),
      .push_aux       (lane_aux),
      .cam_push_ptr   (cam_push_ptr),
      .hit_update     (policy_hit_update),
      .bypass_inc     (policy_bypass_inc),
      .stale_set      (stale_set),
      .wr_tag         ('0),
      .pick           (sched_pick),
      .cam_view       (cam_view),
      .cam_issued     (cam_issued),
      .cam_stale      (cam_stale),
      .cam_ptr        (cam_ptr),
      .cam_aux        (cam_aux),
      .cam_count      (wq_count),
      .cam_issue_valid(cam_issue_valid),
      .cam_issue_ptr  (cam_issue_ptr),
      .cam_issue_port (cam_issue_port),
      .cam_issue_col  (cam_issue_col),
      .cam_issue_aux  (cam_issue_aux),
      .cam_pop_count  (wq_credit)
  );

  assign wq_view = cam_view;

  // PAYLOAD
  logic [QUEUE_DEPTH-1:0][WBUF_SLOT_W-1:0] payload_slot_q;

  for (genvar p = 0; p < QUEUE_DEPTH; p++) begin : g_payload
    always_ff @(posedge clk) begin
      if (wr_insert[0].valid && cam_push_ptr[0] == QIDX_W'(p)) begin
        payload_slot_q[p] <= lane_slot[0];
      end else if (wr_insert[1].valid && cam_push_ptr[1] == QIDX_W'(p)) begin
        payload_slot_q[p] <= lane_slot[1];
      end
    end
  end

  // RAW LOOKUP
  always_comb begin
    for (int unsigned l = 0; l < INSERT_LANES; l++) begin
      wq_raw_resp[l] = '0;
      for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
        if (cam_view[i].valid && !cam_issued[i] && !cam_stale[i]
            && cam_view[i].bank == rd_insert[l].bank && cam_view[i].row == rd_insert[l].row
            && cam_view[i].col == rd_insert[l].col) begin
          wq_raw_resp[l].match = 1'b1;
          wq_raw_resp[l].full  = wq_raw_resp[l].full | cam_aux[i][0];
          wq_raw_resp[l].tag   = wq_raw_resp[l].tag | cam_ptr[i];
        end
      end
      wq_raw_resp[l].wbuf_slot = payload_slot_q[wq_raw_resp[l].tag];
    end
  end

  // WRITE TAGS OF THIS CYCLE'S PICKS
  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_tag
    assign wq_wr_tag[k].valid = sched_pick[k].valid;
    assign wq_wr_tag[k].tag   = cam_ptr[sched_pick[k].idx];
  end

  // ISSUE
  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_issue
    assign wq_issue[k] = '{
            valid: cam_issue_valid[k],
            fwd: 1'b0,
            port: cam_issue_port[k],
            col: cam_issue_col[k],
            slot: '0,
            wbuf_slot: payload_slot_q[cam_issue_ptr[k]]
        };
  end

  // PENDING FORWARDS AND SLOT RELEASE
  // Forward pins are registered first and counted one cycle later. A pinned slot cannot be
  // released before then, because its write is still unissued when the pin is raised.
  fwd_pin_t [INSERT_LANES-1:0] fwd_pin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_pin_q <= '0;
    end else begin
      fwd_pin_q <= rq_fwd_pin;
    end
  end

  logic [WBUF_SLOTS-1:0][FWD_COUNT_W-1:0] fwd_count_q;
  logic [WBUF_SLOTS-1:0]                  released_q;  // data sent, waiting for forwards
  logic [WBUF_SLOTS-1:0][FWD_COUNT_W-1:0] fwd_count_next;
  logic [WBUF_SLOTS-1:0]                  released_next;
  logic [WBUF_SLOTS-1:0]                  slot_freed;

  for (genvar s = 0; s < WBUF_SLOTS; s++) begin : g_slot
    logic [1:0] pins;
    logic [1:0] forwards;
    logic       send;

    always_comb begin
      pins     = '0;
      forwards = '0;
      send     = 1'b0;
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        pins = pins + {1'b0, fwd_pin_q[l].valid && fwd_pin_q[l].slot == WBUF_SLOT_W'(s)};
      end
      for (int unsigned k = 0; k < COL_SLOTS; k++) begin
        if (sched_wbuf_read[k].valid && sched_wbuf_read[k].slot == WBUF_SLOT_W'(s)) begin
          if (sched_wbuf_read[k].forward) forwards = forwards + 2'd1;
          else send = 1'b1;
        end
      end
    end

    // The zero test is split by the number of forwards, so the late read slots select among
    // compares of registered values instead of feeding a subtractor.
    logic [FWD_COUNT_W-1:0] pinned;
    logic                   drained;

    assign pinned = fwd_count_q[s] + FWD_COUNT_W'(pins);
    assign drained = (forwards == 2'd0 && pinned == FWD_COUNT_W'(0))
        || (forwards == 2'd1 && pinned == FWD_COUNT_W'(1))
        || (forwards == 2'd2 && pinned == FWD_COUNT_W'(2));
    assign fwd_count_next[s] = pinned - FWD_COUNT_W'(forwards);
    assign slot_freed[s]     = (send || released_q[s]) && drained;
    assign released_next[s]  = (send || released_q[s]) && !slot_freed[s];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_count_q <= '0;
      released_q  <= '0;
    end else begin
      fwd_count_q <= fwd_count_next;
      released_q  <= released_next;
    end
  end

  // FREE LISTS
  logic [1:0][BANK_SLOTS-1:0] freed_by_parity;

  for (genvar j = 0; j < BANK_SLOTS; j++) begin : g_parity
    assign freed_by_parity[0][j] = slot_freed[2*j];
    assign freed_by_parity[1][j] = slot_freed[2*j+1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q <= '1;
    end else begin
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        slot_free_q[l] <= (slot_free_q[l] & ~({BANK_SLOTS{wr_insert[l].valid}} & alloc_onehot[l]))
            | freed_by_parity[l];
      end
    end
  end

  // At most two slots are freed per cycle, one per write-buffer read. The credits are registered
  // because a forward read's slot arrives late in the cycle, so the arbiter learns of a freed slot
  // one cycle after the free list takes it back.
  logic [1:0] freed_one;
  logic [1:0] freed_two;

  for (genvar b = 0; b < 2; b++) begin : g_credit
    assign freed_one[b] = |freed_by_parity[b];
    assign freed_two[b] = |(freed_by_parity[b] & ~lowest_bit(freed_by_parity[b]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wbuf_even_credit <= '0;
      wq_wbuf_odd_credit  <= '0;
    end else begin
      wq_wbuf_even_credit <= {freed_two[0], freed_one[0] & ~freed_two[0]};
      wq_wbuf_odd_credit  <= {freed_two[1], freed_one[1] & ~freed_two[1]};
    end
  end

  // WRITE DATA BUFFER
  // Two copies, one per column slot, of an even and an odd bank.
  logic [ COL_SLOTS-1:0]                                 read_parity_q;
  logic [ COL_SLOTS-1:0][           1:0][AXI_DATA_W-1:0] bank_rd_data;
  logic [WBUF_SLOTS-1:0][AXI_STRB_W-1:0]                 strb_q;

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_copy
    for (genvar b = 0; b < 2; b++) begin : g_bank
      sbm_ram_1r1w #(
          .DEPTH(BANK_SLOTS),
          .WIDTH(AXI_DATA_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_insert[b].valid),
          .wr_addr(lane_slot[b][WBUF_SLOT_W-1:1]),
          .wr_data(wr_insert[b].data),
          .rd_en  (sched_wbuf_read[k].valid && sched_wbuf_read[k].slot[0] == 1'(b)),
          .rd_addr(sched_wbuf_read[k].slot[WBUF_SLOT_W-1:1]),
          .rd_data(bank_rd_data[k][b])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_parity_q[k] <= 1'b0;
      end else if (sched_wbuf_read[k].valid) begin
        read_parity_q[k] <= sched_wbuf_read[k].slot[0];
      end
    end

    always_ff @(posedge clk) begin
      if (sched_wbuf_read[k].valid) wq_wbuf_strb[k] <= strb_q[sched_wbuf_read[k].slot];
    end

    assign wq_wbuf_data[k] = bank_rd_data[k][read_parity_q[k]];
  end

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_strb
    for (genvar j = 0; j < BANK_SLOTS; j++) begin : g_entry
      always_ff @(posedge clk) begin
        if (wr_insert[l].valid && alloc_onehot[l][j]) strb_q[2*j+l] <= wr_insert[l].strb;
      end
    end
  end

endmodule
