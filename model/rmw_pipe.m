const
  NUM_BLOCKS: 1;
  NUM_WORDS: 2;          -- word 0 is written by every write, word 1 only by full-mask writes
  WQ_DEPTH: 3;
  RQ_DEPTH: 2;
  WBUF_SLOTS: 3;
  WRITES: 3;             -- writes accepted in one run

  -- Fixes, each switched off by the run script to show its counterexample
  FIX_LANE_RAW: true;        -- the RMW read of a lane 1 write also matches the lane 0 write of its cycle
  FIX_LANE_WAW: true;        -- the WAW lookup of a lane 1 write also matches the lane 0 write of its cycle
  FIX_RMW_TAG: true;         -- the tag broadcast of a cycle also releases the RMW read inserted in it
  FIX_WAW_TAG: true;         -- the tag broadcast of a cycle also clears the WAW wait found in it
  FIX_RMW_AGE: true;         -- an RMW read inserted a cycle late matches only writes older than its own

type
  block_t: 0..NUM_BLOCKS-1;
  word_t: 0..NUM_WORDS-1;
  seq_t: 0..WRITES;      -- 0 is the reset value, n the n-th write to enter the write queue
  data_t: array[word_t] of seq_t;
  widx_t: 0..WQ_DEPTH-1;
  ridx_t: 0..RQ_DEPTH-1;
  tag_t: 0..WQ_DEPTH-1;  -- payload pointer of a write
  wslot_t: 0..WBUF_SLOTS-1;
  lane_t: 0..1;
  count_t: 0..RQ_DEPTH;

  old_state_t: enum {OLD_NONE, OLD_WAIT, OLD_READY};
  read_state_t: enum {RD_READY, RD_WAIT, RD_FWD};

  wq_entry_t: record
    valid: boolean;
    issued: boolean;
    blk: block_t;
    full: boolean;
    seq: seq_t;
    tag: tag_t;
    slot: wslot_t;
    waw_valid: boolean;
    waw_tag: tag_t;
    old_state: old_state_t;
    old: data_t;
  end;

  rq_entry_t: record
    valid: boolean;
    issued: boolean;
    owner: tag_t;
    blk: block_t;
    state: read_state_t;
    wait_tag: tag_t;
    fwd_slot: wslot_t;
  end;

  wbuf_slot_t: record
    used: boolean;
    released: boolean;
    pending: count_t;
    data: data_t;
  end;

  -- RMW read of a write inserted last cycle, entering on the first read lane
  late_t: record
    valid: boolean;
    owner: tag_t;
    blk: block_t;
  end;

  stage_t: record
    write_valid: boolean;
    write_tag: tag_t;
    read_valid: boolean;
    read_owner: tag_t;
  end;

  state_t: record
    wq: array[widx_t] of wq_entry_t;
    rq: array[ridx_t] of rq_entry_t;
    wbuf: array[wslot_t] of wbuf_slot_t;
    late: array[lane_t] of late_t;
    stage: stage_t;
    mem: array[block_t] of data_t;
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
  undefine e.waw_valid;
  undefine e.waw_tag;
  undefine e.old_state;
  undefine e.old;
end;

procedure clear_rq(var e: rq_entry_t);
begin
  e.valid := false;
  undefine e.issued;
  undefine e.owner;
  undefine e.blk;
  undefine e.state;
  undefine e.wait_tag;
  undefine e.fwd_slot;
end;

procedure clear_wbuf(var e: wbuf_slot_t);
begin
  e.used := false;
  undefine e.released;
  undefine e.pending;
  undefine e.data;
end;

procedure clear_late(var e: late_t);
begin
  e.valid := false;
  undefine e.owner;
  undefine e.blk;
end;

procedure clear_stage(var e: stage_t);
begin
  e.write_valid := false;
  undefine e.write_tag;
  e.read_valid := false;
  undefine e.read_owner;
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

function late_count(): 0..2;
var n: 0..2;
begin
  n := 0;
  for l: lane_t do if s.late[l].valid then n := n + 1; end; end;
  return n;
end;

function free_tags(): 0..WQ_DEPTH;
var n: 0..WQ_DEPTH;
begin
  n := 0;
  for t: tag_t do
    if !exists i: widx_t do s.wq[i].valid & s.wq[i].tag = t endexists then n := n + 1; end;
  end;
  return n;
end;

function free_slots(): 0..WBUF_SLOTS;
var n: 0..WBUF_SLOTS;
begin
  n := 0;
  for i: wslot_t do if !s.wbuf[i].used then n := n + 1; end; end;
  return n;
end;

function write_pickable(k: widx_t): boolean;
begin
  return s.wq[k].valid & !s.wq[k].issued & !s.wq[k].waw_valid
    & (s.wq[k].full | s.wq[k].old_state = OLD_READY);
end;

function read_pickable(k: ridx_t): boolean;
begin
  return s.rq[k].valid & !s.rq[k].issued & s.rq[k].state != RD_WAIT;
end;

function idle(): boolean;
begin
  return s.writes_left = 0 & wq_count() = 0 & rq_count() = 0 & late_count() = 0
    & !s.stage.write_valid & !s.stage.read_valid
    & forall i: wslot_t do !s.wbuf[i].used endforall;
end;

procedure reset_all();
begin
  for i: widx_t do clear_wq(s.wq[i]); end;
  for i: ridx_t do clear_rq(s.rq[i]); end;
  for i: wslot_t do clear_wbuf(s.wbuf[i]); end;
  for l: lane_t do clear_late(s.late[l]); end;
  clear_stage(s.stage);
  for b: block_t do
    for y: word_t do s.mem[b][y] := 0; end;
  end;
  s.writes_left := WRITES;
end;

startstate "reset"
  reset_all();
end;

-- ONE CONTROLLER CYCLE
-- Every decision reads the registered state s and writes the next state n.
--   wr0, wr1        blocks of the writes inserted on lanes 0 and 1 (NUM_BLOCKS for none); lane 0
--                   is the older
--   full0, full1    full mask; a partial write's RMW read enters in this cycle when now0 or now1
--                   is set, else in the next cycle on the first read lane
--   write_pick      an issuable write picked this cycle, by queue position (WQ_DEPTH for none)
--   read_pick       an eligible RMW read picked this cycle (RQ_DEPTH for none)

ruleset wr0: 0..NUM_BLOCKS; full0: boolean; now0: boolean;
        wr1: 0..NUM_BLOCKS; full1: boolean; now1: boolean;
        write_pick: 0..WQ_DEPTH; read_pick: 0..RQ_DEPTH do
  rule "cycle"
    (wr0 = NUM_BLOCKS -> !full0 & !now0 & wr1 = NUM_BLOCKS)
    & (wr1 = NUM_BLOCKS -> !full1 & !now1)
    & (full0 -> !now0) & (full1 -> !now1)
    & (wr1 < NUM_BLOCKS -> s.writes_left >= 2 & wq_count() + 2 <= WQ_DEPTH
         & free_tags() >= 2 & free_slots() >= 2)
    & (wr0 < NUM_BLOCKS -> s.writes_left >= 1 & wq_count() + 1 <= WQ_DEPTH
         & free_tags() >= 1 & free_slots() >= 1)
    -- read-queue entries for every RMW read owed, as the read-queue reservation gives
    & rq_count() + late_count() + (wr0 < NUM_BLOCKS & !full0 ? 1 : 0)
        + (wr1 < NUM_BLOCKS & !full1 ? 1 : 0) <= RQ_DEPTH
    & (write_pick < WQ_DEPTH -> write_pickable(write_pick))
    & (read_pick < RQ_DEPTH -> read_pickable(read_pick))
  ==>
  var n: state_t;
      wtag: tag_t;         -- tag broadcast of the write picked this cycle
      wpick: boolean;
      b: block_t;
      k: 0..WQ_DEPTH;
      j: widx_t;
      r: 0..RQ_DEPTH;
      q: ridx_t;
      found: boolean;
      data: data_t;
      slot: wslot_t;
      new_valid: array[lane_t] of boolean;
      new_blk: array[lane_t] of block_t;
      new_full: array[lane_t] of boolean;
      new_now: array[lane_t] of boolean;
      new_tag: array[lane_t] of tag_t;
      new_slot: array[lane_t] of wslot_t;
      new_seq: array[lane_t] of seq_t;
      match_valid: boolean;
      match_tag: tag_t;
      match_full: boolean;
      match_slot: wslot_t;
  begin
    n := s;

    -- column picks, marked issued at the end of the cycle
    wpick := write_pick < WQ_DEPTH;
    if wpick then
      wtag := s.wq[write_pick].tag;
      n.wq[write_pick].issued := true;
      for i: ridx_t do
        if s.rq[i].valid & s.rq[i].state = RD_WAIT & s.rq[i].wait_tag = wtag then
          n.rq[i].state := RD_READY;
          undefine n.rq[i].wait_tag;
        end;
      end;
      for i: widx_t do
        if s.wq[i].valid & s.wq[i].waw_valid & s.wq[i].waw_tag = wtag then
          n.wq[i].waw_valid := false;
          undefine n.wq[i].waw_tag;
        end;
      end;
    end;
    if read_pick < RQ_DEPTH then
      n.rq[read_pick].issued := true;
    end;

    -- payload stage of last cycle's write: merge and DRAM write
    if s.stage.write_valid then
      for i: widx_t do
        if s.wq[i].valid & s.wq[i].tag = s.stage.write_tag then j := i; end;
      end;
      b := s.wq[j].blk;
      if s.mem[b][0] >= s.wq[j].seq then
        error "writes to one block reached the DRAM out of queue order";
      end;
      n.mem[b][0] := s.wq[j].seq;
      if s.wq[j].full then
        n.mem[b][1] := s.wq[j].seq;
      else
        if s.wq[j].old[1] != s.mem[b][1] then
          error "a merged write put back stale data";
        end;
        n.mem[b][1] := s.wq[j].old[1];
      end;
      n.wbuf[s.wq[j].slot].released := true;
    end;

    -- payload stage of last cycle's RMW read: data into the RMW buffer of its write
    if s.stage.read_valid then
      for i: ridx_t do
        if s.rq[i].valid & s.rq[i].issued & s.rq[i].owner = s.stage.read_owner then q := i; end;
      end;
      if s.rq[q].state = RD_FWD then
        slot := s.rq[q].fwd_slot;
        if !s.wbuf[slot].used | s.wbuf[slot].pending = 0 then
          error "forward from a write-buffer slot with no pending forward";
        end;
        data := s.wbuf[slot].data;
        n.wbuf[slot].pending := n.wbuf[slot].pending - 1;
      else
        data := s.mem[s.rq[q].blk];
      end;
      found := false;
      for i: widx_t do
        if s.wq[i].valid & s.wq[i].tag = s.stage.read_owner then
          j := i;
          found := true;
        end;
      end;
      if !found | s.wq[j].old_state != OLD_WAIT then
        error "RMW data for a write that does not wait for it";
      end;
      n.wq[j].old := data;
      n.wq[j].old_state := OLD_READY;
    end;

    -- new writes, lane 0 older than lane 1
    new_valid[0] := wr0 < NUM_BLOCKS;
    new_valid[1] := wr1 < NUM_BLOCKS;
    new_full[0] := full0;
    new_full[1] := full1;
    new_now[0] := now0;
    new_now[1] := now1;
    for l: lane_t do
      if new_valid[l] then
        new_blk[l] := (l = 0 ? wr0 : wr1);
        new_seq[l] := WRITES - s.writes_left + 1 + l;
        found := false;
        for t: tag_t do
          if !found & !exists i: widx_t do s.wq[i].valid & s.wq[i].tag = t endexists
             & (l = 0 | t != new_tag[0]) then
            new_tag[l] := t;
            found := true;
          end;
        end;
        found := false;
        for i: wslot_t do
          if !found & !s.wbuf[i].used & (l = 0 | i != new_slot[0]) then
            new_slot[l] := i;
            found := true;
          end;
        end;
      end;
    end;

    -- write insert with its WAW lookup
    k := wq_count();
    for l: lane_t do
      if new_valid[l] then
        b := new_blk[l];
        match_valid := false;
        for i: widx_t do
          if s.wq[i].valid & !s.wq[i].issued & s.wq[i].blk = b then
            match_valid := true;
            match_tag := s.wq[i].tag;
          end;
        end;
        if l = 1 & new_valid[0] & new_blk[0] = b & FIX_LANE_WAW then
          match_valid := true;
          match_tag := new_tag[0];
        end;
        if match_valid & wpick & FIX_WAW_TAG then
          if match_tag = wtag then match_valid := false; end;
        end;

        n.wq[k].valid := true;
        n.wq[k].issued := false;
        n.wq[k].blk := b;
        n.wq[k].full := new_full[l];
        n.wq[k].seq := new_seq[l];
        n.wq[k].tag := new_tag[l];
        n.wq[k].slot := new_slot[l];
        n.wq[k].waw_valid := match_valid;
        if match_valid then n.wq[k].waw_tag := match_tag; end;
        n.wq[k].old_state := (new_full[l] ? OLD_NONE : OLD_WAIT);
        n.wbuf[new_slot[l]].used := true;
        n.wbuf[new_slot[l]].released := false;
        n.wbuf[new_slot[l]].pending := 0;
        n.wbuf[new_slot[l]].data[0] := new_seq[l];
        -- a partial write leaves word 1 of its slot stale
        n.wbuf[new_slot[l]].data[1] := (new_full[l] ? new_seq[l] : 0);
        n.writes_left := n.writes_left - 1;
        k := k + 1;
      end;
    end;

    -- RMW reads: last cycle's late ones on the first lanes, then this cycle's
    for l: lane_t do clear_late(n.late[l]); end;
    r := 0;
    for i: ridx_t do if s.rq[i].valid then r := r + 1; end; end;
    for phase: 0..1 do
      for l: lane_t do
        if (phase = 0 & s.late[l].valid)
           | (phase = 1 & new_valid[l] & !new_full[l] & new_now[l]) then
          if phase = 0 then
            b := s.late[l].blk;
            -- registered view: the write itself and the lane 1 write of its cycle are queued now
            match_valid := false;
            found := false;
            for i: widx_t do
              if s.wq[i].valid & s.wq[i].tag = s.late[l].owner then found := true; end;
              if s.wq[i].valid & !s.wq[i].issued & s.wq[i].blk = b
                 & (!found | !FIX_RMW_AGE) then
                match_valid := true;
                match_tag := s.wq[i].tag;
                match_full := s.wq[i].full;
                match_slot := s.wq[i].slot;
              end;
            end;
          else
            b := new_blk[l];
            match_valid := false;
            for i: widx_t do
              if s.wq[i].valid & !s.wq[i].issued & s.wq[i].blk = b then
                match_valid := true;
                match_tag := s.wq[i].tag;
                match_full := s.wq[i].full;
                match_slot := s.wq[i].slot;
              end;
            end;
            if l = 1 & new_valid[0] & new_blk[0] = b & FIX_LANE_RAW then
              match_valid := true;
              match_tag := new_tag[0];
              match_full := new_full[0];
              match_slot := new_slot[0];
            end;
          end;

          if r >= RQ_DEPTH then error "an RMW read found no free read-queue entry"; end;
          n.rq[r].valid := true;
          n.rq[r].issued := false;
          n.rq[r].owner := (phase = 0 ? s.late[l].owner : new_tag[l]);
          n.rq[r].blk := b;
          if !match_valid then
            n.rq[r].state := RD_READY;
          elsif match_full then
            n.rq[r].state := RD_FWD;
            n.rq[r].fwd_slot := match_slot;
            n.wbuf[match_slot].pending := n.wbuf[match_slot].pending + 1;
          elsif wpick & match_tag = s.wq[write_pick].tag & FIX_RMW_TAG then
            n.rq[r].state := RD_READY;
          else
            n.rq[r].state := RD_WAIT;
            n.rq[r].wait_tag := match_tag;
          end;
          r := r + 1;
        end;
      end;
    end;
    for l: lane_t do
      if new_valid[l] & !new_full[l] & !new_now[l] then
        n.late[l].valid := true;
        n.late[l].owner := new_tag[l];
        n.late[l].blk := new_blk[l];
      end;
    end;

    -- picks move to the payload stage, and last cycle's picks leave their queues
    clear_stage(n.stage);
    if wpick then
      n.stage.write_valid := true;
      n.stage.write_tag := s.wq[write_pick].tag;
    end;
    if read_pick < RQ_DEPTH then
      n.stage.read_valid := true;
      n.stage.read_owner := s.rq[read_pick].owner;
    end;
    if s.stage.write_valid then
      for i: widx_t do
        if n.wq[i].valid & n.wq[i].tag = s.stage.write_tag & n.wq[i].issued then
          for m: widx_t do
            if m >= i & m < WQ_DEPTH-1 then n.wq[m] := n.wq[m+1]; end;
          end;
          clear_wq(n.wq[WQ_DEPTH-1]);
        end;
      end;
    end;
    if s.stage.read_valid then
      for i: ridx_t do
        if n.rq[i].valid & n.rq[i].issued & n.rq[i].owner = s.stage.read_owner then
          for m: ridx_t do
            if m >= i & m < RQ_DEPTH-1 then n.rq[m] := n.rq[m+1]; end;
          end;
          clear_rq(n.rq[RQ_DEPTH-1]);
        end;
      end;
    end;

    -- write-buffer slots free once released with no forward pending
    for i: wslot_t do
      if n.wbuf[i].used & n.wbuf[i].released & n.wbuf[i].pending = 0 then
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

invariant "every RMW read has a write waiting for its data"
  forall i: ridx_t do
    s.rq[i].valid -> exists j: widx_t do
      s.wq[j].valid & s.wq[j].tag = s.rq[i].owner & s.wq[j].old_state = OLD_WAIT
    endexists
  endforall;
