// Testbench of the read and write queues with ECC on: RMW reads, WAW waits, old data and completions.
module tb_rmw_queues;
  import sbm_pkg::*;

  localparam int NONE = -1;
  localparam int RANDOM_ROUNDS = 300;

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
      .ecc_enable          (1'b1),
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

  // MODEL
  typedef enum {
    KIND_FULL,
    KIND_PARTIAL,
    KIND_NONE,
    KIND_SCRUB
  } kind_e;

  typedef struct {
    int    block;
    int    port;
    kind_e kind;
    int    insert_cycle;
    int    ptr;           // learned from the view
    int    pick_cycle;    // issue register, NONE until picked
    int    waw;           // older write it waits for
    int    fill_cycle;    // NONE until its old data arrived
    bit    corrected;     // a scrub whose old data held a CE
    int    entry;         // RMW entry, learned from its RMW read
    int    read_id;       // its RMW read
    int    slot;          // write-buffer slot, learned at issue
    bit    gone;
  } write_t;

  typedef struct {
    int block;
    int port;
    bit rmw;
    int owner;         // write of an RMW read
    int source;        // write it forwards from or waits on
    bit fwd;
    int insert_cycle;
    int ptr;
    int pick_cycle;
    int ready_seen;    // first cycle seen ready in the view
    int slot;          // write-buffer slot it forwards from, learned at issue
    bit gone;
  } read_t;

  write_t writes[$];
  read_t reads[$];
  int wq_order[$];  // write ids in queue order
  int rq_order[$];
  int rmw_due[$];  // writes whose RMW read enters in the next cycle, lane order
  int rmw_now[$];  // writes whose RMW read enters in this cycle
  int host_lane[INSERT_LANES];
  int wr_lane[INSERT_LANES];
  int rd_pick[COL_SLOTS];
  int wr_pick[COL_SLOTS];
  bit entry_held[RMW_ENTRIES];
  int frees_now;
  int cycle;
  int unsigned checks;
  int unsigned errors;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic bank_t block_bank(input int block);
    return bank_t'(block % 4);
  endfunction

  function automatic row_t block_row(input int block);
    return row_t'(block / 4);
  endfunction

  function automatic int view_block(input q_view_t view);
    return 32'(view.bank) + 4 * 32'(view.row);
  endfunction

  // A write still counts as unissued in the cycle of its pick: its mark shows a cycle later.
  function automatic bit write_unissued(input int id);
    return writes[id].pick_cycle == NONE || writes[id].pick_cycle >= cycle;
  endfunction

  // Youngest write to the block that is older than the given one and unissued in this cycle.
  function automatic int older_write(input int id);
    int found;
    found = NONE;
    foreach (wq_order[i]) begin
      if (wq_order[i] == id) break;
      if (writes[wq_order[i]].block == writes[id].block && write_unissued(wq_order[i])) begin
        found = wq_order[i];
      end
    end
    return found;
  endfunction

  function automatic bit write_needs_rmw(input int id);
    return writes[id].kind inside {KIND_PARTIAL, KIND_SCRUB};
  endfunction

  // WAW wait released at the end of the older write's pick cycle
  function automatic bit waw_clear(input int id);
    return writes[id].waw == NONE || (writes[writes[id].waw].pick_cycle != NONE
                                      && writes[writes[id].waw].pick_cycle < cycle);
  endfunction

  function automatic bit old_data_in(input int id);
    return !write_needs_rmw(id) || (writes[id].fill_cycle != NONE && writes[id].fill_cycle < cycle);
  endfunction

  function automatic bit leaves_without_write(input int id);
    return writes[id].kind == KIND_NONE || (writes[id].kind == KIND_SCRUB && !writes[id].corrected);
  endfunction

  function automatic bit write_ready(input int id);
    return writes[id].pick_cycle == NONE && waw_clear(id) && old_data_in(id) &&
        !leaves_without_write(id);
  endfunction

  function automatic bit write_complete(input int id);
    return writes[id].pick_cycle == NONE && waw_clear(id) && old_data_in(id) &&
        leaves_without_write(id);
  endfunction

  // A waiting read is released two cycles after its write's pick, by the registered tag.
  function automatic bit read_ready(input int id);
    if (reads[id].pick_cycle != NONE) return 0;
    if (reads[id].fwd || reads[id].source == NONE) return 1;
    return writes[reads[id].source].pick_cycle != NONE
        && writes[reads[id].source].pick_cycle <= cycle - 2;
  endfunction

  // The search of the previous cycle must have seen the read ready.
  function automatic bit read_pickable(input int id);
    return read_ready(id) && reads[id].ready_seen != NONE && reads[id].ready_seen < cycle;
  endfunction

  // STIMULUS
  // An idle insert lane keeps the fields of its last access, as the arbiter's lane registers do,
  // and only its valid and scrub bits are low.
  task automatic clear_inputs();
    foreach (rd_insert[l]) rd_insert[l].valid = 1'b0;
    foreach (wr_insert[l]) begin
      wr_insert[l].valid = 1'b0;
      wr_insert[l].scrub = 1'b0;
    end
    col_issue            = '0;
    sched_wbuf_read      = '0;
    policy_hit_update    = '0;
    policy_bypass_inc    = '0;
    rr_rmw_fill          = '0;
    sched_rmw_free       = '0;
    sched_rmw_free_entry = '0;
    timing_bank_ready    = '0;
    foreach (host_lane[l]) host_lane[l] = NONE;
    foreach (wr_lane[l]) wr_lane[l] = NONE;
    foreach (rd_pick[k]) rd_pick[k] = NONE;
    foreach (wr_pick[k]) wr_pick[k] = NONE;
    frees_now = 0;
  endtask

  function automatic int add_write(input int lane, input int block, input kind_e kind);
    write_t rec;
    rec = '{
        block: block,
        port: lane,
        kind: kind,
        insert_cycle: cycle,
        ptr: NONE,
        pick_cycle: NONE,
        waw: NONE,
        fill_cycle: NONE,
        corrected: 0,
        entry: NONE,
        read_id: NONE,
        slot: NONE,
        gone: 0
    };
    writes.push_back(rec);
    wr_insert[lane] = '{
        valid: 1'b1,
        port: PORT_W'(lane),
        bank: block_bank(block),
        row: block_row(block),
        col: '0,
        scrub: kind == KIND_SCRUB,
        strb: kind == KIND_FULL ? '1 : kind == KIND_PARTIAL ? AXI_STRB_W'(32'h0000_ff0f) : '0,
        data: AXI_DATA_W'(writes.size())
    };
    wr_lane[lane] = writes.size() - 1;
    return writes.size() - 1;
  endfunction

  function automatic int add_host_read(input int lane, input int block);
    read_t rec;
    int youngest;
    bit older_read;
    youngest = NONE;
    foreach (wq_order[i]) begin
      if (writes[wq_order[i]].block == block && write_unissued(wq_order[i])) youngest = wq_order[i];
    end
    older_read = 0;
    foreach (rq_order[i]) begin
      if (reads[rq_order[i]].block == block && reads[rq_order[i]].pick_cycle == NONE)
        older_read = 1;
    end
    foreach (rmw_now[m]) if (writes[rmw_now[m]].block == block) older_read = 1;
    rec = '{
        block: block,
        port: 2 + lane,
        rmw: 0,
        owner: NONE,
        source: youngest,
        fwd: youngest != NONE && writes[youngest].kind == KIND_FULL && !older_read,
        insert_cycle: cycle,
        ptr: NONE,
        pick_cycle: NONE,
        ready_seen: NONE,
        slot: NONE,
        gone: 0
    };
    reads.push_back(rec);
    rd_insert[lane] = '{
        valid: 1'b1,
        port: PORT_W'(2 + lane),
        bank: block_bank(block),
        row: block_row(block),
        col: '0,
        slot: RBUF_SLOT_W'(reads.size() % RBUF_SLOTS)
    };
    host_lane[lane] = reads.size() - 1;
    return reads.size() - 1;
  endfunction

  function automatic int position_of_write(input int id);
    foreach (wq_order[i]) if (wq_order[i] == id) return i;
    return NONE;
  endfunction

  function automatic int position_of_read(input int id);
    foreach (rq_order[i]) if (rq_order[i] == id) return i;
    return NONE;
  endfunction

  task automatic pick_write(input int k, input int id);
    check(write_ready(id) || write_complete(id), $sformatf("write %0d picked while waiting", id));
    col_issue[k] = '{
        valid: 1'b1,
        write: 1'b1,
        fwd: write_complete(id),
        ptr: QIDX_W'(writes[id].ptr),
        port: PORT_W'(writes[id].port),
        bank: block_bank(writes[id].block),
        col: '0,
        ap: 1'b0
    };
    writes[id].pick_cycle = cycle;
    wr_pick[k] = id;
  endtask

  task automatic pick_read(input int k, input int id);
    check(read_pickable(id), $sformatf("read %0d picked while waiting", id));
    col_issue[k] = '{
        valid: 1'b1,
        write: 1'b0,
        fwd: reads[id].fwd,
        ptr: QIDX_W'(reads[id].ptr),
        port: PORT_W'(reads[id].port),
        bank: block_bank(reads[id].block),
        col: '0,
        ap: 1'b0
    };
    reads[id].pick_cycle = cycle;
    rd_pick[k] = id;
  endtask

  task automatic fill(input int k, input int id, input bit corrected);
    check(writes[id].entry != NONE, $sformatf("fill for write %0d with no RMW entry", id));
    rr_rmw_fill[k] = '{
        valid: 1'b1,
        entry: RMW_IDX_W'(writes[id].entry),
        ce: corrected ? 4'b0010 : 4'b0000,
        ue: '0,
        data: '0
    };
    writes[id].fill_cycle = cycle;
    writes[id].corrected = corrected;
  endtask

  // The entry of an issued write is freed a few cycles later, when its data would go out. Write
  // data and forwarded reads read the write buffer in the same way, so that its slots return.
  int free_queue[$];
  int free_due[$];
  int buffer_slot[$];
  bit buffer_forward[$];

  task automatic schedule_buffer_reads();
    for (int k = 0; k < COL_SLOTS && buffer_slot.size() != 0; k++) begin
      if ($urandom_range(0, 3) == 0) continue;
      sched_wbuf_read[k] = '{
          valid: 1'b1,
          forward: buffer_forward[0],
          slot: WBUF_SLOT_W'(buffer_slot[0])
      };
      void'(buffer_slot.pop_front());
      void'(buffer_forward.pop_front());
    end
  endtask

  task automatic schedule_frees();
    for (int n = 0; n < free_queue.size() && frees_now < COL_SLOTS; n++) begin
      if (free_due[n] <= cycle) begin
        sched_rmw_free[frees_now]       = 1'b1;
        sched_rmw_free_entry[frees_now] = RMW_IDX_W'(free_queue[n]);
        entry_held[free_queue[n]]       = 0;
        frees_now++;
        free_queue.delete(n);
        free_due.delete(n);
        n--;
      end
    end
  endtask

  // ONE CYCLE
  // Inputs of the cycle are set before step, combinational outputs are checked before the edge
  // and registered ones after it.
  task automatic step();
    int expected_lanes;
    schedule_frees();
    schedule_buffer_reads();
    #1;
    expected_lanes = 0;
    for (int l = 0; l < INSERT_LANES; l++) begin
      if (wr_lane[l] != NONE && write_needs_rmw(wr_lane[l])) expected_lanes++;
    end
    check(32'(wq_rmw_lanes) == expected_lanes, $sformatf(
          "RMW lanes %0d, expected %0d", wq_rmw_lanes, expected_lanes));
    check(32'(wq_rmw_credit) == frees_now, $sformatf(
          "RMW credits %0d, expected %0d", wq_rmw_credit, frees_now));
    // RMW reads entering now, with the lookup of their write's cycle
    foreach (rmw_now[m]) begin
      int w;
      int src;
      w   = rmw_now[m];
      src = writes[w].read_id == NONE ? NONE : reads[writes[w].read_id].source;
      check(wq_rmw_insert[m].valid && 32'(wq_rmw_insert[m].bank) == 32'(block_bank(writes[w].block
            )) && wq_rmw_insert[m].row == block_row(writes[w].block
            ) && wq_rmw_insert[m].scrub == (writes[w].kind == KIND_SCRUB), $sformatf(
            "RMW read %0d of write %0d missing or wrong", m, w));
      check(wq_rmw_insert[m].raw.match == (src != NONE), $sformatf(
            "RMW read of write %0d: match %0d, expected source %0d",
            w,
            wq_rmw_insert[m].raw.match,
            src
            ));
      if (src != NONE) begin
        check(
            wq_rmw_insert[m].raw.full == (writes[src].kind == KIND_FULL)
              && 32'(wq_rmw_insert[m].raw.tag) == writes[src].ptr,
            $sformatf(
            "RMW read of write %0d names tag %0d full %0d, expected write %0d (pointer %0d)",
            w,
            wq_rmw_insert[m].raw.tag,
            wq_rmw_insert[m].raw.full,
            src,
            writes[src].ptr
            ));
      end
      check(!entry_held[wq_rmw_insert[m].entry], $sformatf(
            "write %0d took RMW entry %0d, which another write holds", w, wq_rmw_insert[m].entry));
      writes[w].entry = 32'(wq_rmw_insert[m].entry);
      entry_held[writes[w].entry] = 1;
    end
    for (int m = rmw_now.size(); m < INSERT_LANES; m++) begin
      check(!wq_rmw_insert[m].valid, $sformatf("RMW read %0d with no RMW write", m));
    end
    for (int k = 0; k < COL_SLOTS; k++) begin
      check(wq_wr_tag[k].valid == (wr_pick[k] != NONE), $sformatf("write tag %0d", k));
    end
    @(posedge clk);
    cycle++;
    #1;
    after_edge();
    clear_inputs();
  endtask

  task automatic after_edge();
    int kept[$];
    // entries picked two cycles ago have left
    foreach (wq_order[i]) begin
      if (writes[wq_order[i]].pick_cycle == NONE || writes[wq_order[i]].pick_cycle >= cycle - 1)
        kept.push_back(wq_order[i]);
      else writes[wq_order[i]].gone = 1;
    end
    wq_order = kept;
    kept.delete();
    foreach (rq_order[i]) begin
      if (reads[rq_order[i]].pick_cycle == NONE || reads[rq_order[i]].pick_cycle >= cycle - 1)
        kept.push_back(rq_order[i]);
      else reads[rq_order[i]].gone = 1;
    end
    rq_order = kept;

    // RMW reads of the last cycle's writes entered behind the queue, ahead of host reads
    foreach (rmw_now[m]) rq_order.push_back(writes[rmw_now[m]].read_id);
    for (int l = 0; l < INSERT_LANES; l++)
      if (host_lane[l] != NONE) rq_order.push_back(host_lane[l]);
    rmw_now = rmw_due;
    rmw_due.delete();

    // this cycle's writes, with their WAW waits and RMW reads
    for (int l = 0; l < INSERT_LANES; l++) begin
      int w;
      w = wr_lane[l];
      if (w == NONE) continue;
      wq_order.push_back(w);
    end

    check_state();
  endtask

  // Writes of the cycle take their WAW waits and RMW lookups from the state before the edge, so
  // they are found before the queue order moves on.
  task automatic decide_writes();
    for (int l = 0; l < INSERT_LANES; l++) begin
      int w;
      int src;
      w = wr_lane[l];
      if (w == NONE) continue;
      src = NONE;
      foreach (wq_order[i]) begin
        if (writes[wq_order[i]].block == writes[w].block && write_unissued(wq_order[i])) begin
          src = wq_order[i];
        end
      end
      if (l == 1 && wr_lane[0] != NONE && writes[wr_lane[0]].block == writes[w].block) begin
        src = wr_lane[0];
      end
      // a wait on a write picked in this cycle is released in this cycle
      writes[w].waw = (src != NONE && writes[src].pick_cycle == cycle) ? NONE : src;
      if (src != NONE && writes[src].pick_cycle == cycle) writes[w].waw = NONE;
      if (write_needs_rmw(w)) begin
        read_t rec;
        rec = '{
            block: writes[w].block,
            port: l,
            rmw: 1,
            owner: w,
            source: src,
            fwd: src != NONE && writes[src].kind == KIND_FULL,
            insert_cycle: cycle + 1,
            ptr: NONE,
            pick_cycle: NONE,
            ready_seen: NONE,
            slot: NONE,
            gone: 0
        };
        reads.push_back(rec);
        writes[w].read_id = reads.size() - 1;
        rmw_due.push_back(w);
      end
    end
  endtask

  // A forwarding read must name the slot of its source write. Whichever of the two issues last
  // makes the comparison.
  task automatic check_forward_slot(input int r);
    int w;
    w = reads[r].source;
    if (reads[r].slot == NONE || writes[w].slot == NONE) return;
    check(reads[r].slot == writes[w].slot, $sformatf(
          "read %0d forwards from slot %0d, write %0d holds slot %0d",
          r,
          reads[r].slot,
          w,
          writes[w].slot
          ));
  endtask

  task automatic check_state();
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (i < wq_order.size()) begin
        int id;
        id = wq_order[i];
        check(wq_view[i].valid && view_block(wq_view[i]) == writes[id].block, $sformatf(
              "write queue position %0d does not hold write %0d", i, id));
        if (writes[id].ptr == NONE) writes[id].ptr = 32'(wq_view[i].ptr);
        check(32'(wq_view[i].ptr) == writes[id].ptr, $sformatf("write %0d pointer moved", id));
        check(wq_view[i].ready == write_ready(id), $sformatf(
              "write %0d ready %0d, expected %0d", id, wq_view[i].ready, write_ready(id)));
        check(wq_complete[i] == write_complete(id), $sformatf(
              "write %0d complete %0d, expected %0d", id, wq_complete[i], write_complete(id)));
      end else begin
        check(!wq_view[i].valid, $sformatf("write queue position %0d valid", i));
      end
      if (i < rq_order.size()) begin
        int id;
        id = rq_order[i];
        check(rq_view[i].valid && view_block(rq_view[i]) == reads[id].block, $sformatf(
              "read queue position %0d does not hold read %0d", i, id));
        if (reads[id].ptr == NONE) reads[id].ptr = 32'(rq_view[i].ptr);
        check(rq_view[i].fwd == reads[id].fwd, $sformatf(
              "read %0d forward %0d, expected %0d", id, rq_view[i].fwd, reads[id].fwd));
        check(rq_view[i].ready == read_ready(id), $sformatf(
              "read %0d ready %0d, expected %0d", id, rq_view[i].ready, read_ready(id)));
        if (rq_view[i].ready && reads[id].ready_seen == NONE) reads[id].ready_seen = cycle;
      end else begin
        check(!rq_view[i].valid, $sformatf("read queue position %0d valid", i));
      end
    end
    // payloads of the picks of the cycle that just ended
    for (int k = 0; k < COL_SLOTS; k++) begin
      if (rd_pick[k] != NONE) begin
        int r;
        r = rd_pick[k];
        check(
            rq_issue[k].valid && rq_issue[k].rmw == reads[r].rmw && (!reads[r].rmw
              || (32'(rq_issue[k].rmw_entry) == writes[reads[r].owner].entry
              && rq_issue[k].scrub == (writes[reads[r].owner].kind == KIND_SCRUB))),
            $sformatf(
            "issue of read %0d carries rmw %0d entry %0d", r, rq_issue[k].rmw, rq_issue[k].rmw_entry
            ));
        if (reads[r].fwd) begin
          buffer_slot.push_back(32'(rq_issue[k].wbuf_slot));
          buffer_forward.push_back(1);
          reads[r].slot = 32'(rq_issue[k].wbuf_slot);
          check_forward_slot(r);
        end
      end
      if (wr_pick[k] != NONE) begin
        int w;
        w = wr_pick[k];
        check(wq_issue[k].valid && wq_issue[k].rmw == write_needs_rmw(w) && (!write_needs_rmw(w
              ) || 32'(wq_issue[k].rmw_entry) == writes[w].entry) &&
                  wq_issue[k].scrub == (writes[w].kind == KIND_SCRUB),
              $sformatf(
              "issue of write %0d carries rmw %0d entry %0d",
              w,
              wq_issue[k].rmw,
              wq_issue[k].rmw_entry
              ));
        if (writes[w].kind != KIND_SCRUB) begin
          buffer_slot.push_back(32'(wq_issue[k].wbuf_slot));
          buffer_forward.push_back(0);
          writes[w].slot = 32'(wq_issue[k].wbuf_slot);
          foreach (reads[r]) if (reads[r].fwd && reads[r].source == w) check_forward_slot(r);
        end
        if (write_needs_rmw(w)) begin
          free_queue.push_back(writes[w].entry);
          free_due.push_back(cycle + $urandom_range(0, 4));
        end
      end
    end
    check(32'(wq_count) == wq_order.size(), $sformatf(
          "write queue count %0d, expected %0d", wq_count, wq_order.size()));
    check(32'(rq_count) == rq_order.size(), $sformatf(
          "read queue count %0d, expected %0d", rq_count, rq_order.size()));
  endtask

  // Every cycle goes through here: the writes of the cycle are decided before the edge.
  task automatic cycle_end();
    decide_writes();
    step();
  endtask

  task automatic idle(input int n);
    repeat (n) cycle_end();
  endtask

  // Picks a queued write or completion as soon as it may go, in queue order.
  task automatic drain_all();
    for (int n = 0; n < 400 && (wq_order.size() != 0 || rq_order.size() != 0); n++) begin
      int taken;
      taken = 0;
      foreach (rq_order[i]) begin
        int r;
        r = rq_order[i];
        if (taken == 0 && read_pickable(r)) begin
          pick_read(0, r);
          if (reads[r].rmw && writes[reads[r].owner].fill_cycle == NONE) begin
            fill(0, reads[r].owner, ($urandom_range(0, 1) == 1));
          end
          taken = 1;
        end
      end
      taken = 0;
      foreach (wq_order[i]) begin
        int w;
        w = wq_order[i];
        if (taken == 0 && writes[w].ptr != NONE && (write_ready(w) || write_complete(w))) begin
          pick_write(1, w);
          taken = 1;
        end
      end
      cycle_end();
    end
    check(wq_order.size() == 0 && rq_order.size() == 0, "queues did not drain");
    idle(8);
    while (buffer_slot.size() != 0 || free_queue.size() != 0) cycle_end();
  endtask

  // DIRECTED CASES
  // A full and a partial write to one block in one cycle: the RMW read of the lane 1 write
  // forwards from the lane 0 write, and the partial write waits for it by its WAW wait.
  task automatic case_same_cycle_lanes();
    int full;
    int part;
    full = add_write(0, 1, KIND_FULL);
    part = add_write(1, 1, KIND_PARTIAL);
    cycle_end();
    idle(3);
    check(reads[writes[part].read_id].fwd, "RMW read of the lane 1 write does not forward");
    pick_write(0, full);
    cycle_end();
    idle(2);
    check(!write_ready(part), "partial write ready before its old data");
    pick_read(0, writes[part].read_id);
    cycle_end();
    fill(0, part, 0);
    cycle_end();
    idle(1);
    pick_write(0, part);
    cycle_end();
    idle(6);
  endtask

  // Two partial writes to one block on both lanes behind an older partial write: each RMW read
  // waits for the write just older than its own.
  task automatic case_partial_chain();
    int first;
    int second;
    int third;
    first = add_write(0, 2, KIND_PARTIAL);
    cycle_end();
    idle(2);
    second = add_write(0, 2, KIND_PARTIAL);
    third  = add_write(1, 2, KIND_PARTIAL);
    cycle_end();
    idle(3);
    check(
        reads[writes[second].read_id].source == first
          && reads[writes[third].read_id].source == second,
        "RMW sources of the chain");
    drain_all();
  endtask

  // An RMW read entering in the cycle its source write is picked, and a write inserted in the
  // cycle its older write is picked, are both released.
  task automatic case_same_cycle_issue();
    int first;
    int second;
    int full_a;
    int full_b;
    first  = add_write(0, 3, KIND_PARTIAL);
    full_a = add_write(1, 4, KIND_FULL);
    cycle_end();
    idle(2);
    pick_read(0, writes[first].read_id);
    cycle_end();
    fill(0, first, 0);
    cycle_end();
    idle(1);
    // the lookup of this cycle's write sees the first write unissued
    second = add_write(0, 3, KIND_PARTIAL);
    pick_write(0, first);
    cycle_end();
    // the RMW read of the second write enters now, as the tag of the first is in flight
    full_b = add_write(0, 4, KIND_FULL);
    pick_write(1, full_a);
    cycle_end();
    idle(4);
    check(read_ready(writes[second].read_id), "RMW read stuck behind an issued write");
    check(write_ready(full_b), "write stuck behind an issued older write");
    drain_all();
  endtask

  // A write with no strobes between a full write and a host read completes only after the full
  // write, and its completion releases the read.
  task automatic case_no_strobe_between();
    int full;
    int none;
    int host;
    full = add_write(0, 5, KIND_FULL);
    cycle_end();
    none = add_write(0, 5, KIND_NONE);
    cycle_end();
    host = add_host_read(0, 5);
    cycle_end();
    idle(3);
    check(!write_complete(none), "no-strobe write completes before the older full write");
    check(reads[host].source == none && !reads[host].fwd, "host read does not wait on the write");
    pick_write(0, full);
    cycle_end();
    idle(1);
    pick_write(1, none);
    cycle_end();
    idle(3);
    check(read_ready(host), "host read not released by the completion");
    drain_all();
  endtask

  // Scrubs read with no source, complete when clean and write back with a correctable error.
  task automatic case_scrubs();
    int clean;
    int dirty;
    clean = add_write(0, 6, KIND_SCRUB);
    dirty = add_write(1, 7, KIND_SCRUB);
    cycle_end();
    idle(3);
    pick_read(0, writes[clean].read_id);
    pick_read(1, writes[dirty].read_id);
    cycle_end();
    fill(0, clean, 0);
    fill(1, dirty, 1);
    cycle_end();
    idle(2);
    check(write_complete(clean) && write_ready(dirty), "scrub outcomes after their old data");
    drain_all();
  endtask

  // An RMW read and a host read in one cycle: the RMW read takes lane 0 and is the older.
  task automatic case_lane_merge();
    int part;
    int host;
    part = add_write(0, 8, KIND_PARTIAL);
    cycle_end();
    host = add_host_read(0, 8);
    cycle_end();
    idle(3);
    check(position_of_read(writes[part].read_id) < position_of_read(host),
          "RMW read not ahead of the host read of its cycle");
    drain_all();
  endtask

  // A partial write alone on lane 1, as when only odd slots are left, behind a full write to its
  // block on lane 0 of the cycle before. The idle lane 0 still carries that block and must not
  // count as a write of the cycle.
  task automatic case_lone_lane1();
    int full;
    int part;
    full = add_write(0, 12, KIND_FULL);
    cycle_end();
    part = add_write(1, 12, KIND_PARTIAL);
    cycle_end();
    idle(3);
    check(reads[writes[part].read_id].source == full && reads[writes[part].read_id].fwd,
          "RMW read of the lone lane 1 write does not forward from the older full write");
    drain_all();
  endtask

  // RANDOM ROUNDS
  // A few writes of every kind to two blocks, host reads between them, and a drain, so that every
  // combination of kinds meets on a block. Two RMW writes enter only with two free entries.
  function automatic int free_entries();
    int n;
    n = 0;
    foreach (entry_held[e]) if (!entry_held[e]) n++;
    return n - rmw_due.size() - rmw_now.size();
  endfunction

  task automatic random_round();
    int count;
    count = $urandom_range(2, 6);
    for (int n = 0; n < count; n++) begin
      int lanes;
      int rmw_lanes;
      int first;
      lanes = $urandom_range(0, 2);
      rmw_lanes = 0;
      // a single write takes lane 1 when the arbiter has only odd slots left
      first = (lanes == 1 && $urandom_range(0, 2) == 0) ? 1 : 0;
      for (int l = first; l < first + lanes; l++) begin
        kind_e kind;
        kind = kind_e'($urandom_range(0, 3));
        if (kind inside {KIND_PARTIAL, KIND_SCRUB} && rmw_lanes >= free_entries()) kind = KIND_FULL;
        if (kind inside {KIND_PARTIAL, KIND_SCRUB}) rmw_lanes++;
        void'(add_write(l, 10 + $urandom_range(0, 1), kind));
      end
      // the read lanes that the RMW reads of the last cycle's writes take stay free
      if (rmw_now.size() == 0 && $urandom_range(0, 1) == 1) begin
        void'(add_host_read(0, 10 + $urandom_range(0, 1)));
      end
      cycle_end();
    end
    drain_all();
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    errors = 0;
    cycle  = 0;
    foreach (entry_held[e]) entry_held[e] = 0;
    rd_insert = '0;
    wr_insert = '0;
    clear_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    case_same_cycle_lanes();
    drain_all();
    case_partial_chain();
    case_same_cycle_issue();
    case_no_strobe_between();
    case_scrubs();
    case_lane_merge();
    case_lone_lane1();
    for (int n = 0; n < RANDOM_ROUNDS; n++) random_round();

    $display("rmw_queues: %0d writes, %0d reads", writes.size(), reads.size());
    $display("rmw_queues: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "rmw_queues: FAILED");
    $finish;
  end

endmodule
