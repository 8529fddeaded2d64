const
  NUM_BLOCKS: 2;
  NUM_BYTES: 2;          -- byte 0 is written by every write, byte 1 only by full-mask writes
  WQ_DEPTH: 2;
  RQ_DEPTH: 2;
  WBUF_SLOTS: 2;
  TAG_DEPTH: 2;
  RETURN_SLOTS: 2;       -- return slots of the port
  READS: 3;              -- reads accepted in one run
  WRITES: 1;             -- writes accepted in one run

  -- Fixes, each switched off by the run script to show its counterexample
  FIX_FWD_COUNT: true;      -- a write-buffer slot stays allocated while forwards are pending
  FIX_SAME_CYCLE_TAG: true; -- the write tag broadcast also releases the read being inserted
  FIX_OLDER_READ: true;     -- a read behind an older unissued read of its block waits

type
  block_t: 0..NUM_BLOCKS-1;
  byte_t: 0..NUM_BYTES-1;
  seq_t: 0..WRITES;      -- 0 is the reset value, n the n-th write to enter the write queue
  data_t: array[byte_t] of seq_t;
  widx_t: 0..WQ_DEPTH-1;
  ridx_t: 0..RQ_DEPTH-1;
  wslot_t: 0..WBUF_SLOTS-1;
  tidx_t: 0..TAG_DEPTH-1;
  rslot_t: 0..RETURN_SLOTS-1;
  count_t: 0..RQ_DEPTH;

  read_state_t: enum {RD_READY, RD_WAIT, RD_FWD};
  pick_t: enum {PICK_NONE, PICK_WRITE, PICK_READ, PICK_BOTH};

  wq_entry_t: record
    valid: boolean;
    issued: boolean;
    blk: block_t;
    full: boolean;
    seq: seq_t;
    tag: widx_t;           -- payload pointer
    slot: wslot_t;
  end;

  wbuf_slot_t: record
    used: boolean;
    released: boolean;     -- data has gone to the DFI
    pending: count_t;      -- forwards still to read the slot
    data: data_t;
  end;

  rq_entry_t: record
    valid: boolean;
    issued: boolean;
    blk: block_t;
    state: read_state_t;
    wait_tag: widx_t;
    fwd_slot: wslot_t;
    rslot: rslot_t;
  end;

  -- column pick of the previous cycle, at its payload stage
  stage_t: record
    write_valid: boolean;
    write_idx: widx_t;
    read_valid: boolean;
    read_idx: ridx_t;
  end;

  tag_entry_t: record
    valid: boolean;
    rslot: rslot_t;
    data: data_t;
  end;

  beat_t: record
    valid: boolean;
    blk: block_t;
    rslot: rslot_t;
    lower: data_t;         -- oldest value per byte the read may return
  end;

  return_slot_t: record
    reserved: boolean;
    filled: boolean;       -- fill notification seen by the port
    data: data_t;
  end;

  state_t: record
    wq: array[widx_t] of wq_entry_t;
    wbuf: array[wslot_t] of wbuf_slot_t;
    rq: array[ridx_t] of rq_entry_t;
    stage: stage_t;
    tags: array[tidx_t] of tag_entry_t;
    beats: array[rslot_t] of beat_t;     -- port order list, oldest first
    rbuf: array[rslot_t] of return_slot_t;
    mem: array[block_t] of data_t;
    newest: array[block_t] of data_t;
    seen: array[block_t] of data_t;
    owner: array[seq_t] of block_t;      -- block written by each write
    reads_left: 0..READS;
    writes_left: 0..WRITES;
  end;

var
  s: state_t;

-- HELPERS

procedure clear_wq(var e: wq_entry_t);
begin
  e.valid := false;
  undefine e.issued;
  undefine e.blk;
  undefine e.full;
  undefine e.seq;
  undefine e.tag;
  undefine e.slot;
end;

procedure clear_rq(var e: rq_entry_t);
begin
  e.valid := false;
  undefine e.issued;
  undefine e.blk;
  undefine e.state;
  undefine e.wait_tag;
  undefine e.fwd_slot;
  undefine e.rslot;
end;

-- A freed slot keeps its data, as the RAM does. With the pending-forward count nothing reads a free
-- slot, so the data is dropped there to keep the state space small.
procedure clear_wbuf(var e: wbuf_slot_t);
begin
  e.used := false;
  undefine e.released;
  undefine e.pending;
  if FIX_FWD_COUNT then
    undefine e.data;
  end;
end;

procedure clear_tag(var e: tag_entry_t);
begin
  e.valid := false;
  undefine e.rslot;
  undefine e.data;
end;

procedure clear_beat(var e: beat_t);
begin
  e.valid := false;
  undefine e.blk;
  undefine e.rslot;
  undefine e.lower;
end;

procedure clear_rbuf(var e: return_slot_t);
begin
  e.reserved := false;
  undefine e.filled;
  undefine e.data;
end;

procedure clear_stage(var e: stage_t);
begin
  e.write_valid := false;
  undefine e.write_idx;
  e.read_valid := false;
  undefine e.read_idx;
end;

function wq_count(): 0..WQ_DEPTH;
var n: 0..WQ_DEPTH;
begin
  n := 0;
  for i: widx_t do if s.wq[i].valid then n := n + 1; end; end;
  return n;
end;

function rq_count(): 0..RQ_DEPTH;
var n: 0..RQ_DEPTH;
begin
  n := 0;
  for i: ridx_t do if s.rq[i].valid then n := n + 1; end; end;
  return n;
end;

function tags_used(): 0..TAG_DEPTH;
var n: 0..TAG_DEPTH;
begin
  n := 0;
  for i: tidx_t do if s.tags[i].valid then n := n + 1; end; end;
  return n;
end;

function idle(): boolean;
begin
  return s.reads_left = 0 & s.writes_left = 0 & wq_count() = 0 & rq_count() = 0
    & !s.stage.write_valid & !s.stage.read_valid & tags_used() = 0
    & forall i: rslot_t do !s.beats[i].valid endforall
    & forall i: wslot_t do !s.wbuf[i].used endforall;
end;

procedure reset_all();
begin
  for i: widx_t do clear_wq(s.wq[i]); end;
  for i: ridx_t do clear_rq(s.rq[i]); end;
  for i: wslot_t do clear_wbuf(s.wbuf[i]); end;
  for i: tidx_t do clear_tag(s.tags[i]); end;
  for i: rslot_t do
    clear_beat(s.beats[i]);
    clear_rbuf(s.rbuf[i]);
  end;
  clear_stage(s.stage);
  for b: block_t do
    for y: byte_t do
      s.mem[b][y] := 0;
      s.newest[b][y] := 0;
    end;
  end;
  undefine s.seen;
  undefine s.owner;
  s.reads_left := READS;
  s.writes_left := WRITES;
end;

startstate "reset"
  reset_all();
end;

-- ONE CONTROLLER CYCLE
-- Every decision reads the registered state s and writes the next state n.
--   rd_in, wr_in    read and write inserted this cycle (block, and mask for the write)
--   pick, pick_read column picks: the oldest unissued write, a read, or a write and a forwarded read
--   fill            the head of the return stream is written to its slot
--   port_read       the port reads its oldest beat

ruleset rd_in: 0..NUM_BLOCKS; wr_in: 0..NUM_BLOCKS; wr_full: boolean; pick: pick_t;
        pick_read: ridx_t; fill: boolean; port_read: boolean do
  rule "cycle"
    (rd_in < NUM_BLOCKS -> s.reads_left > 0 & rq_count() < RQ_DEPTH
       & exists i: rslot_t do !s.rbuf[i].reserved endexists)
    & (wr_in < NUM_BLOCKS -> s.writes_left > 0 & wq_count() < WQ_DEPTH
       & exists i: wslot_t do !s.wbuf[i].used endexists)
    & (wr_in = NUM_BLOCKS -> !wr_full)
    & ((pick = PICK_NONE | pick = PICK_WRITE) -> pick_read = 0)
    & ((pick = PICK_WRITE | pick = PICK_BOTH) ->
         exists i: widx_t do s.wq[i].valid & !s.wq[i].issued endexists)
    & ((pick = PICK_READ | pick = PICK_BOTH) ->
         s.rq[pick_read].valid & !s.rq[pick_read].issued & s.rq[pick_read].state != RD_WAIT
         & tags_used() + (s.stage.read_valid ? 1 : 0) < TAG_DEPTH
         & !exists i: ridx_t do
             i < pick_read & s.rq[i].valid & !s.rq[i].issued & s.rq[i].state != RD_WAIT
             & s.rq[i].blk = s.rq[pick_read].blk
           endexists)
    & (pick = PICK_BOTH -> s.rq[pick_read].state = RD_FWD)
    & (fill -> s.tags[0].valid)
    & (port_read -> s.beats[0].valid & s.rbuf[s.beats[0].rslot].filled)
  ==>
  var n: state_t;
      w: widx_t;           -- write picked this cycle
      wpick: boolean;
      j: widx_t;           -- write at its payload stage
      k: ridx_t;
      m: widx_t;
      matched: boolean;
      older_read: boolean;
      found: boolean;
      c: count_t;
      slot: wslot_t;
      rs: rslot_t;
      tag: widx_t;
      seq: seq_t;
      data: data_t;
      b: block_t;
  begin
    n := s;

    -- column picks
    wpick := pick = PICK_WRITE | pick = PICK_BOTH;
    if wpick then
      found := false;
      for i: widx_t do
        if !found & s.wq[i].valid & !s.wq[i].issued then
          w := i;
          found := true;
        end;
      end;
      n.wq[w].issued := true;
      -- tag broadcast to the waiting reads
      for i: ridx_t do
        if s.rq[i].valid & s.rq[i].state = RD_WAIT & s.rq[i].wait_tag = s.wq[w].tag then
          n.rq[i].state := RD_READY;
          undefine n.rq[i].wait_tag;
        end;
      end;
    end;
    if pick = PICK_READ | pick = PICK_BOTH then
      n.rq[pick_read].issued := true;
    end;

    -- payload stage of last cycle's picks
    clear_stage(n.stage);
    if s.stage.write_valid then
      j := s.stage.write_idx;
      b := s.wq[j].blk;
      assert s.mem[b][0] < s.wq[j].seq "writes to one block reached the DRAM out of queue order";
      n.mem[b][0] := s.wq[j].seq;
      if s.wq[j].full then n.mem[b][1] := s.wq[j].seq; end;
      slot := s.wq[j].slot;
      if !s.wbuf[slot].used then error "write data read from a free write-buffer slot"; end;
      n.wbuf[slot].released := true;
    end;
    if s.stage.read_valid then
      k := s.stage.read_idx;
      if s.rq[k].state = RD_FWD then
        slot := s.rq[k].fwd_slot;
        if !s.wbuf[slot].used & FIX_FWD_COUNT then
          error "forward from a free write-buffer slot";
        end;
        data := s.wbuf[slot].data;
        if FIX_FWD_COUNT then
          if s.wbuf[slot].pending = 0 then error "forward from a slot with no pending forward"; end;
          n.wbuf[slot].pending := n.wbuf[slot].pending - 1;
        end;
      else
        data := s.mem[s.rq[k].blk];
      end;
      found := false;
      for i: tidx_t do
        if !found & !n.tags[i].valid then
          n.tags[i].valid := true;
          n.tags[i].rslot := s.rq[k].rslot;
          n.tags[i].data := data;
          found := true;
        end;
      end;
      if !found then error "tag FIFO overflow"; end;
    end;

    -- picks move to the payload stage, and last cycle's picks leave their queues
    if wpick then
      n.stage.write_valid := true;
      n.stage.write_idx := w;
    end;
    if pick = PICK_READ | pick = PICK_BOTH then
      n.stage.read_valid := true;
      n.stage.read_idx := pick_read;
    end;

    -- read insert: RAW lookup on the registered write queue
    if rd_in < NUM_BLOCKS then
      b := rd_in;
      matched := false;
      for i: widx_t do
        if s.wq[i].valid & !s.wq[i].issued & s.wq[i].blk = b then
          m := i;
          matched := true;
        end;
      end;
      older_read := exists i: ridx_t do
        s.rq[i].valid & !s.rq[i].issued & s.rq[i].blk = b
      endexists;

      found := false;
      for i: rslot_t do
        if !found & !s.rbuf[i].reserved then
          rs := i;
          found := true;
        end;
      end;
      n.rbuf[rs].reserved := true;
      n.rbuf[rs].filled := false;
      found := false;
      for i: rslot_t do
        if !found & !s.beats[i].valid then
          n.beats[i].valid := true;
          n.beats[i].blk := b;
          n.beats[i].rslot := rs;
          n.beats[i].lower := s.newest[b];
          found := true;
        end;
      end;

      k := rq_count();
      n.rq[k].valid := true;
      n.rq[k].issued := false;
      n.rq[k].blk := b;
      n.rq[k].rslot := rs;
      if !matched then
        n.rq[k].state := RD_READY;
      elsif s.wq[m].full & !(FIX_OLDER_READ & older_read) then
        n.rq[k].state := RD_FWD;
        n.rq[k].fwd_slot := s.wq[m].slot;
        if FIX_FWD_COUNT then
          n.wbuf[s.wq[m].slot].pending := n.wbuf[s.wq[m].slot].pending + 1;
        end;
      elsif wpick & s.wq[w].tag = s.wq[m].tag & FIX_SAME_CYCLE_TAG then
        n.rq[k].state := RD_READY;
      else
        n.rq[k].state := RD_WAIT;
        n.rq[k].wait_tag := s.wq[m].tag;
      end;
      n.reads_left := n.reads_left - 1;
    end;

    -- write insert with a free payload pointer and write-buffer slot
    if wr_in < NUM_BLOCKS then
      b := wr_in;
      seq := WRITES - s.writes_left + 1;
      found := false;
      for t: widx_t do
        if !found & !exists i: widx_t do s.wq[i].valid & s.wq[i].tag = t endexists then
          tag := t;
          found := true;
        end;
      end;
      found := false;
      for i: wslot_t do
        if !found & !s.wbuf[i].used then
          slot := i;
          found := true;
        end;
      end;
      m := wq_count();
      n.wq[m].valid := true;
      n.wq[m].issued := false;
      n.wq[m].blk := b;
      n.wq[m].full := wr_full;
      n.wq[m].seq := seq;
      n.wq[m].tag := tag;
      n.wq[m].slot := slot;
      n.wbuf[slot].used := true;
      n.wbuf[slot].released := false;
      n.wbuf[slot].pending := 0;
      n.wbuf[slot].data[0] := seq;
      -- a partial write leaves byte 1 of the slot stale
      n.wbuf[slot].data[1] := (wr_full ? seq : 0);
      n.newest[b][0] := seq;
      if wr_full then n.newest[b][1] := seq; end;
      n.owner[seq] := b;
      n.writes_left := n.writes_left - 1;
    end;

    -- return stream fill, seen by the port from the next cycle
    if fill then
      rs := s.tags[0].rslot;
      if !s.rbuf[rs].reserved | s.rbuf[rs].filled then
        error "fill of a return slot that is not waiting for data";
      end;
      n.rbuf[rs].filled := true;
      n.rbuf[rs].data := s.tags[0].data;
      for i: tidx_t do
        if i < TAG_DEPTH-1 then n.tags[i] := n.tags[i+1]; end;
      end;
      clear_tag(n.tags[TAG_DEPTH-1]);
    end;

    -- port read of the oldest beat: data check and slot release
    if port_read then
      rs := s.beats[0].rslot;
      b := s.beats[0].blk;
      data := s.rbuf[rs].data;
      for y: byte_t do
        if data[y] < s.beats[0].lower[y] then
          error "read returned data older than a write visible to it";
        end;
        if data[y] > 0 & s.owner[data[y]] != b then
          error "read returned data of another block";
        end;
        if !isundefined(s.seen[b][0]) & data[y] < s.seen[b][y] then
          error "reads of one block observed writes going backwards";
        end;
      end;
      n.seen[b] := data;
      clear_rbuf(n.rbuf[rs]);
      for i: rslot_t do
        if i < RETURN_SLOTS-1 then n.beats[i] := n.beats[i+1]; end;
      end;
      clear_beat(n.beats[RETURN_SLOTS-1]);
      if !exists i: rslot_t do n.beats[i].valid & n.beats[i].blk = b endexists then
        undefine n.seen[b];
      end;
    end;

    -- entries picked last cycle pop, with compaction
    if s.stage.write_valid then
      for i: widx_t do
        if i >= s.stage.write_idx & i < WQ_DEPTH-1 then n.wq[i] := n.wq[i+1]; end;
      end;
      clear_wq(n.wq[WQ_DEPTH-1]);
    end;
    if s.stage.read_valid then
      for i: ridx_t do
        if i >= s.stage.read_idx & i < RQ_DEPTH-1 then n.rq[i] := n.rq[i+1]; end;
      end;
      clear_rq(n.rq[RQ_DEPTH-1]);
      if n.stage.read_valid & n.stage.read_idx > s.stage.read_idx then
        n.stage.read_idx := n.stage.read_idx - 1;
      end;
    end;
    if s.stage.write_valid & n.stage.write_valid & n.stage.write_idx > s.stage.write_idx then
      n.stage.write_idx := n.stage.write_idx - 1;
    end;

    -- write-buffer slots free once released with no forward pending
    for i: wslot_t do
      if n.wbuf[i].used & n.wbuf[i].released
         & (!FIX_FWD_COUNT | n.wbuf[i].pending = 0) then
        clear_wbuf(n.wbuf[i]);
      end;
    end;

    s := n;
  end;
endruleset;

-- END OF A RUN

rule "run complete"
  idle()
==>
begin
  reset_all();
end;

-- INVARIANTS

function forwards_of(j: wslot_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: ridx_t do
    if s.rq[i].valid & s.rq[i].state = RD_FWD & s.rq[i].fwd_slot = j then n := n + 1; end;
  end;
  return n;
end;

invariant "reserved return slots are held by listed beats"
  forall r: rslot_t do
    s.rbuf[r].reserved = exists i: rslot_t do s.beats[i].valid & s.beats[i].rslot = r endexists
  endforall;

invariant "pending forwards match the forwarded reads"
  FIX_FWD_COUNT ->
    forall j: wslot_t do
      s.wbuf[j].used -> s.wbuf[j].pending = forwards_of(j)
    endforall;
