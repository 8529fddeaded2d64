Sanibel-HBMC design notes
=========================

These notes describe how the controller is built inside. What is seen at the ports and registers is
specified in the Sanibel-HBMC interface specification, which wins where the two disagree.

Units
-----

Every unit runs on ``clk``. The reset input is synchronized once in ``sbm_rst_sync`` and drives the
asynchronous reset of every control flop.

==========================  =========  ==============================================================
Unit                        Instances  Owns
==========================  =========  ==============================================================
``sbm_axi_port``            4          AXI channels, write burst split, strobes, B order, bank ahead
                                       of the read stream
``sbm_axi_port_split``      4          AR buffer, two-beat read split, beat buffers, slot order
``sbm_axi_port_read``       4          Return slot reservation, per-ID R order
``sbm_addr_map``            16         Bit-select decode and XOR bank hash, per port one for writes,
                                       one per pseudo-channel for reads and one for the bank ahead
``sbm_port_arb``            4          Two grants per cycle into one queue, credits, QoS and urgency
``sbm_pc``                  2          One pseudo-channel: queues, policy, timing, scheduler, refresh
``sbm_read_queue``          2          Read CAM, payload, RAW wait and forward flags
``sbm_write_queue``         2          Write CAM, payload, write data buffer, RAW lookup
``sbm_write_queue_rmw``     2          RMW entry free list, WAW waits, RMW reads and issue fields
``sbm_reorder_cam``         4          Self-compacting age-ordered CAM inside each queue
``sbm_page_policy``         2          Hit updates, page match, auto-precharge, bypass counts
``sbm_bank_timing``         2          Bank state and every inter-command constraint
``sbm_scheduler``           2          Row pick, refresh and close commands, issue registers
``sbm_sched_batch``         2          Batch direction and ends, RAW waits
``sbm_sched_col_pick``      2          Column search, 16 (bank group, port) searches and two picks
``sbm_sched_held``          2          View positions of the entries in the issue registers
``sbm_sched_issue_pipe``    2          Command delay, read issue and write-data pipeline
``sbm_sched_issue_decode``  2          Decoded issue registers, bank readiness, counter events
``sbm_refresh``             2          Per-bank and all-bank refresh, debt, pull-in
``sbm_read_return``         1          Read data assembly and the return buffers
``sbm_read_return_pc``      2          Tag, forward and beat FIFOs of one pseudo-channel
``sbm_rmw_buffer``          2          Old data of RMW writes, byte merge and poison
``sbm_scrub``               2          Patrol scrub pacing and address walk
``sbm_rh_tracker``          2          Row activate tables, window, owed mitigations and RFM request
``sbm_init_power``          1          Init table, power-down, self-refresh
``sbm_regs``                1          APB4 registers
``sbm_counters``            1          Event and cycle counters behind the registers
``sbm_ecc_regs``            1          ECC control, status, log and injection, and the ECC interrupt term
``sbm_rh_regs``             1          Row-hammer control, threshold, window and overflow status
``sbm_ecc_wrdata``          2          Check bits on the mask lanes of a pseudo-channel's write data
``sbm_ecc_encode``          32         Check bits of one 64-bit word (16 inside the decoders)
``sbm_ecc_decode``          16         Syndrome, correction and detection of one word
``sbm_dfi_mux``             1          Places both pseudo-channels on the four DFI phases
``sbm_ram_1r1w``            many       RAM wrapper, flops or register-file macros
``sbm_regfile_2w2r``        4          Register-file wrapper of flops, two write and two read ports
==========================  =========  ==============================================================

Data flow
---------

A read burst is split in its port into up to two 32-byte accesses per cycle, one for each
pseudo-channel. Each access is mapped to its
pseudo-channel, bank, row and column, takes a slot in the port's partition of that pseudo-channel's
return buffer, and joins the list of its ID. It then asks the read arbiter of its pseudo-channel for
a grant. A granted access enters the read queue in the next cycle, where it looks up the write queue
for a matching write. The scheduler issues it, the DFI returns its data, the read return writes the
data into the reserved slot, and the port sends it on R when its ID's order allows.

A write burst is accepted on AW first. Its W beats become write accesses that carry 256 data bits
and 32 strobes. A granted write takes a write-queue entry and a write-buffer slot in the same cycle.
B is sent once every beat of the burst has been granted. The scheduler later issues the write, reads
its data from the buffer and places it on the DFI write-data lanes WL CK after the command.

Interfaces between units
------------------------

"Cycle" means the controller clock and CK the DRAM clock, four per cycle.

- The port holds a registered access until the arbiter of its pseudo-channel grants it. For reads
  it holds one per pseudo-channel, for writes one in all. The grant
  is combinational from the request and the arbiter's registered credits, and the access appears on
  the arbiter's insert lane in the next cycle. Lane 0 is older in the queue than lane 1.
- The arbiters keep credits for queue entries and, for writes, for even and odd write-buffer slots.
  The queues hand credits back as entries and slots free. Lane 0 takes an even slot and lane 1 an
  odd slot, so the two inserts of a cycle never meet in one RAM bank.
- The issue loop of a pseudo-channel has two stages. The search of cycle t reads registered state
  only and registers its picks (two columns and one row command) in the issue registers of the
  scheduler. In cycle t+1 those flops are the commands: they drive the command pipeline, the CAM
  issued marks, the policy's hit broadcasts and bypass increments, the bank timers, the refresh
  debt, the credit counters and the event counters.
- A pick names its queue entry by payload pointer, because entries pop between search and issue
  and a position registered in cycle t names another entry in cycle t+1. The CAM marks the entry
  whose pointer matches, the mark shows in the view of t+2 and the entry pops at the end of t+2.
  The payload is read by pointer and comes out of the queue in cycle t+2.
- A read inserted in cycle t looks up the write queue's registered state of cycle t. A write in the
  issue registers in cycle t broadcasts its tag in the same cycle, which also releases a read
  inserted in cycle t. The forward pin of a read and its source slot arrive one cycle after its
  insert.
- The bank timing unit registers, at the end of cycle t, whether each command is legal in cycle
  t+2 given every command up to the issue registers of t. The search of t+1 corrects this with the
  issue registers it sees (listed under Scheduler below), so every command keeps its CK spacing.
  Every command then passes the same fixed pipeline, so relative timing is kept.
- Each pseudo-channel keeps credits for the read return: one per read in flight and one per
  forwarded block waiting for its turn.
- The DFI mux registers every command and write-data phase once. Read data passes through it and
  is registered once, on arrival in the read return.
- The read return tells a port of a fill, with the beat's data, one cycle before it writes the
  return buffer. The port either takes the data at once (cut-through) or picks the beat in the next
  cycle and reads the buffer in the cycle after, so a buffer read always follows the write. A
  checker asserts that order, because a shorter port pipeline would break it.

Port front end
--------------

A read burst is written into the port's splitter in its AR handshake cycle when the splitter is
free and no older burst waits. Otherwise it waits in a two-entry AR buffer, whose level alone gives
ARREADY. In each cycle the splitter takes the beat at its address and, when the following beat maps
to the other pseudo-channel and finds room there, that beat too. The addresses one and two beats
ahead are computed in parallel from the splitter's registers, so the second beat costs an adder and
the pseudo-channel select rather than a second pass through the address logic. Under the default
map consecutive blocks alternate pseudo-channels, so a 256-byte burst leaves in four cycles. Narrow
beats in one block and maps that keep neighbouring blocks in one pseudo-channel split one beat per
cycle.

Each pseudo-channel has its own address map, whose output register is the newer place of that
pseudo-channel's two-beat buffer. A beat is split into the buffer only while its older place is
empty, so room is a registered bit and a grant never reaches the splitter. At one grant per cycle
the buffer holds one beat and takes the next in every cycle.

=====  ==========================================================================================
Cycle  Unloaded read beat
=====  ==========================================================================================
0      AR handshake, burst written into the splitter
1      Beat split, decoded and registered in its pseudo-channel's buffer
2      Return slot taken and arbiter asked in the same cycle, grant registered on the insert lane
3      CAM write
=====  ==========================================================================================

Return slots are taken in AR order, because the per-ID lists of the R side link beats in the order
they are reserved. The older reservation lane takes the oldest beat without a slot. The younger lane
takes the oldest beat of the other pseudo-channel, but only when no beat between the two still waits.
Each beat carries a 3-bit sequence number from the splitter for this comparison, because at most
four beats are held. A beat asks its arbiter in the cycle in which it takes its slot, with the slot
in the payload, and a beat that is not granted keeps its slot and asks again. Error beats (SLVERR or
DECERR) take a slot that is marked filled and leave the buffer without asking. When both lanes carry
one ID, the younger beat is linked behind the older one in the same cycle.

Writes keep the release 1.0 front end at one beat per cycle, the rate of W: split, address map
register, then an access register with a skid register in front of the arbiter.

W beats wait in a two-entry buffer, and every beat that the splitter takes pops one, so beats pair
with W data by order alone. WREADY is high while that buffer has room and an accepted burst is still
owed W beats. Because WLAST is not checked, we close a burst on the W beat that its AWLEN gives. The
AWLEN of each burst owed beats is kept in a four-entry FIFO beside the AW buffer, and a beat counter
is compared with its head. At most three bursts are owed beats (two in the AW buffer and one in the
splitter), because the splitter cannot finish a burst before all of its W beats are in. The count
behind WREADY is a register, so a W beat is never accepted in the cycle of its own burst's AW
handshake.

Pending-page tags
~~~~~~~~~~~~~~~~~

Each port gives the page policy of each pseudo-channel four registered tags per direction (bank
after the hash, row, valid). Slot k of port p is entry p x 4 + k of the pseudo-channel's tag input.

====  =================================  ============================
Slot  Read                               Write
====  =================================  ============================
0     Rest of the burst in the splitter  Rest of the burst
1     Older beat of the buffer           Beat after the address map
2     Newer beat (address map register)  Access register
3     Not used                           Skid register
====  =================================  ============================

A beat is tagged from its split until its grant. In the cycle after its grant it sits in the
arbiter's insert lane, which is written into the queue at the end of that cycle, so the tags of
that cycle no longer hold it and the page policy counts the beat once. Error beats carry no tag.

The rest tag of a pseudo-channel is set when the beats left in the splitter include one of that
pseudo-channel and no bank or row bit changes between the last beat split to it and the last beat
of the burst. It is registered one cycle after the split. It may therefore still name a beat that
has just been split, which is then tagged twice, but never one that has entered its queue. For a
WRAP burst the rest counts toward the pseudo-channel of its next beat only, and an INCR burst that
crosses 4 KB gets no rest tag.

Bank ahead of the read stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port also names the bank that its read stream enters next, for the refresh target choice. The
AR address is captured in the handshake cycle, and in the next cycle the port adds the page span
2^s to its block address and decodes the sum through a third ``sbm_addr_map`` instance. The span is
a one-hot register worked out from the pc and column selects of ``cfg.map``, together with a flag
for a pc select inside the span, since the map only changes before init. The output carries the
bank and a pseudo-channel mask (both when the pc select is inside the span, else the decoded pc).
The address map register holds the previous burst's bank until the next decode, so the bank never
drops between two bursts of one stream. A flag clears the output in the cycle after the port holds
no read beat in the splitter, the return buffer or on R, and a decode error clears it as well.
``sbm_top`` ORs the four ports into one bank mask per pseudo-channel in a register, so the refresh
managers see a new bank three cycles after the handshake.

Reorder queues
--------------

Each queue is a 64-entry CAM whose position is age. Only the arbitration fields move: valid, bank,
row, column, port, hit, issued, bypass count, RAW state and a pointer into the payload RAM. The
pointer comes from a free list and never moves. Two entries can be pushed at the tail and two
popped from any position in one cycle. The compaction select comes from the registered issued
marks, so each entry takes its next value from itself, +1 or +2, through one level of muxes.

The payload is written once and read by pointer. A read's payload (return slot and forward source
slot) is written one cycle after its insert, when the write queue has read the source slot, and
is read at issue. A write's payload is its write-buffer slot, read at issue and by the RAW lookup
for the youngest match, so the slot of a match arrives one cycle after the lookup. The payload
arrays sit behind the RAM wrapper, which has one write and one read port. Each insert lane
therefore writes its own copy per read port, and a bit per pointer says which lane wrote last.

The write queue takes its entries (``DEPTH``) and write-buffer slots (``SLOTS``) as parameters, so
it can be laid out at a reduced size. Both default to the full size (64 and 128).

The write buffer holds 128 slots per pseudo-channel as two copies (one per column slot) of two
banks (even and odd slots). Each bank is a 64 x 288 RAM (data and strobes) with one read and one
write port, so two inserts and two issue reads per cycle never collide. A slot carries a count of
pending forwards and returns to its free list only when its data has gone to the DFI and the count
is zero.

Page policy
-----------

The policy follows "Adaptive DRAM Page Policy to Optimize for Temporal Access Locality" (section
Description). Hit bits in both queues are kept current by broadcasts of the commands in the issue
registers. A column's auto-precharge bit is chosen by the search, so the bank timing unit knows
in the issue cycle that the bank is closing. Bypass counts are kept per entry, because a single
shared counter reset when the oldest request leaves cannot bound the count of the next-oldest
request.

The search reads these outputs of the policy:

- a blocked mask of the search direction's queue, by view position: an older request of the bank
  waits for another row and has reached the limit, or waits at all while refresh of the bank is
  urgent,
- a near-blocked mask: an older waiting request of the bank is one below the limit, and the
  column of the issue registers to that bank passes such a request, so its increment is in
  flight. The search blocks these entries for that cycle,
- the auto-precharge bit per bank, from registered "two or more" and "three or more" queued-hit
  flags, the registered pending-match flags, the registered at-limit flags and the near-limit
  block, selected by the issue registers,
- the extra auto-precharge bit of a batch's last columns, and the banks that want a precharge,
- the banks whose hold ran out, which the row search closes by PRE ahead of any ACT.

The page-match flags count every queued hit, including a read that waits on a write, and leave out
the entries already issued or held in the issue registers. The at-limit flags count the increments
applied in their own cycle. The bypass and disable events leave the unit from flops.

Writes that may complete without a column are flagged by the write queue (``wq_no_column``, by view
position). These are writes with no strobes, and scrubs until their old data show a CE. The flag is
a second aux bit of the CAM, written at insert from the write's class and masked once the entry is
ready for a column, which only a corrected scrub ever is. The page-match flags and the hold leave
flagged writes out. The flag is one gate from the CAM's flops, and the auto-precharge decision
still reads only registered flags.

We weighed two ways to close a page whose last hit leaves its queue without a column:

- Leave such writes out of the page match, so the column before them closes the page. Every write
  that the flags count then leaves by a column, and the rules above close the page after it.
- Start the hold of the bank when such a write completes. A scrub's page would then stay open
  through its RMW read and the return and decode of the old data, although the scrub is nearly
  always clean, and POLICY.HOLD 0 would need a close path that does not exist now.

We took the first. A corrected scrub then needs an ACT for its write-back, which is rare. The
policy checker asserts the condition that the fix rests on: a completion in the issue registers
always names a flagged write, and a column write never does.

The near-limit block needs to know whether the column in the issue registers is younger than a
request that its increment takes to the limit. Finding that from the issue registers would put a
pointer compare, a 64-entry prefix and a reduction in front of the search. Instead, while the view
that the column was chosen from is current, the policy marks every entry that is younger than a
request of its bank without a hit at the limit less one (or less two while a column to the bank is
still to add its increment). The mark is registered by view position and moved down past the
popping entries as the CAM compacts, and the issue stage reads the mark of its own entry with the
pointer compare it already makes for the bypass increments. Requests that wait on a write are
marked too, because a release from the wait makes them waiting requests by the time the column
issues. In the first cycle after a change of the limit the marks are stale, so every bank with a
column in the issue registers is treated as near-limit blocked. The rule that it replaces blocked
every hit behind a request one short for a cycle after any column to the bank, which at a limit of
one left no consecutive hits and closed the page at every second column.

Pending-page tags arrive from the ports, 16 per direction. Each is compared with the open row of
its bank from the bank timing unit, and the per-bank result is registered. The tags and the
open-row table are both registers, so the flags trail them by one cycle, and a beat on the insert
lane of cycle t is in neither the tags nor the queue view that the flags of t+1 are formed from.
That gap of one cycle is what keeps a run's last beat from holding its own page.

The hold needs no tag bookkeeping. Every column without auto-precharge in adaptive mode starts a
hold counter of its bank in its issue cycle, and any queued hit of the bank in the current view
ends it. A hold that outlives its queued hits was therefore kept by a pending match alone. The hold
runs out at POLICY.HOLD, at once for a limited or refresh-urgent bank, or when the mode leaves
adaptive. The PRE request to the row search is masked while the view holds a hit of the bank or
the issue registers hold a column to it, because the search of that cycle may be choosing that
hit. While a bank is held the waiting-request precharge is suppressed, including in the issue
cycle of its column, before the counter is set.

Scheduler
---------

The column search runs 16 disjoint searches, one per bank group and port, for the oldest eligible
entry, then takes the oldest of the 16 candidates and the oldest remaining one with another bank
group and port by 6-bit position compares. Two 64-entry searches in series would not fit the cycle.
The picks, with their entry pointer, bank, row, column and auto-precharge bit, are registered, and
the commands and the payload read follow the issue registers (see Command path).

Every unit sees a command one cycle after its search, so the search corrects its registered inputs
with the issue registers:

- entries held in the issue registers are left out by their position in the view,
- a bank given an ACT takes no column, ACT, PRE or refresh in the next search,
- a bank given a PRE, a column with auto-precharge, a REFPB, or every bank after PREA or REFAB, takes
  no column, ACT, PRE or refresh,
- the refresh request is masked while the issue registers hold a refresh,
- tCCD_S/L, tWTR_S/L, tRTW, the read and write to precharge spacing, tRRD_S/L and tFAW between the
  issue registers and the next picks are applied per slot from flags precomputed from the timing
  registers,
- every credit (return tags, forward buffer, write-buffer read ports) is the registered count less
  what the issue registers use.

A bank group that took a column in slot k can take slot k again in the next cycle, four CK later,
so two columns per cycle stay sustainable. The extra stage adds one cycle to every read. Note that
a column to a bank opened by the previous cycle's ACT can come no earlier than two cycles after it,
which costs a cycle only where tRCD is 6 CK or less.

The scheduler and its column search take the depth of the queue views (``DEPTH``) as a parameter,
so the scheduler can be laid out at 32 entries. It defaults to 64. The write-data delay and phase
of the command pipeline are registered from the write latency, which locks at init, so the write
latency does not reach the search through the write-buffer busy flags.

Batching sits in ``sbm_sched_batch``. It holds the direction, the batch kind and counts, the
unissued write count and the write tags that reads wait on. It forms the batch end for zero, one
and two picks of the current search from registered state, and the pick count of the column
search selects one of them at the end of the cycle.

The entries held in the issue registers are found by position rather than by a pointer compare
with the issue registers, which would put the fan-out of the issue registers in front of every
search cell. ``sbm_sched_held`` registers the view position of each pick and moves it down as the
queue compacts, from the issued marks of the same view that the queue compacts by. A pick is never
an issued entry, and the entries pushed in its cycle land above every valid position, so the
registered mask names exactly the entries whose pointers the issue registers hold. The scheduler
checker asserts that equality on every valid entry.

The correction for the banks sits in ``sbm_sched_issue_decode``. The bank of each column pick,
alone and with auto-precharge, and the banks that the row pick settles, are decoded from the search
and registered beside the issue registers, so the correction starts from one-hot flops. The column
readiness of each bank group under tCCD, tWTR and tRTW to the issue registers is registered from
the search in the same way. The unit also registers the other timing flags and forms the column,
ACT, refresh and PRE readiness of every bank for the next search. The counter events (activates,
page hits and busy data phases) come from a second decoded copy of the picks, which keeps that load
off the issue registers. The scheduler keeps the credit corrections, whose flags it registers from
the next count for each number of reads the search can pick, the refresh and close commands and
the row search.

Command path
~~~~~~~~~~~~

The issue registers drive the DFI command register directly, so a command chosen in cycle t is on
the DFI in cycle t+2. A column's bank, row and column come from the queue view with the pick, so
the command never waits for the payload. The payload (port, return slot, write-buffer slot) is read
by pointer in the issue cycle, beside the command, and is used one cycle later:

- the read issue to the read return carries the port and slot, and for a DRAM read its bank, row
  and column, which the error log needs. It is registered from the payload and reaches the read
  return two cycles after the issue registers, one cycle after its RD is on the DFI,
- a forwarded read reads the write buffer in the cycle after the issue registers, and its data
  goes to the read return with its read issue, so forwards and DRAM reads keep issue order,
- a write's buffer read is placed so that its data follows the command on the DFI by exactly WL.

The write-buffer slot arrives one cycle after the issue registers, and the data then needs a
buffer read and the write-data register, so a write's data can be on the DFI no earlier than two
cycles after the command. With WL under 8 CK that is too late for slot 0 of PC0. The issue
pipeline therefore keeps two command stages, and every command skips as many of them as WL allows:

==========  ==============  =================================
WL (CK)     Stages skipped  Command delay, search to DFI
==========  ==============  =================================
8 or more   2               2 cycles (the default timing set)
4 to 7      1               3 cycles
2 or 3      0               4 cycles
==========  ==============  =================================

The choice is registered from WL, like the write-data delay, and is the same for every command of
both pseudo-channels. Row commands, read and write columns and write data move together, so the CK
spacing that the search checked is the spacing on the DFI, and the read return assembles in issue
order as before. With a short RL at the shortest command delay, read data can reach the capture
register before its read issue. Its beats then wait one cycle in the beat FIFO, which has room for
them.

Read return
-----------

Each pseudo-channel's return buffer has four port partitions of 64 slots. A slot is reserved before
the beat asks its arbiter, so a read that has been admitted can always complete. The assembler writes the
reads of one issue cycle together, and forwarded data joins the stream in issue order through a
16-block forward buffer.

The return path is kept short because the streaming target depends on the loaded read latency. DFI
read data is registered once as it arrives. In the next cycle the phases are packed into beats,
and the oldest issue cycle leaves as soon as its beats are complete, taking them from the beat
FIFO or straight from the packing logic. The fill notification goes to the port in that cycle,
together with the beat's data, and the return buffer is written in the next.

The port's R selector has two data sources. Its registered state names the beat it would take next
under the R rules: the cursor's next beat while a burst is open or the cursor's ID continues, or
otherwise a head of another ID whose burst may start. When that beat's fill arrives in this cycle,
and no beat read from the buffer is still on its way to the R FIFO, the selector picks it as it
would pick a filled beat and writes the data from the fill notification straight into the R FIFO.
Everything else about the pick is unchanged (the cursor moves, the beat's filled and head flags
clear, the slot is freed when R takes the beat), so the R order is exactly that of the buffer path.
The beat is still written to the return buffer, where it is never read. A beat that is not picked
at once is simply read from the buffer later.

The head preselect takes priority over an arriving head, and an arriving next beat of the cursor
takes priority over an arriving head. If both pseudo-channels bring a head in one cycle, PC0's goes
first and PC1's waits in the buffer for the preselect. The in-flight rule keeps a cut beat from
overtaking a buffer read of the same or of an earlier burst.

=====  ===============================================================================
Cycle  Step
=====  ===============================================================================
t      Last phase of the read on ``dfi_rddata``
t+1    Beats packed from the capture register, issue cycle leaves, port notified; a
       beat cut through is written to the port's R FIFO
t+2    R valid for a cut beat. Otherwise return buffer written, port picks the beat
t+3    Port reads the return buffer (a head of another ID is picked here)
t+4    Read data written to the port's R FIFO
t+5    R valid
=====  ===============================================================================

With ECC on, every captured phase goes through two SEC-DED decoders (``sbm_ecc_decode``), one per
64-bit word, in the cycle after capture and before packing, so the corrected data feeds the beat
FIFO, the return buffer and the cut-through alike and the decoder adds no cycle. The result of each
word (correctable, uncorrectable, syndrome) travels with its half and its beat through the beat
FIFO. At write-out a lane's uncorrectable flag goes to the port with the fill notification, and the
port keeps it beside the beat, so the beat leaves on R with SLVERR and the data as read, whichever
path it takes. Each word with an error raises one event lane (two column slots of four words per
pseudo-channel), registered once and carrying the bank, row and column that the tag FIFO holds for
the read. Forwarded blocks take no part in decoding. With ECC off the decoders are bypassed and
every flag is zero.

The RMW read of a partial or scrub write (``rmw`` set in its read issue) goes through the tag FIFO,
the decoders and the forward buffer like any read, in issue order, but it has no return slot. At
write-out it raises no fill notice and takes no cut-through, and its lane is masked out of the port
selects, because its port field means nothing and may equal that of the other lane. Its data,
corrected where a word had a CE and as read where it had a UE, leave on ``rr_rmw_fill`` one cycle
later, from the register that would have written the return buffer, with a CE and a UE flag per
word and the RMW buffer entry. Forwarded old data leave the same way with no flags. The ECC events
of such a read carry source RMW, or SCRUB when ``scrub`` is also set. The RMW flag sits in the tag
entry beside the valid bit, and the scrub flag and the entry beside the DRAM address, so the tag
entry itself grows by one bit. Nothing here adds a cycle to a host read, and with ECC off no read
has ``rmw`` set (the checker asserts it).

Forwarded blocks wait in a 16-entry buffer behind ``sbm_regfile_2w2r``, a flop register file with
two write and two read ports. The first forwarded read of an issue cycle is written through port 0
and the second through port 1, at consecutive entries, and the two lanes of the oldest issue cycle
read their blocks through the two read ports. The wrapper's checker asserts that the two writes of
a cycle never meet on one entry.

Init and power sequencer
------------------------

``sbm_init_power`` is one state machine for the channel. After a start it raises ``dfi_reset_n``
and ``dfi_init_start``, waits for ``dfi_init_complete``, raises CKE, waits tXS and places the init
table. The distance to the next entry is kept in CK rather than cycles, so rounding does not add
up over the entries. The refresh managers get their restart pulse 4 to 7 CK before T0 in the
sequencer's command timing. Their commands reach the DFI up to two cycles after the sequencer's
own (none at the default WL, see Command path), so each starts its count no later than T0 and less
than one interval before it. While the sequencer owns the command bus the schedulers are held.

In normal operation it counts idle cycles toward power-down. Power-down and self-refresh entry
both hold the schedulers, close every page, and wait four cycles plus RL + 2 CK before they trust
the closed status, because commands picked before the hold are still in the pipeline.

Self-refresh entry first holds the arbiters and waits for both pseudo-channels to drain. The drain
check skips its first cycle. A port granted in the cycle that raises the hold shows in the queue
counts two cycles later, and an empty status seen one cycle after the hold would close the
pseudo-channels on a request still on its way in, which would then never issue. The checker
asserts that the queues stay empty while closing for self-refresh and that SRE follows the close
within 1,024 cycles.

SEC-DED
-------

The code is a (72,64) Hsiao code. Its check matrix is the constant ``ECC_H_ROWS`` in the package,
one 64-bit row per check bit. The table is generated by ``rtl/sbm_ecc_matrix.py``, which rewrites
it between its two marker comments and, with ``--check``, fails if the package differs. The data
columns are the 56 columns of weight 3 and the eight rotations of five adjacent bits, so every row
holds 26 ones and every check bit is a 26-input XOR, five levels of XOR2.

``sbm_ecc_encode`` is that XOR per check bit. ``sbm_ecc_decode`` encodes the read data again, XORs
the result with the read check bits to get the syndrome, compares the syndrome with each of the 64
data columns and inverts the data bit that matches. A one-hot syndrome is a check-bit error. Any
other nonzero syndrome is uncorrectable. By gate count the decoder is about 12 levels (syndrome,
an 8-input compare, the correcting XOR). Neither module has been synthesized on its own yet.

We use them in three places:

- ``sbm_ecc_wrdata``, one per pseudo-channel, between the scheduler's write-data output and the
  DFI register (below).
- The read return, after its DFI capture register, where the decoder corrects the data and reports
  each error as an ``ecc_event_t``.
- Again ``sbm_ecc_wrdata``, for the merged block of a read-modify-write, which reaches it through
  the same write-data path with a poison flag per word.

Write side
~~~~~~~~~~

``sbm_ecc_wrdata`` encodes both words of every phase and, with ``cfg.ecc_enable`` set, replaces the
phase's mask with the two check bytes. Data and enables pass unchanged, and with ECC off the whole
phase does. The path from the write-buffer read to the DFI register gains the encoder and one XOR.
In the full synthesis (``make synth``, slow corner, ideal clocks) the worst path into the DFI
register ends on a mask lane and meets the 2,778 ps clock with 636 ps to spare. The whole design's
worst slack in that run was -157.76 ps, on a path from the POLICY register into the scheduler's
picks, which SEC-DED does not touch.

A phase's ``poison`` bit of a word XORs ``ECC_POISON`` (0x03) into that word's check bits, after
the encoder and before the injection flip. The flag comes from the RMW buffer. With ECC off it is
ignored like the rest of the encoding.

ECC_INJECT needs the burst boundaries, which the phase stream does not carry. Every burst fills two
adjacent phases, the second possibly in phase 0 of the next cycle, so the module counts enabled
phases modulo two, from reset, and the first enabled phase with an even count starts a burst. The
checker ``sbm_ecc_wrdata_chk`` asserts the pairing. An armed injection goes to the first burst that
starts while it is armed. A word of the second half of a burst that starts in phase 3 is flipped in
the next cycle from a small carry register. The module pulses ``wr_inject_taken`` when it takes the
injection, and the register clears ARM in the same edge, so no second burst takes it.

Read-modify-write buffer
~~~~~~~~~~~~~~~~~~~~~~~~

``sbm_rmw_buffer`` holds the old data of the pseudo-channel's RMW writes, 8 entries of 256 data
bits and 4 UE flags, behind ``sbm_regfile_2w2r``. The two lanes of ``rr_rmw_fill`` write through the
two write ports. The pseudo-channel instantiates it between the write buffer and the write-data
pipeline, and names the entry with ``sched_rmw_read`` in the cycle of the write-buffer read of the
WR. The write buffer returns its data one cycle after that read (a RAM read and the bank select),
so the buffer registers the entry and reads the register file in that next cycle, and its outputs
are aligned with ``wq_wbuf_data``.

Per byte the host byte wins where its strobe is set. A scrub write-back has no host bytes and
reads no write-buffer slot, so its strobes count as zero and the old (corrected) data go out
alone. After a merge every strobe is set. A word is poisoned when its old word was UE and the host
strobes do not cover all eight of its bytes. Without an RMW read the host data and strobes pass
unchanged and nothing is poisoned, which is every write with ECC off. The merge is one 2:1 mux per
byte and the entry select an 8:1 mux from a flop, both beside the RAM read of the write buffer, so
the path into the DFI register gains two mux levels ahead of the encoder.

The checker asserts that no fill writes an entry in the cycle the merge reads it, that every read
finds its entry filled since its previous read, that the two fills and the two reads of a cycle
name different entries, and that a merge writes every byte. The pseudo-channel never lets a write
issue before its old data are in, so the first rule holds by construction and the buffer needs no
bypass from fill to read.

Patrol scrub
~~~~~~~~~~~~

``sbm_scrub`` runs per pseudo-channel at the top level. A 24-bit count of running cycles (ECC on,
SCRUB_INTERVAL nonzero, no pause) is compared with SCRUB_INTERVAL - 1. When it is reached, a scrub
falls due and the count restarts, unless 16 scrubs (``SCRUB_OWED_MAX``) are owed and none is
granted in this cycle. The count otherwise goes on, saturating, so a change of SCRUB_INTERVAL
applies at once to the scrub being counted. A 5-bit register counts the owed scrubs, rising when
one falls due and falling at each grant, and the request is valid while it is nonzero. The request
holds its block until the write arbiter grants it, and a pause or turning the scrub off clears the
owed count at the next edge. The block address is a single 24-bit counter laid out as {row, bank,
column}, so one increment at each grant walks column first, then bank, then row, and wraps. The
next owed scrub is requested in the cycle after a grant with the next block.

We let the count run on while scrubs are owed because a count held during each wait for an RMW
buffer entry delays every later scrub. With the count held, a pseudo-channel read 114 to 123
blocks in 8,000 cycles instead of 160 beside host traffic with 40% partial writes at
SCRUB_INTERVAL 50 (``ecc_scrub_walk``, seeds 1 to 3).

``sbm_init_power`` drives ``pwr_scrub_pause`` while initialization is not done, while SR_REQ is
set and from self-refresh entry to the release after SRX, so the self-refresh drain can end. A
waiting request (``scrub_due``) counts as activity: it keeps the idle count from reaching
power-down entry and wakes the channel from power-down, where the arbiters are not held and the
grant then puts the scrub into its queue. The checker asserts the hold until grant, that no
request is raised while off or paused, that ``scrub_due`` is the waiting request, that the count
runs on whatever is owed, that a scrub falls due at the end of each interval below the owed limit
and only a grant makes room at the limit, and that each grant moves the walk by one block.

Registers
~~~~~~~~~

``sbm_ecc_regs`` sits inside ``sbm_regs`` beside ``sbm_counters`` and answers its own addresses in
the setup-phase decode. It registers the event lanes of both pseudo-channels (16 per cycle), then in
the next cycle sets the sticky bits, picks the lowest valid lane for the log (PC0 first) and counts
corrected and uncorrectable words per pseudo-channel. The counts pass to ``sbm_counters``, which
registers them once more like its other events. An event presented in cycle t therefore shows in
ECC_STATUS and the log from t+2 and in the counters and ``irq`` from t+3. The specification allows 6
cycles from the last data phase of the block, which leaves the read return 3 cycles to present the
event.

SCRUB_INTERVAL is a plain 24-bit register in ``sbm_ecc_regs`` that goes to ``cfg.scrub_interval``.
CNT_SCRUB and CNT_SCRUB_WB count ``pc_events.scrub_read`` and ``pc_events.scrub_wb`` (up to two per
cycle each) in ``sbm_counters``, registered once like the other events. The log's SOURCE field is
the source of the event that was logged, as the read return sets it.

ECC_CTRL.EN and the init table's ECC mode bit take their reset value from ``ecc_enable``. They are
loaded at every clock edge while the synchronized reset is low instead of by an asynchronous reset,
because the value is an input. The reset synchronizer holds its output low for at least two edges
after ``rst_n`` rises, so both are loaded before the first cycle after reset. The lint waiver for
the synchronous use of the reset net says so.

Tests
~~~~~

- ``dv/unit/ecc`` builds the code from its definition, checks that it is a Hsiao code and that the
  package table is that code, then applies every one of the 72 single-bit and 2,556 double-bit
  errors to all-zero, all-one and 12 random words per seed (3 seeds), with expected check bits,
  syndromes and flags computed in the testbench.
- ``formal/ecc`` proves the same properties for every word and error pattern (see the proofs'
  README).
- ``dv/unit/ecc_wrdata`` drives random burst streams with random ECC on and off, injections,
  poisoned words and a reset in mid-stream, and checks every mask lane against its own encoder
  (XOR 0x03 for a poisoned word) and its own record of which burst took each injection.
- ``dv/unit/regs`` checks the ECC registers, the log, the counters, ``irq`` and the EN lock, with
  ``ecc_enable`` low and high, and SCRUB_INTERVAL, CNT_SCRUB and CNT_SCRUB_WB against its own
  count of random scrub events.
- ``dv/unit/read_return`` mixes RMW reads (with and without scrub, forwarded or from the DRAM, with
  bit errors) into its traffic with ECC on and checks every ``rr_rmw_fill`` against its own
  decoding, that no RMW read reaches a port, and the source of every event.
- ``dv/unit/rmw_buffer`` fills and reads random entries on both lanes, with random strobes and UE
  flags, scrub write-backs and a reset in mid-run, and checks data, strobes and poison against its
  own byte merge.
- ``dv/unit/scrub`` checks every cycle of the request, its block and ``scrub_due`` against a model
  of the pace, the owed scrubs and the walk (column, bank and row from the grant count), under
  random intervals, grant delays long enough to reach the owed limit, pauses, ECC off, interval 0
  and a reset. Rounds at intervals of 3, 10, 37 and 50 then withhold grants in runs that keep every
  wait below 16 intervals, and check the grants of each round against the bounds of the
  specification.
- ``dv/unit/init_power`` wakes power-down with a waiting scrub, checks that a waiting scrub keeps
  power-down from being entered, and checks the pause in every cycle.

The top-level tests named ``ecc_*`` run with ECC on, against a DRAM model that stores the check
bits and checks them on every write. The other top-level tests run with ``ecc_enable`` low.

RAMs
----

========================  =============  ================================================
Array                     Per PC         Implementation
========================  =============  ================================================
Write data buffer         128 x 288      2 copies x 2 banks of 64 x 288, 1R1W macros
Read return buffer        256 x 256      4 port banks of 64 x 256, 1R1W macros
Forward data buffer       16 x 256       Flops, 2W2R register-file wrapper
RMW buffer                8 x 260        Flops, 2W2R register-file wrapper
Read queue payload        64 x 18        4 copies (2 lanes x 2 issue slots), RAM wrapper
Write queue payload       64 x 6         12 copies (2 lanes x 6 read ports), RAM wrapper
Write queue RMW fields    64 x 5         4 copies (2 lanes x 2 issue slots), RAM wrapper
Row-hammer tables         16 x 1,934     Flops, one bank's whole table read per update
Masks, lists              under 4 Kbit   Flops
========================  =============  ================================================

Arrays behind the RAM wrapper that hold over 4,096 bits map onto register-file macros of the PDK
in synthesis (define ``SBM_SYNTH_MACROS``), and smaller ones stay in flops. A simulation model of
each macro is kept with the RTL.

Read-modify-write control
-------------------------

With ECC on, the queues, the arbiters and the scheduler carry out the ordering rules of the
specification (section Ordering with ECC on). Every rule below is gated by ``cfg.ecc_enable``, and
with ECC off each gate leaves the logic of release 1.0 cycle for cycle.

Write classes
~~~~~~~~~~~~~

The write queue sorts each insert into one of four classes from its strobes and the lane's scrub
flag:

==========  ==================  ==========  ==============================================
Class       RMW entry and read  Hold        Leaves by
==========  ==================  ==========  ==============================================
Full        no                  no          a column write
Partial     yes                 old data    a column write that merges the old data
No strobes  no                  no          completion, no DRAM access
Scrub       yes                 old data    completion when clean or UE, write-back on a CE
==========  ==================  ==========  ==============================================

The CAM entry carries three more bits. ``wait`` is the WAW wait, set at insert with the pointer of
the youngest unissued write to the block (the lane 0 write of the cycle included for lane 1) and
cleared by the tag of the issue registers, in the insert cycle too. ``hold`` waits for the old
data and is cleared by ``rr_rmw_fill`` for the entry's RMW buffer entry, which the CAM stores as a
key. ``done`` marks a write that leaves without a write: it is set for a no-strobe write and a
scrub at insert and cleared when a scrub's old data hold a CE. An entry is ready for the column
search with none of the three set, and ready to complete with ``done`` alone. Both are registered
bits of the view, so the search still reads flops only. The aux field also carries the class, for
the page policy (see Page policy).

The same lookup over the stale marks that serves host reads finds the WAW wait and the source of
the RMW read, keyed by the write lane's own block. Because writes of one block leave in queue order,
the unissued write without a stale mark is the youngest one. The search stays beside the CAM in
``sbm_write_queue``, and ``sbm_write_queue_rmw`` takes its result per write lane. There the lane 0
write of the cycle is put in for lane 1, and the WAW wait, the RMW read and its payload read are
decided.

RMW entries and reads
~~~~~~~~~~~~~~~~~~~~~

The write queue keeps the free list of the 8 RMW entries in ``sbm_write_queue_rmw``, together
with the RMW fields that each issue slot reads by pointer and the registers of the RMW reads.
Lane 0 takes the lowest free entry and lane 1 the highest. An entry is freed when its write's
data leave the write-data line, or when a completion passes through the line, and the queue hands
the credit back in the same cycle. The write arbiter keeps the matching credit count. A port asks
with ``req_rmw`` for a partial write, and two such writes are granted together only with two
credits.

The RMW read of a write inserted in cycle t enters the read queue in cycle t+1, on the first read
lanes, with the lookup result of cycle t registered. The read arbiter learns in cycle t how many
lanes the RMW reads take (``pc_rd_lanes_taken``) and grants only the lanes left, so a host read
granted for lane 0 may enter on lane 1 behind an RMW read. A tag broadcast of cycle t reaches the
RMW read through the read queue's registered tags in t+1. A forwarding RMW read pins its source
slot in t+1, one cycle after its lookup as a host read does, and the write queue raises that pin
itself, because the read queue would see the slot only in t+2 and the source may send its data in
t+1. The read queue's payload takes the slot in t+2. We chose the cycle after the write for every
RMW read because it needs no stall of the read lanes, and the lookup of cycle t sees exactly the
writes older than the write.

With ECC on, the read arbiter grants a host read only while more than 8 entries are free after the
RMW reads of the next cycle, so the read queue never holds more than 56 host reads and an RMW read
always finds an entry.

Completions
~~~~~~~~~~~

The scheduler searches the write queue's completion-ready bits for the oldest one, beside the
column search. A completion takes column slot 1 of the issue registers as a write with the forward
bit set, which every unit reads as no DRAM command. In that cycle the column search may fill slot
0 only. The completion marks its entry issued and broadcasts its tag like a write, so the RAW and
WAW waits on it are released, and it goes in either batch direction. It then passes the write-data
line of slot 1 without data: a no-strobe write releases its write-buffer slot through a buffer
read, and a scrub frees its RMW entry. Completions are not held back by the power sequencer's hold,
because they issue nothing.

At the write's buffer read, the issue pipeline presents the RMW entry to ``sbm_rmw_buffer`` with
``sched_rmw_read``, and the write data, strobes and poison bits come back from the buffer in the
next cycle, aligned with the write-buffer data. A scrub write-back reads no write-buffer slot.

Batching
~~~~~~~~

``sbm_sched_batch`` takes a bit per write-queue entry that is ready and not in the issue
registers, and counts up to three of them. With ECC on, a write batch of any kind starts only with
an issuable write, and a batch ends when the picks of the cycle would leave none. The RMW kind
starts after the idle trigger when the write arbiter reports a partial write or a due scrub
without an RMW credit (``arb_rmw_wait``, registered), and ends when it no longer does. Completions
count in the unissued-write level but not in the length of a write batch.

Scrub inserts
~~~~~~~~~~~~~

The write arbiter grants the scrub request after the ports, in a lane that no port took, with a
write-queue credit and an RMW credit. A scrub that has lost to port grants in 8 cycles lowers the
port budget of the next cycle by one, the same age limit that promotes a waiting port. The scrub's lane carries a ``wr_access_t`` with strobes zero
and sets ``wr_insert.scrub``. It takes no write-buffer slot, so the queue leaves the slot free list
alone and the checker leaves the lane out of the parity rule.

Checkers
~~~~~~~~

The bound checkers assert the invariants of this section:

- every RMW entry is exactly one of free, held by a queued write, or issued with its data to go,
- old data arrive once, for an entry whose write waits for them, and no write leaves before them,
- a write or completion never passes an older unissued write to its block,
- a completion takes slot 1 and names an entry that is ready to complete,
- RMW reads take the first lanes, no host read is granted a lane they take, and an RMW read never
  finds the read queue full,
- the arbiters never grant more RMW entries or queue entries than they hold credits for.

Tests
~~~~~

``dv/unit/rmw_queues`` runs both queues with ECC on against its own model of the ordering rules:
the same-cycle lane cases (M7, M8, M11), RMW reads and writes inserted in the cycle their source
issues (M9, M10), a no-strobe write between a full write and a read (R24), clean and corrected
scrubs, the lane order of RMW and host reads, and random rounds of every write class on two blocks.
It checks the RMW lanes, each RMW read's lookup, the ready and completion bits of every entry, the
read queue order and the issue payloads.

``dv/unit/port_arb`` runs both arbiters with ECC off and on, and checks every cycle against its own
count of queue entries, write-buffer slots and RMW entries. It expects as many port grants as the
credits and requests allow, with a partial write counted only while an RMW entry is free, host
reads stopped with 8 read-queue entries left after the RMW reads of the next cycle, and the scrub
granted exactly when fewer than two port writes are granted and a queue entry and an RMW entry
are left. A scrub that has lost 8 granting cycles takes one port grant's place. With ECC off the
scrub requests that it drives must change nothing.

``dv/unit/pc`` adds ``empty_status`` and two random ECC scenarios (``ecc_rmw_0`` and ``ecc_rmw_1``)
with full, partial and empty writes, scrubs and reads on 32 blocks. The testbench stands in for the
read return and gives back the old data of each RMW read after a random delay, with random CE and
UE flags. It keeps a reference copy of each block in insert order and checks every column write
against it, with the poison bits. It also checks that an RMW read reaches the DRAM only after the
older writes to its block or forwards from a full one, that writes with no strobes and clean
scrubs never reach the DFI, the RMW read lanes, the scrub event counts and the final DRAM
contents. Two directed scenarios cover the batching unit. In ``write_cap_precharge`` a write batch
capped at 4 while a read waits must end with auto-precharge on its last column. In
``ecc_raw_unissuable`` a host read waits on the second of two partial writes to one block, and the
RAW batch must end once no write is issuable. The other unit testbenches run with ECC off.

Row-hammer protection
---------------------

The protection adds one unit per pseudo-channel, ``sbm_rh_tracker``, and small changes to the
scheduler, the bank timing, the init and power sequencer and the registers. Every change is gated
by ``cfg.rh_enable``. With it clear no ACT enters the tracker, no mask is raised, and each gate
leaves the logic of release 1.1 cycle for cycle.

Tracker
~~~~~~~

``sbm_rh_tracker`` sits in ``sbm_pc`` behind the issue registers. It keeps, per bank, 64 entries of
row (15 bits), count (14 bits) and valid, and a 14-bit spillover count, 1,934 bits per bank and
30,944 per pseudo-channel, all in flops. The update reads a bank's whole table at once, so the
tables stay out of the RAM wrapper. ``ENTRIES`` is a parameter so that the proof can run the unit
with four entries.

A bank's table is touched only by ACTs to that bank, at most one per tRC, and the pseudo-channel
issues at most one ACT per cycle. One short pipeline therefore serves all 16 tables:

=====  ==========================================================================================
Cycle  Step, for an ACT chosen by the search of cycle s
=====  ==========================================================================================
s+1    The ACT is in the issue registers (``sched_row_issue``), and the tracker registers its
       bank and row
s+2    The bank's table is selected (a 16:1 mux of flops) and every entry is compared in parallel
       with the row, for a free entry and for a count equal to S. The results are registered
s+3    One entry is picked and written, or S is raised. The owed bit and row of the bank are set
       when the count reaches T, and the count is set back to S
s+4    The search sees the owed bank
=====  ==========================================================================================

The comparisons are equalities on 14 bits (count + 1 against T, S + 1 against T - 1), so the unit
has no scan and no divide. The pipeline needs no forwarding. The one-cycle correction of the search
keeps a bank given an ACT from another ACT in s+1, and ``rh_act_block`` covers the bank in s+2 and
s+3, so an ACT never meets an earlier ACT to its own bank in the pipeline. ACTs to different banks
in consecutive stages update different tables.

The window counter starts in the first cycle with ``init_start`` high. It adds 4 CK per cycle
against ``timing.refi`` to make the tREFI ticks, and counts ticks against ``rh_window``. In the
cycle of the last tick of a window it clears every valid bit and S of the unit in one edge. Both
pseudo-channels see the same ``init_start`` and configuration, so their windows end in the same
cycle. At the edge of a window:

- An ACT whose table is read in the cycle of the clear (chosen in E_k - 2) has compared against
  the old table. Its registered result is taken as a read of the cleared table, so it counts in
  the new window.
- An ACT whose write falls in the cycle of the clear (chosen in E_k - 3) counts in the old window.
  The clear wins over its entry and S write, but a mitigation it owes is kept.
- ACTs chosen later reach the table after the clear.

``rh_rfm_req`` is a register. When it holds no bank it takes the lowest owed bank, and it holds
that bank until ``sched_row_issue`` carries the RFM. The owed bit clears in that cycle and the next
lowest owed bank is taken one cycle later. The scheduler masks the request while its issue
registers hold an RFM, so the search of the next cycle cannot send the same mitigation twice.

The unit drives four masks and flags. ``rh_owed`` is the set of owed banks, from s+4.
``rh_act_block`` is ``rh_owed`` together with the bank of any ACT in s+2 or s+3. ``rh_busy`` is
set while any mitigation is owed or an ACT is in the pipeline. ``rh_overflow_event`` pulses when a
bank's S reaches T - 1.

Scheduler and bank timing
~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler takes ``rh_rfm_req`` and ``rh_act_block``:

- ``act_bank_ok`` leaves out the banks of ``rh_act_block``.
- The row pick places mitigation work between urgent and due refresh work. It chooses a PRE of
  the requested bank while that bank is open and ``pre_ok`` allows, and the RFM once it is closed
  and ``ref_ok`` allows. ``ref_ok`` already holds tRC after the last ACT and the activate spacing
  that REFPB needs, so the RFM reuses it.
- A column to the requested bank is blocked in the cycle in which the row pick could address it,
  as ``ref_col_block`` does for refresh.

In ``sbm_sched_issue_decode`` an RFM settles its bank (``row_settle``), so the bank takes no
column, ACT, PRE, refresh or RFM in the next search, and it counts as an activate in the tRRD_S,
tRRD_L and tFAW correction of that search. The unit also raises the ``rfm`` event, from the same
decoded copy and with the same timing as ``act``.

``sbm_bank_timing`` treats RFM as REFPB: it needs a closed bank, tRC after the bank's last ACT and
the activate spacing, and it loads the bank's refresh and precharge timer with tRFM. It also
registers ``timing_refreshing``, the banks whose timer still runs from a REFPB or RFM.

An RFM is not a refresh of the round and does not move the debt, but it can hold a bank that the
round still owes. ``sbm_refresh`` handles this in two ways:

- The target choice treats a bank as busy when ``timing_refreshing`` or ``rh_owed`` holds it, or
  when the issue register carries a REFPB or RFM to it. ``choose_mask`` takes the lowest bank of the
  first non-empty group: not busy, without hits, not in ``policy_bank_wanted`` and not in
  ``port_bank_ahead``, then the same group without the last condition, then not busy and without
  hits, then not busy (urgent) or without hits (due), then the other of the two, then any bank of
  the round. ``urgent_d`` selects the order, and the result is registered as before, so nothing new
  reaches the search. ``policy_bank_wanted`` is a register of the page policy, set for every bank
  that a queued request still needing its column or a pending tag names, whatever the row.
  ``port_bank_ahead`` is the ``rd_ahead_mask`` input of ``sbm_pc``, registered in the top.
- ``refresh_limit`` is a flop set while the debt is at POSTPONE_LIMIT. The scheduler chooses no RFM
  while it is set, and still chooses the PRE of the requested bank.

With the protection off, ``rh_owed`` and the RFM terms are zero and only the REFPB timers remain,
which keep a new round from starting on the bank that ended the last one while another bank is
free.

Page policy
~~~~~~~~~~~

The page policy has no input of its own for mitigations. ``sbm_pc`` drives its
``refresh_urgent`` input with ``refresh_urgent | rh_owed``, so an owed bank gets no new hits, its
next column carries auto-precharge, its hold runs out and its waiting requests are blocked as for
an urgent refresh.
CNT_DISABLE leaves these banks out as it does refresh-urgent ones. The hold PRE event is raised
only when the row pick chooses a hold PRE, so the PRE of a mitigation is not counted as one.

Init, power and registers
~~~~~~~~~~~~~~~~~~~~~~~~~

``sbm_init_power`` places no PDE or SRE while ``pc_pwr_status[c].rh_busy`` is set for either
pseudo-channel. The hold of an entry stops new columns and ACTs only, so the PRE and RFM of an owed
mitigation go on during the close like refresh work. ``sbm_top`` drives the ``dfi_init_start``
level into ``init_start`` of both pseudo-channels.

``sbm_rh_regs`` sits inside ``sbm_regs`` beside ``sbm_ecc_regs``. It holds RH_CTRL, RH_THRESHOLD,
RH_WINDOW and RH_STATUS and drives ``cfg.rh_enable``,
``cfg.rh_threshold``, ``cfg.rh_window`` and ``timing.rfm`` (TIMING[23]). The range checks of
RH_THRESHOLD and RH_WINDOW are made on the whole 32-bit write value, before the field is cut to its
width, so a value with high bits set is refused and not truncated. EN follows the ECC pattern
(PSLVERR after INIT_STARTED only when the write would change it), and OVF_IRQ_EN is never locked.
The overflow events set the sticky bits of RH_STATUS two cycles after their ``pc_events`` cycle,
and an event in the cycle of a clearing write keeps its bit set. ``irq`` is one flop in
``sbm_regs`` that takes the ECC term of ``sbm_ecc_regs`` OR the enabled overflow bits, so it
follows both one cycle later. ``sbm_counters`` counts ``pc_events.rfm`` and ``pc_events.rh_overflow`` into
CNT_RFM and CNT_RH_OVERFLOW, registered once like its other events.
