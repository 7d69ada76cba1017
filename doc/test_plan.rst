.. ===========================================================================
.. test_plan.rst : tests, corner cases and coverage of the block
.. ===========================================================================

=========================
Henley-LLC test plan
=========================

1 Method
========

Every test is self-checking and runs on a fixed seed under ``make test``,
which reads dv/tests.list and runs the entries in parallel. Expected values
come from references written from the specification. The top level is
checked against the C reference model over DPI (dv/model), and each unit
testbench keeps a byte-image reference of its own. Each testbench has a
cycle watchdog, and the design's concurrent assertions stay on. Most entries
start the design's registers from random values. Entries without that option
start from unknown values, so that a control path that reads state not set by
reset shows up as an assertion failure. The top-level testbench also fails a
test when a valid, a ready, PREADY or o_irq is still unknown on the second
clock edge after reset is released. A top-level run ends at its first error
or failed assertion (``@errors=1`` in its entry), so a hang that floods
assertions fails at once instead of at its time limit, and the top-level
testbench then prints "TEST FAILED" with the test's name and the cycle. Unit
runs end at their tenth (``ERROR_LIMIT`` of the Makefile).

Most top-level entries run the test build (8 x 64). The top_layout_* entries
run the same testbench on the layout build (2 x 64) through
dv/tb/hly_tb_layout.f, and the eleven entries of dv/tb/hly_tb_full.f run at
full size. All of them but top_stash2_target, top_stash2_iso_ring_full and
top_stash2_iso_rec_full, and the mutant rows whose
tests take longest, are listed in dv/regress.list and run by ``make regress``
instead of ``make test`` and ``make mutants``, outside CI.

A test passes when the simulator exits 0 and the log holds "TEST PASSED". An
entry that fails and is named in dv/known_issues.list is reported without
failing the run. top_bw_share_cap, top_stash2_sp2, top_stash2_iso_ring and
top_stash2_iso_rec are named there.

2 Tests of this release
=======================

The following table groups the 336 entries of dv/tests.list by what they
check. The top_target4, top_partition_masks and top_maint_* entries also
compare memory with the model for every written line after a whole-cache
clean, and check every memory write's bytes against the values the model
says were written to them. Every top_bw_* entry ends with the block idle and
compares MEM_RD_LINES and MEM_WR_LINES of every partition and port with the
lines counted at the memory ports since reset. Each also keeps a reference
read bucket for every partition and port, built from the fills it sees and
from the BW_CTRL writes seen on APB, which it takes in the cycle in which the
register changes. It fails when a port charges a hard partition more than
BW_OVERSHOOT (24) lines while that bucket, with every earlier line taken
off, stays at or below zero. The check is lifted while a commit is pending,
and for the ring partition of top_bw_overwrite_held, whose held fills take
parked stash writes. Among them, top_bw_soft,
top_bw_change and top_bw_overwrite_held run longest, about three to four
minutes each on a loaded machine, and the others under about two minutes.

====================================  ======================================================================
entries                               what is checked
====================================  ======================================================================
common_*                              FIFOs, credits, the arbiter (with its age bound, its isochronous and
                                      lowest groups) and the RAM wrappers against plain models, including
                                      the register-file shapes of the memory port's slot lines and the
                                      stash line queue, the register-file FIFO full, empty and at one
                                      entry per cycle, and each FIFO kind through 200 one-cycle resets
                                      that meet a held head, driven at the clock edge as at the top level
regs_unit, regs_events                register map, access rules and event counters of the register unit,
                                      and a reset of one edge in mid-run (in regs_unit with a commit
                                      waiting and a missed trigger counted, in regs_events with traffic)
regs_record_rings, regs_channels,     both record-ring register sets with their write rules, REC_CONS
regs_ring_port                        checked against each port's REC_PROD, REC_WMARK and REC_WMARK1, the
                                      sixteen channel sets and the class counters at 0xA00 and 0xE00,
                                      RING_CTRL.PORT written only while the ring is disabled, INFLIGHT
                                      read back with writes to it ignored, a PORT change refused when
                                      INFLIGHT is set in the write's first access cycle (enabled or
                                      disabled) and taken once it is clear, and error source 7 in the log
top_regs, top_regs_channels           every register through APB against the specification's tables,
                                      PSLVERR on unmapped, read-only and refused writes
top_regs_header                       the map of sw/hly_regs.h, built in C from its offsets and field
                                      masks: its constants against the specification, reset values,
                                      read-only and read-write fields, counters after a snapshot,
                                      refused consumer writes in the error log, and PSLVERR on every
                                      other word address below 0x1000 and on every 64th above
top_commit_*, top_recommit_misses     a commit held by a transaction in flight, a window recommitted with
                                      misses in flight, the clean-invalidate of a window made non-cacheable
top_random_*                          random traffic on all four host ports against the model, in normal,
                                      bypass and non-cacheable windows, with remap, aliasing windows,
                                      DECERR, memory errors, late W data and backpressure, reaching every
                                      slice
top_target2                           first R beat of an idle read hit, at most 16 cycles
top_layout_target2,                   top_target2, top_random_1 and top_stash_basic on the layout build
top_layout_random_1,                  (2 x 64)
top_layout_stash_basic
top_iso_latency                       64 single-line read misses of host 3 through a window with ISO set,
                                      paced one every 20 cycles while hosts 0 to 2 keep 64 read misses
                                      each open on memory port 0, against the same run with ISO clear
                                      after a reset. The ISO run's mean and worst latency from the AR
                                      handshake to the last R beat must both be lower. Both runs must see
                                      R beats on memory port 0 in at least 95% of the probe cycles, and
                                      every response is checked against the model
top_wlast*, top_unc_*                 early and late WLAST, uncached stream order, uncached copy with W data
                                      held for the read
top_unc_wrap_wlast                    uncached WRAP writes inside one line ended by an early WLAST, at every
                                      size, length, start beat and WLAST beat, with partial strobes, on the
                                      four host ports in turn and at once, and WRAP bursts longer than a line
                                      and INCR bursts beside them. Every write answers SLVERR and logs one
                                      ERR_WLAST entry with its host and AWADDR, and memory holds the strobed
                                      bytes of the beats up to WLAST and its earlier bytes everywhere else,
                                      byte by byte against the model and the test's own image
top_reset_traffic, top_first_cycle*   reset in the middle of traffic, accesses in the first cycle after reset
top_reset_windows,                    a reset of one clock edge, after every window was set and committed
top_reset_cap_missed                  and its shadow copy changed again, or after refused triggers of rings
                                      0 and 5 with no window committed. The accesses of the first cycle
                                      after it must answer as specified (ID over APB, DECERR on every host
                                      once the walk is over), both copies of the window table must read 0
                                      with no commit pending, every CAP_MISSED must read 0 with CAP_MISS
                                      clear, and a later commit or refused trigger must act from reset
top_reset_mid_traffic                 a reset of one edge with host reads and writes open on all four
                                      ports, stash bursts waiting on port 0 and a commit pending behind a
                                      read that memory holds, then the first-cycle accesses, the lines
                                      written before the reset read back as memory holds them, and host
                                      and stash traffic against the model
top_reset_sweep,                      eight resets, one of each length from 1 to 8 edges in a drawn order,
top_reset_sweep_2                     at drawn points of host traffic on all four ports in cached, bypass
                                      and uncached windows, with bursts waiting on both stash ports, a
                                      commit pending behind a read that memory holds, settings changed in
                                      unused partitions, rings and channels, a logged DECERR, and refused
                                      triggers of a disabled ring and of capture ring 1, whose trigger is
                                      armed, in its post phase or closed at the reset. After each reset
                                      every readable register must read its reset value (the counters
                                      after a snapshot), o_irq must stay low, the first error must be
                                      logged with a count of 1, and host traffic, the records and ring data
                                      of port 0 and a capture of port 1 with a refused trigger must match
                                      the model
top_first_cycle_r1,                   top_first_cycle, top_reset_traffic, top_bw_reset and
top_reset_traffic_r1,                 top_cap_reset_p0 with a reset of one edge (+RESET_CYCLES=1 sets the
top_bw_reset_r1,                      number of rising edges with i_rst_n low)
top_cap_reset_p0_r1
top_target4, top_target4_shared       target 4 at full size, with the working set's hit rate taken from the
                                      partition counters alone and beside a 16 MiB stream with the
                                      non-temporal hint on and off, within 2 points of the solo rate. The
                                      masks are disjoint (12 and 4 ways) in top_target4 and both take all
                                      16 ways in top_target4_shared, where only the hint keeps the working
                                      set
top_target4_shared_small              top_target4_shared at test size, with a 128 KiB working set and a
                                      2 MiB stream
top_partition_masks                   random traffic through partitions with disjoint and empty masks,
                                      with occupancy only in the mask's ways and none for an empty mask
top_maint_*                           every maintenance operation and scope under traffic and on known
                                      lines, a full set cleaned (DR-01), a window made non-cacheable
                                      while dirty (DR-04), the whole-cache clean time at full size, a
                                      reset during a walk, PART_OCC after tags lost beside a walk drop
                                      and beside a lookup from another partition (WK-7)
host_*                                the host port alone: bursts of every type and size, ID order, full
                                      reorder buffer, errors, line ops, uncached pieces, commit hold of an
                                      address in the input register, reset, and the read hold and at-cap
                                      hold of the regulator (host_bw_hold)
xbar_smoke                            crossbar hash, per-path order, both classes, two-cycle latency
mem_*                                 memory port: full ID pools, coalescing, read and write errors,
                                      uncached order, isochronous reads taken ahead of waiting normal
                                      reads (mem_port_iso), regulation vectors against a bucket model,
                                      charges against the AXI traffic and over-budget reads ranked last
                                      (mem_port_bw), the bucket wrapper at two widths (mem_bw_bucket),
                                      and no idle W cycle inside a burst while WREADY is high (every
                                      test, with a full-rate run in mem_port_wrate). Every mem_port
                                      entry also checks AR and AW order against the class rule
                                      (section 2.1)
mem_port_wr_iso                       write-backs and write pieces of both classes held behind AW while
                                      W runs, then released at full and partial rate, with the pieces
                                      offered before or after the lines settle and blocks of an
                                      isochronous and a normal line
mem_port_wr_low                       the same beside two partitions over their write budgets, with
                                      isochronous lines among them, blocks of a low and a normal line,
                                      and the soft partition's wr_low bit switched while requests wait
mem_port_wr_age                       an over-budget write-back or piece held past an AGE_LIMIT of 40
                                      behind six normal lines, then released beside fresh normal
                                      requests, which it must precede
mem_port_wr_slot_order                the coalescing arbiter: one class per slice at the heads of the
                                      input queues while every slot is taken, entering the slots in
                                      group order once AW is released
mem_port_rd_order                     line reads and read pieces of every class under rd_low behind a
                                      stalled AR, and an over-budget read aged past AGE_LIMIT
mem_port_order_1, _2, _3              random fills, write-backs and pieces of every class, two
                                      partitions over budget, two with budgets and the commit flag
                                      changing, held and released on three seeds
slice_*                               the slice alone: random ops, collisions, full MSHR, pending and
                                      write-back pools, ECC in data, tag and state, the review cases, the
                                      isochronous class of sends and write-backs (slice_iso_*), the issue
                                      stage's offer rule (slice_offer_wait), and the read holds, exemptions,
                                      lowest group and at-cap bits of the regulator (slice_rd_*,
                                      slice_bw_low, slice_at_cap)
slice_arrays                          SECDED codecs and the slice arrays against plain models
slice_window_pass                     a younger request of either class answered before an older request of
                                      its class and of another set, which is held by the set interlock
                                      behind a hit of its set, by a queued correction, by every write-back
                                      entry in flight with its B held, or by every MSHR of its class waiting
                                      for a held fill (the younger request is then a full-line write)
slice_window_same_set, _s2            host reads, partial and full writes and stash full-line writes over two
                                      or three sets, with random arrival and fills held in bursts, every read
                                      against the byte image. Then an older request held for an MSHR or a
                                      write-back entry, behind which a younger request of the same set that
                                      needs neither must not be answered
slice_window_data                     a partial write held in a busy set while partial and full writes of
                                      another set pass it, with stash full-line writes of both sets among
                                      them, every line read back against the image
slice_window_consec                   a stash and a host full-line write miss of two lines of one set,
                                      offered together, a cycle apart or behind a read of the set, in empty
                                      and full sets, one-way and split partitions and over dirty victims.
                                      Both lines read back, and after evictions and a whole-cache clean
                                      memory equals the image for every line
slice_window_nomshr                   full-line writes of both classes that hit, install or park while every
                                      MSHR waits for a held fill, with the host pool or the stash pool full.
                                      Every hit and install is answered before the fills return, and every
                                      line reads back afterwards
slice_stash_share                     twelve read misses of their own sets whose fills memory returns one a
                                      cycle, with a stash write and three stash read hits arriving behind
                                      the third to fifth fill, in six rounds. The stash write must be
                                      answered before a fill that reached the fill input two cycles or more
                                      before the write had waited STASH_WAIT cycles. Each later pair of
                                      read hits must have a fill answered between them while such a fill
                                      is still waiting (section 2.4). The write's answer time is not
                                      given, so it is checked only against fills with a wide margin
slice_stash_fill_bound                24 read misses, twelve of them in the three sets of a stash pool and
                                      eight with a second read parked, whose fills are let go one at a
                                      time, or two of different sets, under stash writes at full rate to
                                      those sets. Each group is answered before the next. Every
                                      fill must be answered within 26 cycles of the fill input, and every
                                      parked read within 26 cycles of its primary's answer (section 2.4).
                                      The stash input must be refused in at least half of the cycles, as
                                      three sets admit three stash ops in eight cycles
slice_wbb_claim                       six fills over dirty lines of a one-way partition, waiting with six
                                      aged stash writes while every write-back entry is in flight with its
                                      B held. B responses are let go one at a time, and each must be
                                      followed by a fill answer within 26 cycles and by no stash answer.
                                      Once the B responses resume, every stash write must be answered
                                      within 200 cycles, and none before a fill. A clean walk of three
                                      dirty lines then stalls the same way, and each B response must be
                                      followed by one of its write-backs with no stash write answered.
                                      Replays are not built as claimants
slice_at_cap_filled                   returned fills of partition 3 waiting for a write-back entry with no
                                      read hold: the at-cap bit must be clear at three and set at four.
                                      With two MSHRs held by a read hold it must be clear at one waiting
                                      fill and set at two. Every miss is sent before the first fill
                                      returns, because a request waits while a fill is on offer, and
                                      memory returns the fills line by line. Partition 4, with three
                                      waiting fills, must never reach its cap, and every bit must be clear
                                      once the fills issue
track_random_*, track_directed        the sequence tracker alone against a model of section 10.2:
                                      interleaved streams with reorder, duplicates, gaps, wrap,
                                      enable, disable and resync, a lost burst arriving late, the
                                      first two bursts swapped, full rate and backpressure
top_stash_basic, top_stash_faults     bursts on several channels into two rings, every fault kind, class
                                      and drop reason, records and ring data read back against the model,
                                      ERR_STASH_PROTO and ERR_STASH_NOWIN in the error log
top_stash_rec_wmark                   INT_CAUSE.REC_WMARK and o_irq as the record-ring fill level climbs
                                      to the watermark, W1C while the level holds and after consumer
                                      writes drop it, watermark writes above and below the level, the
                                      enable bit, and a disabled record ring at watermark 0
top_stash_policy_*                    backpressure, overwrite and drop-newest with the producer ahead of
                                      the consumer and behind it, loss counts, accepted and refused
                                      consumer pointer writes
top_stash_faults_short,               shorter runs of the same tests for the coverage run. The fault run
top_stash_policy_bp_short,            leaves out the drop-newest ring filled to 1 MiB, and the policy
top_stash_policy_drop_short           runs send one fast round, then a ring plus 2,048 lines to a slow
                                      consumer that first visits after 25,000 cycles under backpressure
top_rob_full                          single-beat reads with RREADY held low on hosts 0 and 3, where each
                                      port must take 64 reads before it stops ARREADY
top_stash_wrap_cons_*, _rec_full,     a burst that wraps the ring end with the consumer in the same line,
_bp_commit, _consume_race,            a full record ring beside a commit (SR-4), a burst waiting for
_full_rate, _long_burst, _tracker,    backpressure space while its window is committed (DR-03), consume
_clean_race, _consume_slverr          reads racing the producer, back-to-back bursts at the port rate
                                      (DR-13), received-length saturation, the tracker's corner cases
                                      through the port (SR-5), a range clean racing a stash into the same
                                      ring, and an SLVERR on the write-back of a line being consumed
top_stash_target1, top_stash_target3  target 1 at full size (TREADY never low for 200,000 cycles beside
                                      host reads at 40%, every record against the model) and target 3
                                      (the fault mix with SRAM bit errors, every record against the
                                      model, host latency)
top_stash2_target,                    both stash ports at 25.6 GB/s with 4 KiB bursts for 20,000 cycles
top_stash2_target_full                (200,000 in the regress entry), each into its own 1 MiB overwrite ring
                                      in a partition of four ways, beside random 64-byte host reads at 40%
                                      of each host port in a partition of their own, at full size. Port 1
                                      owns the lower-numbered ring and both rings map channel 0, so a ring
                                      decision that ignored RING_CTRL.PORT would store into the other
                                      port's ring. TREADY must never be low with a beat waiting on either
                                      port, and every record of both ports, every burst stored and the
                                      newest 256 lines of each ring are compared with the model
top_stash2_iso_ring,                  port 1 at 25.6 GB/s into a 1 MiB overwrite ring while port 0 is held
top_stash2_iso_rec,                   by its full 1 MiB backpressure ring with no consumer, by its full
top_stash2_iso_commit,                record ring of 16,384 records, or by a commit that changes its ring
top_stash2_iso_ring_full,             (the _full entries repeat the first two at full size, where port 1's
top_stash2_iso_rec_full               ring stays in the cache; on the test build it spills to memory)
                                      window's NT bit and that a memory read held in the same window keeps
                                      pending. Port 0 is held for 52,000 cycles. Over the last 50,000 of
                                      them it must retire nothing and keep a beat waiting in at least half
                                      of the cycles, and port 1's TREADY must never be low with a beat
                                      waiting. Then the consumer moves or memory lets the read go, port 0
                                      sends 32 more bursts, every burst of port 0 is stored, and every
                                      record of both ports matches the model (those of the full record
                                      ring are read before its consumer moves)
top_stash2_faults                     target 3's fault mix on both ports at once, 1,000 bursts each on
                                      channels 0 to 3 of each port into its own backpressure ring with a
                                      consumer, with single-bit SRAM errors and host reads and writes:
                                      every record of both ports, no intact burst lost, every host
                                      transaction within 4,000 cycles, ERRLOG_COUNT exactly, ERRLOG_INFO
                                      one of the logged errors, and ERR_STASH_PROTO logged by both sources
top_stash2_spill                      both ports into 2 MiB backpressure rings, four times the test
                                      build's cache, whose consumers only move RING_CONS. After 12,000
                                      cycles offered at 25.6 GB/s the offered rate of both ports steps down
                                      by 1/20 of it, and each step settles for 2,000 cycles and then needs
                                      6,000 cycles with TREADY never low on either port. The first such rate
                                      is printed as stash2_spill_pair_rate_gbps. The entry fails only on a
                                      record or ring line that differs from the model or a burst not stored
top_stash2_share                      both ports offered 25.6 GB/s into 2 MiB overwrite rings that spill
                                      to memory, while memory answers one write burst every 8 cycles per
                                      port, so the write-back buffers stay full, and each host reads one
                                      line every 40 cycles from a partition that shares the rings' ways,
                                      so most reads miss and evict dirty ring lines. After 8,000 cycles a
                                      commit makes a window of 1,024 dirty lines non-cacheable. It must
                                      complete within 13,930 cycles, which are the 6,250 cycles of a fully
                                      dirty clean scaled to the test build and the write-backs of 576
                                      lines per port at the rate that the host fills leave, and memory
                                      must hold every line at the swap. Every host read must complete
                                      within 4,000 cycles, open reads being checked every 250 cycles, and
                                      every record, every burst stored and the newest 256 lines of each
                                      ring are compared with the model. TREADY stalls are printed and not
                                      judged, because spilling rings at that rate exceed the write-back
                                      limit
top_stash_random_*, top_stash_reset   random rings, policies, channels, faults and host traffic, a reset
                                      in the middle of stash traffic and a burst in the first cycle after
                                      it
top_race_*                            register writes that meet stash bursts in flight beside host
                                      traffic (sections 10.7 and 10.8): window commits that remap or
                                      drop a ring, channel enable, disable and resync, a ring disabled
                                      and enabled again, the record ring disabled, moved and enabled
                                      again with TREADY low in between, commits of a window over the
                                      middle MiB of a 3 MiB ring, consumer writes swept over an
                                      overwrite move and aimed at its cycle and at both neighbours, the
                                      refused write's log entry and its delay, a refusal and a DECERR
                                      that set their causes within three cycles of each other, and a
                                      random mix under the target-3 fault mix
stash_rx_*, stash_rec_*               the receiver with CRC and staging, and the back end with stand-in
                                      tracker, ring manager and crossbar, each against a plain model
stash_rec_capture_*                   the back end with capture grants on both ports: ring lines that
                                      wrap at a segment end inside the ring for segments of 1,024 to
                                      40,960 lines, record word 10 and the retirement's seg and
                                      end_burst, each computed from the grant
ring_mgr_cap_*,                       the ring manager's capture policy against a model of section 10.10
ring_mgr_two_port_cap,                in the testbench: placement and wrap inside a segment for 2 to 16
ring_mgr_port1_cap_random             segments and a 3 MiB ring, the trigger pulse arming the grant of
                                      its own cycle, end bursts at CAP_POST 0, one burst and L - 64, the
                                      segment change, the lock after the end burst's retirement, a
                                      segment held closing (TC-1), disable and enable with an end burst
                                      in flight (TC-2), frees and both ports
regs_capture                          the capture registers against the rules of sections 10.10 and 13:
                                      settings refused while enabled or out of range under PSTRB, the
                                      enable check of CAP_POST, trigger acceptance sampled in the access
                                      cycle, the pulses one cycle later, CAP_FREE, CAP_MISSED with a
                                      forced saturation, the causes, the overwrite flag and the
                                      watermark of every policy
model_capture                         the reference model's capture rules against a C self-test
top_cap_*                             the capture registers and races at the top on each stash port, with
                                      records, CAP_STATUS, RING_PROD, CAP_MISSED and the causes replayed
                                      from the specification: settings, refusals (disabled, open trigger,
                                      every other segment locked), a trigger while a segment is closing
                                      (TC-1), disable and enable with an end burst in flight (TC-2), a
                                      trigger beside a free, a disable and a window commit, and reset in
                                      the post phase with a trigger in the first cycle after it
top_capture_*                         locked segments read back through the ring's window against the
                                      model on each stash port: a capture on a quiet and on a busy port,
                                      CAP_POST 0 and L - 64, an end burst that wraps the segment end, and
                                      whole-line reads through a DISCARD window that drop no line
                                      (TC-3); top_capture_target1 runs target 1 with its ring in capture
                                      at full size in ``make regress``
ring_ptr, ring_mgr_*                  ring pointer arithmetic and the ring manager's decisions, pointers,
                                      losses, window counts and errors against a model
ring_mgr_two_port_rate, _held,        the ring manager with both stash ports against a model of section
_owner, _random_1, _random_2          10.9: a grant every second cycle for one port alone, one grant a
                                      cycle alternating between ports that present back to back, 64-byte
                                      bursts offered every second cycle on both ports, each granted
                                      within two cycles of its offer, one port held by a full
                                      backpressure ring, by consumer moves that make its decision again,
                                      by its full record ring, by a commit of its ring window and by its
                                      disabled record ring while the other keeps a grant every second
                                      cycle, bursts routed only to rings of their port, rings handed
                                      between ports, per-port record slots and producer pointers,
                                      INFLIGHT, retirements of both ports in one cycle and the source of
                                      the no-window error (section 2.3)
top_stash2_wrap_cons_*, _tracker,     the corner cases of top_stash_wrap_cons_*, top_stash_tracker,
_bp_commit, _clean_race,              top_stash_bp_commit, top_stash_clean_race and
_consume_slverr                       top_stash_consume_slverr, run by the same tests on stash port 1
top_stash2_sp1                        a RING_CTRL write that hands ring 0 from port 0 to port 1, refused
                                      with the ring enabled and again with it disabled while port 0's
                                      bursts are held in flight (memory writes held, the ring partition on
                                      one way), and taken once they have retired. Port 0's later bursts on
                                      the same channel are then dropped for no ring, and RING_PROD moves by
                                      port 1's 24 bursts of 64 lines alone
top_stash2_sp2                        800 bursts of 64 bytes paced at one every two cycles on port 0
                                      alone, on port 1 alone and on both at once. With both, TREADY must
                                      be low no longer than with the port alone, each port's ring decisions,
                                      counted at the ring manager, must span at most 2 x 799 + 8 cycles,
                                      and no request may be granted after its third cycle
top_stash2_recommit                   port 1's ring window moved to another partition with ISO set while
                                      40 of its bursts are held in flight at memory. The commit must still
                                      be pending 3,000 cycles later and complete once memory takes writes,
                                      and every record and ring line is read back against the model
top_stash2_reset                      top_stash_reset with traffic on both ports at the reset and the
                                      burst of the first cycle after it on port 1
top_stash2_random_1, _2               top_stash_random with rings 0 and 1 handed between the ports at
                                      random each round and both ports sending at once, three rounds
maint_unit, slice_walk_*              the maintenance engine with stand-in slices, and the slice walker
                                      against the slice testbench's line table
top_bw_rate_1pct, _10pct, _50pct      read rate of a partition in hard mode at each memory port while four
                                      hosts keep its misses waiting, at RATE 41, 410 and 2048. A window
                                      opens when the testbench's reference bucket first empties and lasts
                                      20,000 cycles and at least 50 refills. The fills in it must be at
                                      least 98% of RATE x cycles less two lines and at most RATE x cycles
                                      plus BURST and BW_OVERSHOOT
top_bw_rate_min                       the same at RATE 1 and BURST 1 over 204,800 cycles (BW-06)
top_bw_isolation,                     partition B reading new lines at 40% of each port keeps its read
top_bw_isolation_slice                throughput within 2% of its figure with A idle while A, hard at 10%,
                                      misses continuously, spread over the slices or at a 512-byte stride
                                      on one slice (BW-02), beside target-1 stash traffic that must never
                                      be backpressured
top_bw_soft                           A alone in soft mode keeps 90% of its throughput with MODE off, and
                                      with memory slowed B gains throughput or latency when A is soft and
                                      over budget
top_bw_ring_writeback                 a hard ring partition whose stash lines are written back, whose
                                      consumer must keep its read pace (BW-01), and whose fills, with the
                                      consumer then reading as fast as its host allows, stay within
                                      RATE x cycles plus BURST and BW_OVERSHOOT at each port over 20,000
                                      cycles
top_bw_overwrite_held                 an overwrite ring whose producer writes lines with held fills, with
                                      the stash never backpressured and every held read complete (BW-03).
                                      The lines read within 750 cycles, before the producer can reach
                                      them, must be at most the hits plus BURST, BW_OVERSHOOT and the
                                      refill at each port
top_bw_commit_held                    commits of a hard window with fills held, within 4,000 cycles, and
                                      other reads within 4,000 cycles (BW-04)
top_bw_unc_narrow                     uncached writes of narrow beats charged one line per 64-byte piece
                                      (BW-05), with no write waiting on the regulator while uncached reads
                                      of the same partition on hosts 0 and 2 are held, and those reads
                                      within RATE x cycles plus BURST and BW_OVERSHOOT at each port
top_bw_change, top_bw_reset           MODE, RATE and BURST changed while A misses, hard to off releasing
                                      the held fills, reset with fills held and accesses in the first
                                      cycle after it, settings at reset values afterwards
top_bw_maint                          a partition clean while the partition is hard and its fills held,
                                      every dirty line written back, in at most twice the time with MODE
                                      off plus 2,000 cycles
top_bw_random_*                       random host traffic in cacheable, uncached and bypass windows of
                                      three partitions, with random BW_CTRL writes including refused
                                      values, every response against the model. A is hard at RATE 1 to
                                      64 for the first 2,000 cycles, and the run fails if no hard
                                      partition went over its read budget
top_bw_mshr_stash                     A hard at RATE 41 with its fills held at the MSHR cap of one slice,
                                      and B missing into the same slice with MODE off, both at a
                                      512-byte stride from two hosts each, beside target-1 stash bursts
                                      over every slice for 24,000 cycles. The stash port must never be
                                      backpressured, every record must match the model, and every read
                                      of A and B must complete with the model's data. A must reach the
                                      cap and empty its bucket, and B must read during the stash run
top_bw_share_cap                      A in MODE off reading one line at a time from hosts 0 and 1 into one
                                      slice, beside B reading new lines at 40% of each port and target-1
                                      stash traffic (SS-2). A is never held, so its at-cap bit at that
                                      slice must come from returned fills waiting at issue, and it must be
                                      set in some cycle. B's read throughput must stay within 2% of its
                                      figure with A idle, slice 0 must answer reads of B, and the stash
                                      port must never be backpressured
top_bw_cap_fills,                     four line reads of one tag in sets 0 to 3 of slice 0 from host 0,
top_bw_cap_fills_p0                   through a window of partition 5 (partition 0 in _p0) in MODE off,
                                      with memory answering each fill 40 cycles after its AR. The
                                      returned fills must raise the partition's at-cap bit at slice 0 and
                                      no other partition's, and every read must return the model's data.
                                      Both entries also run in the Verilator build of ``make coverage``
model_unit, bfm_self                  the reference model and the BFMs themselves
====================================  ======================================================================

2.1 Service order at the memory ports
-------------------------------------

The memory-port testbench checks every AR and AW handshake against a
reference of the class rule of sections 8 and 17.3 of the interface
specification. The reference sorts a request into the upper group when it is
aged or isochronous and within its budget, into the lowest group when it is
over budget and not aged, and into the lower group otherwise. The read side
holds the line reads and read pieces, and the write side holds the
write-back slots and write pieces. An issued request is a violation when
another request was certainly waiting at the arbiter, and certainly in a
higher group, through every cycle in which the choice could have been made.
Round robin within a group is not checked, so any member of the group is
accepted.

The choice falls between the handshake two issues back, because the
two-entry AR and AW queues are the only storage between an arbiter and its
channel, and the handshake itself. The following table gives when a request
counts as certainly waiting. Beyond that the reference allows the arbiter a
view that is two cycles late, and reads rd_low and wr_low one cycle either
side.

=====================  =============================================================
request                certainly waiting while
=====================  =============================================================
line read              its slice has offered it, it is the oldest read of that slice
                       not yet on AR, and at most 59 fills are in flight
uncached piece         it is the oldest piece of its stream not yet on AXI and the
                       stream has had nothing of the other direction in flight for
                       8 cycles
write-back line        it has been in the port for COALESCE_WAIT + 32 cycles with no
                       more than eight lines (the slots) alive, no other line of its
                       block has left on AW without its response, and at most 59
                       write-back bursts are in flight
=====================  =============================================================

A slot may hold any subset of its block's waiting lines. A waiting slot is
therefore ranked by its lowest line alone, unless its lines reached the port
within two cycles of each other and settled together, and the issued burst is
ranked with every waiting line of its block. A waiting request is certainly
aged AGE_LIMIT + 4 cycles after it is certainly waiting, and the issued one
may be aged from AGE_LIMIT - 2 cycles after the first line of its block
arrived. Each pair in which the issued request certainly ranked above a
waiting one is counted by the groups involved and printed at the end of the
run. A test fails when one of the counts that it names is zero. The
following table lists those counts.

==========================  ==================================================================
entry                       counts that must be above zero
==========================  ==================================================================
mem_port_wr_iso             iso over normal, write piece over write-back and the reverse, a
                            slot with an isochronous and a normal line over a lower request
mem_port_wr_low             normal over low, iso over low, normal over iso low, write piece
                            over write-back and the reverse, a slot with a low and a normal
                            line over a low request, a low bit changed while waiting
mem_port_wr_age             aged low over normal
mem_port_wr_slot_order      every pair of the four classes in which one group is higher
mem_port_rd_order           iso over normal, normal over low, iso over low, normal over iso
                            low, line read over piece and the reverse, aged low over normal
mem_port_order_*            on writes, the counts of mem_port_wr_iso and mem_port_wr_low but
                            the low bit change, and on reads those of mem_port_rd_order but
                            the aged one
==========================  ==================================================================

The coalescing arbiter is not seen on AW, because a line waits for it only
while the slots are full. mem_port_wr_slot_order takes every slot and then
reads the order in which the slice input queues take their next line. The
judgement leaves out what the margins hide. A slot that has sent part of its
lines is not judged again until the burst is answered, so the rule that a
slot stays isochronous while an isochronous line is unsent is checked only
up to the slot's first burst, and a fault of the arbiters that changes the
order by fewer cycles than the margins is not seen.

2.2 Regulation left off
-----------------------

The regulation tests take the plusarg +BW_UNPROGRAMMED, which skips every
BW_CTRL write and so leaves regulation off as after reset. The reference
bucket, the windows and every bound still follow the settings that the test
would have written, so a test that passes this way cannot tell a regulated
block from an unregulated one. Such runs fail by design and are not entries
of dv/tests.list. One is started with the arguments of its entry, for
example:

.. code-block:: text

   make sim SIM_F=dv/tb/hly_tb.f SIM_TOP=hly_tb SEED=1 ARGS='+TEST=bw_unc_narrow +BW_UNPROGRAMMED'

Every top_bw_* entry was run once this way by the test runner, from a list
of its own holding the entries with the plusarg added, both with the checks
that the entries had before the overshoot check and the read bounds above
were added and with the present ones. top_bw_mshr_stash, added later, was
run this way with ``make sim`` and its present checks only. The following
table gives the outcome and the first check that fails now.

=============================  =============  ====================================================
entry                          passed before  first check that fails now
=============================  =============  ====================================================
top_bw_rate_* (four entries)   no             overshoot, then the window's line count
top_bw_isolation               no             overshoot, then B's throughput (down 26%)
top_bw_isolation_slice         no             B's throughput (down 15%), A's bucket never empty
top_bw_soft                    no             B not ahead of soft A
top_bw_ring_writeback          yes            overshoot, then 5,000 lines at full speed against
                                              at most 2,090 at each port
top_bw_overwrite_held          yes            67 lines read early against at most 56
top_bw_commit_held             yes            overshoot
top_bw_unc_narrow              yes            overshoot, then 730 uncached read lines against at
                                              most 66 at each port
top_bw_change                  no             overshoot, then windows that never complete
top_bw_reset                   no             overshoot, then the window's line count
top_bw_maint                   yes            overshoot
top_bw_random_1, _2            yes            overshoot
top_bw_mshr_stash              new entry      overshoot, then A never at the MSHR cap
=============================  =============  ====================================================

With regulation on (make test), the most lines charged to a hard partition
with its reference bucket at or below zero were 8 at either port
(top_bw_random_*), against the limit of 24.

2.3 Shared ring decision stage
------------------------------

formal/ holds no proof of the ring manager, since the ring job proves
hly_ring_ptr alone, so the rule that a held decision never keeps the other
port from being decided is checked by tb_ring_two_port in dv/unit/ring. Its
model says in every cycle whether each port's request can be granted. A
request that can be granted must be granted by its third cycle. A change
that makes the decision again allows four cycles more: the enable of one of
the port's rings, the port's REC_CTRL.EN, a commit edge, or a consumer move
on a ring the request is short of space in. In the held phases of
ring_mgr_two_port_held the free port presents back to back and must be
granted every second cycle exactly, which fails a stage that takes the held
request again while the other port waits, and one that stays empty for a
cycle after a failed try.

At the top level, top_stash2_sp2 counts the ring manager's grants of each
port through a bound probe (dv/tb/hly_tb_grants.sv), up to 20 cycles after
the port's last beat. The following table gives the figures of its run on
seed 1. Every request was granted by its third cycle, so the decision stage
keeps its rule, but with both ports at once each port's line requests waited
at the crossbar, and TREADY fell.

=============  ====  =========  ====================  ===========  ===================
run            port  decisions  cycles from first to  TREADY low,  line requests
                                last decision         cycles       waiting, cycles
=============  ====  =========  ====================  ===========  ===================
port 0 alone   0     800        1,598                 0            0
port 1 alone   1     798        1,605                 0            0
both ports     0     800        1,752                 784          82
both ports     1     795        1,762                 860          86
=============  ====  =========  ====================  ===========  ===================

2.4 Stash share in the slice
----------------------------

The slice testbench sees the issue stage only through the answers on
o_rsp, so the stash share entries compare answer times. A fill answers its
primary read, and a read hit is answered a fixed time after its issue, so
among these the answer order is the issue order. The bound of
slice_stash_fill_bound and slice_wbb_claim is a sum of the figures of
section 16.3 of the specification, since the specification states that
bound in words only. The following table gives its parts, counted from the
fill at i_fill_valid, or from the B response that frees a write-back
entry, to o_rsp_valid of the answer.

==============================================================  ======
part                                                            cycles
==============================================================  ======
capture of the fill or B response                               1
wait of the MSHR proof (quiet task), with the port slots free   5
port slots taken by ops already issued, one template            4
issue of one waited stash op                                    1
set interlock of that op                                        7
offer turned away once after it                                 1
issue to o_rsp_valid, as for a read hit (section 16.2)          7
total                                                           26
==============================================================  ======

A parked read is answered by a replay, which is ready once the fill op has
left its last stage (the late data write in stage 8), one cycle after the
primary's answer. The same wait and answer time then give 26 cycles from
the primary's answer.

3 Corner cases of the requirements
==================================

The following table gives the test of each corner case that the
requirements name.

=========================================================  ==========================================
case                                                       test
=========================================================  ==========================================
a burst that wraps the ring end while the consumer         top_stash_wrap_cons_bp,
pointer sits in the same line                              top_stash_wrap_cons_ow,
                                                           top_stash2_wrap_cons_bp,
                                                           top_stash2_wrap_cons_ow
a duplicate that arrives after its gap was declared lost   track_directed, top_stash_tracker,
                                                           top_stash2_tracker
a range clean that races a stash into the same ring        top_stash_clean_race, top_stash2_clean_race
a window recommitted with misses in flight                 top_recommit_misses, top_stash2_recommit,
                                                           top_stash2_bp_commit
an SLVERR on write-back of a line being consumed           top_stash_consume_slverr,
                                                           top_stash2_consume_slverr
=========================================================  ==========================================

4 Coverage
==========

4.1 Method
----------

Line and branch coverage are measured in Verilator, because the simulator
counts neither. ``make coverage`` builds the top-level testbench in Verilator
once per test group with line and user coverage, runs the entries of
dv/tests.list named in dv/coverage.list with their own seeds and plusargs,
merges the data and reports the lines and branches of every folder of rtl/.
The full-size entries are left out for their run time. A test that fails in
Verilator fails the target unless dv/known_issues.list names it. The target
is 90% of the lines and 90% of the branches in total, and a shortfall fails
the target unless dv/known_issues.list has an entry named coverage. Every
cover point of dv/tb/hly_tb_cover.sv must be hit as well. A point that no run
hits, or that is absent from the merged data, fails the target unless
dv/known_issues.list has an entry with the point's name.

Points of one source line are merged over the instances of its module, so a
line counts as run when any instance ran it. Branches are the arms of every
if, case item and conditional operator. Every exclusion is given in
dv/coverage_exclude.list with its reason. The following table lists them.

=======================  ===============================================================
code left out            reason
=======================  ===============================================================
rtl/common/macros        simulation models of the ASAP7 macros, replaced in the netlist
```ifndef SYNTHESIS``    assertions and test hooks of simulation builds, absent from
                         the netlist
macro choice functions   functions of hly_sram_sp and hly_rf_1r1w that choose the macro,
                         evaluated for parameters only
row_masks                check matrix function of hly_secded_*, evaluated for a
                         parameter only
=======================  ===============================================================

The results are written to build/coverage: coverage.info (lcov),
summary.txt (figures per folder and per file, the lines never run and the
cover points) and annotate/ (the sources with their counts).

4.2 Cover points
----------------

The cover points of the test plan are cover properties of dv/tb/hly_tb_cover.sv,
which the top-level testbench instantiates and which reaches the design
through hierarchical names. The stash points decode the records that each stash
source sends to the crossbar (an OP_WRITE into its port's record ring, class
and drop reason from word 1), so they need no names inside the stash units. The
following table lists the points, whether the coverage run before the last
entries were added to dv/coverage.list hit them, and the entry added for those
it missed. The run of section 4.3 hits every point.

=============================  =====================================================  ======================  ============================
point                          condition                                              measured run            added entry
=============================  =====================================================  ======================  ============================
c_class_good, c_class_gap,     a record of each class (0 good to 4 corrupt) taken     all but corrupt         top_stash_faults_short
c_class_late,                  by the crossbar from either stash source
c_class_duplicate,
c_class_corrupt
c_drop_none, c_drop_header,    a record of each drop reason (0 none to 10 ring full)  none, late and          top_stash_faults_short,
c_drop_partial,                                                                       duplicate only          top_stash_policy_drop_short
c_drop_truncated,                                                                                             (ring full)
c_drop_overlong, c_drop_crc,
c_drop_late,
c_drop_duplicate,
c_drop_no_ring,
c_drop_no_window,
c_drop_ring_full
c_ring_backpressure            a stash port stalled while an enabled backpressure     missed                  top_stash_policy_bp_short
                               ring has less room than a 4 KiB burst (64 lines)
c_ring_overwrite               an overwrite ring's consumer pointer moved by a        hit
                               shortfall
c_ring_drop_newest             a ring-full drop from a drop-newest ring (policy 2     missed                  top_stash_policy_drop_short
                               or 3)
c_maint_<op>_<scope>           a START taken for each of clean, inval and clean_inv   hit
                               over range, part and all (nine points)
c_maint_noop                   a START taken with OP 0 or SCOPE 3                     hit
c_maint_wrap                   a range operation taken with MAINT_START above         hit
                               MAINT_END
c_commit_clean                 a commit's clean-invalidate range taken by the engine  hit
c_commit_in_flight             a commit pending while a changed window has a          hit
                               transaction in flight
c_mem_err_fill                 a fill returned with a memory error                    hit
c_mem_err_write_back           a write-back acknowledged with a memory error          hit
c_rob_txn_full                 a host port with 64 read transactions open             missed                  top_rob_full
c_rob_slot_full                a host port with every reorder-buffer line slot taken  hit
=============================  =====================================================  ======================  ============================

A point that a run misses fails ``make coverage`` unless dv/known_issues.list
names it (section 4.1). The logs of the added entries in the simulator show
the conditions that the points wait for. top_stash_faults_short sends bursts
of every class and of the drop reasons 0 to 9, top_stash_policy_bp_short holds
TREADY low for 9,183 cycles while its ring is full, top_stash_policy_drop_short
loses 2,063 lines to ring-full drops, and top_rob_full has 66 of 72 reads
taken by each of hosts 0 and 3 with RREADY low.

4.3 Results
-----------

The figures below were measured by ``make coverage`` on commit ff56c2f with
the 42 entries of dv/coverage.list, all of which passed. The following table
gives the figures per folder.

===========  =================  =================
folder       lines              branches
===========  =================  =================
rtl/common   188/193 (97.4%)    77/83 (92.8%)
rtl/host     674/674 (100%)     234/234 (100%)
rtl/maint    68/69 (98.6%)      17/18 (94.4%)
rtl/mem      437/437 (100%)     180/183 (98.4%)
rtl/pkg      11/11 (100%)       1/2 (50.0%)
rtl/regs     499/503 (99.2%)    198/201 (98.5%)
rtl/ring     195/195 (100%)     65/66 (98.5%)
rtl/slice    1248/1275 (97.9%)  348/362 (96.1%)
rtl/stash    454/454 (100%)     172/173 (99.4%)
rtl/top      4/4 (100%)         0/0
rtl/xbar     49/49 (100%)       9/10 (90.0%)
total        3827/3864 (99.0%)  1301/1332 (97.7%)
===========  =================  =================

Both totals meet the target, and all 36 cover points of section 4.2 are hit.
