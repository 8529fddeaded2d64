// Testbench of the read and write queues together, with directed RAW cases and random traffic.
module tb_queues;
  import sbm_pkg::*;

  localparam int unsigned NUM_BLOCKS = 32;
  localparam int unsigned RANDOM_CYCLES = 15000;
  localparam int unsigned DRAIN_LIMIT = 3000;
  localparam int NONE = -1;

  logic                                           clk;
  logic                                           rst_n;

  rd_insert_t  [INSERT_LANES-1:0]                 rd_insert;
  wr_insert_t  [INSERT_LANES-1:0]                 wr_insert;
  raw_resp_t   [INSERT_LANES-1:0]                 wq_raw_resp;
  fwd_pin_t    [INSERT_LANES-1:0]                 rq_fwd_pin;
  wr_tag_t     [   COL_SLOTS-1:0]                 wq_wr_tag;
  bank_ready_t [   NUM_BANKS-1:0]                 timing_bank_ready;
  hit_update_t [ HIT_UPDATES-1:0]                 policy_hit_update;
  logic        [ QUEUE_DEPTH-1:0]                 policy_bypass_inc;
  col_issue_t  [   COL_SLOTS-1:0]                 col_issue;
  q_view_t     [ QUEUE_DEPTH-1:0]                 rq_view;
  q_view_t     [ QUEUE_DEPTH-1:0]                 wq_view;
  q_issue_t    [   COL_SLOTS-1:0]                 rq_issue;
  q_issue_t    [   COL_SLOTS-1:0]                 wq_issue;
  wbuf_read_t  [   COL_SLOTS-1:0]                 sched_wbuf_read;
  logic        [   COL_SLOTS-1:0][AXI_DATA_W-1:0] wq_wbuf_data;
  logic        [   COL_SLOTS-1:0][AXI_STRB_W-1:0] wq_wbuf_strb;
  logic        [             1:0]                 rq_credit;
  logic        [             1:0]                 wq_credit;
  logic        [             1:0]                 wq_wbuf_even_credit;
  logic        [             1:0]                 wq_wbuf_odd_credit;
  logic        [    QCOUNT_W-1:0]                 rq_count;
  logic        [    QCOUNT_W-1:0]                 wq_count;
  logic                                           ecc_enable;
  logic        [ QUEUE_DEPTH-1:0]                 wq_complete;
  rmw_fill_t   [   COL_SLOTS-1:0]                 rr_rmw_fill;
  logic        [   COL_SLOTS-1:0]                 sched_rmw_free;
  logic        [   COL_SLOTS-1:0][ RMW_IDX_W-1:0] sched_rmw_free_entry;
  rmw_insert_t [INSERT_LANES-1:0]                 wq_rmw_insert;
  logic        [             1:0]                 wq_rmw_lanes;
  logic        [             1:0]                 wq_rmw_credit;

  sbm_read_queue u_rq (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_insert        (rd_insert),
      .wq_raw_resp      (wq_raw_resp),
      .wq_rmw_insert    (wq_rmw_insert),
      .rq_fwd_pin       (rq_fwd_pin),
      .rq_raw_wait      (),
      .wq_wr_tag        (wq_wr_tag),
      .timing_bank_ready(timing_bank_ready),
      .policy_hit_update(policy_hit_update),
      .policy_bypass_inc(policy_bypass_inc),
      .sched_col_issue  (col_issue),
      .rq_view          (rq_view),
      .rq_issue         (rq_issue),
      .rq_credit        (rq_credit),
      .rq_count         (rq_count)
  );

  sbm_write_queue u_wq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ecc_enable          (ecc_enable),
      .wr_insert           (wr_insert),
      .rd_insert           (rd_insert),
      .wq_raw_resp         (wq_raw_resp),
      .rq_fwd_pin          (rq_fwd_pin),
      .wq_wr_tag           (wq_wr_tag),
      .timing_bank_ready   (timing_bank_ready),
      .policy_hit_update   (policy_hit_update),
      .policy_bypass_inc   (policy_bypass_inc),
      .sched_col_issue     (col_issue),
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
      .rr_rmw_fill         (rr_rmw_fill),
      .sched_rmw_free      (sched_rmw_free),
      .sched_rmw_free_entry(sched_rmw_free_entry),
      .wq_rmw_insert       (wq_rmw_insert),
      .wq_rmw_lanes        (wq_rmw_lanes),
      .wq_rmw_credit       (wq_rmw_credit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // RECORDS
  typedef logic [AXI_DATA_W-1:0] data_t;
  typedef logic [AXI_STRB_W-1:0] strb_t;

  typedef struct {
    int    block;
    int    port;
    int    lane;
    data_t data;
    strb_t strb;
    int    insert_cycle;
    int    pick_cycle;  // NONE until picked
    int    slot;  // learned at issue
    bit    sent;  // data read for the DFI
    int    forwards_left;  // forwarded reads not yet read from the buffer
    bit    hold;  // not picked while set
    int    send_delay;
    int    ptr;  // payload pointer, learned from the view
  } write_rec_t;

  typedef struct {
    int    block;
    int    port;
    int    slot;
    int    insert_cycle;
    int    lower;  // writes of the block inserted before this read
    bit    fwd;
    int    source;  // write forwarded from, or write waited on
    int    pick_cycle;
    bit    done;
    data_t value;
    bit    hold;
    int    forward_delay;
    int    ptr;
  } read_rec_t;

  typedef struct {
    int due;
    bit forward;
    int slot;
    int id;  // write id, or read id for a forward
  } buffer_op_t;

  write_rec_t writes[$];
  read_rec_t reads[$];
  int rq_shadow[$];  // read ids in queue order
  int wq_shadow[$];  // write ids in queue order
  int block_history[NUM_BLOCKS][$];  // write ids per block, insert order
  data_t block_states[NUM_BLOCKS][$];  // block value after each write of its history
  data_t dram[NUM_BLOCKS];
  buffer_op_t buffer_ops[$];
  buffer_op_t buffer_now[COL_SLOTS];
  bit buffer_now_valid[COL_SLOTS];
  int slot_owner[WBUF_SLOTS];
  int return_slot_owner[RBUF_SLOTS];
  int rd_pick_id[COL_SLOTS];
  int wr_pick_id[COL_SLOTS];
  int rd_issue_expect[COL_SLOTS];
  int wr_issue_expect[COL_SLOTS];
  int rd_lane_id[INSERT_LANES];
  int wr_lane_id[INSERT_LANES];
  int rd_lane_prev[INSERT_LANES];  // reads inserted in the previous cycle, for their pins

  int rq_free;
  int wq_free;
  int even_free;
  int odd_free;

  int cycle;
  int unsigned checks;
  int unsigned errors;
  int unsigned forwards_seen;
  int unsigned waits_seen;
  bit random_traffic;
  bit write_cycle;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic bank_t block_bank(input int block);
    return bank_t'(block % 4);
  endfunction

  function automatic row_t block_row(input int block);
    return row_t'((block / 4) % 2);
  endfunction

  function automatic col_t block_col(input int block);
    return col_t'(block / 8);
  endfunction

  function automatic int view_block(input q_view_t view);
    return 32'(view.bank) + 4 * 32'(view.row) + 8 * 32'(view.col);
  endfunction

  // Block value after the first count writes of its history.
  function automatic data_t block_state(input int block, input int count);
    return block_states[block][count];
  endfunction

  function automatic data_t merge(input data_t old_value, input data_t data, input strb_t strb);
    data_t value;
    value = old_value;
    for (int b = 0; b < AXI_STRB_W; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  function automatic bit write_unissued_at(input int id, input int at_cycle);
    return writes[id].pick_cycle == NONE || writes[id].pick_cycle >= at_cycle;
  endfunction

  function automatic bit read_unissued_at(input int id, input int at_cycle);
    return reads[id].pick_cycle == NONE || reads[id].pick_cycle >= at_cycle;
  endfunction

  // STIMULUS REQUESTS FOR THE NEXT EDGE
  task automatic clear_inputs();
    rd_insert            = '0;
    wr_insert            = '0;
    col_issue            = '0;
    sched_wbuf_read      = '0;
    policy_hit_update    = '0;
    policy_bypass_inc    = '0;
    rr_rmw_fill          = '0;
    sched_rmw_free       = '0;
    sched_rmw_free_entry = '0;
    foreach (rd_lane_id[l]) rd_lane_id[l] = NONE;
    foreach (wr_lane_id[l]) wr_lane_id[l] = NONE;
    foreach (rd_pick_id[k]) rd_pick_id[k] = NONE;
    foreach (wr_pick_id[k]) wr_pick_id[k] = NONE;
    foreach (buffer_now_valid[k]) buffer_now_valid[k] = 0;
  endtask

  function automatic int free_return_slot();
    for (int s = 0; s < RBUF_SLOTS; s++) if (return_slot_owner[s] == NONE) return s;
    return NONE;
  endfunction

  // Places a write on a lane; returns its id.
  function automatic int add_write(input int lane, input int block, input int port,
                                   input data_t data, input strb_t strb, input bit hold);
    write_rec_t rec;
    rec.block         = block;
    rec.port          = port;
    rec.lane          = lane;
    rec.data          = data;
    rec.strb          = strb;
    rec.insert_cycle  = cycle;
    rec.pick_cycle    = NONE;
    rec.slot          = NONE;
    rec.sent          = 0;
    rec.forwards_left = 0;
    rec.hold          = hold;
    rec.send_delay    = $urandom_range(0, 3);
    rec.ptr           = NONE;
    writes.push_back(rec);
    wr_insert[lane].valid = 1'b1;
    wr_insert[lane].port  = PORT_W'(port);
    wr_insert[lane].bank  = block_bank(block);
    wr_insert[lane].row   = block_row(block);
    wr_insert[lane].col   = block_col(block);
    wr_insert[lane].data  = data;
    wr_insert[lane].strb  = strb;
    wr_lane_id[lane]      = writes.size() - 1;
    wq_free--;
    if (lane == 0) even_free--;
    else odd_free--;
    return writes.size() - 1;
  endfunction

  // Places a read on a lane and predicts its RAW outcome; returns its id.
  function automatic int add_read(input int lane, input int block, input int port, input bit hold);
    read_rec_t rec;
    int        youngest;
    bit        older_read;
    rec.block         = block;
    rec.port          = port;
    rec.slot          = free_return_slot();
    rec.insert_cycle  = cycle;
    rec.pick_cycle    = NONE;
    rec.done          = 0;
    rec.value         = '0;
    rec.hold          = hold;
    rec.forward_delay = $urandom_range(0, 3);
    rec.ptr           = NONE;
    rec.lower         = 0;
    foreach (block_history[block][j]) begin
      if (writes[block_history[block][j]].insert_cycle < cycle) rec.lower++;
    end

    // youngest write of the block still unissued in this cycle's registered state
    youngest = NONE;
    foreach (wq_shadow[i]) begin
      if (writes[wq_shadow[i]].block == block && writes[wq_shadow[i]].insert_cycle < cycle
          && write_unissued_at(
              wq_shadow[i], cycle
          )) begin
        youngest = wq_shadow[i];
      end
    end
    older_read = 0;
    foreach (rq_shadow[i]) begin
      if (reads[rq_shadow[i]].block == block && read_unissued_at(rq_shadow[i], cycle)) begin
        older_read = 1;
      end
    end
    if (lane == 1 && rd_lane_id[0] != NONE && reads[rd_lane_id[0]].block == block) older_read = 1;

    rec.source = youngest;
    rec.fwd    = youngest != NONE && (&writes[youngest].strb) && !older_read;
    if (rec.fwd) begin
      writes[youngest].forwards_left++;
      forwards_seen++;
    end else if (youngest != NONE) begin
      waits_seen++;
    end

    reads.push_back(rec);
    return_slot_owner[rec.slot] = reads.size() - 1;
    rd_insert[lane].valid       = 1'b1;
    rd_insert[lane].port        = PORT_W'(port);
    rd_insert[lane].bank        = block_bank(block);
    rd_insert[lane].row         = block_row(block);
    rd_insert[lane].col         = block_col(block);
    rd_insert[lane].slot        = RBUF_SLOT_W'(rec.slot);
    rd_lane_id[lane]            = reads.size() - 1;
    rq_free--;
    return reads.size() - 1;
  endfunction

  // Waiting reads become ready two cycles after the pick of their write.
  function automatic bit read_ready(input int id);
    if (reads[id].pick_cycle != NONE && reads[id].pick_cycle < cycle) return 0;
    if (reads[id].fwd || reads[id].source == NONE) return 1;
    return writes[reads[id].source].pick_cycle != NONE
        && writes[reads[id].source].pick_cycle <= cycle - 2;
  endfunction

  function automatic bit write_ready(input int id);
    return writes[id].pick_cycle == NONE || writes[id].pick_cycle >= cycle;
  endfunction

  // The issue registers of this cycle hold what the search of the previous cycle found ready, so
  // an entry can issue from the cycle after it first shows ready in the view.
  function automatic bit read_pickable(input int id);
    if (reads[id].pick_cycle != NONE || reads[id].insert_cycle > cycle - 2) return 0;
    if (reads[id].fwd || reads[id].source == NONE) return 1;
    return writes[reads[id].source].pick_cycle != NONE
        && writes[reads[id].source].pick_cycle <= cycle - 3;
  endfunction

  function automatic bit write_pickable(input int id);
    return writes[id].pick_cycle == NONE && writes[id].insert_cycle <= cycle - 2;
  endfunction

  // PICKS
  // Reads of one block and writes of one block are picked oldest first.
  function automatic bit oldest_read_of_block(input int position);
    for (int i = 0; i < position; i++) begin
      if (reads[rq_shadow[i]].block == reads[rq_shadow[position]].block
          && reads[rq_shadow[i]].pick_cycle == NONE) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit oldest_write_of_block(input int position);
    for (int i = 0; i < position; i++) begin
      if (writes[wq_shadow[i]].block == writes[wq_shadow[position]].block
          && writes[wq_shadow[i]].pick_cycle == NONE) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // A pick fills the issue register of its slot, which names the entry by its pointer.
  task automatic pick_read(input int k, input int position);
    int id;
    id = rq_shadow[position];
    col_issue[k] = '{
        valid: 1'b1,
        write: 1'b0,
        fwd: reads[id].fwd,
        ptr: QIDX_W'(reads[id].ptr),
        port: PORT_W'(reads[id].port),
        bank: block_bank(reads[id].block),
        col: block_col(reads[id].block),
        ap: 1'b0
    };
    rd_pick_id[k] = id;
    reads[id].pick_cycle = cycle;
    if (!reads[id].fwd) begin
      reads[id].value = dram[reads[id].block];
      reads[id].done  = 1;
    end
  endtask

  task automatic pick_write(input int k, input int position);
    int id;
    id = wq_shadow[position];
    col_issue[k] = '{
        valid: 1'b1,
        write: 1'b1,
        fwd: 1'b0,
        ptr: QIDX_W'(writes[id].ptr),
        port: PORT_W'(writes[id].port),
        bank: block_bank(writes[id].block),
        col: block_col(writes[id].block),
        ap: 1'b0
    };
    wr_pick_id[k] = id;
    writes[id].pick_cycle = cycle;
    dram[writes[id].block] = merge(dram[writes[id].block], writes[id].data, writes[id].strb);
  endtask

  task automatic random_picks();
    int candidates  [$];
    int blocks_taken[$];
    if (write_cycle) begin
      foreach (wq_shadow[i]) begin
        if (write_pickable(wq_shadow[i]) && !writes[wq_shadow[i]].hold && oldest_write_of_block(i))
          candidates.push_back(i);
      end
      candidates.shuffle();
      foreach (candidates[c]) begin
        if (blocks_taken.size() == COL_SLOTS) break;
        if (writes[wq_shadow[candidates[c]]].block inside {blocks_taken}) continue;
        if ($urandom_range(0, 9) < 2) continue;
        pick_write(blocks_taken.size(), candidates[c]);
        blocks_taken.push_back(writes[wq_shadow[candidates[c]]].block);
      end
    end else begin
      foreach (rq_shadow[i]) begin
        if (read_pickable(rq_shadow[i]) && !reads[rq_shadow[i]].hold && oldest_read_of_block(i))
          candidates.push_back(i);
      end
      candidates.shuffle();
      foreach (candidates[c]) begin
        if (blocks_taken.size() == COL_SLOTS) break;
        if (reads[rq_shadow[candidates[c]]].block inside {blocks_taken}) continue;
        if ($urandom_range(0, 9) < 2) continue;
        pick_read(blocks_taken.size(), candidates[c]);
        blocks_taken.push_back(reads[rq_shadow[candidates[c]]].block);
      end
    end
  endtask

  task automatic pick_held_write(input int id);
    foreach (wq_shadow[i]) begin
      if (wq_shadow[i] == id) begin
        check(write_pickable(id), $sformatf("write %0d picked before it is ready", id));
        writes[id].hold = 0;
        pick_write(0, i);
        return;
      end
    end
    check(0, $sformatf("write %0d is not queued", id));
  endtask

  task automatic pick_held_read(input int id);
    foreach (rq_shadow[i]) begin
      if (rq_shadow[i] == id) begin
        check(read_pickable(id), $sformatf("read %0d picked before it is ready", id));
        reads[id].hold = 0;
        pick_read(0, i);
        return;
      end
    end
    check(0, $sformatf("read %0d is not queued", id));
  endtask

  // WRITE-BUFFER READS
  task automatic schedule_buffer_reads();
    int used;
    used = 0;
    buffer_ops.sort() with (item.due);
    for (int n = 0; n < buffer_ops.size() && used < COL_SLOTS; n++) begin
      if (buffer_ops[n].due <= cycle) begin
        sched_wbuf_read[used].valid   = 1'b1;
        sched_wbuf_read[used].forward = buffer_ops[n].forward;
        sched_wbuf_read[used].slot    = WBUF_SLOT_W'(buffer_ops[n].slot);
        buffer_now[used]              = buffer_ops[n];
        buffer_now_valid[used]        = 1;
        buffer_ops.delete(n);
        n--;
        used++;
      end
    end
  endtask

  // VALUE CHECK
  // A read sees the writes inserted before it and possibly later ones, never older states.
  task automatic check_read_value(input int id);
    bit found;
    found = 0;
    for (int j = reads[id].lower; j <= block_history[reads[id].block].size(); j++) begin
      if (block_state(reads[id].block, j) == reads[id].value) found = 1;
    end
    check(found, $sformatf(
          "read %0d of block %0d returned a state older than its insert", id, reads[id].block));
  endtask

  // Reads of one port and block must not see the block go backwards in insert order.
  task automatic check_read_order();
    int lowest[NUM_PORTS][NUM_BLOCKS];
    foreach (lowest[p, b]) lowest[p][b] = 0;
    foreach (reads[id]) begin
      int from;
      int match;
      if (!reads[id].done) continue;
      from  = (reads[id].lower > lowest[reads[id].port][reads[id].block]) ? reads[id].lower
          : lowest[reads[id].port][reads[id].block];
      match = NONE;
      for (int j = from; j <= block_history[reads[id].block].size() && match == NONE; j++) begin
        if (block_state(reads[id].block, j) == reads[id].value) match = j;
      end
      check(match != NONE, $sformatf(
            "read %0d of port %0d sees block %0d go backwards", id, reads[id].port, reads[id].block
            ));
      if (match != NONE) lowest[reads[id].port][reads[id].block] = match;
    end
  endtask

  // CHECKS BEFORE THE EDGE
  task automatic check_inputs_cycle();
    for (int l = 0; l < INSERT_LANES; l++) begin
      // the pin follows the insert by one cycle, with the slot of the forward source
      if (rd_lane_prev[l] == NONE) begin
        check(!rq_fwd_pin[l].valid, $sformatf("lane %0d pin without a read", l));
      end else begin
        check(rq_fwd_pin[l].valid == reads[rd_lane_prev[l]].fwd, $sformatf(
              "read %0d lane %0d forward pin %0d, expected %0d",
              rd_lane_prev[l],
              l,
              rq_fwd_pin[l].valid,
              reads[rd_lane_prev[l]].fwd
              ));
      end
      if (rd_lane_id[l] == NONE) continue;
      check(wq_raw_resp[l].match == (reads[rd_lane_id[l]].source != NONE), $sformatf(
            "read %0d lane %0d RAW match", rd_lane_id[l], l));
      if (reads[rd_lane_id[l]].source != NONE) begin
        check(32'(wq_raw_resp[l].tag) == writes[reads[rd_lane_id[l]].source].ptr, $sformatf(
              "read %0d lane %0d RAW tag %0d, write %0d has pointer %0d",
              rd_lane_id[l],
              l,
              wq_raw_resp[l].tag,
              reads[rd_lane_id[l]].source,
              writes[reads[rd_lane_id[l]].source].ptr
              ));
      end
    end
    for (int k = 0; k < COL_SLOTS; k++) begin
      if (wr_pick_id[k] != NONE) begin
        check(wq_wr_tag[k].valid && 32'(wq_wr_tag[k].tag) == writes[wr_pick_id[k]].ptr, $sformatf(
              "no write tag for write issue %0d", k));
      end else begin
        check(!wq_wr_tag[k].valid, $sformatf("write tag %0d without a write issue", k));
      end
    end
  endtask

  // MODEL STEP AND CHECKS AFTER THE EDGE
  task automatic after_edge();
    int kept[$];
    // entries picked two cycles ago have left
    foreach (rq_shadow[i]) begin
      if (reads[rq_shadow[i]].pick_cycle == NONE || reads[rq_shadow[i]].pick_cycle >= cycle - 1)
        kept.push_back(rq_shadow[i]);
    end
    rq_shadow = kept;
    kept.delete();
    foreach (wq_shadow[i]) begin
      if (writes[wq_shadow[i]].pick_cycle == NONE || writes[wq_shadow[i]].pick_cycle >= cycle - 1)
        kept.push_back(wq_shadow[i]);
    end
    wq_shadow = kept;
    for (int l = 0; l < INSERT_LANES; l++) begin
      if (rd_lane_id[l] != NONE) rq_shadow.push_back(rd_lane_id[l]);
      if (wr_lane_id[l] != NONE) begin
        wq_shadow.push_back(wr_lane_id[l]);
        block_history[writes[wr_lane_id[l]].block].push_back(wr_lane_id[l]);
        block_states[writes[wr_lane_id[l]].block].push_back(merge(
                                                            block_states[writes[wr_lane_id[l]].block][$],
                                                            writes[wr_lane_id[l]].data,
                                                            writes[wr_lane_id[l]].strb
                                                            ));
      end
    end
    for (int k = 0; k < COL_SLOTS; k++) begin
      rd_issue_expect[k] = rd_pick_id[k];
      wr_issue_expect[k] = wr_pick_id[k];
    end
    foreach (rd_lane_prev[l]) rd_lane_prev[l] = rd_lane_id[l];

    // write-buffer data of the previous cycle's reads
    for (int k = 0; k < COL_SLOTS; k++) begin
      if (!buffer_now_valid[k]) continue;
      if (buffer_now[k].forward) begin
        reads[buffer_now[k].id].value = wq_wbuf_data[k];
        reads[buffer_now[k].id].done  = 1;
        check(&wq_wbuf_strb[k], $sformatf(
              "forward of read %0d from a partial write", buffer_now[k].id));
        check_read_value(buffer_now[k].id);
        if (reads[buffer_now[k].id].source != NONE) begin
          writes[reads[buffer_now[k].id].source].forwards_left--;
        end
        return_slot_owner[reads[buffer_now[k].id].slot] = NONE;
      end else begin
        check(
            wq_wbuf_data[k] == writes[buffer_now[k].id].data
              && wq_wbuf_strb[k] == writes[buffer_now[k].id].strb,
            $sformatf("write %0d data from slot %0d", buffer_now[k].id, buffer_now[k].slot));
        writes[buffer_now[k].id].sent = 1;
      end
    end
    foreach (slot_owner[s]) begin
      if (slot_owner[s] != NONE && writes[slot_owner[s]].sent
          && writes[slot_owner[s]].forwards_left == 0) begin
        slot_owner[s] = NONE;
      end
    end
  endtask

  // CHECKS OF THE REGISTERED STATE
  // Pointers are the queue's own names for its entries. One is learned when its entry first
  // shows in the view, must then stay the same, and no two live entries of a queue share one.
  task automatic learn_pointer(output int learned, input int ptr, input int view_ptr,
                               input string what);
    if (ptr != NONE) begin
      check(ptr == view_ptr, $sformatf("%s moved from pointer %0d to %0d", what, ptr, view_ptr));
    end
    learned = view_ptr;
  endtask

  task automatic check_state();
    bit rd_ptr_used[QUEUE_DEPTH];
    bit wr_ptr_used[QUEUE_DEPTH];
    int learned;
    foreach (rd_ptr_used[p]) begin
      rd_ptr_used[p] = 0;
      wr_ptr_used[p] = 0;
    end
    for (int i = 0; i < rq_shadow.size(); i++) begin
      int id;
      id = rq_shadow[i];
      learn_pointer(learned, reads[id].ptr, 32'(rq_view[i].ptr), $sformatf("read %0d", id));
      reads[id].ptr = learned;
      check(!rd_ptr_used[rq_view[i].ptr], $sformatf("read pointer %0d held twice", rq_view[i].ptr));
      rd_ptr_used[rq_view[i].ptr] = 1;
    end
    for (int i = 0; i < wq_shadow.size(); i++) begin
      int id;
      id = wq_shadow[i];
      learn_pointer(learned, writes[id].ptr, 32'(wq_view[i].ptr), $sformatf("write %0d", id));
      writes[id].ptr = learned;
      check(!wr_ptr_used[wq_view[i].ptr], $sformatf("write pointer %0d held twice", wq_view[i].ptr
            ));
      wr_ptr_used[wq_view[i].ptr] = 1;
    end
    check(32'(rq_count) == rq_shadow.size(), $sformatf(
          "read queue count %0d, expected %0d", rq_count, rq_shadow.size()));
    check(32'(wq_count) == wq_shadow.size(), $sformatf(
          "write queue count %0d, expected %0d", wq_count, wq_shadow.size()));
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (i < rq_shadow.size()) begin
        int id;
        id = rq_shadow[i];
        check(rq_view[i].valid && view_block(rq_view[i]
              ) == reads[id].block && 32'(rq_view[i].port) == reads[id].port, $sformatf(
              "read queue position %0d does not hold read %0d", i, id));
        check(rq_view[i].fwd == reads[id].fwd, $sformatf("read %0d forward flag", id));
        check(rq_view[i].ready == read_ready(id), $sformatf(
              "read %0d ready %0d, expected %0d", id, rq_view[i].ready, read_ready(id)));
        check(rq_view[i].issued == !read_unissued_at(id, cycle), $sformatf(
              "read %0d issued flag", id));
      end else begin
        check(!rq_view[i].valid, $sformatf("read queue position %0d valid", i));
      end
      if (i < wq_shadow.size()) begin
        int id;
        id = wq_shadow[i];
        check(wq_view[i].valid && view_block(wq_view[i]
              ) == writes[id].block && 32'(wq_view[i].port) == writes[id].port, $sformatf(
              "write queue position %0d does not hold write %0d", i, id));
        check(wq_view[i].ready == write_ready(id), $sformatf("write %0d ready", id));
        check(wq_view[i].issued == !write_unissued_at(id, cycle), $sformatf(
              "write %0d issued flag", id));
        check(!wq_view[i].fwd, $sformatf("write %0d shows a forward flag", id));
      end else begin
        check(!wq_view[i].valid, $sformatf("write queue position %0d valid", i));
      end
    end

    // issue payloads of the previous cycle's picks
    for (int k = 0; k < COL_SLOTS; k++) begin
      if (rd_issue_expect[k] == NONE) begin
        check(!rq_issue[k].valid, $sformatf("read issue %0d without a pick", k));
      end else begin
        int id;
        id = rd_issue_expect[k];
        check(
            rq_issue[k].valid && rq_issue[k].fwd == reads[id].fwd
              && 32'(rq_issue[k].port) == reads[id].port
              && rq_issue[k].col == block_col(
            reads[id].block) && 32'(rq_issue[k].slot) == reads[id].slot, $sformatf(
            "read issue %0d does not carry read %0d", k, id));
        if (reads[id].fwd) begin
          buffer_ops.push_back('{due: cycle + reads[id].forward_delay, forward: 1,
                               slot: 32'(rq_issue[k].wbuf_slot), id: id});
        end else begin
          check_read_value(id);
          return_slot_owner[reads[id].slot] = NONE;
        end
      end
      if (wr_issue_expect[k] == NONE) begin
        check(!wq_issue[k].valid, $sformatf("write issue %0d without a pick", k));
      end else begin
        int id;
        id = wr_issue_expect[k];
        check(
            wq_issue[k].valid && 32'(wq_issue[k].port) == writes[id].port
              && wq_issue[k].col == block_col(
            writes[id].block), $sformatf("write issue %0d does not carry write %0d", k, id));
        check(32'(wq_issue[k].wbuf_slot[0]) == writes[id].lane, $sformatf(
              "write %0d from lane %0d got slot %0d", id, writes[id].lane, wq_issue[k].wbuf_slot));
        check(slot_owner[wq_issue[k].wbuf_slot] == NONE, $sformatf(
              "write %0d got slot %0d, still owned by write %0d",
              id,
              wq_issue[k].wbuf_slot,
              slot_owner[wq_issue[k].wbuf_slot]
              ));
        slot_owner[wq_issue[k].wbuf_slot] = id;
        writes[id].slot = 32'(wq_issue[k].wbuf_slot);
        buffer_ops.push_back('{due: cycle + writes[id].send_delay, forward: 0,
                             slot: 32'(wq_issue[k].wbuf_slot), id: id});
      end
    end
  endtask

  // ONE CYCLE
  // Inputs for cycle t are set by the caller; this checks them, takes the edge and checks the
  // new state.
  task automatic step();
    schedule_buffer_reads();
    #1;
    check_inputs_cycle();
    rq_free += 32'(rq_credit);
    wq_free += 32'(wq_credit);
    even_free += 32'(wq_wbuf_even_credit);
    odd_free += 32'(wq_wbuf_odd_credit);
    @(posedge clk);
    cycle++;
    #1;
    after_edge();
    check_state();
    clear_inputs();
  endtask

  // RANDOM TRAFFIC
  function automatic data_t random_data();
    data_t value;
    for (int w = 0; w < AXI_DATA_W / 32; w++) value[32*w+:32] = $urandom();
    return value;
  endfunction

  function automatic strb_t random_strb();
    if ($urandom_range(0, 9) < 6) return '1;
    return strb_t'($urandom());
  endfunction

  task automatic random_inserts(input int read_rate, input int write_rate);
    for (int l = 0; l < INSERT_LANES; l++) begin
      if ($urandom_range(
              0, 99
          ) < write_rate && wq_free > 0 && ((l == 0) ? even_free : odd_free) > 0)
        void'(add_write(
            l,
            $urandom_range(
                0, NUM_BLOCKS - 1
            ),
            $urandom_range(
                0, NUM_PORTS - 1
            ),
            random_data(),
            random_strb(),
            0
        ));
      if ($urandom_range(0, 99) < read_rate && rq_free > 0 && free_return_slot() != NONE)
        void'(add_read(l, $urandom_range(0, NUM_BLOCKS - 1), $urandom_range(0, NUM_PORTS - 1), 0));
    end
  endtask

  // Runs until both queues and the write buffer are empty.
  task automatic drain(input string name);
    int limit;
    limit = 0;
    while ((rq_shadow.size() != 0 || wq_shadow.size() != 0 || buffer_ops.size() != 0)
           && limit < DRAIN_LIMIT) begin
      write_cycle = (limit % 8) < 4;
      random_picks();
      step();
      limit++;
    end
    repeat (4) step();
    check(rq_shadow.size() == 0 && wq_shadow.size() == 0 && buffer_ops.size() == 0, $sformatf(
          "%s: queues did not drain", name));
    check(rq_free == QUEUE_DEPTH && wq_free == QUEUE_DEPTH, $sformatf(
          "%s: entry credits %0d and %0d after drain", name, rq_free, wq_free));
    check(even_free == WBUF_SLOTS / 2 && odd_free == WBUF_SLOTS / 2, $sformatf(
          "%s: slot credits %0d even, %0d odd after drain", name, even_free, odd_free));
    foreach (reads[id]) check(reads[id].done, $sformatf("%s: read %0d never completed", name, id));
  endtask

  // DIRECTED CASES
  localparam int unsigned BLOCK_A = 5;
  localparam int unsigned BLOCK_B = 12;

  function automatic data_t pattern(input int value);
    return {(AXI_DATA_W / 32) {32'(value)}};
  endfunction

  // A full write forwards to a later read, a partial one makes it wait.
  task automatic case_forward_and_wait();
    int write_full;
    int write_partial;
    int read_fwd;
    int read_wait;
    write_full = add_write(0, BLOCK_A, 0, pattern(1), '1, 1);
    write_partial = add_write(1, BLOCK_B, 0, pattern(2), 32'h0000_ffff, 1);
    step();
    read_fwd  = add_read(0, BLOCK_A, 1, 1);
    read_wait = add_read(1, BLOCK_B, 1, 1);
    step();
    check(reads[read_fwd].fwd && !reads[read_wait].fwd, "forward and wait predicted");
    repeat (3) step();
    check(!rq_view[1].ready, "read behind a partial write is ready");
    pick_held_read(read_fwd);
    step();
    pick_held_write(write_partial);
    step();
    step();
    step();
    pick_held_read(read_wait);
    step();
    pick_held_write(write_full);
    drain("forward and wait");
  endtask

  // A write in the issue registers in the insert cycle of its read must release the read.
  task automatic case_same_cycle_issue();
    int write_partial;
    int write_full;
    int read_wait;
    int read_fwd;
    int odd_before;
    write_partial = add_write(0, BLOCK_A, 0, pattern(3), 32'hff00_ff00, 1);
    write_full = add_write(1, BLOCK_B, 0, pattern(4), '1, 1);
    step();
    step();
    read_wait = add_read(0, BLOCK_A, 2, 1);
    pick_held_write(write_partial);
    step();
    check(!reads[read_wait].fwd && reads[read_wait].source == write_partial,
          "read waits on the partial write");
    step();
    check(read_ready(read_wait) && rq_view[0].ready, "read released by a same-cycle write pick");
    step();
    pick_held_read(read_wait);
    step();

    // the forward source issues and leaves the buffer before the forward reads it
    read_fwd = add_read(0, BLOCK_B, 2, 1);
    writes[write_full].send_delay = 0;
    pick_held_write(write_full);
    step();
    check(reads[read_fwd].fwd, "read forwards from a write picked in its insert cycle");
    odd_before = odd_free;
    repeat (6) step();
    check(odd_free == odd_before, "forward source slot released before the forward read");
    reads[read_fwd].forward_delay = 2;
    pick_held_read(read_fwd);
    drain("same-cycle issue");
  endtask

  // Two reads of one block from one port must not see the block go backwards.
  task automatic case_read_order();
    int read_first;
    int read_second;
    int write_one;
    int write_two;
    read_first = add_read(0, BLOCK_A, 0, 1);
    step();
    write_one = add_write(0, BLOCK_A, 1, pattern(1), '1, 1);
    step();
    read_second = add_read(0, BLOCK_A, 0, 1);
    step();
    check(!reads[read_second].fwd && reads[read_second].source == write_one,
          "second read waits on the first write");
    check(!rq_view[1].fwd && !rq_view[1].ready, "second read flagged to forward");
    write_two = add_write(0, BLOCK_A, 1, pattern(2), '1, 1);
    step();
    pick_held_write(write_one);
    step();
    pick_held_write(write_two);
    step();
    step();
    pick_held_read(read_first);
    step();
    pick_held_read(read_second);
    drain("read order");
    check(reads[read_first].value == pattern(2) && reads[read_second].value == pattern(2),
          "reads of one port see 2 then 2");
  endtask

  // A slot with a pending forward stays out of the free list after its write data is sent.
  task automatic case_slot_reuse();
    int source;
    int reader;
    int fillers[$];
    int even_before;
    source = add_write(0, BLOCK_B, 3, pattern(7), '1, 1);
    step();
    reader = add_read(0, BLOCK_B, 3, 1);
    step();
    writes[source].send_delay = 0;
    pick_held_write(source);
    step();
    even_before = even_free;
    repeat (4) step();
    check(even_free == even_before, "slot returned while a forward is pending");

    // refill every other even slot while the forward waits
    for (int n = 0; n < WBUF_SLOTS / 2 - 1; n++) begin
      fillers.push_back(add_write(0, (n * 7) % NUM_BLOCKS, 1, random_data(), '1, 0));
      step();
    end
    check(even_free == 0, "even free list not exhausted by the refill");
    reads[reader].forward_delay = 0;
    pick_held_read(reader);
    step();
    step();
    step();
    check(reads[reader].value == pattern(7), "forward read lost its data to a reused slot");
    // the slot credit is registered, so it follows the freed slot by one cycle
    step();
    check(even_free == 1, "slot not returned after the forward read");
    drain("slot reuse");
  endtask

  // Lane 0 uses only even slots and lane 1 only odd ones until both lists run dry.
  task automatic case_parity();
    for (int n = 0; n < QUEUE_DEPTH / 2; n++) begin
      void'(add_write(0, n % NUM_BLOCKS, 0, random_data(), '1, 1));
      void'(add_write(1, (n + 3) % NUM_BLOCKS, 1, random_data(), random_strb(), 1));
      step();
    end
    check(
        even_free == WBUF_SLOTS / 2 - QUEUE_DEPTH / 2 && odd_free == WBUF_SLOTS / 2 - QUEUE_DEPTH / 2,
        "slot credits after filling the queue");
    foreach (writes[id]) writes[id].hold = 0;
    drain("parity");
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    forwards_seen = 0;
    waits_seen = 0;
    cycle = 0;
    rq_free = QUEUE_DEPTH;
    wq_free = QUEUE_DEPTH;
    even_free = WBUF_SLOTS / 2;
    odd_free = WBUF_SLOTS / 2;
    foreach (dram[b]) begin
      dram[b] = '0;
      block_states[b].push_back('0);
    end
    foreach (slot_owner[s]) slot_owner[s] = NONE;
    foreach (return_slot_owner[s]) return_slot_owner[s] = NONE;
    foreach (rd_issue_expect[k]) rd_issue_expect[k] = NONE;
    foreach (rd_lane_prev[l]) rd_lane_prev[l] = NONE;
    foreach (wr_issue_expect[k]) wr_issue_expect[k] = NONE;
    timing_bank_ready = '0;
    ecc_enable = 1'b0;
    clear_inputs();

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    case_forward_and_wait();
    case_same_cycle_issue();
    case_read_order();
    case_slot_reuse();
    case_parity();

    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      if (n % 40 == 0) write_cycle = !write_cycle;
      random_inserts((n % 3000 < 1500) ? 60 : 30, (n % 2000 < 1000) ? 50 : 25);
      random_picks();
      step();
    end
    drain("random");
    check_read_order();

    $display("reads %0d (%0d forwarded, %0d waited), writes %0d", reads.size(), forwards_seen,
             waits_seen, writes.size());
    check(forwards_seen > 100 && waits_seen > 100, "too few forwards or waits in random traffic");
    $display("queues: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "queues: FAILED");
    $finish;
  end

endmodule
