.. ===========================================================================
.. design_review.rst : review findings, their fixes and their tests
.. ===========================================================================

===========================
Henley-LLC design review
===========================

1 Method
========

The architecture plan was reviewed against the requirements before design
work began. Concrete cases were worked through the plan step by step
(operations that meet on one state, full queues, errors and resets in the
middle of an operation), and its budgets were recomputed. Only faults that
could be shown with a failing case were kept. A second review of the plan
added the cases of section 3, and the protocol models added those of
section 4. The findings of sections 5 and 6 come from reading the RTL, those of
section 7 from a review of the bandwidth regulation before its RTL was
written, and those of section 8 from a review of the issue window and the
second stash port before their RTL. Every fix is part of the specification. The tests named below
are entries of dv/tests.list and run under make test, except the full-size
entries of dv/regress.list (top_stash_target1 here), which run under make
regress.

2 First review
==============

The following table gives each finding, its fix and the test or run that
shows the fixed behaviour. A row whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR-01
     - A clean over a ring visits a set with four dirty ring lines once,
       writes back one and reports done with three still dirty.
     - data corruption
     - The walker records the matching dirty ways on its first visit and
       revisits the set until that mask is empty.
     - top_maint_ring_set
   * - DR-02
     - In an overwrite-oldest ring with discard-on-consume, the producer
       passes the consumer and a consume-read drops the new burst's line.
     - data corruption
     - A whole-line read in a window whose ring has the overwrite policy is
       a plain read.
     - host_ops
   * - DR-03
     - A burst waiting for space in a full backpressure ring and a commit of
       its window wait for each other.
     - hang
     - A burst counts against its window only from the ring decision to its
       record, and decodes under the table active when space is granted.
     - top_stash_bp_commit, ring_mgr_commit
   * - DR-04
     - A line written after a clean-invalidate passed its set survives a
       commit that makes its window non-cacheable, and its later write-back
       overwrites an uncached write.
     - data corruption
     - The commit runs a clean-invalidate of every window made non-cacheable,
       after the drain and before the swap.
     - top_maint_commit_unc
   * - DR-05
     - A write with WLAST on beat 2 of AWLEN 3 makes every later write on the
       port take the next write's beats.
     - data corruption, hang
     - A write ends at AWLEN or an early WLAST. Missing beats write nothing,
       extra beats are discarded up to WLAST, and the write answers SLVERR.
     - top_wlast, host_errors_1
   * - DR-06
     - A bypass read miss with parked reads replays, misses, and parks again
       on its own MSHR forever.
     - hang
     - A replay is never a secondary of its own MSHR. A replay that misses
       re-arms the MSHR, and reads parked behind a fill that does not install
       are answered from its data.
     - slice_replay_rearm, slice_byp_one_fill, both models
   * - DR-07
     - Repeated partial bypass writes to one line each take a write-back
       entry and leave one per round trip.
     - hang
     - At most one entry in flight and one waiting per line, with later
       writes merged into the waiting one.
     - slice_wbb_merge
   * - DR-08
     - A parked write issues between a corrected read and its correction
       write, which then restores the old data.
     - data corruption
     - Correction writes have top priority, and the correcting read keeps its
       set interlocked until the correction write issues.
     - slice_corr_race, slice_ecc_fixback, pipeline model
   * - DR-09
     - A line evicted twice has two full entries, and a lookup takes the
       older one.
     - data corruption
     - A newer entry marks the older superseded, and a read overlays the
       older entry's bytes before the newer one's.
     - slice_evict_twice, message model
   * - DR-10
     - An uncached write and a later uncached read of one address on one ID
       are served in the wrong order by memory.
     - requirement missed
     - A stream issues no read while an earlier write waits for B, and no
       write while an earlier read waits for data.
     - top_unc_order, top_unc_stream, mem_port_traffic
   * - DR-11
     - A single-bit error in the tag or state of a dirty ring line
       invalidates it, and a good burst is lost.
     - target 3 missed
     - Tag and state entries carry SECDED, are corrected in place, and the op
       replays.
     - slice_tagstate_dirty, slice_ecc_fixback
   * - DR-12
     - Reserving a write-back entry for every lookup that may miss fills all
       sixteen under the target-1 mix.
     - target 1 missed
     - A write-back entry is reserved only by ops that install.
     - slice_wbb_install_only
   * - DR-13
     - Back-to-back bursts at the full port rate backpressure after about
       8,000 cycles, because each burst adds a record line.
     - lesser
     - The sustained ceiling is stated as 64/65 of the port rate, and
       target 1 keeps 9.7% headroom.
     - top_stash_full_rate, top_stash_target1

3 Second review
===============

The following table gives the cases of the second review and what became of
each.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - SR-1
     - After a dirty line's full write-back leaves, a partial bypass write
       makes a newer entry that hides the older one from lookups. A read then
       takes memory's old bytes, because memory may serve it before the
       write-back.
     - data corruption
     - A superseded entry stays visible until its B response unless the
       newer entry covers the whole line, and a read overlays older entries
       first.
     - slice_superseded, message model
   * - SR-2
     - A partial write merges into a line poisoned by a failed fill, and its
       eviction writes the invalid bytes over good memory.
     - data corruption
     - A partial write that meets a poisoned line drops it and sends only its
       written bytes as a masked write-back. A poisoned line is never written
       back.
     - slice_poison_partial
   * - SR-3
     - A DMA copy in an uncached window waits for read data before sending W
       data of an earlier AW, and the stream waits for that write's B.
     - hang
     - A write piece takes its place in the uncached stream when all of its
       W data has arrived.
     - top_unc_dma_copy, host_uncached_1
   * - SR-4
     - A burst counted against a window waits for a full record ring, while
       a commit of that window holds the consumer's read that would free it.
     - hang
     - A record slot is reserved before a burst is granted ring space, and
       records go to REC_BASE, a translated address that no window decodes,
       so a commit never holds them.
     - top_stash_rec_full
   * - SR-5
     - A channel's first two bursts arrive swapped, and the first valid burst
       sets the expected sequence, so burst 0 is classified late and dropped.
     - data loss
     - The expected sequence is loaded from a start-sequence register when the
       channel is enabled or resynchronized.
     - top_stash_tracker, track_directed
   * - SR-6
     - Bypass reads of one line are served one memory latency at a time, and
       128 of them exceed the 4,000-cycle limit.
     - requirement missed
     - When a fill returns without installing, the parked reads that do not
       consume are answered from its data, up to the first parked write or
       consume-read.
     - slice_byp_one_fill

4 Model counterexamples
=======================

The following table gives the counterexamples of the slice models
(Henley-LLC slice miss handling models, section 6) and their tests.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - MC-1
     - A superseded write-back entry is hidden from lookups, and a read
       returns a byte older than the write that made the entry.
     - data corruption
     - As SR-1.
     - slice_superseded
   * - MC-2
     - A replay whose partition allows only the way its own MSHR locked
       can never issue, and the slice stops.
     - hang
     - A replay may take the way that its own MSHR locks.
     - slice_model_lock
   * - MC-3
     - A correction write overtaken by another op writes old data into a
       way that has since been reused.
     - data corruption
     - As DR-08.
     - slice_corr_race

5 Weaknesses found in the RTL
=============================

The following table gives the weaknesses found by reading the slice, the
memory port and the register block, and what became of each. Each row's test
failed before its fix, except WK-8, whose fault no simulation showed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - WK-1
     - Single-bit errors in many ways and sets at once fill the slice's
       two-entry correction queue, and a correction is dropped, so the
       flipped bit stays in the array.
     - data corruption
     - The queue holds eight entries, and every op but a correction takes
       an entry when it issues, so issue waits while none is free.
     - slice_fix_storm
   * - WK-2
     - A write hit meets an uncorrectable word while an older write-back of
       its line is in flight, and keeps only its own bytes.
     - data corruption
     - The line stays poisoned, and the write's bytes go to memory as a
       masked write with the in-flight write-back's bytes placed under them.
     - slice_wr_uncorr_flight
   * - WK-3
     - A fill whose partition has every way locked installs nothing.
     - lesser
     - The requester is answered from the fill data as for a fill that does
       not install (section 16.3 of the specification).
     - slice_fill_locked
   * - WK-4
     - One write-back leaves a slice every four cycles, which bounds the
       whole-cache clean and the stash's write-back load.
     - lesser
     - The sender keeps two lines in flight and sends one every two cycles.
     - slice_wb_rate
   * - WK-5
     - Under a storm of read errors, queued uncached write errors are lost
       and the error log's count is short.
     - requirement missed
     - The memory port holds BREADY while its error queue could fill, so
       the count and the overflow bit stay exact.
     - mem_port_err_storm
   * - WK-6
     - A RING_CONS write lands in the cycle that the overwrite policy moves
       the same consumer pointer, and the write is answered OKAY but lost.
     - lesser
     - The write is refused with PSLVERR and logged as ERR_CONS_REFUSED, so
       software retries it.
     - regs_unit
   * - WK-7
     - A walk visit that drops a line and loses another to an uncorrectable
       tag counts one drop, and a lookup takes the lines lost to tag errors
       off its own partition, so PART_OCC drifts.
     - lesser
     - The slice event carries a count of lost lines per partition, read
       from each lost entry's PART field, and the event unit subtracts it
       beside the other events.
     - top_maint_tag_drop
   * - WK-8
     - The fill and replay arbiters keep offering an MSHR whose set is in
       the pipeline or held by a queued correction, and their round-robin
       pointers move only on a take, so the other waiting MSHRs can wait
       without bound.
     - hang
     - The issue stage registers per MSHR whether its set is busy or held,
       such entries leave both request vectors, and requests and visits
       wait while a fill or replay is on offer.
     - make formal (MSHR progress tasks), assertions a_fill_offer_moves and
       a_replay_offer_moves
   * - WK-9
     - A partial write that merges into a hit sets dirty before its read is
       checked, and when the merge is cancelled for an uncorrectable word
       the line becomes poisoned and dirty, so a later uncorrectable tag
       error on that way logs a lost dirty line.
     - lesser
     - The poison correction clears the dirty bit.
     - slice_poison_tag_lost

6 Register races
================

The following table gives the races between register writes and stash
traffic, which were worked through cycle by cycle on the register block, the
ring manager and the stash. Each rule is stated in sections 10.7 and 10.8 of
the specification, and the top_race_random_* entries mix every race under
random traffic.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - RC-1
     - A commit changes the REMAP, base or limit of a ring's window while
       bursts of the ring sit in staging, wait for backpressure space and
       write lines. The specification did not say which table each burst
       is stored under.
     - specification gap
     - None in the RTL, which splits the ring's bursts at one burst. Stated
       which bursts keep the old translation, that waiting bursts count
       against no window, and that the swap waits for the records of the
       bursts granted before it.
     - top_race_commit_remap, ring_mgr_commit
   * - RC-2
     - A channel is disabled while its bursts are in the receiver and the
       tracker. They are classified afterwards and move E, which the
       specification said was held while the channel is disabled.
     - specification error
     - None in the RTL. The tracker's load replaces every earlier update and
       is seen by every later classification. Stated which bursts a
       disable, an enable or a resync applies to.
     - top_race_channel, track_directed, track_random_1
   * - RC-3
     - A ring is disabled with a burst in flight and RING_SIZE is rewritten.
       The burst's retirement advances RING_PROD modulo the new size, to an
       offset outside the ring. REC_SIZE and REC_PROD behave alike.
     - lesser
     - The ring manager keeps each ring's size, and the record ring's, from
       its enabled period and advances the visible pointers with it.
     - top_race_ring_enable, top_race_record_enable, ring_mgr_size_hold
   * - RC-4
     - A RING_CONS write meets an overwrite move of the same pointer in its
       setup or access cycle (WK-6). The specification did not say what
       software sees, nor when a write of a value in order may be refused.
     - specification gap
     - None in the RTL. Stated that one of the two updates is kept whole,
       and that a write in order is refused only after an overwrite move
       since software read the pointers.
     - top_race_cons_overwrite, top_race_cons_move, regs_unit
   * - RC-5
     - The ERR_CONS_REFUSED entry reached the log four cycles after
       PSLVERR, so a read of ERRLOG_INFO in the second back-to-back
       transfer missed it, and the specification gave no bound.
     - lesser
     - The refusal goes to the log without its extra register stage. The
       entry is in the log three cycles after PSLVERR, and an assertion of
       the register block checks it.
     - top_race_errlog, regs_unit
   * - RC-6
     - A lower-numbered window covers a MiB in the middle of a ring. The
       ring check decodes only the first and last MiB, so ring lines there
       take the translation of the window of the first MiB.
     - lesser
     - None. Decoding every MiB of a ring of up to 255 MiB at each decision
       would be a search. The rule is stated, and software must keep a
       ring inside one window.
     - top_race_window_mid
   * - RC-7
     - A RING_CONS write follows the RING_CTRL write that enables its ring.
       Its setup phase sees the consumer pointer at 0 but RING_PROD still at
       its old value, so a value up to the old producer is accepted and the
       ring's fill goes negative. The watermark cause can also be set by
       the old producer. REC_CTRL and REC_CONS behave alike.
     - data corruption
     - The ring manager shows a producer pointer of 0 in the cycle of the
       enable edge, so the register checks and the watermarks see both
       pointers at 0 from the cycle after the enable write.
     - top_race_ring_enable, ring_mgr_enable

7 Memory bandwidth regulation
=============================

The regulator of section 17 of the specification, with the isochronous
class in every arbiter, was reviewed before its RTL against the requirements
and the plan alone. The first plan charged reads and writes to one bucket per
partition and held the fills of a hard-limited partition in their MSHRs
without further limit. The following table gives each finding,
its fix and its test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - BW-01
     - A ring partition in hard mode at RATE 0.25 line per cycle has its
       stash lines written back at 0.44 line per cycle. Write charges are
       never held, so they drive the single bucket down without limit, the
       consumer's read misses are never sent, and a backpressure ring then
       stops the stash port. A clean of a dirty 1 MiB partition would hold
       its reads for about 80,000 cycles.
     - hang
     - Separate read and write buckets per partition, and only reads are
       held. Counts saturate at a floor of minus (BURST + BW_OVERSHOOT),
       and the progress bound counts the held fills ahead.
     - top_bw_ring_writeback, top_bw_maint, formal/bw
   * - BW-02
     - A host reads one column at a 512-byte stride in a partition
       hard-limited to 1%, so every miss goes to one slice. Its held fills
       take all 32 MSHRs, the slice's host queue stops for every partition,
       and the stash drain stalls until the port backpressures.
     - requirement missed
     - HOLD_CAP held MSHRs per partition and slice, and a registered at-cap
       bit to the host ports, which hold that partition's further line
       requests to the slice. The isolation check includes misses aimed at
       one slice.
     - slice_at_cap, host_bw_hold, top_bw_isolation_slice (fails, see the
       README's known issues)
   * - BW-03
     - The producer of an overwrite-oldest ring writes line X while the
       consumer's read miss of X is held. The stash write parks behind the
       held MSHR, its burst's record cannot retire, staging fills and the
       stash port stalls.
     - requirement missed
     - An MSHR with a stash request, or a request of another partition,
       parked on it is exempt from the hold, sent at once and charged.
     - slice_rd_exempt, top_bw_overwrite_held
   * - BW-04
     - A commit of a hard-limited partition's window drains 64 held fills at
       1% for about 6,400 cycles. Every host port stops at that window's AR,
       so unregulated reads behind it wait past 4,000 cycles, and a ring
       window's bursts wait until staging fills.
     - target missed
     - No read is held while a commit is pending, and the hard partition's
       reads are ranked in the lowest group instead.
     - top_bw_commit_held
   * - BW-05
     - Uncached writes charged per W beat cost 2 lines for a full 64-byte
       piece on the 256-bit host side and 16 lines for a piece of 4-byte
       beats, against 1 line for the same piece as a read.
     - lesser
     - An uncached piece is charged 1 line at its handshake. W beats are
       charged only for write-backs, whose beats are whole lines.
     - top_bw_unc_narrow
   * - BW-06
     - At RATE 1 a 20,000-cycle window expects 4.88 lines but can hold only
       4, so the rate check fails on rounding for any RATE of 10 or less.
     - lesser
     - The window is at least 20,000 cycles and 50 refills long, and the
       lower bound allows two lines.
     - top_bw_rate_min (204,800 cycles at RATE 1)

8 Issue window and second stash port
====================================

The issue window of the slice (specification section 16.3) and the second
stash port (sections 2.3 and 10) were reviewed before their RTL against the
requirements, the plan and the released specification. The first plan kept
a write-data FIFO beside each class queue, computed eligibility from
registered state alone, let every stash write reserve an MSHR, moved a
ring's port with bursts still in flight and granted ring decisions every
second cycle whatever their port. The following table gives each finding,
its fix and its test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - IW-1
     - A partial write W1 to a busy set waits in the window, a later write W2
       to another set issues first and takes W1's data from the head of the
       data FIFO, so two ring lines swap contents under good records.
     - data corruption
     - Write data and byte mask travel with their entry, in a store of four
       lines per class whose slot the entry names and frees at issue.
     - slice_window_data
   * - IW-2
     - Eligibility taken from registered state misses the op issued in the
       previous cycle. A stash full-line write miss to set X issues in cycle
       t and a host full-line write to another line of set X in t+1, both
       choose one way, and the dirty ring line is lost.
     - data corruption
     - Eligibility is also checked against the op in the issue register, so
       two ops of one set never issue in consecutive cycles.
     - slice_window_consec
   * - IW-3
     - A regulated partition aimed at one slice holds up to HOLD_CAP MSHRs
       and more in transit, other partitions' misses hold more, and fewer
       than eight general MSHRs stay free. Every stash write reserves an
       MSHR, so no stash entry is eligible and the stash port stops.
     - target missed
     - A full-line write reserves no MSHR. It hits, installs in its own op
       or parks on a live MSHR with a pending entry.
     - slice_window_nomshr, top_bw_mshr_stash
   * - SP-1
     - Ring 2 of port 0 has a burst granted and not retired. Software
       disables the ring, sets PORT to 1 and enables it. Port 1's first burst
       retires first and is taken as the skipped retirement, and port 0's
       burst then moves RING_PROD over lines that port 1 never wrote.
     - data corruption
     - A RING_CTRL write that changes PORT is refused with PSLVERR while the
       ring has granted bursts in flight, and RING_CTRL.INFLIGHT shows it.
     - regs_ring_port, top_stash2_sp1
   * - SP-2
     - The decision stage grants every second cycle. With 64-byte bursts
       every two cycles on both ports, each port gets one decision every four
       cycles and both TREADYs fall, so one port's load slows the other.
     - target missed
     - The shared stage takes the other port's decision in the cycle of a
       grant, so different ports' decisions go back to back. One port stays
       at one decision every two cycles.
     - ring_mgr_two_port_rate, ring_mgr_two_port_held, top_stash2_sp2 (fails on TREADY, see the README's known issues)

9 Stash share of a loaded slice
===============================

The stash share of the slice issue stage (specification section 16.3) and
the count of returned fills in the MSHR cap (section 17.4) were reviewed
before their RTL against the requirements, the plan and the released
specification. The first plan let a stash op that had waited pass fills and
replays without limit, and counted only held MSHRs against the cap. The
following table gives each finding, its fix and its test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - SS-1
     - Both stash ports run into rings that spill to memory, the write-back
       buffer is full and every stash entry has waited. Each entry freed by a
       B response goes to a waiting stash write ahead of the waiting host
       fill, so host fills never issue, their MSHRs stay taken and a commit's
       clean visits never get an entry.
     - hang
     - The precedence alternates. After a waited stash op passes a fill or
       replay on offer, a fill or replay is owed and issues before the next
       waited stash op. A fill, replay or visit that cannot reserve a
       write-back entry raises a claim, and the next entry freed goes to it.
     - slice_stash_share, slice_stash_fill_bound, slice_wbb_claim,
       top_stash2_share
   * - SS-2
     - At an overloaded slice partition A's returned fills wait at issue. The
       MSHR cap counts only held MSHRs, so A's waiting fills take all 32
       MSHRs, and B's reads at that slice, then at every slice behind them,
       wait.
     - target missed
     - The cap also counts a partition's MSHRs that hold a returned fill not
       yet issued, and the sum of specification section 17.4 is restated
       with them.
     - slice_at_cap_filled, top_bw_isolation_slice, top_bw_share_cap (fails
       on B's throughput with A unregulated, see the README's known issues)

The tests and proofs of the rule found three more cases, which the
following table gives with what became of each.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - SS-3
     - Under the target-3 fault mix on both stash ports the write-back
       buffer is full. Every entry that a B response frees can go to a host
       write or to a waited stash write, and the waited stash write always
       wins, so a host write waits 4,902 cycles at slice 1 and a host
       transaction takes 11,948 cycles against the 4,000 of target 3.
     - target missed
     - A host write that has waited AGE_LIMIT cycles and cannot reserve a
       write-back entry raises a host claim, and stash writes do not take
       an entry while it is set.
     - top_stash2_faults (worst 1,349 cycles), mutant M622
   * - SS-4
     - The debt named only the passed MSHR, so a waited stash op that had
       passed one fill waited behind every other fill on offer. The
       one-slice isolation case then backpressured the stash port in 909
       cycles.
     - target missed
     - Any fill or replay that issues pays the debt, as the plan states.
     - top_bw_isolation_slice
   * - SS-5
     - With any fill or replay paying the debt, a waited stash op can pass
       a fill and take its set, another MSHR's fill pays the debt while the
       set is held, and the next waited stash op takes the same set again
       when it frees. A stash source free to choose any set can hold one
       fill back without end. In slice_offer_wait a fill waited 21 cycles
       behind stash ops of its set.
     - lesser
     - None in the rule. The stash traffic bounds the wait, because each
       ring's and record ring's lines reach the sets of a slice in order
       (specification section 16.3). A rule that kept waited stash ops out
       of the sets of waiting fills cost the one-slice isolation case 1,686
       cycles of stash input and was not kept.
     - slice_offer_wait (reports the wait), ``make formal`` (mshr quiet
       task: 16 cycles with one stash op per line in 12 cycles, and a wait
       of 17 without that limit); no bound with corrections

10 Trigger capture
==================

The capture policy (specification section 10.10) was reviewed before its
RTL against the requirements, the plan and the released specification. The
plan let a trigger reserve a segment that was still closing, let a late
retirement lock a segment after an enable, and consumed whole-line reads of
a capture ring as for a ring that waits. The following table gives each
finding, its fix and its test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - TC-1
     - With two segments, trigger T1's end burst is granted into segment 0
       and segment 1 becomes active. T2 is written before the end burst
       retires, so segment 0 is not yet locked, and T2 reserves it. Segment
       0 locks, becomes active again at T2's end burst, and the stash
       overwrites a locked capture.
     - data corruption
     - A trigger stays open until its segment locks, so T2 is refused,
       counted in CAP_MISSED and reported by CAP_MISS, and a ring has at
       most one closing segment.
     - top_cap_closing_p0, top_cap_closing_p1, ring_mgr_cap_lock,
       regs_capture
   * - TC-2
     - An end burst is granted into segment 0, software disables and
       enables the ring before it retires, the enable makes segment 0
       active, and the late retirement then locks segment 0 while it is
       active.
     - data corruption
     - Enable clears the closing segment, and a retirement that passes
       after an enable without moving the producer pointer never locks a
       segment or raises CAP_LOCK.
     - top_cap_reenable_p0, top_cap_reenable_p1, ring_mgr_cap_enable
   * - TC-3
     - A host reads a capture ring's active segment through a discard
       window. The producer wraps and writes line L, the read reaches the
       slice after that write, returns the new burst's line and drops it,
       and no counter shows the loss.
     - data loss
     - Whole-line reads of a capture ring are never consumed, as for an
       overwrite ring.
     - top_capture_discard, top_capture_discard_p1, regs_capture
