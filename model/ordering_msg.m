const
  NUM_PORTS: 2;
  NUM_IDS: 2;
  NUM_BLOCKS: 2;         -- block b lives on pseudo-channel b
  NUM_BYTES: 2;          -- byte 0 is written by every write, byte 1 only by full-mask writes
  SLOTS: 2;              -- return slots per partition of port 0; port 1 has one
  QUEUE_DEPTH: 3;
  TAG_DEPTH: 2;
  PORT_BEATS: 3;
  WRITER_BEATS: 2;
  READ_BEATS: 3;         -- read beats accepted in one run
  WRITE_BEATS: 1;        -- write beats accepted in one run

  -- Fixes, each switched off by the run script to show its counterexample
  FIX_OLDER_READ: true;     -- a read behind an older unissued read of its block waits instead of forwarding
  FIX_BURST_START: true;    -- a burst starts on R only when fully split or oldest
  FIX_PARTIAL_WAIT: true;   -- a read whose youngest match is partial waits for that write
  FIX_AGE_PICK: true;       -- reads of one port to one block are picked oldest first

type
  port_t: 0..NUM_PORTS-1;
  id_t: scalarset(NUM_IDS);
  block_t: scalarset(NUM_BLOCKS);   -- also names the pseudo-channel of the block
  byte_t: 0..NUM_BYTES-1;
  seq_t: 0..WRITE_BEATS;   -- 0 is the reset value, n the n-th write to enter a write queue
  data_t: array[byte_t] of seq_t;
  slot_t: 0..SLOTS-1;
  qidx_t: 0..QUEUE_DEPTH-1;
  tidx_t: 0..TAG_DEPTH-1;
  bidx_t: 0..PORT_BEATS-1;
  widx_t: 0..WRITER_BEATS-1;

  read_state_t: enum {RD_READY, RD_WAIT, RD_FWD};
  slot_state_t: enum {SLOT_FREE, SLOT_RESERVED, SLOT_FILLED};
  beat_state_t: enum {BEAT_NEW, BEAT_QUEUED, BEAT_FILLED};

  wq_entry_t: record
    valid: boolean;
    blk: block_t;
    full: boolean;
    seq: seq_t;            -- also the tag that waiting reads compare
  end;

  rq_entry_t: record
    valid: boolean;
    port: port_t;
    slot: slot_t;
    blk: block_t;
    state: read_state_t;
    wait_seq: seq_t;
    data: data_t;          -- forwarded data
  end;

  tag_entry_t: record
    valid: boolean;
    port: port_t;
    slot: slot_t;
    data: data_t;
  end;

  beat_t: record
    valid: boolean;
    id: id_t;
    blk: block_t;
    last: boolean;
    state: beat_state_t;
    slot: slot_t;
    data: data_t;
    lower: data_t;         -- oldest value per byte the read may return
  end;

  write_beat_t: record
    valid: boolean;
    blk: block_t;
    full: boolean;
    last: boolean;
  end;

  port_state_t: record
    beats: array[bidx_t] of beat_t;          -- read beats in AR order
    slots: array[block_t] of array[slot_t] of slot_state_t;
    r_active: boolean;
    r_id: id_t;
    seen: array[id_t] of array[block_t] of data_t;   -- last data returned per ID and block
  end;

  pc_state_t: record
    wq: array[qidx_t] of wq_entry_t;
    rq: array[qidx_t] of rq_entry_t;
    tags: array[tidx_t] of tag_entry_t;      -- issued reads in issue order, with their data
  end;

var
  ports: array[port_t] of port_state_t;
  pcs: array[block_t] of pc_state_t;
  writes: array[widx_t] of write_beat_t;     -- write beats of every port in AW order
  mem: array[block_t] of data_t;
  newest: array[block_t] of data_t;          -- newest write per byte to enter a write queue
  reads_left: 0..READ_BEATS;
  writes_left: 0..WRITE_BEATS;
  writes_in: seq_t;

-- HELPERS

function slot_usable(p: port_t; s: slot_t): boolean;
begin
  return p = 0 | s = 0;
end;

function free_beats(p: port_t): 0..PORT_BEATS;
var n: 0..PORT_BEATS;
begin
  n := 0;
  for i: bidx_t do
    if !ports[p].beats[i].valid then n := n + 1; end;
  end;
  return n;
end;

function free_writes(): 0..WRITER_BEATS;
var n: 0..WRITER_BEATS;
begin
  n := 0;
  for i: widx_t do
    if !writes[i].valid then n := n + 1; end;
  end;
  return n;
end;

procedure clear_beat(var b: beat_t);
begin
  b.valid := false;
  undefine b.id;
  undefine b.blk;
  undefine b.last;
  undefine b.state;
  undefine b.slot;
  undefine b.data;
  undefine b.lower;
end;

procedure clear_write(var w: write_beat_t);
begin
  w.valid := false;
  undefine w.blk;
  undefine w.full;
  undefine w.last;
end;

procedure clear_wq(var e: wq_entry_t);
begin
  e.valid := false;
  undefine e.blk;
  undefine e.full;
  undefine e.seq;
end;

procedure clear_rq(var e: rq_entry_t);
begin
  e.valid := false;
  undefine e.port;
  undefine e.slot;
  undefine e.blk;
  undefine e.state;
  undefine e.wait_seq;
  undefine e.data;
end;

procedure clear_tag(var e: tag_entry_t);
begin
  e.valid := false;
  undefine e.port;
  undefine e.slot;
  undefine e.data;
end;

procedure add_beat(p: port_t; id: id_t; blk: block_t; last: boolean);
var done: boolean;
begin
  done := false;
  for i: bidx_t do
    if !done & !ports[p].beats[i].valid then
      ports[p].beats[i].valid := true;
      ports[p].beats[i].id := id;
      ports[p].beats[i].blk := blk;
      ports[p].beats[i].last := last;
      ports[p].beats[i].state := BEAT_NEW;
      done := true;
    end;
  end;
  assert done "read beat list overflow";
end;

procedure add_write(blk: block_t; full: boolean; last: boolean);
var done: boolean;
begin
  done := false;
  for i: widx_t do
    if !done & !writes[i].valid then
      writes[i].valid := true;
      writes[i].blk := blk;
      writes[i].full := full;
      writes[i].last := last;
      done := true;
    end;
  end;
  assert done "write beat list overflow";
end;

procedure remove_beat(p: port_t; k: bidx_t);
begin
  for i: bidx_t do
    if i >= k & i < PORT_BEATS-1 then
      ports[p].beats[i] := ports[p].beats[i+1];
    end;
  end;
  clear_beat(ports[p].beats[PORT_BEATS-1]);
end;

procedure pop_write();
begin
  for i: widx_t do
    if i < WRITER_BEATS-1 then
      writes[i] := writes[i+1];
    end;
  end;
  clear_write(writes[WRITER_BEATS-1]);
end;

procedure remove_rq(c: block_t; k: qidx_t);
begin
  for i: qidx_t do
    if i >= k & i < QUEUE_DEPTH-1 then
      pcs[c].rq[i] := pcs[c].rq[i+1];
    end;
  end;
  clear_rq(pcs[c].rq[QUEUE_DEPTH-1]);
end;

procedure pop_wq(c: block_t);
begin
  for i: qidx_t do
    if i < QUEUE_DEPTH-1 then
      pcs[c].wq[i] := pcs[c].wq[i+1];
    end;
  end;
  clear_wq(pcs[c].wq[QUEUE_DEPTH-1]);
end;

procedure pop_tag(c: block_t);
begin
  for i: tidx_t do
    if i < TAG_DEPTH-1 then
      pcs[c].tags[i] := pcs[c].tags[i+1];
    end;
  end;
  clear_tag(pcs[c].tags[TAG_DEPTH-1]);
end;

function all_idle(): boolean;
begin
  return reads_left = 0 & writes_left = 0
    & forall p: port_t do
        forall i: bidx_t do !ports[p].beats[i].valid endforall
        & forall i: widx_t do !writes[i].valid endforall
      endforall
    & forall c: block_t do
        forall i: qidx_t do !pcs[c].wq[i].valid & !pcs[c].rq[i].valid endforall
        & forall i: tidx_t do !pcs[c].tags[i].valid endforall
      endforall;
end;

procedure reset_all();
begin
  for p: port_t do
    for i: bidx_t do clear_beat(ports[p].beats[i]); end;
    for i: widx_t do clear_write(writes[i]); end;
    for c: block_t do
      for s: slot_t do ports[p].slots[c][s] := SLOT_FREE; end;
    end;
    ports[p].r_active := false;
    undefine ports[p].r_id;
    undefine ports[p].seen;
  end;
  for c: block_t do
    for i: qidx_t do
      clear_wq(pcs[c].wq[i]);
      clear_rq(pcs[c].rq[i]);
    end;
    for i: tidx_t do clear_tag(pcs[c].tags[i]); end;
  end;
  for b: block_t do
    for y: byte_t do
      mem[b][y] := 0;
      newest[b][y] := 0;
    end;
  end;
  reads_left := READ_BEATS;
  writes_left := WRITE_BEATS;
  writes_in := 0;
end;

startstate "reset"
  reset_all();
end;

-- HOST REQUESTS

ruleset p: port_t; id: id_t; b0: block_t do
  rule "AR one beat"
    reads_left >= 1 & free_beats(p) >= 1
  ==>
  begin
    reads_left := reads_left - 1;
    add_beat(p, id, b0, true);
  end;
endruleset;

ruleset p: port_t; id: id_t; b0: block_t; b1: block_t do
  rule "AR two beats"
    reads_left >= 2 & free_beats(p) >= 2
  ==>
  begin
    reads_left := reads_left - 2;
    add_beat(p, id, b0, false);
    add_beat(p, id, b1, true);
  end;
endruleset;

ruleset b0: block_t; f0: boolean do
  rule "AW one beat"
    writes_left >= 1 & free_writes() >= 1
  ==>
  begin
    writes_left := writes_left - 1;
    add_write(b0, f0, true);
  end;
endruleset;

ruleset b0: block_t; f0: boolean; b1: block_t; f1: boolean do
  rule "AW two beats"
    writes_left >= 2 & free_writes() >= 2
  ==>
  begin
    writes_left := writes_left - 2;
    add_write(b0, f0, false);
    add_write(b1, f1, true);
  end;
endruleset;

-- READ SPLIT AND INSERT

-- The port reserves a slot for its oldest unsplit beat and presents it to the read queue of the
-- beat's pseudo-channel, where the RAW lookup runs against the unissued writes.

function next_new(p: port_t): bidx_t;
var k: bidx_t;
    found: boolean;
begin
  found := false;
  for i: bidx_t do
    if !found & ports[p].beats[i].valid & ports[p].beats[i].state = BEAT_NEW then
      k := i;
      found := true;
    end;
  end;
  return k;
end;

function can_insert(p: port_t): boolean;
var c: block_t;
begin
  if !exists i: bidx_t do
       ports[p].beats[i].valid & ports[p].beats[i].state = BEAT_NEW
     endexists then
    return false;
  end;
  c := ports[p].beats[next_new(p)].blk;
  return !pcs[c].rq[QUEUE_DEPTH-1].valid
    & exists s: slot_t do slot_usable(p, s) & ports[p].slots[c][s] = SLOT_FREE endexists;
end;

ruleset p: port_t do
  rule "read insert"
    can_insert(p)
  ==>
  var k: bidx_t;
      c: block_t;
      found: boolean;
      s: slot_t;
      q: qidx_t;
      m: qidx_t;
      matched: boolean;
      older_read: boolean;
  begin
    k := next_new(p);
    c := ports[p].beats[k].blk;

    -- slot and queue space
    found := false;
    for i: slot_t do
      if !found & slot_usable(p, i) & ports[p].slots[c][i] = SLOT_FREE then
        s := i;
        found := true;
      end;
    end;
    found := false;
    for i: qidx_t do
      if !found & !pcs[c].rq[i].valid then
        q := i;
        found := true;
      end;
    end;

    ports[p].slots[c][s] := SLOT_RESERVED;
    ports[p].beats[k].state := BEAT_QUEUED;
    ports[p].beats[k].slot := s;
    ports[p].beats[k].lower := newest[ports[p].beats[k].blk];

    -- youngest matching write
    matched := false;
    for i: qidx_t do
      if pcs[c].wq[i].valid & pcs[c].wq[i].blk = ports[p].beats[k].blk then
        m := i;
        matched := true;
      end;
    end;
    older_read := exists i: qidx_t do
      pcs[c].rq[i].valid & pcs[c].rq[i].blk = ports[p].beats[k].blk
    endexists;

    pcs[c].rq[q].valid := true;
    pcs[c].rq[q].port := p;
    pcs[c].rq[q].slot := s;
    pcs[c].rq[q].blk := ports[p].beats[k].blk;
    if !matched then
      pcs[c].rq[q].state := RD_READY;
    elsif (pcs[c].wq[m].full | !FIX_PARTIAL_WAIT) & !(FIX_OLDER_READ & older_read) then
      pcs[c].rq[q].state := RD_FWD;
      pcs[c].rq[q].data[0] := pcs[c].wq[m].seq;
      -- a partial write leaves byte 1 of its buffer slot stale
      pcs[c].rq[q].data[1] := (pcs[c].wq[m].full ? pcs[c].wq[m].seq : 0);
    else
      pcs[c].rq[q].state := RD_WAIT;
      pcs[c].rq[q].wait_seq := pcs[c].wq[m].seq;
    end;
  end;
endruleset;

-- WRITE INSERT
-- Writes of every port share one FIFO because a write's port does not matter to the ordering
-- rules. B is sent in the step in which the last beat of the burst enters its write queue.

rule "write insert"
  writes[0].valid & !pcs[writes[0].blk].wq[QUEUE_DEPTH-1].valid
==>
var c: block_t;
    done: boolean;
begin
  c := writes[0].blk;
  writes_in := writes_in + 1;
  done := false;
  for i: qidx_t do
    if !done & !pcs[c].wq[i].valid then
      pcs[c].wq[i].valid := true;
      pcs[c].wq[i].blk := writes[0].blk;
      pcs[c].wq[i].full := writes[0].full;
      pcs[c].wq[i].seq := writes_in;
      done := true;
    end;
  end;
  newest[writes[0].blk][0] := writes_in;
  if writes[0].full then
    newest[writes[0].blk][1] := writes_in;
  end;
  pop_write();
end;

-- WRITE ISSUE
-- A write batch takes writes in queue order. The write is applied to the DRAM at issue because
-- commands reach the DRAM in issue order.

ruleset c: block_t do
  rule "write issue"
    pcs[c].wq[0].valid
  ==>
  var b: block_t;
  begin
    b := pcs[c].wq[0].blk;
    assert mem[b][0] < pcs[c].wq[0].seq "writes to one block took effect out of queue order";
    mem[b][0] := pcs[c].wq[0].seq;
    if pcs[c].wq[0].full then
      mem[b][1] := pcs[c].wq[0].seq;
    end;

    for i: qidx_t do
      if pcs[c].rq[i].valid & pcs[c].rq[i].state = RD_WAIT
         & pcs[c].rq[i].wait_seq = pcs[c].wq[0].seq then
        pcs[c].rq[i].state := RD_READY;
        undefine pcs[c].rq[i].wait_seq;
      end;
    end;
    pop_wq(c);
  end;
endruleset;

-- READ ISSUE
-- Any eligible read may go, except that reads of one port to one block go oldest first, as the
-- per (bank group, port) searches pick them.

ruleset c: block_t; k: qidx_t do
  rule "read issue"
    pcs[c].rq[k].valid & pcs[c].rq[k].state != RD_WAIT
    & !pcs[c].tags[TAG_DEPTH-1].valid
    & !(FIX_AGE_PICK & exists i: qidx_t do
        i < k & pcs[c].rq[i].valid & pcs[c].rq[i].state != RD_WAIT
        & pcs[c].rq[i].port = pcs[c].rq[k].port & pcs[c].rq[i].blk = pcs[c].rq[k].blk
      endexists)
  ==>
  var done: boolean;
  begin
    done := false;
    for i: tidx_t do
      if !done & !pcs[c].tags[i].valid then
        pcs[c].tags[i].valid := true;
        pcs[c].tags[i].port := pcs[c].rq[k].port;
        pcs[c].tags[i].slot := pcs[c].rq[k].slot;
        if pcs[c].rq[k].state = RD_FWD then
          pcs[c].tags[i].data := pcs[c].rq[k].data;
        else
          pcs[c].tags[i].data := mem[pcs[c].rq[k].blk];
        end;
        done := true;
      end;
    end;
    remove_rq(c, k);
  end;
endruleset;

-- FILL
-- Read data and forwarded data reach the return buffer in issue order.

ruleset c: block_t do
  rule "fill"
    pcs[c].tags[0].valid
  ==>
  var p: port_t;
      s: slot_t;
      found: boolean;
      k: bidx_t;
  begin
    p := pcs[c].tags[0].port;
    s := pcs[c].tags[0].slot;
    if ports[p].slots[c][s] != SLOT_RESERVED then
      error "fill of a slot that is not waiting for data";
    end;
    found := false;
    for i: bidx_t do
      if !found & ports[p].beats[i].valid & ports[p].beats[i].state = BEAT_QUEUED
         & ports[p].beats[i].blk = c & ports[p].beats[i].slot = s then
        k := i;
        found := true;
      end;
    end;
    if !found then
      error "fill for no queued beat";
    end;

    for y: byte_t do
      if pcs[c].tags[0].data[y] < ports[p].beats[k].lower[y] then
        error "read returned data older than a write visible to it";
      end;
    end;

    ports[p].slots[c][s] := SLOT_FILLED;
    ports[p].beats[k].state := BEAT_FILLED;
    ports[p].beats[k].data := pcs[c].tags[0].data;
    undefine ports[p].beats[k].lower;
    pop_tag(c);
  end;
endruleset;

-- R CHANNEL
-- A beat goes when it heads its ID's list and is filled. Bursts are not interleaved.

function burst_split(p: port_t; k: bidx_t): boolean;
var ended: boolean;
    ok: boolean;
begin
  ended := false;
  ok := true;
  for i: bidx_t do
    if i >= k & !ended then
      if ports[p].beats[i].state = BEAT_NEW then ok := false; end;
      if ports[p].beats[i].last then ended := true; end;
    end;
  end;
  return ok;
end;

ruleset p: port_t; k: bidx_t do
  rule "R beat"
    ports[p].beats[k].valid & ports[p].beats[k].state = BEAT_FILLED
    & !exists i: bidx_t do
        i < k & ports[p].beats[i].valid & ports[p].beats[i].id = ports[p].beats[k].id
      endexists
    & (ports[p].r_active
         -> ports[p].r_id = ports[p].beats[k].id)
    & (!ports[p].r_active & FIX_BURST_START
         -> (k = 0 | burst_split(p, k)))
  ==>
  var id: id_t;
      b: block_t;
  begin
    id := ports[p].beats[k].id;
    b := ports[p].beats[k].blk;
    if !isundefined(ports[p].seen[id][b][0]) then
      for y: byte_t do
        if ports[p].beats[k].data[y] < ports[p].seen[id][b][y] then
          error "reads of one ID and block observed writes going backwards";
        end;
      end;
    end;
    ports[p].seen[id][b] := ports[p].beats[k].data;

    ports[p].slots[b][ports[p].beats[k].slot] := SLOT_FREE;
    if ports[p].beats[k].last then
      ports[p].r_active := false;
      undefine ports[p].r_id;
    else
      ports[p].r_active := true;
      ports[p].r_id := id;
    end;
    remove_beat(p, k);

    -- forget the order history once no read of this ID and block is outstanding
    if !exists i: bidx_t do
         ports[p].beats[i].valid & ports[p].beats[i].id = id & ports[p].beats[i].blk = b
       endexists then
      undefine ports[p].seen[id][b];
    end;
  end;
endruleset;

-- END OF A RUN

rule "run complete"
  all_idle()
==>
begin
  reset_all();
end;

-- INVARIANTS

invariant "started burst belongs to a listed ID"
  forall p: port_t do
    ports[p].r_active -> exists i: bidx_t do
      ports[p].beats[i].valid & ports[p].beats[i].id = ports[p].r_id
    endexists
  endforall;

invariant "return slots match the beats holding them"
  forall p: port_t do forall c: block_t do forall s: slot_t do
    (ports[p].slots[c][s] = SLOT_FREE) =
      !exists i: bidx_t do
        ports[p].beats[i].valid & ports[p].beats[i].state != BEAT_NEW
        & ports[p].beats[i].blk = c & ports[p].beats[i].slot = s
      endexists
  endforall endforall endforall;
