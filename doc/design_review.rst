Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete
cases through it, recomputed its budgets and reported faults with a failing case. A second pass
(C1 to C5) checked ordering, batching and power corners against the fixed plan. S1 came from the
first measurement of target 1 and changed the default address map. A1 came from a top-level test
of the release, which found the arbiters and the specification apart. Every finding below is fixed
in the plan and in the interface specification, and each names the test or run that covers it.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 37 13 27 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Hits from four ports keep one page open, refresh keeps steering away, and the bank is never
       closed for refresh. Also a refresh PRE and a column hit to the same bank can be picked in one
       cycle.
     - Debt bound broken, timing violation
     - Refresh turns urgent one step before the limit and the bank is handled like a bypass-limited
       one. A bank addressed by the row pick takes no column in that cycle.
     - ``refresh_mid_run``
   * - R2
     - A burst starts on R with its PC1 beat while its PC0 beat waits for a return slot that only
       younger bursts of other IDs hold.
     - Hang
     - A burst starts on R only when every beat holds a slot, or when it is the port's oldest burst
       with beats outstanding.
     - ``rr_partition_full``, ``narrow_long_bursts``, ``msg_burst_start`` (``make model``)
   * - R3
     - A read waits on a partial write while the write queue is below its low watermark, so each
       write batch ends as soon as it starts.
     - Hang
     - The end of a write batch depends on its trigger. A RAW batch runs until no read waits on a
       write, capped by the maximum batch.
     - ``raw_partial_low_queue``, ``sr_drain``
   * - R4
     - Writes hold the queue at the high watermark and a read never gets its ACT, tRCD and column
       between write batches.
     - Starvation
     - A read batch issues a minimum number of reads (register) before a write batch may start.
     - ``write_saturated_sparse_reads``
   * - R5
     - The address map is rewritten while a write is queued, and a read of the same address decodes
       elsewhere and misses it.
     - Data corruption
     - Timing and map registers lock when initialization starts (PSLVERR), and the ports open only
       after it completes.
     - ``reg_lock_after_init``
   * - R6
     - A read flagged to forward from a write slot reads it after the write has issued and the slot
       was given to a new write.
     - Data corruption
     - A pending-forward count per slot. A slot is freed only when its data has gone to the DFI and
       the count is zero.
     - ``fwd_slot_reuse``, ``pipe_fwd_count`` (``make model``)
   * - R7
     - The free list offers two even write-buffer slots in one cycle, so two inserts hit one RAM bank.
     - Data corruption
     - Separate even and odd free lists, lane 0 even and lane 1 odd, and a second grant only with both
       parities free.
     - ``unit/queues`` with the write-queue checker's ``a_lane_parity`` assertion
   * - R8
     - Auto-precharge is decided a cycle after the pick while a new hit to the same bank is picked in
       that cycle.
     - Timing violation
     - Auto-precharge is decided in the pick cycle from registered page-match flags.
     - ``run_end_new_hits``
   * - R9
     - Two 64-entry searches in series for the second column pick need about 35 gate levels.
     - Misses 360 MHz
     - Sixteen parallel (bank group, port) searches, then two picks among 16 candidates.
     - ``make synth`` (slow corner)
   * - R10
     - The RAW lookup reads the write mask through the payload RAM in the insert cycle.
     - Misses 360 MHz
     - A full-mask bit is kept in the write CAM entry.
     - ``make synth`` (slow corner)
   * - R11
     - Four streams from aligned bases share one bank per bank group, which gives about 47% bus use.
     - Target missed
     - XOR bank hash on by default, and the streaming workload is fixed before measurement.
     - ``perf_stream``
   * - R12
     - All-bank refresh of PC0 blocks ports on their next PC0 beat while PC1 idles.
     - Target missed
     - In all-bank mode both pseudo-channels refresh in the same cycle.
     - ``refresh_all_bank``
   * - R13
     - Reset in mid-traffic leaves DRAM banks open, and the init table then issues MRS to open banks.
     - Timing violation
     - Reset drives ``dfi_reset_n`` low, the DRAM model drops its state and init starts from power-up.
     - ``reset_mid_traffic``
   * - S1
     - The first default map spreads a 256-byte burst over both pseudo-channels and all four bank
       groups, so each page gets one column per burst. Four streams keep about 16 pages open per
       pseudo-channel with at most four queued hits each, the adaptive policy closes every page
       with its last hit, and streaming reaches 46.55% with 2.0 columns per activate.
     - Target missed
     - Default map with col[2:0] above the pseudo-channel bit and two bank groups per stream, eight
       columns of a page per 512 bytes (specification, Address map). Streaming rises to 67.59% with
       5.3 columns per activate on the released design and stays below target, bound by the read
       path latency (specification, Read path budget).
     - ``perf_stream``
   * - C1
     - A younger read forwards from a full write while an older read of the same block and ID waits,
       and the older read then returns a later write.
     - Data order
     - No forwarding while an older unissued read of the block is queued. The read waits for the
       write instead.
     - ``same_id_read_monotonic``, ``raw_full_behind_older_read``, ``msg_older_read`` (``make
       model``)
   * - C2
     - After a write batch the RAW or idle trigger starts the next one at once and reads never get a
       turn.
     - Starvation
     - After a write batch the read direction stays until the minimum reads have issued or every
       queued read waits on a write, whatever the trigger.
     - ``batch_read_turn``
   * - C3
     - In adaptive mode a read conflicts with an open page that only the write queue hits, and no
       PRE is allowed until the write batch.
     - Starvation
     - A PRE is allowed once no issuable hit of the current direction remains, whatever the other
       queue holds.
     - ``adaptive_pre_other_hit``, ``pre_conflict_write_hits``
   * - C4
     - At a long RL many forwarded reads wait behind DRAM reads and overrun the forward buffer.
     - Data corruption
     - A forward buffer of 16 blocks per pseudo-channel with a credit count that includes forwards in
       flight. No forwarded read issues without a credit.
     - ``fwd_credit_long_rl``
   * - C5
     - A self-refresh request under steady traffic never finds the queues empty and never enters.
     - Hang
     - Grants stop at once, the queues drain, pages close and SRE follows. Grants resume after SRX
       and tXS.
     - ``sr_under_traffic``
   * - A1
     - Three normal-class ports and one urgent port share a full read queue. Under strict classes
       the normal ports wait for as long as the urgent port keeps an access waiting.
     - Starvation
     - A port that loses 8 granting cycles is promoted above urgency and QoS until it is granted.
       The arbiters did this already, and the specification said "strict by class".
     - ``arb_class_order``

Review of the pipelined issue loop
----------------------------------

The first full synthesis missed 2,778 ps by 511 ps (``make synth``) on paths that start at the
refresh target and the all-bank mode, run through the scheduler's picks and end in state updated in
the pick's own cycle: the CAM issued and hit bits (-511 ps), the write queue (-499 ps), the bank
timers (-467 ps), the scheduler (-335 ps) and the page policy (-277 ps). The scheduler's own layout
missed by 776 ps on the same paths (``make pnr``). The plan was revised so that the search
registers its picks and every unit acts on them one cycle later (design notes, Scheduler). The
first measurement of target 1 (46.55%, finding S1) was reviewed at the same time. One reviewer read
the requirements and the revised plan and worked the cases below through it.

.. list-table::
   :header-rows: 1
   :widths: 5 37 13 27 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A pick registered by queue position marks the wrong entry. In cycle t-1 entries 0 and 1 are
       picked, in cycle t entry 5 is picked and "5" is registered. Entries 0 and 1 pop, entry 5
       moves to 3 and another entry moves to 5, which is marked in t+1. That entry pops unsent and
       the picked one is picked again.
     - Lost and duplicated requests
     - Picks name their entry by payload pointer, which never moves. The issued marks and the
       older-than masks of the bypass increments compare pointers, and a checker asserts that the
       marked entry holds the pick's pointer.
     - ``pipe_stream_dual_column``, ``unit/reorder_cam`` (picks in consecutive cycles), the reorder
       CAM proof (``make formal``)
   * - P2
     - A REFPB of bank b is picked in cycle t. In t+1 the registered refresh request still names b
       and b still looks idle, so REF b is picked again or an ACT to b goes out inside tRFCpb, and
       the debt drops twice.
     - Timing violation, refresh debt
     - In the next search a bank given REFPB (every bank after REFAB) is neither free nor
       refreshable, the refresh request is masked while the issue registers hold a refresh, and
       tRFC is part of the per-slot relations.
     - ``pipe_refresh_act_per_bank``, ``pipe_refresh_act_all_bank``
   * - P3
     - At bypass limit 1 request A waits on bank b with count 0. Hits H1 and H2 to b are searched in
       consecutive cycles. The limit flags of the second search were formed before H1's increment,
       so both issue and A reaches 2 (at limit 8: 7, 8, 9).
     - Bypass bound broken
     - A registered near-limit flag per request (one below the limit). The search blocks a hit that
       is younger than such a request when the issue registers hold a hit to its bank.
     - ``bypass_limit_1``, ``bypass_limit_8`` (hits in consecutive cycles), the bypass-bound proof
   * - P4
     - The forward buffer has two free entries. Two forwards are searched in cycle t, and the search
       of t+1 still reads two free entries and takes two more, so four blocks arrive for two
       entries.
     - Data corruption or hang
     - The search tests every credit as the registered count less what the issue registers use. A
       checker asserts that no credit counter goes below zero.
     - ``fwd_credit_long_rl`` (forwards in consecutive cycles), ``rr_partition_full``
   * - P5
     - The first fix proposed for target 1 lifted the workload's cap of 32 outstanding read beats
       per port after the measurement. At 46.6% the read queue held about 45 entries per
       pseudo-channel while its data bus idled half the time, so the controller was the limit, not
       the cap.
     - Target missed, workload changed after measurement
     - The workload stays as fixed. The cap makes the read path a budget of 37 cycles of loaded
       latency at 85% (specification, Read path budget), and the map and the read path are
       improved from a per-cycle account of idle data phases.
     - ``perf_stream`` with its idle-phase account and latencies

Three more directed tests cover the one-cycle correction: an ACT followed at once by a column to
its bank (``pipe_act_column_next_cycle``), a column with auto-precharge followed by a hit to the
same bank (``pipe_ap_close_new_hit``), and a write that releases a read waiting on it
(``pipe_raw_release``).

One covering test still fails and is listed in the README (section Known issues):
``pipe_act_column_next_cycle`` (the two-stage loop gives no column in the cycle after its ACT).
``perf_stream`` (R11, S1 and P5) passes with the default map chosen after the streaming revision
(98.74% on seed 1).
``bypass_limit_1`` (P3) passes since the exact near-limit block of the streaming revision.
``batch_read_turn`` (C2) passes since the test counts only reads that the specification guarantees
to be queued. The synthesis runs named for R9 and R10 show that the pick and the RAW lookup are no
longer the worst paths. The full design meets 360 MHz by the layout estimate of synthesis, and not
with ideal clocks.

Review of the streaming revision
--------------------------------

The second measurement of target 1 (67.59%) found most activates reopening the row just closed,
because a page closed with its last queued hit while the next beats of its stream were still in the
ports. The plan was revised with a page-match lookahead over the beats in flight to the queues and
a hold limit on pages kept open for them.

.. list-table::
   :header-rows: 1
   :widths: 5 37 13 27 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R19
     - The return cut-through bypasses the R burst rules. Port 0's PC1 partition is full of older
       reads to a bank in refresh, ID 9 reads 64 bytes, its PC0 beat cuts through to R and starts
       the burst, and its PC1 beat can never get a slot. Or a beat cuts through past a beat of its
       ID that the selector has already read from the buffer, or both pseudo-channels deliver
       beats for one port's R in one cycle.
     - Hang, R order broken
     - The cut-through is a second data source of the existing R selector. The selector names the
       next beat from registered state under every R rule, takes it from the fill only when no
       buffer read of the port is in flight, and every beat is still written to the return buffer.
     - ``stream_partition_two_pc``, ``stream_cut_through_one_id``, ``stream_cut_through_ids``,
       ``rr_partition_full``, ``unit/axi_port`` (random R back-pressure, next beats arriving behind
       a buffer read), ``sbm_axi_port_read_chk``
   * - R20
     - The streaming budget was stated as 37.6 cycles. With the cap of 32 beats a port holds about
       28.5 beats, so at 0.85 beats per cycle the mean over every beat must be at most 33.5 cycles,
       and a design at 35 cycles passes the old check and reaches at most about 81%.
     - Target missed unnoticed
     - The budget is restated as 33.5 cycles over every beat, with R serialization in the stage
       table (specification, Read path budget).
     - ``perf_stream`` prints the loaded mean beside the budget (35.0 cycles measured, so the
       miss is seen)
   * - R21
     - A beat counted twice keeps its own page open. A run's last beat enters its queue in cycle t
       and is chosen in t+1, while its pending tag is still in the flags that the search of t+1
       reads. The column withholds its own auto-precharge, and the bank costs a hold and a PRE.
     - Target missed, row bus wasted
     - A beat counts as pending until the cycle it enters its queue and as a queued request from
       then on. The pending flags are registered from the tags of the cycle before, and a beat on
       the insert lane has no tag, so the search of t+1 counts the beat neither way and it closes
       its page by auto-precharge. A hold ends at any queued hit, so only a pending match alone
       holds a page (specification, Hits and page match and Hold limit).
     - ``sbm_page_policy_chk`` (auto-precharge and hold closes against a reference on every
       cycle), ``perf_stream`` (CNT_HOLD_PRE)
   * - R22
     - Lookahead reach. Under the default map the four beats of a burst in one pseudo-channel are
       one page and two consecutive bursts share it, so the tags can cover the gap inside a pair.
       A return to the page two bursts later comes from an AR that the controller does not yet
       hold.
     - Target at risk
     - The stale map text of the plan was replaced. The lookahead covers the gap inside a pair,
       the shorter read path moves beats into the queue, and the default map is to be checked
       again with the shorter path in.
     - ``perf_stream`` splits the reopening activates into those inside a pair (757) and those
       across pairs (4,410), against 7,200 of 10,274 in all before the revision. With the map
       checked again (specification, Choice of the default map) the default map keeps a port on
       one page per pseudo-channel for eight bursts, and 1,557 of 3,890 activates reopen a row
       (901 inside a pair, 657 across).
   * - R23
     - The direct command path had no column source: the plan's CAM entry held the column for
       writes only.
     - Data corruption if built as written
     - The CAM entry holds the column in both queues, so every column command takes its bank, row
       and column from the view, and the payload read runs beside it. Row commands, columns,
       write data and the forward path move by the same cycle.
     - ``stream_direct_path``, the ``pipe_*`` tests, and every DFI timing check of the DRAM model
       in every test

Review of SEC-DED, read-modify-write and patrol scrub
-----------------------------------------------------

One reviewer read the requirements and the plan with SEC-DED, read-modify-write (RMW) and patrol
scrub, and reported E1 to E5. The two RMW models of ``make model`` were then written and run before
any RMW RTL, and M1 to M12 are their counterexamples, each found again by a run with its fix
switched off (section Ordering models of the specification). M1, M2 and M12 changed the plan, and M9
and M10 made a rule of it exact. The others show why a rule already in it is needed. The tests named
below were written from the specification before the RMW and scrub RTL. Until that RTL is in, the
ones that need it fail and are listed as known issues, so only the model runs cover those findings.

.. list-table::
   :header-rows: 1
   :widths: 5 37 13 27 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A full write F to block X is queued. A scrub S of X forwards its old data from F, finds it
       clean and completes. A host read H that waited only on S issues before F and returns the
       data from before F, and a younger partial write merges stale bytes over F. A write with no
       strobes between F and H does the same.
     - Ordering violation, silent corruption
     - A write that completes without a DRAM write (clean or UE scrub, no strobes) completes only
       once its own WAW wait is clear.
     - ``ecc_scrub_behind_full_write``, ``ecc_no_strobe_between``,
       ``rmw_scrub_complete``, ``rmw_no_strobe_complete`` (``make model``)
   * - E2
     - Issuable partial writes hold every RMW buffer entry below the high watermark while reads
       stream on the other ports, so no write batch starts and the next partial write, and every
       read that waits on it, wait forever. Also a RAW batch that starts for a write whose RMW
       read has not run waits for it forever, because reads need a read batch.
     - Hang
     - Every queued write counts in the watermark level. A write batch starts only with an
       issuable write and ends when none is. An RMW batch starts after the minimum read batch
       when a partial write waits for an RMW entry and a write is issuable.
     - ``ecc_rmw_entries_held``, ``ecc_raw_batch_unissuable``, ``rmw_batch``,
       ``rmw_batch_issuable`` (``make model``)
   * - E3
     - Host read H waits on partial write W, and hits to another row take H to the bypass limit.
       W's RMW read entered after H, so the bank, served oldest first, waits for H, H for W and
       W for its RMW read.
     - Deadlock
     - The RMW read enters in its write's cycle, or in the next on the first read lane ahead of
       host reads, so every read that can wait on W is younger than it.
     - ``ecc_bypass_limit_partial``, ``rmw_read_first`` (``make model``)
   * - E4
     - Fixed poison check bits equal the columns of two data bits of some word, which then decodes
       clean, or as a CE that a scrub writes back with valid check bits.
     - Silent corruption
     - Poisoned check bits are the encoding of the merged data XOR a fixed weight-2 pattern, so
       every read of the word sees an even-weight syndrome and reports a UE.
     - ``ecc_poison_word``, ``ecc_scrub_poisoned``, ``ecc_rmw_errors``, ``ecc_scrub_errors``. The
       models do not cover it, because they abstract the code.
   * - E5
     - With the auto-start input high, initialization starts at reset release, so every write of
       ECC_CTRL.EN gets PSLVERR and ECC can never be enabled.
     - Feature unusable
     - EN resets from a static top input sampled in reset, and only EN is locked.
     - ``ecc_enable_input``, ``ecc_ctrl_locked_traffic``
   * - M1
     - Full write F and partial write P to block X are queued, P's WAW wait names F, and host
       reads of X wait on P. Reads stream on the other ports. The RAW trigger of the plan needs P
       itself to be issuable, and F, which is, is waited on by no read, so no write batch starts.
     - Hang
     - The RAW trigger holds when a read waits on a write and any write is issuable.
     - ``ecc_raw_waw_chain``, ``rmw_any_write`` (``make model``)
   * - M2
     - A scrub is due and waits for an RMW entry that issuable partial writes hold below the high
       watermark, under a read stream. The RMW trigger of the plan counts only partial writes
       waiting at a port, so the scrub engine stops for good.
     - Hang of the scrub
     - The RMW trigger also holds when a due scrub waits for an RMW entry.
     - ``ecc_scrub_rmw_starved``, ``rmw_scrub_trigger`` (``make model``)
   * - M3
     - Partial write P to X waits for its old data, and a younger full write to X, which is
       issuable, is picked oldest first among the issuable writes and reaches the DRAM before P.
     - Ordering violation
     - Explicit WAW wait, set at insert and cleared by the issue or completion of the older write.
     - ``ecc_waw_partial_full``, ``rmw_waw_wait`` (``make model``)
   * - M4
     - The RMW read of partial write P matches P itself as the youngest write to X, and P waits
       for its RMW read.
     - Deadlock
     - The RMW lookup matches only writes older than its own.
     - ``ecc_partial_same_block``, ``rmw_older_only`` (``make model``)
   * - M5
     - An RMW read returns a UE in a word that the partial write does not cover, and the merged
       word is written with check bits that decode clean.
     - Silent corruption
     - The word is written poisoned (E4).
     - ``ecc_poison_word``, ``rmw_poison`` (``make model``)
   * - M6
     - Partial write P is inserted with its RMW read owed, and host reads of X fill the read queue
       ahead of that read and wait on P.
     - Deadlock
     - The RMW read enters ahead of later host reads (E3), and host reads leave one read-queue
       entry per RMW buffer entry free. Either rule alone avoids the deadlock in the model, and
       the second keeps the RMW read from ever stalling.
     - ``ecc_rmw_read_queue_full``, ``rmw_rq_reserve``, ``rmw_no_reserve``
       (``make model``)
   * - M7
     - In one cycle full write F to X takes insert lane 0 and partial write P to X lane 1. P's RMW
       read in that cycle looks only at the registered queue, reads X from the DRAM and merges
       data from before F over F.
     - Silent corruption
     - The RMW lookup of a lane 1 write includes the lane 0 write of its cycle.
     - ``ecc_partial_same_block``, ``ecc_same_cycle_writes``, ``rmw_pipe_lane_raw`` (``make model``)
   * - M8
     - Two full writes to X enter on both lanes of one cycle. The lane 1 write records no WAW wait
       and is picked first.
     - Ordering violation
     - The WAW lookup of a lane 1 write includes the lane 0 write of its cycle.
     - ``ecc_waw_partial_full``, ``ecc_same_cycle_writes``, ``rmw_pipe_lane_waw`` (``make model``)
   * - M9
     - The RMW read of P enters in the cycle its matching partial write issues. It records the
       write's tag, but the broadcast of that cycle reaches only entries already queued.
     - Deadlock
     - The tag broadcast of a cycle is also compared with the match of every RMW read inserted
       in it.
     - ``ecc_rmw_write_issue_same_cycle``, ``rmw_pipe_rmw_tag`` (``make model``)
   * - M10
     - A write to X enters in the cycle the older write to X issues and records it as its WAW
       wait, which the broadcast of that cycle does not clear.
     - Deadlock
     - The tag broadcast of a cycle also clears a WAW wait found in that cycle.
     - ``ecc_rmw_write_issue_same_cycle``, ``rmw_pipe_waw_tag`` (``make model``)
   * - M11
     - Partial writes P1 and P2 to X enter on both lanes and their RMW reads enter a cycle later,
       when both writes are queued. P1's read matches P2 and P2's read matches P2 itself.
     - Deadlock
     - A late RMW lookup stops at its own write's entry.
     - ``ecc_partial_same_block``, ``ecc_same_cycle_writes``, ``rmw_pipe_age`` (``make model``)
   * - M12
     - Scrub S of X reads an uncorrectable word and will complete without a write, and host reads
       of X wait on S. If a completion needed a write batch, none would start, because no queued
       write is issuable.
     - Deadlock
     - A completion takes no data-bus slot and needs no batch, so it goes in either direction.
     - ``ecc_scrub_ue_read_waits``, ``rmw_complete_dir`` (``make model``)

Review of row-hammer protection
-------------------------------

One reviewer read the requirements and the plan with row-hammer protection (per-row activate
counting and refresh management). The reviewer checked the sizing rule, the spillover bound after a
count is set back, the bits and gate depth of the tables, and a mitigation meeting an urgent
refresh, a held page, a bypass-limited bank, an RMW read, a scrub and the power states, and found no
hang or clock failure there. R29 to R31 are the findings. The specification took the fixes before
the RTL was written (section Row-hammer protection and the revised section Read latency bound).

.. list-table::
   :header-rows: 1
   :widths: 5 37 13 27 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R29
     - T is about 11,000. Early in a window one port takes rows R1 to R40 of bank 0 to T - 1 each,
       and all stay tracked. It then queues one read of each and a read X of bank 0 behind them.
       Each ACT of Ri owes a mitigation, so X waits for 40 closes and 40 tRFM, not the one that T
       and tRC suggest. The RFMs also take row slots and tFAW slots from the other banks.
     - Latency bound broken
     - The bound charges one mitigation (the urgent close and tRFM) for every ACT to the read's
       bank that it already counts, and one row slot and one tFAW slot per RFM against the ACTs of
       other banks in the wait.
     - ``rh_mitigations_ahead``, with every read held to the bound for the programmed values
   * - R30
     - Four entries and T = 4. Rows A to O bring the spillover count S to 3 = T - 1 with every
       entry at 3. Each ACT to a new row then replaces an entry, reaches 4, owes an RFM and drops
       back to 3. S never reaches T, so no status, counter or ``irq`` reports it while each such ACT
       costs a PRE and tRFM.
     - Status never reported, bandwidth loss unnoticed
     - Overflow is flagged when S reaches T - 1, the point from which every ACT to an untracked row
       owes a mitigation. The sizing rule is stated as the condition for never reaching it.
     - ``rh_many_sided_overflow`` (flag, counter and ``irq`` predicted by the harness's tracker),
       ``rh_many_sided`` (inside the rule, no flag), ``unit/rh_tracker``, the tracker proof of
       ``make formal``
   * - R31
     - tRRD_L is 4 CK. RFM(b) is picked in cycle N and sent in N + 1. The search of N + 1 still sees
       b owed and idle and picks a second RFM(b), or a REFPB(b), inside tRFM.
     - Timing violation, counter and prediction mismatch
     - A bank given an RFM is neither free, refreshable nor eligible for another RFM in the next
       search, tRFM applies from the pick, and the request is masked while the issue register
       holds an RFM.
     - ``rh_rrd_minimum_refresh``, ``rh_refresh_urgent``, ``unit/pc_timing``, ``unit/bank_timing``

Review of the refresh steering
------------------------------

Target 1 depended on the start cycle through the per-bank refresh: a REFPB to the bank that a read
stream enters next holds that stream for tRFCpb, and two streams that come to share a bank with
different rows then stay in step. The requests of the next page reach the queues only about 35
cycles before the stream needs the bank, so no queued request names it when the target is chosen.
The revision lets each port name the bank one page span after its last read burst, and the refresh
target passes over those banks first (specification, section Refresh). The designers of the port
side and of the refresh side each read the specification text and a prototype against their own
side. R32 and R33 are their findings, fixed before the RTL was merged.

.. list-table::
   :header-rows: 1
   :widths: 5 37 13 27 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R32
     - A port streams reads and its next burst is accepted in cycle t. Its bank ahead is dropped
       until the new decode is registered, so the target chosen in between moves onto the bank of
       the stream's next page and back. Each move withholds the refresh request for a cycle, and a
       REFPB chosen in that gap lands on the bank the stream is about to enter.
     - Steering lost, refresh delayed
     - The address map register of the port holds the previous burst's bank until the new one
       replaces it, and the specification states from which cycle the target sees the new bank.
     - ``unit/axi_port`` (replaced bank checked every cycle), ``refresh_ahead_stream``
   * - R33
     - RREADY is low and a port's last read beats wait in its R buffer, with nothing left in the
       splitter or the return slots. The prototype cleared the bank ahead there, although the
       stream still holds beats and resumes at the next page.
     - Steering lost
     - The bank is cleared only when the port holds no read beat, neither to split nor to return
       nor on R.
     - ``unit/axi_port`` (the prototype's condition gives 76 errors), the idle assertion of the
       port checker

Review of the code
------------------

Findings against the code and its checks, after the reviews of the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 37 13 27 18

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR1
     - The bypass bound was proved at 4 entries only. On the narrower near-limit block with
       changing limits, the 8-entry task had not decided its induction step after 30 minutes, so it
       was not run, and no proof covered a queue in which more than four requests share a bank.
     - Proof gap
     - The harness asserts, and proves, the invariants that a one-cycle induction step needs: the
       near-limit block by bank at the policy's outputs, the slots of the issue registers on
       different entries, and the CAM's own invariants. Both sizes decide within the limit of a
       task.
     - ``bypass_bound_bypass_prove8`` and ``bypass_bound_bypass_prove`` (``make formal``),
       ``sbm_page_policy_chk.near_limit_pass_blocks_bank``
   * - V1
     - Programmed timing sets did not run at the top level. Every top-level test used the default
       set (one used RL 63), so the command delays for WL 4 to 7 CK and WL 2 or 3 CK ran only in a
       scheduler unit testbench. The DRAM model checked against the harness's own copy of the set
       rather than what the registers accepted, and the timing lock was tested only after
       INIT_DONE. Once such sets ran, the DRAM model itself failed. With tWTR at 0 to 2 CK a RD can
       share a cycle with the last data phase of the write before it, and the model read the array
       before it stored that write. The read then returned stale data (RL 2, WL 8, tWTR 0).
     - Timing violations or lost writes unnoticed at other sets, and a false data failure
     - The harness follows every timing write that the registers accept before initialization
       starts, and returns to the default set at reset. The DRAM model takes read data at the end
       of the command's cycle. The new tests draw legal sets from the supported ranges, run each
       command delay class with every WR's data and mask checked against its beat, and write
       every timing register during initialization. They found V2.
     - ``timing_set_random`` (seeds 1 to 3 in ``make test``, 4 to 16 in ``make regress``),
       ``timing_wl_long``, ``timing_wl_mid``, ``timing_wl_short``, ``timing_lock_window``,
       ``dram_selftest``
   * - V2
     - RL 2 with PHY delay 0 at WL 8 or WL 4. The read data of a RD reaches the read return before
       the read does, and ``sbm_read_return_pc_chk`` fires ``a_dram_data_with_tag`` at the first
       read. At WL 8 (command delay 2) RL + D of 7 CK or less fails and 8 CK passes. At WL 4
       (command delay 3) D 0 fails and D 2 passes. At WL 2 (command delay 4) RL 2 with D 0 passes.
       The specification supports RL 2 to 63 and any D from 0.
     - Read data lost or misplaced at short RL
     - The read issue leaves with the payload, two cycles after the issue registers. The command
       delay is now set by the smaller of WL and RL, so below 8 CK of RL every command takes one or
       both command stages and the read return holds the tag before the data can arrive.
     - ``timing_wl_long``, ``timing_wl_mid`` (third set: WL 8 and WL 4 with RL 2 and D 0)
   * - K1
     - With ideal clocks run J misses 2,778 ps by 378.58 ps, twice the miss of run I, although it
       only moved the activate, hit and busy events of the scheduler to a decode of its issue
       registers. That decode loads nets of the issue registers that start the next search. Two
       older paths also miss: the head of the read return's tag FIFO, through the fill notice and
       a port's cut-through pick into its burst count (-138.53 ps), and the page policy's
       near-limit pass flags, through the prefix OR of each bank and the compaction past the
       issued entries (-163.97 ps).
     - Timing
     - The events are decoded from a copy of the issue registers of their own, loaded from the
       same search, so they still reach the counters one cycle ahead of their DFI commands. The
       copy holds the bank of each column slot decoded alone, because a decode with the valid
       bits ended last in the layout estimate of run K. The tag FIFO head is held in a register
       that is loaded at the same edge as the array. The pass
       flags are kept beside the payload pointers of the view they were formed in, where the
       column of the next cycle finds its entry by pointer, so nothing is compacted, and the
       column term of a request two short is formed per bank.
     - Synthesis runs K and L and the unit layouts of run L (Synthesis and layout). Run L
       meets the layout estimate with 89 ps to spare but still misses by 349.36 ps with ideal
       clocks (run K by 185.67 ps), so the finding stays open for the ideal-clock figure. Also
       ``counters_clear_cycle``, ``perf_stream``, ``bypass_limit_*``, the bypass-bound proof and
       the checker assertions on the event copy and the head register
   * - K2
     - ``span_of`` in ``sbm_axi_port`` reads the last block, burst type and wrap mask of the
       burst from the module and is called from continuous assignments. An event-driven
       simulator need not evaluate such an assignment again when only those registers change,
       so it can keep a stale span where the netlist follows at once.
     - Simulation and netlist can differ
     - The three values are arguments of the function. Every other function in rtl/ was checked
       for a read of a signal that is not an argument. The ones in checkers that do so are
       called from ``always_comb`` or ``always_ff`` blocks, which follow such reads.
     - ``unit/axi_port``, ``axi_bursts``, ``narrow_long_bursts``. Synthesis no longer warns of a
       read inside a function
   * - K3
     - The waiver of ``dfi_rddata_ecc`` says that the read-return decoder is not connected, but
       the check bits reach it. The inline waivers on the ports of the page policy, the scheduler
       and its issue pipeline name fields that are not read, but lint reports no unread bit of
       those ports without them.
     - Lint
     - These waivers are removed, and the scheduler's waiver is narrowed to the refresh controls
       it does not read. Each waiver left in rtl/lint_waivers.vlt was checked against a lint run
       without it, and each still waives a warning for the reason it gives.
     - ``make lint``
   * - K4
     - The SEC-DED section gave a SLVERR beat the data as read, while the ordering section left it
       unconstrained, and the tests accepted a word with a CE in a SLVERR beat both corrected and
       as read. A decoder that passes the raw word of a CE next to a UE, or data from the wrong
       write, would pass.
     - Spec ambiguity, fault unnoticed
     - One text in SEC-DED (Writes and reads): each word of a SLVERR beat carries what the decoder
       gives it (a UE word as read, a CE word corrected, a clean word as read), and which write's
       data the words hold follows the ordering rules as for any read. The reference model
       expects exactly that.
     - ``ecc_reporting`` and ``ecc_scrub_poisoned`` (a CE beside a UE in one beat),
       ``ref_model_selftest``
   * - K5
     - A stream read 512 bytes of one page per pseudo-channel, left for the other bank group of its
       pair and came back 1 KB later, the whole window of a port, so 4,410 of 8,757 activates
       reopened a row across pairs of bursts and 12% of the data phases idled on tCCD_L. The full
       bank hash also moved streams that advance together into one bank group at row crossings.
       Target 1 stood at 80.24%.
     - Target missed
     - The default map was checked against the measured figures, with the workloads unchanged
       (specification, Choice of the default map). The column now takes a[5:1], the bank group
       a[7:6] and the bank a[9:8], and only ba[1] is hashed at reset. The map in which
       consecutive blocks alternate between two bank groups gave 67.71%, because each page then
       gets two beats of a burst.
     - ``perf_stream`` (98.74%, 1.975 columns per pseudo-channel and cycle), ``perf_locality``,
       ``perf_random``, ``map_select_hash``, ``reg_reset``, ``reg_header``
   * - K6
     - The RMW read of a partial write forwards from an older full write whose data go to the DFI
       in the cycle after the lookup. The source slot was pinned a cycle too late, so it could be
       freed and taken by a new write while the forward still needed it.
     - Data corruption (ECC on)
     - The write queue raises the pin of a forwarding RMW read itself, one cycle after its lookup,
       as for a host read.
     - ``ecc_rmw_write_issue_same_cycle``, ``sbm_write_queue_chk.a_pin_held``
   * - K7
     - A due scrub that waited for an RMW buffer entry stopped the interval count, so every wait
       delayed each later scrub. Beside traffic with 40% partial writes at SCRUB_INTERVAL 50, a
       pseudo-channel read 114 to 123 blocks in 8,000 cycles where the interval asks for 160,
       and the specification promised no lower rate.
     - Pace lost, spec gap
     - The count runs on while scrubs wait, and up to 16 owed scrubs are taken back to back once
       entries free. The specification (Patrol scrub) gives the rate bounds over a window and what
       a pause, a disable and an interval change do to owed scrubs. A scrub that has waited 8
       cycles with port grants takes the next free RMW entry ahead of partial port writes.
     - ``ecc_scrub_walk`` (151 to 161 blocks on seeds 1 to 3, floor 136), ``unit/scrub``,
       ``sbm_scrub_chk``

Test plan
---------

Top-level tests run in the C++ harness with the DRAM model and the reference model on fixed seeds.
Every test checks data and response order, every DRAM rule and the refresh debt.

- ``init_only``: the default init on a quiet channel, then only refresh and power-down.
- ``reg_reset``: register reset values, with APB ready in the first cycle after reset.
- ``single_write_read``: single reads and writes on each port after the default init.
- ``streaming``: every port writes 256-byte bursts along its own stream and reads back bursts it
  wrote, some before their B.
- ``locality``: the locality mix of target 2 with every read checked.
- ``axi_bursts``: INCR, WRAP and FIXED bursts of every size and length, narrow beats and strobes.
- ``axi_errors``: DECERR above 1 GiB, SLVERR for size and WRAP length, exclusive access gives OKAY.
- ``backpressure``: random ready and valid gaps on every channel, full queues at each port.
- ``raw_forward``: reads after full and partial writes to one block, before and after B.
- ``raw_partial_order``: one port writes two blocks with partial strobes while the others read
  them, so every read shows a byte merge of a prefix of the writes.
- ``raw_full_behind_older_read``: a full write to a block whose older read still waits, then a
  younger read of the block, which must wait for the write.
- ``waw_cross_port``: writes to one block from several ports, with and without B ordering.
- ``same_id_read_monotonic``: same-ID reads of one block around forwarded and waiting reads.
- ``fwd_slot_reuse``: forwards from writes that issue in the same and next cycles under heavy write
  inserts.
- ``fwd_credit_long_rl``: reads forwarded back to back with RL 63.
- ``rr_partition_full``: one port's return partition filled, then a burst across both
  pseudo-channels.
- ``narrow_long_bursts``: narrow INCR bursts of more than 128 beats.
- ``raw_partial_low_queue``: a partial write, then a read of its block, with the write queue below
  the low watermark.
- ``write_saturated_sparse_reads``: writes at the high watermark with sparse reads, latency checked.
- ``batch_read_turn``: RAW and idle triggers right after a write batch, minimum read batch checked.
- ``switch_split_page``: a same-page read and write split across the queues at a direction switch.
- ``wq_full_read_hits``: a full write queue under a stream of read page hits.
- ``bypass_oldest_other_bank``: bypass counts saturating while the oldest entry sits in another bank.
- ``bypass_limit_1``, ``bypass_limit_4``, ``bypass_limit_8``, ``bypass_limit_15``: target 4 at
  each limit.
- ``adaptive_pre_other_hit``: a read conflict on a page held open only by write-queue hits,
  latency checked.
- ``pre_conflict_write_hits``: the same conflict, with the PRE required once tRAS and tRTP allow.
- ``run_end_new_hits``: runs that end while new same-page requests arrive.
- ``policy_modes``: closed mode sets every auto-precharge, open mode none, adaptive in between.
- ``policy_mode_switch``: POLICY.MODE and BYPASS_LIMIT rewritten under traffic. Columns chosen after a
  change follow the new mode.
- ``refresh_mid_run``: a refresh landing mid-run on a bank with continuous hits, which clears its
  hits.
- ``refresh_all_bank``: all-bank mode, both pseudo-channels refresh together, bus use measured.
- ``refresh_pullin``: idle periods pull refresh in up to the limit.
- ``refresh_ahead_stream``: streams under slow RREADY and sparse bursts, so that per-bank refresh
  chooses while banks are ahead of the ports and few banks are wanted. No REFPB may go to a bank
  ahead of a port while the round owes a bank that is certainly in group 1, on the default map and
  on a map whose pc select is above the page span.
- ``power_down_idle``: a quiet channel powers down, and a write and a read wake it.
- ``pd_pages_open``: power-down requested with pages open in open mode.
- ``pd_exit_traffic``: accesses and refresh that wake the channel from power-down.
- ``sr_drain``: self-refresh requested while partial writes and reads of their blocks are still in the
  ports, and while such reads wait in the read queue on writes held back by streaming reads.
- ``sr_under_traffic``: self-refresh requested under full traffic, entry within 3,000 cycles, exit
  and resume.
- ``sr_request_after_exit``: SR_REQ set again 0 to 199 cycles after SRX, mostly inside tXS, under a
  random mix.
- ``init_custom_table``: a programmed init table, auto start and register start.
- ``reg_access``: reset values, read-only and unmapped addresses, value rules with PSLVERR.
- ``reg_lock_after_init``: timing, map and init writes after init start give PSLVERR and keep values.
- ``timing_lock_window``: every timing register written in the access right after INIT_START (and
  after ``init_auto_start``), after INIT_DONE and around a self-refresh, each write refused with its
  value kept, then traffic checked against the programmed set.
- ``timing_set_random``: a legal timing set drawn per seed, with short and long latencies, tRTW on
  its floor, tCCD_L equal to tCCD_S or at 255, tight and loose activate spacing, and every other
  parameter at either end of its range. Mixed traffic runs with POLICY rewritten under it, a
  power-down and a self-refresh.
- ``timing_wl_long``, ``timing_wl_mid``, ``timing_wl_short``: three sets at each command delay
  class (the highest WL, the lowest WL, and the lowest WL with RL 2 and PHY delay 0), with tRTW on
  its floor and tWTR 0. Every WR's data and mask is checked against its AXI beat.
- ``counters``: every counter against events counted by the harness, clear and freeze.
- ``reset_mid_traffic``: reset in mid-traffic, then an APB access and AXI requests in the first cycle
  after reset.
- ``reset_first_access``: reset in mid-traffic, then AXI requests in the first cycle after reset with
  the second initialization started by ``init_auto_start``.
- ``reset_self_refresh``: reset in self-refresh and during self-refresh entry under traffic, then an APB
  access and AXI requests in the first cycle after reset.
- ``latency_worst``: one bank, conflicting rows and write batches, latency against the bound.
- ``random_mix``: random reads and writes on all ports, several seeds.
- ``qos_urgent_mix``: the random mix with AxQOS, ``port_urgent``, PORT_QOS and PORT_WEIGHT changing
  under traffic.
- ``perf_stream``, ``perf_locality``, ``perf_random``: targets 1 to 3.
- ``pipe_stream_dual_column``, ``pipe_refresh_act_per_bank``, ``pipe_refresh_act_all_bank``,
  ``pipe_act_column_next_cycle``, ``pipe_ap_close_new_hit``, ``pipe_raw_release``: the one-cycle
  correction of the two-stage issue loop (P1, P2 and the cases after the second table).
- ``random_mix_stress`` and the other ``_stress`` tests: the random and data tests again with resets
  in mid-traffic, error bursts, backpressure and register writes under traffic.
- ``ecc_*``: SEC-DED with ECC on. Errors in every word and bit met by host reads, RMW reads and
  scrubs, reporting and injection, partial writes on one block from several ports and insert lanes,
  the cases E1 to E5 and M1 to M12, the scrub walk and interval, power states and resets with RMW
  reads and scrubs in flight, random mixes, and the four target workloads. ``ecc_scrub_watch_selftest``
  shows that the scrub monitor reports a broken walk or a wrong write-back.
- ``rh_single_sided``, ``rh_double_sided``, ``rh_many_sided``, ``rh_many_sided_overflow``: row
  hammering of one row, of the two rows around a victim and of rows two apart, and of more
  aggressors than a table holds, inside and outside the sizing rule. Every RFM, the overflow flag,
  its counter and ``irq`` are predicted by the harness's own tracker, and the DRAM model holds every
  row to the disturbance bound.
- ``rh_hidden_aggressors``, ``rh_open_page_hits``: aggressors in the random mix on all four ports,
  and thousands of hits to an open aggressor page with few ACTs.
- ``rh_mitigations_ahead``: R29, with every read checked against the latency bound.
- ``rh_rrd_minimum_refresh``, ``rh_refresh_urgent``: R31, RFMs meeting due and urgent per-bank
  refreshes with tRRD_S and tRRD_L at their minimum.
- ``rh_all_bank``: mitigations owed around every REFAB in all-bank refresh mode.
- ``rh_held_page``, ``rh_bypass_limited``: a mitigation owed on a page held open by queued hits
  and pending beats, and on a bypass-limited bank.
- ``rh_power_down_owed``, ``rh_self_refresh_owed``: power-down and self-refresh requested with a
  mitigation owed.
- ``rh_window_end``, ``rh_reset_mid_hammer``: a window end in mid-hammer, and reset in mid-hammer
  with accesses in the first cycle after reset.
- ``rh_registers``, ``rh_disabled``: the lock and the refused values of the row-hammer registers,
  and hammering with RH_CTRL.EN clear, which sends no RFM.
- ``rh_random_mix``, ``rh_random_mix_stress``, ``rh_ecc_scrub_random_mix``: the random mixes, their
  disturbed variants and the ECC mix with RMW and scrub traffic, at a small T and window.
- ``dram_selftest``, ``dram_checker_in_loop``, ``ref_model_selftest``: the DRAM model flags every
  rule broken on purpose, also with the controller in the loop, and the reference model judges its
  own cases.

Cover points
~~~~~~~~~~~~

The harness counts the points below in every top-level run, seen only at the AXI ports, the APB and
the DFI. With ``+cover_file=PATH`` it writes one line ``cover <name> <count>`` per point, and
``+cover_list`` prints the names. The coverage target sums the files of all tests and fails when a
point was never hit. Where a point needs a queue state that the ports cannot show, it uses a bound
that the ports give. A write beat counts as waiting for the DFI from its W handshake to a WR of its
block, which can only overstate the write queue, and an RD is matched to the oldest outstanding read
of its block, which can only understate a bypass count.

================================  ============================================================================================
Point                             Event
================================  ============================================================================================
``read_fixed``                    An OKAY FIXED read burst is accepted.
``read_incr``                     An OKAY INCR read burst is accepted.
``read_wrap``                     An OKAY WRAP read burst is accepted.
``write_fixed``                   An OKAY FIXED write burst is accepted.
``write_incr``                    An OKAY INCR write burst is accepted.
``write_wrap``                    An OKAY WRAP write burst is accepted.
``size_0``                        An OKAY burst with AxSIZE 0 is accepted.
``size_1``                        An OKAY burst with AxSIZE 1 is accepted.
``size_2``                        An OKAY burst with AxSIZE 2 is accepted.
``size_3``                        An OKAY burst with AxSIZE 3 is accepted.
``size_4``                        An OKAY burst with AxSIZE 4 is accepted.
``size_5``                        An OKAY burst with AxSIZE 5 is accepted.
``wrap_2``                        An OKAY WRAP burst of 2 beats is accepted.
``wrap_4``                        An OKAY WRAP burst of 4 beats is accepted.
``wrap_8``                        An OKAY WRAP burst of 8 beats is accepted.
``wrap_16``                       An OKAY WRAP burst of 16 beats is accepted.
``burst_over_128``                A burst of more than 128 beats is accepted.
``write_partial_strobe``          A write beat sets some but not all strobes of its own byte lanes.
``write_no_strobe``               A write beat sets no strobe.
``exclusive_okay``                An exclusive access gets OKAY.
``qos_high_class``                A burst arrives with AxQOS at or above QOS_HIGH.
``port_urgent``                   A port raises AWVALID or ARVALID while its urgent bit is high.
``error_size``                    A burst with AxSIZE above 5 is accepted.
``error_wrap_length``             A WRAP burst of an illegal length is accepted.
``error_burst_type``              A burst with AxBURST 3 is accepted.
``error_decode``                  A burst above 1 GiB with an otherwise legal shape is accepted.
``resp_read_slverr``              An R beat carries SLVERR.
``resp_read_decerr``              An R beat carries DECERR.
``resp_write_slverr``             A B carries SLVERR.
``resp_write_decerr``             A B carries DECERR.
``r_backpressure``                RVALID is high while the master holds RREADY low.
``b_backpressure``                BVALID is high while the master holds BREADY low.
``aw_stall``                      AWVALID waits for AWREADY after INIT_DONE.
``w_stall``                       WVALID waits for WREADY after INIT_DONE.
``ar_stall``                      ARVALID waits for ARREADY after INIT_DONE.
``return_partition_full``         One port has 64 read beats of one pseudo-channel between AR and R.
``raw_after_b``                   A read of a block is accepted after the B of a write to it.
``raw_forward``                   A read returns with no RD to its block between its AR and its R, so it was forwarded.
``raw_forward_write_issued``      A forwarded read whose block had a WR on the DFI between its AR and R.
``forward_long_rl``               A read is forwarded while RL is 48 or more.
``raw_partial_order``             A read that found a partial write to its block still waiting for the DFI returns after that
                                  WR and an RD of the block behind it.
``raw_partial_low_queue``         As raw_partial_order, with fewer than WQ_LOW write beats of the pseudo-channel waiting at
                                  the AR.
``waw_cross_port``                A write beat is accepted while another port still waits for the B of a write to the same
                                  block.
``waw_ordered_by_b``              A write to a block is accepted (AW) after the B of another port's write to it.
``same_id_reads_one_block``       A read beat is accepted while an older beat of the same port and ID to the same block waits
                                  for R.
``page_hit_read``                 An RD is not the first column since its bank's ACT.
``page_hit_write``                A WR is not the first column since its bank's ACT.
``page_run_16``                   A bank takes 16 columns after one ACT.
``switch_page_hit``               A column in a new direction goes to a row that the other direction used, with no ACT in
                                  between.
``run_end_reopen``                A bank closed by auto-precharge is opened again to the same row with no refresh in between.
``write_stall_read_hits``         A read page hit issues while a port has held AWVALID or WVALID without ready for 16 cycles.
``pre_with_write_hits``           In adaptive mode a PRE closes a row that accepted write beats still target.
``pre_conflict_read``             After such a PRE the bank opens another row and its first column is an RD.
``bypass_saturated``              A read beat is passed by BYPASS_LIMIT RDs to other rows of its bank from beats accepted at
                                  least 8 cycles after it.
``bypass_oldest_other_bank``      As bypass_saturated, while the oldest unissued read of the pseudo-channel is in another
                                  bank.
``bypass_limit_1``                As bypass_saturated, with BYPASS_LIMIT 1.
``bypass_limit_4``                As bypass_saturated, with BYPASS_LIMIT 4.
``bypass_limit_8``                As bypass_saturated, with BYPASS_LIMIT 8.
``bypass_limit_15``               As bypass_saturated, with BYPASS_LIMIT 15.
``mode_closed``                   A column issues at least 16 cycles after POLICY.MODE was set to closed.
``mode_adaptive``                 A column issues at least 16 cycles after POLICY.MODE was set to adaptive.
``mode_open``                     A column issues at least 16 cycles after POLICY.MODE was set to open.
``mode_change_in_traffic``        POLICY.MODE changes while AXI bursts are outstanding.
``read_batch_short``              A write batch follows fewer than MIN_READ_BATCH RDs of the read batch.
``read_batch_min``                A write batch follows MIN_READ_BATCH to MIN_READ_BATCH + 3 RDs of the read batch.
``write_batch_max``               A run of exactly MAX_WRITE_BATCH WRs is followed by an RD.
``write_saturated_read``          An RD issues while at least WQ_HIGH write beats of its pseudo-channel wait for the DFI.
``refresh_per_bank``              A REFPB issues after the init table.
``refresh_all_bank``              A REFAB issues after the init table.
``refresh_mid_run``               A bank that took two or more columns after its ACT is refreshed and opened again to the same
                                  row.
``refresh_postponed``             The refresh debt of a pseudo-channel reaches 2.
``refresh_urgent``                The refresh debt reaches one below the urgent level, where the controller's own count
                                  can already be urgent.
``refresh_pulled_in``             The refresh debt goes below zero.
``power_down_entry``              PDE is placed.
``power_down_exit``               PDX is placed.
``pd_pages_open``                 PDE follows a PRE or PREA that closed an open bank, with no column in between.
``pd_exit_access``                PDX is placed with AXI work outstanding or a valid raised within 8 cycles.
``pd_exit_refresh``               PDX is placed with no AXI activity and the next row command is a refresh.
``sr_entry``                      SRE is placed.
``sr_exit``                       SRX is placed.
``sr_under_traffic``              SRE follows an SR_REQ write made with 8 or more beats outstanding.
``sr_drain_raw``                  Between SR_REQ and SRE an RD follows a partial WR to the same block.
``init_register_start``           ``dfi_init_start`` rises after a CTRL.INIT_START write.
``init_auto_start``               ``dfi_init_start`` rises with no CTRL.INIT_START write since reset.
``init_custom_table``             An INIT register is written before initialization starts.
``apb_error``                     An APB transfer ends with PSLVERR.
``apb_locked_write``              A write to a timing, map or init register after initialization started gets PSLVERR.
``counter_clear``                 CTRL is written with CNT_CLEAR set.
``counter_freeze``                CTRL is written with CNT_FREEZE set.
``reset_mid_traffic``             Reset is asserted after INIT_DONE with AXI bursts outstanding.
``reset_first_cycle_axi``         A master raises AWVALID, WVALID or ARVALID in the first cycle after reset.
``reset_first_cycle_apb``         An APB setup phase falls in the first cycle after reset.
``dfi_data_all_busy``             All eight data phases of both pseudo-channels carry data in one cycle.
``read_latency_long``             A read beat takes 1,000 cycles or more from AR to R.
``all_ports_read_write``          Every port has reads and writes outstanding at once.
``dual_column_consecutive``       Two cycles in a row each carry two columns of one pseudo-channel.
``act_column_next_cycle``         The first column after an ACT comes in the next cycle. Excluded from the coverage target,
                                  because the two-stage issue loop never gives it.
``ap_close_new_hit``              A column with auto-precharge is followed by an access to its page that needs a new ACT.
``refresh_with_waiting_read``     A refresh of a bank issues while a read of that bank has waited 8 cycles or more.
``act_after_refresh``             An ACT follows a refresh of its bank within one cycle of tRFC.
``bypass_consecutive_hits``       A column hit that bypasses a waiting request comes in the cycle after a hit to its bank.
``bypass_limit_hits_waiting``     A request reaches the bypass limit while a younger hit to its bank waits.
``raw_partial_release_at_once``   A read behind a partial write issues within the turnaround and two cycles of that write.
``rfm_issued``                    An RFM issues.
``rfm_closes_open_page``          An RFM goes to a bank whose open page was closed by a PRE, with no ACT in between.
``rfm_near_refresh``              An RFM and a REFPB of one bank come within 64 cycles of each other, in either order.
``rfm_before_power_entry``        PDE or SRE is placed within 256 cycles after an RFM.
``rfm_all_bank_mode``             An RFM issues while REFRESH.ALL_BANK is set.
``rh_overflow_reported``          A read of RH_STATUS returns an overflow bit set.
``rh_locked_write``               A write to RH_CTRL, RH_THRESHOLD, RH_WINDOW or tRFM after initialization started gets
                                  PSLVERR.
================================  ============================================================================================
