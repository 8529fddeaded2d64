// Write reorder queue with its CAM, payload, write data buffer and RAW lookup.
module sbm_write_queue
  import sbm_pkg::*;
#(
    parameter int unsigned DEPTH = QUEUE_DEPTH,  // queue entries
    parameter int unsigned SLOTS = WBUF_SLOTS,  // write-buffer slots, even and odd alike
    localparam int unsigned IDX_W = $clog2(DEPTH),
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic ecc_enable,
    input wr_insert_t [INSERT_LANES-1:0] wr_insert,
    input rd_insert_t [INSERT_LANES-1:0] rd_insert,
    output raw_resp_t [INSERT_LANES-1:0] wq_raw_resp,  // wbuf_slot one cycle after the rest
    input fwd_pin_t [INSERT_LANES-1:0] rq_fwd_pin,  // one cycle after rd_insert
    output wr_tag_t [COL_SLOTS-1:0] wq_wr_tag,
    input bank_ready_t [NUM_BANKS-1:0] timing_bank_ready,
    input hit_update_t [HIT_UPDATES-1:0] policy_hit_update,
    input logic [DEPTH-1:0] policy_bypass_inc,
    input col_issue_t [COL_SLOTS-1:0] sched_col_issue,
    output q_view_t [DEPTH-1:0] wq_view,
    output q_issue_t [COL_SLOTS-1:0] wq_issue,  // one cycle after sched_col_issue
    input wbuf_read_t [COL_SLOTS-1:0] sched_wbuf_read,
    output logic [COL_SLOTS-1:0][AXI_DATA_W-1:0] wq_wbuf_data,  // one cycle after sched_wbuf_read
    output logic [COL_SLOTS-1:0][AXI_STRB_W-1:0] wq_wbuf_strb,
    output logic [1:0] wq_credit,
    output logic [1:0] wq_wbuf_even_credit,
    output logic [1:0] wq_wbuf_odd_credit,
    output logic [QCOUNT_W-1:0] wq_count,
    output logic [DEPTH-1:0] wq_complete,  // ready to leave without a DRAM write
    output logic [DEPTH-1:0] wq_no_column,  // may leave without a DRAM write, by view position
    input rmw_fill_t [COL_SLOTS-1:0] rr_rmw_fill,
    input logic [COL_SLOTS-1:0] sched_rmw_free,  // entry freed: data sent, or completion
    input logic [COL_SLOTS-1:0][RMW_IDX_W-1:0] sched_rmw_free_entry,
    output rmw_insert_t [INSERT_LANES-1:0] wq_rmw_insert,  // one cycle after its write
    output logic [1:0] wq_rmw_lanes,  // RMW reads that enter the read queue next cycle
    output logic [1:0] wq_rmw_credit
);

  localparam int unsigned BANK_SLOTS = SLOTS / 2;  // slots of one parity
  localparam int unsigned BANK_IDX_W = SLOT_W - 1;
  localparam int unsigned AUX_W = 2;  // {no-column class, full mask}
  localparam int unsigned AUX_FULL = 0;
  localparam int unsigned AUX_NO_COLUMN = 1;
  localparam int unsigned FWD_COUNT_W = QCOUNT_W;
  localparam int unsigned BUFFER_W = AXI_STRB_W + AXI_DATA_W;  // {strobes, data}
  localparam int unsigned RAW_PORT = COL_SLOTS;  // host read lanes
  localparam int unsigned RMW_PORT = COL_SLOTS + INSERT_LANES;  // RMW lookups of the write lanes
  localparam int unsigned READ_PORTS = COL_SLOTS + 2 * INSERT_LANES;

  q_view_t [       DEPTH-1:0]            cam_view;
  logic    [       DEPTH-1:0]            cam_issued;
  logic    [       DEPTH-1:0]            cam_stale;
  logic    [       DEPTH-1:0][IDX_W-1:0] cam_ptr;
  logic    [       DEPTH-1:0][AUX_W-1:0] cam_aux;
  logic    [INSERT_LANES-1:0][IDX_W-1:0] cam_push_ptr;
  logic    [     COUNT_W-1:0]            cam_count;
  logic    [       DEPTH-1:0]            cam_done;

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

  // At least one and at least two bits set, returned as {two, one}
  function automatic logic [1:0] one_or_two(input logic [BANK_SLOTS-1:0] bits);
    logic [BANK_SLOTS-1:0] one;
    logic [BANK_SLOTS-1:0] two;
    one = bits;
    two = '0;
    for (int unsigned width = BANK_SLOTS; width > 1; width = width / 2) begin
      for (int unsigned j = 0; j < width / 2; j++) begin
        two[j] = two[2*j] | two[2*j+1] | (one[2*j] & one[2*j+1]);
        one[j] = one[2*j] | one[2*j+1];
      end
    end
    return {two[0], one[0]};
  endfunction

  // WRITE-BUFFER SLOT ALLOCATION
  // Lane 0 always takes an even slot and lane 1 an odd one, so each RAM bank sees one write
  // per cycle. The arbiter grants a lane only with credit for its parity.
  logic [1:0][BANK_SLOTS-1:0] slot_free_q;  // [parity][slot / 2]
  logic [1:0][BANK_SLOTS-1:0] alloc_onehot;
  logic [INSERT_LANES-1:0][SLOT_W-1:0] lane_slot;

  logic [INSERT_LANES-1:0] lane_takes_slot;  // a scrub has no write data

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_alloc
    assign lane_takes_slot[l] = wr_insert[l].valid && !wr_insert[l].scrub;
    assign alloc_onehot[l] = lowest_bit(slot_free_q[l]);
    assign lane_slot[l]    = {slot_index(alloc_onehot[l]), 1'(l)};
  end

  // STALE MARKS
  // A write is stale once a younger write to its block is queued. With writes of one block
  // issuing in queue order, the only unissued, non-stale match is the youngest one, so the RAW
  // lookup needs no priority search.
  logic [       DEPTH-1:0]            stale_set;
  logic [INSERT_LANES-1:0]            lane_stale;
  logic [INSERT_LANES-1:0][DEPTH-1:0] lane_block_match;  // queued entries of the lane's block

  always_comb begin
    for (int unsigned l = 0; l < INSERT_LANES; l++) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        lane_block_match[l][i] = cam_view[i].valid && cam_view[i].bank == wr_insert[l].bank
            && cam_view[i].row == wr_insert[l].row && cam_view[i].col == wr_insert[l].col;
      end
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      stale_set[i] = 1'b0;
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        if (wr_insert[l].valid && lane_block_match[l][i]) stale_set[i] = 1'b1;
      end
    end
  end

  // YOUNGEST WRITE OF A BLOCK
  // The stale marks leave at most one unissued, non-stale entry per block, so the pointer and the
  // full-mask bit of the match are an OR over the candidates.
  typedef struct packed {
    logic             match;
    logic             full;
    logic [IDX_W-1:0] ptr;
  } block_find_t;

  function automatic block_find_t find_block(input logic [DEPTH-1:0] candidate,
                                             input logic [DEPTH-1:0][AUX_W-1:0] aux,
                                             input logic [DEPTH-1:0][IDX_W-1:0] ptr);
    block_find_t found;
    found = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (candidate[i]) begin
        found.match = 1'b1;
        found.full  = found.full | aux[i][AUX_FULL];
        found.ptr   = found.ptr | ptr[i];
      end
    end
    return found;
  endfunction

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
  logic  [INSERT_LANES-1:0]             lane_full;
  logic  [INSERT_LANES-1:0]             lane_done;  // from the RMW classes below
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
    assign lane_full[l]  = &wr_insert[l].strb;
    assign lane_aux[l]   = {lane_done[l], lane_full[l]};
  end

  // OLDER-WRITE SEARCH
  // The write lanes take the same youngest-match reduction as the RAW lookup, over their own
  // block compares.
  logic [INSERT_LANES-1:0]            queue_match;
  logic [INSERT_LANES-1:0]            queue_full;
  logic [INSERT_LANES-1:0][IDX_W-1:0] queue_ptr;

  always_comb begin
    for (int unsigned l = 0; l < INSERT_LANES; l++) begin
      block_find_t found;
      found = find_block(lane_block_match[l] & ~cam_issued & ~cam_stale, cam_aux, cam_ptr);
      queue_match[l] = found.match;
      queue_full[l] = found.full;
      queue_ptr[l] = found.ptr;
    end
  end

  // WRITES IN THE ISSUE REGISTERS
  logic    [COL_SLOTS-1:0] issue_write;
  q_pick_t [COL_SLOTS-1:0] cam_pick;

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_pick
    assign issue_write[k] = sched_col_issue[k].valid && sched_col_issue[k].write;
    assign cam_pick[k]    = '{valid: issue_write[k], ptr: sched_col_issue[k].ptr};
    assign wq_wr_tag[k]   = '{valid: issue_write[k], tag: sched_col_issue[k].ptr};
  end

  // CAM
  // Releases of the WAW wait use the issue registers directly, so a write inserted in the cycle
  // its older write is in them is released in that cycle.
  logic [INSERT_LANES-1:0]                lane_rmw;
  logic [INSERT_LANES-1:0][RMW_IDX_W-1:0] lane_rmw_entry;
  logic [INSERT_LANES-1:0]                lane_wait;
  logic [INSERT_LANES-1:0][   QIDX_W-1:0] lane_wait_tag;
  logic [   COL_SLOTS-1:0]                fill_valid;
  logic [   COL_SLOTS-1:0][RMW_IDX_W-1:0] fill_entry;
  logic [   COL_SLOTS-1:0]                fill_corrected;

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_fill
    assign fill_valid[k]     = rr_rmw_fill[k].valid;
    assign fill_entry[k]     = rr_rmw_fill[k].entry;
    assign fill_corrected[k] = |rr_rmw_fill[k].ce;
  end

  sbm_reorder_cam #(
      .DEPTH          (DEPTH),
      .AUX_W          (AUX_W),
      .RAW_WAIT       (1'b1),
      .TRACK_STALE    (1'b1),
      .AUX0_BLOCKS_HIT(1'b0),
      .HOLD_KEYS      (1'b1),
      .KEY_W          (RMW_IDX_W)
  ) u_cam (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (lane_valid),
      .push_port     (lane_port),
      .push_bank     (lane_bank),
      .push_row      (lane_row),
      .push_col      (lane_col),
      .push_hit      (lane_hit),
      .push_wait     (lane_wait),
      .push_wait_tag (lane_wait_tag),
      .push_stale    (lane_stale),
      .push_aux      (lane_aux),
      .push_hold     (lane_rmw),
      .push_done     (lane_done),
      .push_key      (lane_rmw_entry),
      .cam_push_ptr  (cam_push_ptr),
      .hit_update    (policy_hit_update),
      .bypass_inc    (policy_bypass_inc),
      .stale_set     (stale_set),
      .wr_tag        (wq_wr_tag),
      .pick          (cam_pick),
      .release_valid (fill_valid),
      .release_key   (fill_entry),
      .release_undone(fill_corrected),
      .cam_view      (cam_view),
      .cam_issued    (cam_issued),
      .cam_stale     (cam_stale),
      .cam_ptr       (cam_ptr),
      .cam_aux       (cam_aux),
      .cam_done      (cam_done),
      .cam_count     (cam_count),
      .cam_pop_count (wq_credit)
  );

  assign wq_view     = cam_view;
  assign wq_count    = QCOUNT_W'(cam_count);
  assign wq_complete = cam_done;

  // NO-COLUMN FLAGS
  // A write with no strobes or a scrub is flagged from its insert until it turns ready for a
  // column, which only a scrub whose old data show a CE does.
  for (genvar i = 0; i < DEPTH; i++) begin : g_no_column
    assign wq_no_column[i] = cam_view[i].valid && cam_aux[i][AUX_NO_COLUMN] && !cam_view[i].ready;
  end

  // RAW LOOKUP
  // The slot of the youngest match is read from the payload, so it follows one cycle later.
  logic [INSERT_LANES-1:0]             raw_read;
  logic [INSERT_LANES-1:0][ IDX_W-1:0] raw_ptr;
  logic [  READ_PORTS-1:0][SLOT_W-1:0] read_slot;

  always_comb begin
    for (int unsigned l = 0; l < INSERT_LANES; l++) begin
      logic [DEPTH-1:0] candidate;
      block_find_t found;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        candidate[i] = cam_view[i].valid && !cam_issued[i] && !cam_stale[i]
            && cam_view[i].bank == rd_insert[l].bank && cam_view[i].row == rd_insert[l].row
            && cam_view[i].col == rd_insert[l].col;
      end
      found = find_block(candidate, cam_aux, cam_ptr);
      wq_raw_resp[l] = '0;
      wq_raw_resp[l].match = found.match;
      wq_raw_resp[l].full = found.full;
      raw_ptr[l] = found.ptr;
      wq_raw_resp[l].tag = QIDX_W'(raw_ptr[l]);
      raw_read[l] = rd_insert[l].valid && wq_raw_resp[l].match && wq_raw_resp[l].full;
      wq_raw_resp[l].wbuf_slot = WBUF_SLOT_W'(read_slot[RAW_PORT+l]);
    end
  end

  // PAYLOAD
  // The payload is the write-buffer slot, whose lowest bit is the insert lane. That bit is kept
  // per pointer in flops and also tells which lane's copy holds the rest, because the RAM wrapper
  // has one write port. Each read port has its own pair of copies.
  logic [       DEPTH-1:0]            slot_parity_q;
  logic [  READ_PORTS-1:0]            read_en;
  logic [  READ_PORTS-1:0][IDX_W-1:0] read_ptr;
  logic [  READ_PORTS-1:0]            read_parity_sel_q;
  logic [INSERT_LANES-1:0]            older_read;
  logic [INSERT_LANES-1:0][IDX_W-1:0] older_ptr;

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_issue_port
    assign read_en[k]  = issue_write[k];
    assign read_ptr[k] = sched_col_issue[k].ptr[IDX_W-1:0];
  end

  for (genvar l = 0; l < INSERT_LANES; l++) begin : g_raw_port
    assign read_en[RAW_PORT+l]  = raw_read[l];
    assign read_ptr[RAW_PORT+l] = raw_ptr[l];
    assign read_en[RMW_PORT+l]  = older_read[l];
    assign read_ptr[RMW_PORT+l] = older_ptr[l];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_parity_q     <= '0;
      read_parity_sel_q <= '0;
    end else begin
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        if (wr_insert[l].valid) slot_parity_q[cam_push_ptr[l]] <= 1'(l);
      end
      for (int unsigned r = 0; r < READ_PORTS; r++) begin
        if (read_en[r]) read_parity_sel_q[r] <= slot_parity_q[read_ptr[r]];
      end
    end
  end

  for (genvar r = 0; r < READ_PORTS; r++) begin : g_read_port
    logic [INSERT_LANES-1:0][BANK_IDX_W-1:0] copy_data;

    for (genvar l = 0; l < INSERT_LANES; l++) begin : g_copy
      sbm_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(BANK_IDX_W)
      ) u_payload (
          .clk    (clk),
          .wr_en  (wr_insert[l].valid),
          .wr_addr(cam_push_ptr[l]),
          .wr_data(lane_slot[l][SLOT_W-1:1]),
          .rd_en  (read_en[r]),
          .rd_addr(read_ptr[r]),
          .rd_data(copy_data[l])
      );
    end

    assign read_slot[r] = {copy_data[read_parity_sel_q[r]], read_parity_sel_q[r]};
  end

  // RMW ENTRIES, WAW WAITS AND RMW READS
  logic     [   COL_SLOTS-1:0]                issue_rmw;
  logic     [   COL_SLOTS-1:0]                issue_scrub;
  logic     [   COL_SLOTS-1:0][RMW_IDX_W-1:0] issue_rmw_entry;
  fwd_pin_t [INSERT_LANES-1:0]                rmw_pin;

  sbm_write_queue_rmw #(
      .DEPTH(DEPTH),
      .SLOTS(SLOTS)
  ) u_rmw (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ecc_enable          (ecc_enable),
      .wr_insert           (wr_insert),
      .lane_full           (lane_full),
      .lanes_same_block    (lane_stale[0]),
      .cam_push_ptr        (cam_push_ptr),
      .lane0_slot          (lane_slot[0]),
      .queue_match         (queue_match),
      .queue_full          (queue_full),
      .queue_ptr           (queue_ptr),
      .older_slot          (read_slot[RMW_PORT+:INSERT_LANES]),
      .issue_write         (issue_write),
      .issue_ptr           (read_ptr[COL_SLOTS-1:0]),
      .issue_lane          (read_parity_sel_q[COL_SLOTS-1:0]),
      .sched_rmw_free      (sched_rmw_free),
      .sched_rmw_free_entry(sched_rmw_free_entry),
      .lane_rmw            (lane_rmw),
      .lane_done           (lane_done),
      .lane_rmw_entry      (lane_rmw_entry),
      .lane_wait           (lane_wait),
      .lane_wait_tag       (lane_wait_tag),
      .older_read          (older_read),
      .older_ptr           (older_ptr),
      .issue_rmw           (issue_rmw),
      .issue_scrub         (issue_scrub),
      .issue_rmw_entry     (issue_rmw_entry),
      .rmw_pin             (rmw_pin),
      .wq_rmw_insert       (wq_rmw_insert),
      .wq_rmw_lanes        (wq_rmw_lanes),
      .wq_rmw_credit       (wq_rmw_credit)
  );

  // ISSUE
  logic [COL_SLOTS-1:0]             issue_valid_q;
  logic [COL_SLOTS-1:0][PORT_W-1:0] issue_port_q;
  col_t [COL_SLOTS-1:0]             issue_col_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= '0;
    end else begin
      issue_valid_q <= issue_write;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < COL_SLOTS; k++) begin
      if (issue_write[k]) begin
        issue_port_q[k] <= sched_col_issue[k].port;
        issue_col_q[k]  <= sched_col_issue[k].col;
      end
    end
  end

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_issue
    assign wq_issue[k] = '{
            valid: issue_valid_q[k],
            fwd: 1'b0,
            port: issue_port_q[k],
            col: issue_col_q[k],
            slot: '0,
            wbuf_slot: WBUF_SLOT_W'(read_slot[k]),
            rmw: issue_rmw[k],
            scrub: issue_scrub[k],
            rmw_entry: issue_rmw_entry[k]
        };
  end

  // PENDING FORWARDS AND SLOT RELEASE
  // A pin arrives one cycle after the read's insert, with the slot read by the RAW lookup. Its
  // write was unissued in the view of the insert cycle, so the earliest data read of the slot is
  // in the cycle the pin arrives, when the count below already includes it.
  logic [SLOTS-1:0][FWD_COUNT_W-1:0] fwd_count_q;
  logic [SLOTS-1:0]                  released_q;  // data sent, waiting for forwards
  logic [SLOTS-1:0][FWD_COUNT_W-1:0] fwd_count_next;
  logic [SLOTS-1:0]                  released_next;
  logic [SLOTS-1:0]                  slot_freed;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic [2:0] pins;
    logic [1:0] forwards;
    logic       send;

    always_comb begin
      pins     = '0;
      forwards = '0;
      send     = 1'b0;
      for (int unsigned l = 0; l < INSERT_LANES; l++) begin
        pins = pins + 3'(rq_fwd_pin[l].valid && rq_fwd_pin[l].slot == WBUF_SLOT_W'(s));
        pins = pins + 3'(rmw_pin[l].valid && rmw_pin[l].slot == WBUF_SLOT_W'(s));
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
    assign slot_freed[s] = (send || released_q[s]) && drained;
    assign released_next[s] = (send || released_q[s]) && !slot_freed[s];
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
        slot_free_q[l] <= (slot_free_q[l] & ~({BANK_SLOTS{lane_takes_slot[l]}} & alloc_onehot[l]))
            | freed_by_parity[l];
      end
    end
  end

  // At most two slots are freed per cycle, one per write-buffer read. The credits are registered
  // because a forward read's slot arrives late in the cycle, so the arbiter learns of a freed slot
  // one cycle after the free list takes it back.
  logic [1:0] freed_one;
  logic [1:0] freed_two;

  // The two tests are reduced in a tree of pairs, because a priority chain over the slots does
  // not fit behind the late read slots.
  for (genvar b = 0; b < 2; b++) begin : g_credit
    assign {freed_two[b], freed_one[b]} = one_or_two(freed_by_parity[b]);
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
  // Two copies, one per column slot, of an even and an odd bank. The strobes share the word.
  logic [COL_SLOTS-1:0]                    read_bank_q;
  logic [COL_SLOTS-1:0][1:0][BUFFER_W-1:0] bank_rd_data;

  for (genvar k = 0; k < COL_SLOTS; k++) begin : g_copy
    for (genvar b = 0; b < 2; b++) begin : g_bank
      sbm_ram_1r1w #(
          .DEPTH(BANK_SLOTS),
          .WIDTH(BUFFER_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (lane_takes_slot[b]),
          .wr_addr(lane_slot[b][SLOT_W-1:1]),
          .wr_data({wr_insert[b].strb, wr_insert[b].data}),
          .rd_en  (sched_wbuf_read[k].valid && sched_wbuf_read[k].slot[0] == 1'(b)),
          .rd_addr(sched_wbuf_read[k].slot[SLOT_W-1:1]),
          .rd_data(bank_rd_data[k][b])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_bank_q[k] <= 1'b0;
      end else if (sched_wbuf_read[k].valid) begin
        read_bank_q[k] <= sched_wbuf_read[k].slot[0];
      end
    end

    assign wq_wbuf_data[k] = bank_rd_data[k][read_bank_q[k]][AXI_DATA_W-1:0];
    assign wq_wbuf_strb[k] = bank_rd_data[k][read_bank_q[k]][BUFFER_W-1:AXI_DATA_W];
  end

endmodule
