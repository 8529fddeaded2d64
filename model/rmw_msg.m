const
  NUM_BLOCKS: 1;         -- every block is in one bank of one pseudo-channel
  NUM_WORDS: 2;          -- word 0 is written by every write with strobes, word 1 only by full-mask writes
  WQ_DEPTH: 3;
  RQ_DEPTH: 3;
  RMW_ENTRIES: 1;
  WQ_HIGH: 3;
  WQ_LOW: 1;
  MIN_READ_BATCH: 1;
  MAX_WRITE_BATCH: 2;
  READS: 2;              -- host reads accepted in one run
  WRITES: 2;             -- host writes accepted in one run
  SCRUBS: 1;             -- scrub writes due in one run
  ERRORS: 1;             -- DRAM words hit by a bit error in one run
  LIMITS: 0;             -- queue entries that reach the bypass limit in one run
  STREAM: false;         -- reads to another bank that are always eligible
  NO_STROBE: true;       -- host writes may carry no strobe at all

  -- Fixes, each switched off by the run script to show its counterexample
  FIX_COMPLETE_WAW: true;    -- a write that completes without a DRAM write waits for its WAW wait
  FIX_RMW_BATCH: true;       -- an RMW batch starts when a partial write waits for an RMW entry
  FIX_SCRUB_TRIGGER: true;   -- a due scrub that waits for an RMW entry also starts an RMW batch
  FIX_RMW_READ_FIRST: true;  -- an RMW read enters the read queue ahead of every younger host read
  FIX_RQ_RESERVE: true;      -- host reads leave one read-queue entry per RMW buffer entry free
  FIX_WAW_WAIT: true;        -- a write waits for the issue of the older unissued write to its block
  FIX_RMW_OLDER_ONLY: true;  -- the RMW read of W matches only writes older than W
  FIX_BATCH_ISSUABLE: true;  -- a write batch starts and runs only while a write is issuable
  FIX_ANY_WRITE: true;       -- a RAW or RMW batch may start with any issuable write
  FIX_POISON: true;          -- an uncovered word read with a UE is written back poisoned
  FIX_COMPLETE_ANY_DIR: true; -- a completion without a DRAM access needs no write batch

type
  block_t: scalarset(NUM_BLOCKS);
  word_t: 0..NUM_WORDS-1;
  seq_t: 0..WRITES+SCRUBS;   -- 0 is the reset value and "none", n the n-th write to enter the queue
  widx_t: 0..WQ_DEPTH-1;
  ridx_t: 0..RQ_DEPTH-1;

  -- E_LOST is data that no longer matches its write under check bits that decode clean
  err_t: enum {E_OK, E_CE, E_UE, E_LOST};
  cell_t: record
    seq: seq_t;
    err: err_t;
  end;
  data_t: array[word_t] of cell_t;
  value_t: array[word_t] of seq_t;

  write_kind_t: enum {WR_FULL, WR_PARTIAL, WR_NONE, WR_SCRUB};
  old_state_t: enum {OLD_UNQUEUED, OLD_READING, OLD_READY};
  read_kind_t: enum {RD_HOST, RD_RMW};
  read_state_t: enum {RD_READY, RD_WAIT, RD_FWD};
  dir_t: enum {DIR_READ, DIR_WRITE};
  trigger_t: enum {TRIG_WATERMARK, TRIG_RAW, TRIG_IDLE, TRIG_RMW};

  wq_entry_t: record
    valid: boolean;
    blk: block_t;
    kind: write_kind_t;
    seq: seq_t;
    waw_seq: seq_t;        -- older write this one waits for, 0 when none
    old_state: old_state_t;
    old: data_t;           -- RMW buffer entry, decoded
    limited: boolean;
  end;

  rq_entry_t: record
    valid: boolean;
    kind: read_kind_t;
    blk: block_t;
    owner: seq_t;          -- write of an RMW read
    state: read_state_t;
    wait_seq: seq_t;
    fwd: seq_t;            -- full-mask write a forwarded read takes its data from
    lower: value_t;        -- oldest value per word a host read may return
    limited: boolean;
  end;

  port_write_t: record
    valid: boolean;
    blk: block_t;
    kind: write_kind_t;
  end;

var
  wq: array[widx_t] of wq_entry_t;
  rq: array[ridx_t] of rq_entry_t;
  port_write: port_write_t;
  scrub_due: boolean;
  scrub_blk: block_t;
  mem: array[block_t] of data_t;
  truth: array[block_t] of value_t;    -- data of the writes that reached the DRAM, in queue order
  newest: array[block_t] of value_t;   -- newest write per word to enter the write queue
  seen: array[block_t] of value_t;     -- last data returned per block to the one host port and ID
  dir: dir_t;
  trigger: trigger_t;
  read_count: 0..MIN_READ_BATCH;
  write_count: 0..MAX_WRITE_BATCH;
  writes_in: seq_t;
  reads_left: 0..READS;
  writes_left: 0..WRITES;
  scrubs_left: 0..SCRUBS;
  errors_left: 0..ERRORS;
  limits_left: 0..LIMITS;

-- QUEUE HELPERS

function needs_old(kind: write_kind_t): boolean;
begin
  return kind = WR_PARTIAL | kind = WR_SCRUB;
end;

function covers(kind: write_kind_t; y: word_t): boolean;
begin
  return kind = WR_FULL | (kind = WR_PARTIAL & y = 0);
end;

procedure clear_wq(var e: wq_entry_t);
begin
  e.valid := false;
  undefine e.blk;
  undefine e.kind;
  undefine e.seq;
  undefine e.waw_seq;
  undefine e.old_state;
  undefine e.old;
  undefine e.limited;
end;

procedure clear_rq(var e: rq_entry_t);
begin
  e.valid := false;
  undefine e.kind;
  undefine e.blk;
  undefine e.owner;
  undefine e.state;
  undefine e.wait_seq;
  undefine e.fwd;
  undefine e.lower;
  undefine e.limited;
end;

procedure clear_port_write();
begin
  port_write.valid := false;
  undefine port_write.blk;
  undefine port_write.kind;
end;

procedure remove_wq(k: widx_t);
begin
  for i: widx_t do
    if i >= k & i < WQ_DEPTH-1 then wq[i] := wq[i+1]; end;
  end;
  clear_wq(wq[WQ_DEPTH-1]);
end;

procedure remove_rq(k: ridx_t);
begin
  for i: ridx_t do
    if i >= k & i < RQ_DEPTH-1 then rq[i] := rq[i+1]; end;
  end;
  clear_rq(rq[RQ_DEPTH-1]);
end;

function wq_count(): 0..WQ_DEPTH;
var n: 0..WQ_DEPTH;
begin
  n := 0;
  for i: widx_t do if wq[i].valid then n := n + 1; end; end;
  return n;
end;

function rq_count(): 0..RQ_DEPTH;
var n: 0..RQ_DEPTH;
begin
  n := 0;
  for i: ridx_t do if rq[i].valid then n := n + 1; end; end;
  return n;
end;

function host_reads(): 0..RQ_DEPTH;
var n: 0..RQ_DEPTH;
begin
  n := 0;
  for i: ridx_t do if rq[i].valid & rq[i].kind = RD_HOST then n := n + 1; end; end;
  return n;
end;

-- An RMW buffer entry is held from the insert of its write until the write leaves the queue.
function rmw_used(): 0..WQ_DEPTH;
var n: 0..WQ_DEPTH;
begin
  n := 0;
  for i: widx_t do
    if wq[i].valid & (wq[i].kind = WR_PARTIAL | wq[i].kind = WR_SCRUB) then n := n + 1; end;
  end;
  return n;
end;

function rmw_free(): boolean;
begin
  return rmw_used() < RMW_ENTRIES;
end;

function rmw_read_pending(): boolean;
begin
  return exists i: widx_t do wq[i].valid & needs_old(wq[i].kind) & wq[i].old_state = OLD_UNQUEUED endexists;
end;

function find_write(q: seq_t): widx_t;
var k: widx_t;
begin
  for i: widx_t do
    if wq[i].valid & wq[i].seq = q then k := i; end;
  end;
  return k;
end;

-- WRITE STATES

function old_has(e: wq_entry_t; err: err_t): boolean;
begin
  return exists y: word_t do e.old[y].err = err endexists;
end;

-- A scrub writes back when its old data holds a CE, and otherwise completes without a write.
function writes_dram(e: wq_entry_t): boolean;
begin
  return e.kind = WR_FULL | e.kind = WR_PARTIAL | (e.kind = WR_SCRUB & old_has(e, E_CE));
end;

-- Under the bypass limit the bank is served oldest first in the queue that holds the limited entry.
function wq_limit_ok(k: widx_t): boolean;
begin
  return !(exists i: widx_t do wq[i].valid & wq[i].limited endexists) | k = 0;
end;

function rq_limit_ok(k: ridx_t): boolean;
begin
  return !(exists i: ridx_t do rq[i].valid & rq[i].limited endexists) | k = 0;
end;

function issuable(k: widx_t): boolean;
begin
  return wq[k].valid & (!needs_old(wq[k].kind) | wq[k].old_state = OLD_READY)
    & writes_dram(wq[k])
    & wq[k].waw_seq = 0 & wq_limit_ok(k);
end;

function can_complete(k: widx_t): boolean;
begin
  return wq[k].valid
    & (wq[k].kind = WR_NONE | (wq[k].kind = WR_SCRUB & wq[k].old_state = OLD_READY
                               & !writes_dram(wq[k])))
    & (wq[k].waw_seq = 0 | !FIX_COMPLETE_WAW) & wq_limit_ok(k);
end;

function any_issuable(): boolean;
begin
  return exists i: widx_t do issuable(i) endexists;
end;

function seq_issuable(q: seq_t): boolean;
begin
  return exists i: widx_t do wq[i].valid & wq[i].seq = q & issuable(i) endexists;
end;

-- READ STATES

-- Reads of the port to one block go oldest first among the eligible ones.
function read_eligible(k: ridx_t): boolean;
begin
  return rq[k].valid & rq[k].state != RD_WAIT & rq_limit_ok(k)
    & !(rq[k].kind = RD_HOST & exists i: ridx_t do
          i < k & rq[i].valid & rq[i].kind = RD_HOST & rq[i].blk = rq[k].blk
          & rq[i].state != RD_WAIT
        endexists);
end;

function any_read_eligible(): boolean;
begin
  return STREAM | exists i: ridx_t do read_eligible(i) endexists;
end;

function any_read_queued(): boolean;
begin
  return STREAM | rq_count() > 0;
end;

-- BATCHING

-- Without FIX_ANY_WRITE a RAW batch needs the awaited write itself to be issuable, and an RMW batch
-- a write that holds an RMW entry.
function raw_pending(): boolean;
begin
  if !FIX_BATCH_ISSUABLE | FIX_ANY_WRITE then
    return exists i: ridx_t do rq[i].valid & rq[i].state = RD_WAIT endexists
      & (!FIX_BATCH_ISSUABLE | any_issuable());
  end;
  return exists i: ridx_t do
    rq[i].valid & rq[i].state = RD_WAIT & seq_issuable(rq[i].wait_seq)
  endexists;
end;

function rmw_starved(): boolean;
begin
  return !rmw_free()
    & ((port_write.valid & port_write.kind = WR_PARTIAL) | (FIX_SCRUB_TRIGGER & scrub_due))
    & (FIX_ANY_WRITE -> any_issuable())
    & (!FIX_ANY_WRITE -> exists i: widx_t do issuable(i) & needs_old(wq[i].kind) endexists);
end;

function read_guard(): boolean;
begin
  return read_count >= MIN_READ_BATCH | !any_read_eligible();
end;

function start_due(): boolean;
begin
  return dir = DIR_READ & read_guard() & (!FIX_BATCH_ISSUABLE | any_issuable())
    & (wq_count() >= WQ_HIGH | raw_pending() | (!any_read_eligible() & wq_count() > 0)
       | (FIX_RMW_BATCH & rmw_starved()));
end;

function end_due(): boolean;
var done: boolean;
begin
  if dir != DIR_WRITE then return false; end;
  switch trigger
  case TRIG_WATERMARK: done := wq_count() <= WQ_LOW;
  case TRIG_RAW: done := !raw_pending();
  case TRIG_IDLE: done := any_read_eligible();
  case TRIG_RMW: done := !rmw_starved();
  end;
  return done | wq_count() = 0 | (write_count = MAX_WRITE_BATCH & any_read_queued())
       | (FIX_BATCH_ISSUABLE & !any_issuable());
end;

-- RESET

procedure reset_all();
begin
  for i: widx_t do clear_wq(wq[i]); end;
  for i: ridx_t do clear_rq(rq[i]); end;
  clear_port_write();
  scrub_due := false;
  undefine scrub_blk;
  for b: block_t do
    for y: word_t do
      mem[b][y].seq := 0;
      mem[b][y].err := E_OK;
      truth[b][y] := 0;
      newest[b][y] := 0;
    end;
  end;
  undefine seen;
  dir := DIR_READ;
  undefine trigger;
  read_count := 0;
  undefine write_count;
  writes_in := 0;
  reads_left := READS;
  writes_left := WRITES;
  scrubs_left := SCRUBS;
  errors_left := ERRORS;
  limits_left := LIMITS;
end;

startstate "reset"
  reset_all();
end;

-- HOST AND SCRUB REQUESTS

ruleset b: block_t; kind: write_kind_t do
  rule "AW"
    writes_left > 0 & !port_write.valid & kind != WR_SCRUB & (NO_STROBE | kind != WR_NONE)
  ==>
  begin
    writes_left := writes_left - 1;
    port_write.valid := true;
    port_write.blk := b;
    port_write.kind := kind;
  end;
endruleset;

ruleset b: block_t do
  rule "scrub due"
    scrubs_left > 0 & !scrub_due
  ==>
  begin
    scrubs_left := scrubs_left - 1;
    scrub_due := true;
    scrub_blk := b;
  end;
endruleset;

-- DRAM ERRORS

ruleset b: block_t; y: word_t; ue: boolean do
  rule "bit error"
    errors_left > 0 & mem[b][y].err = E_OK
  ==>
  begin
    errors_left := errors_left - 1;
    if ue then
      mem[b][y].err := E_UE;
      mem[b][y].seq := 0;
    else
      mem[b][y].err := E_CE;
    end;
  end;
endruleset;

-- BYPASS LIMIT
-- Younger hits to other rows may take any queued entry to the limit at any time.

ruleset k: ridx_t do
  rule "read reaches the bypass limit"
    limits_left > 0 & rq[k].valid & !rq[k].limited
  ==>
  begin
    limits_left := limits_left - 1;
    rq[k].limited := true;
  end;
endruleset;

ruleset k: widx_t do
  rule "write reaches the bypass limit"
    limits_left > 0 & wq[k].valid & !wq[k].limited
  ==>
  begin
    limits_left := limits_left - 1;
    wq[k].limited := true;
  end;
endruleset;

-- WRITE INSERT
-- A partial or scrub write takes an RMW buffer entry at insert. Its RMW read follows in a step
-- of its own, ahead of every host read inserted later.

procedure insert_write(b: block_t; kind: write_kind_t);
var k: widx_t;
    waw: seq_t;
begin
  assert wq_count() < WQ_DEPTH "write queue overflow";
  writes_in := writes_in + 1;
  waw := 0;
  for i: widx_t do
    if wq[i].valid & wq[i].blk = b & FIX_WAW_WAIT then waw := wq[i].seq; end;
  end;
  k := wq_count();
  wq[k].valid := true;
  wq[k].blk := b;
  wq[k].kind := kind;
  wq[k].seq := writes_in;
  wq[k].waw_seq := waw;
  wq[k].limited := false;
  if needs_old(kind) then
    assert rmw_used() <= RMW_ENTRIES "RMW buffer overflow";
    wq[k].old_state := OLD_UNQUEUED;
  end;
  for y: word_t do
    if covers(kind, y) then newest[b][y] := writes_in; end;
  end;
end;

rule "host write insert"
  port_write.valid & wq_count() < WQ_DEPTH
  & (port_write.kind != WR_PARTIAL | rmw_free())
==>
begin
  insert_write(port_write.blk, port_write.kind);
  clear_port_write();
end;

rule "scrub insert"
  scrub_due & wq_count() < WQ_DEPTH & rmw_free()
==>
begin
  insert_write(scrub_blk, WR_SCRUB);
  scrub_due := false;
  undefine scrub_blk;
end;

-- READ INSERT

procedure insert_read(kind: read_kind_t; b: block_t; owner: seq_t);
var k: ridx_t;
    m: widx_t;
    matched: boolean;
    older_read: boolean;
begin
  assert rq_count() < RQ_DEPTH "read queue overflow";
  matched := false;
  for i: widx_t do
    if wq[i].valid & wq[i].blk = b
       & (kind = RD_HOST | !FIX_RMW_OLDER_ONLY | wq[i].seq < owner) then
      m := i;
      matched := true;
    end;
  end;
  older_read := exists i: ridx_t do rq[i].valid & rq[i].blk = b endexists;

  k := rq_count();
  rq[k].valid := true;
  rq[k].kind := kind;
  rq[k].blk := b;
  rq[k].limited := false;
  if kind = RD_RMW then
    rq[k].owner := owner;
  else
    rq[k].lower := newest[b];
  end;
  if !matched then
    rq[k].state := RD_READY;
  elsif wq[m].kind = WR_FULL & !(kind = RD_HOST & older_read) then
    rq[k].state := RD_FWD;
    rq[k].fwd := wq[m].seq;
  else
    rq[k].state := RD_WAIT;
    rq[k].wait_seq := wq[m].seq;
  end;
end;

-- With the reservation an RMW read never finds the read queue full, so it needs no stall.
rule "RMW read insert"
  rmw_read_pending() & (FIX_RQ_RESERVE | rq_count() < RQ_DEPTH)
==>
var k: widx_t;
    found: boolean;
begin
  if rq_count() = RQ_DEPTH then
    error "an RMW read found no free read-queue entry";
  end;
  found := false;
  for i: widx_t do
    if !found & wq[i].valid & needs_old(wq[i].kind) & wq[i].old_state = OLD_UNQUEUED then
      k := i;
      found := true;
    end;
  end;
  insert_read(RD_RMW, wq[k].blk, wq[k].seq);
  wq[k].old_state := OLD_READING;
end;

ruleset b: block_t do
  rule "host read insert"
    reads_left > 0 & rq_count() < RQ_DEPTH
    & (!FIX_RQ_RESERVE | host_reads() < RQ_DEPTH - RMW_ENTRIES)
    & (!FIX_RMW_READ_FIRST | !rmw_read_pending())
  ==>
  begin
    reads_left := reads_left - 1;
    insert_read(RD_HOST, b, 0);
  end;
endruleset;

-- BATCHES

rule "write batch start"
  start_due()
==>
begin
  dir := DIR_WRITE;
  write_count := 0;
  if wq_count() >= WQ_HIGH then
    trigger := TRIG_WATERMARK;
  elsif raw_pending() then
    trigger := TRIG_RAW;
  elsif !any_read_eligible() & wq_count() > 0 then
    trigger := TRIG_IDLE;
  else
    trigger := TRIG_RMW;
  end;
end;

rule "write batch end"
  end_due()
==>
begin
  dir := DIR_READ;
  read_count := 0;
  undefine trigger;
  undefine write_count;
end;

-- WAIT RELEASE
-- A write that issues or completes releases the reads and writes that wait for it.

procedure release(q: seq_t);
begin
  for i: ridx_t do
    if rq[i].valid & rq[i].state = RD_WAIT & rq[i].wait_seq = q then
      rq[i].state := RD_READY;
      undefine rq[i].wait_seq;
    end;
  end;
  for i: widx_t do
    if wq[i].valid & wq[i].waw_seq = q then wq[i].waw_seq := 0; end;
  end;
end;

-- READ ISSUE
-- A DRAM read takes the DRAM contents at issue, decoded. A forwarded read takes the data of its
-- full-mask write, which skips the decoder.

ruleset k: ridx_t do
  rule "read issue"
    read_eligible(k)
    & ((dir = DIR_READ & !start_due()) | (rq[k].state = RD_FWD & !end_due()))
  ==>
  var data: data_t;
      w: widx_t;
      b: block_t;
  begin
    b := rq[k].blk;
    if rq[k].state = RD_FWD then
      for y: word_t do
        data[y].seq := rq[k].fwd;
        data[y].err := E_OK;
      end;
    else
      data := mem[b];
      for y: word_t do
        if data[y].err = E_UE then data[y].seq := 0; end;
      end;
    end;

    if rq[k].kind = RD_HOST then
      for y: word_t do
        if data[y].err = E_LOST then
          error "read returned corrupt data without an error";
        end;
        if data[y].err != E_UE then
          if data[y].seq < rq[k].lower[y] then
            error "read returned data older than a write visible to it";
          end;
          if !isundefined(seen[b][y]) & data[y].seq < seen[b][y] then
            error "reads of one block observed writes going backwards";
          end;
          seen[b][y] := data[y].seq;
        end;
      end;
      if !exists i: ridx_t do i != k & rq[i].valid & rq[i].kind = RD_HOST & rq[i].blk = b endexists then
        undefine seen[b];
      end;
    else
      w := find_write(rq[k].owner);
      if wq[w].old_state != OLD_READING then
        error "RMW data for a write that does not wait for it";
      end;
      wq[w].old := data;
      wq[w].old_state := OLD_READY;
    end;

    if dir = DIR_READ & read_count < MIN_READ_BATCH then read_count := read_count + 1; end;
    remove_rq(k);
  end;
endruleset;

rule "stream read issue"
  STREAM & dir = DIR_READ & !start_due()
==>
begin
  if read_count < MIN_READ_BATCH then read_count := read_count + 1; end;
end;

-- WRITE ISSUE
-- Host data replaces the words its mask covers and the RMW buffer gives the others. An uncovered
-- word that was read with a UE is written poisoned, so it keeps reading as a UE.

ruleset k: widx_t do
  rule "write issue"
    issuable(k) & dir = DIR_WRITE & !end_due()
  ==>
  var b: block_t;
  begin
    b := wq[k].blk;
    if exists i: widx_t do i < k & wq[i].valid & wq[i].blk = b endexists then
      error "writes to one block reached the DRAM out of queue order";
    end;
    for y: word_t do
      if covers(wq[k].kind, y) then
        mem[b][y].seq := wq[k].seq;
        mem[b][y].err := E_OK;
        truth[b][y] := wq[k].seq;
      elsif wq[k].old[y].err = E_UE then
        if FIX_POISON then
          mem[b][y].seq := 0;
          mem[b][y].err := E_UE;
        else
          mem[b][y].seq := 0;
          mem[b][y].err := E_LOST;
        end;
      else
        mem[b][y].seq := wq[k].old[y].seq;
        mem[b][y].err := E_OK;
      end;
    end;
    release(wq[k].seq);
    if write_count < MAX_WRITE_BATCH then write_count := write_count + 1; end;
    remove_wq(k);
  end;
endruleset;

-- WRITE COMPLETION
-- A clean or UE scrub and a write with no strobes leave the queue as if issued, without a DRAM
-- access. Like a forwarded read this takes no data-bus slot, so it goes in either direction.

ruleset k: widx_t do
  rule "write complete"
    can_complete(k) & (FIX_COMPLETE_ANY_DIR | (dir = DIR_WRITE & !end_due()))
  ==>
  begin
    release(wq[k].seq);
    remove_wq(k);
  end;
endruleset;

-- END OF A RUN

-- Under an endless read stream writes below the watermark that nothing waits for may stay queued,
-- as they do in the design, so a run then ends once every request that the host or the scrub
-- engine waits for is done.
function all_idle(): boolean;
begin
  return reads_left = 0 & writes_left = 0 & scrubs_left = 0 & !port_write.valid & !scrub_due
    & rq_count() = 0 & !rmw_read_pending() & (STREAM | wq_count() = 0);
end;

rule "run complete"
  all_idle()
==>
begin
  reset_all();
end;

-- INVARIANTS

invariant "no DRAM word holds stale or corrupt data under check bits that decode clean"
  forall b: block_t do forall y: word_t do
    mem[b][y].err != E_LOST & (mem[b][y].err != E_UE -> mem[b][y].seq = truth[b][y])
  endforall endforall;

invariant "RMW buffer entries are within the buffer"
  rmw_used() <= RMW_ENTRIES;

invariant "every waiting RMW read has its write"
  forall i: ridx_t do
    (rq[i].valid & rq[i].kind = RD_RMW) ->
      exists j: widx_t do
        wq[j].valid & wq[j].seq = rq[i].owner & wq[j].old_state = OLD_READING
      endexists
  endforall;

liveness "every run can complete"
  all_idle();
