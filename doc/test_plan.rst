.. ===========================================================================
.. test_plan.rst : tests of the block and the cases still to be written
.. ===========================================================================

=========================
Henley-LLC test plan
=========================

1 Method
========

Every test is self-checking and runs on a fixed seed under ``make test``,
which reads dv/tests.list and runs the entries in parallel. Expected values
come from references written from the specification: the C reference model
over DPI for the top level (dv/model), and a byte-image reference of its own
in each unit testbench. Each testbench has a cycle watchdog, and the design's
concurrent assertions stay on. Most entries start the design's registers from
random values. Entries without that option start from unknown values, so that
a control path that reads state not set by reset shows up as an assertion
failure. A test passes when the simulator exits 0 and the log holds
"TEST PASSED".

2 Tests of this release
=======================

The following table groups the entries of dv/tests.list by what they check.
The top_target4, top_partition_masks and top_maint_* entries also compare
memory with the model for every written line after a whole-cache clean, and
check every memory write's bytes against the values the model says were
written to them.

====================================  ======================================================================
entries                               what is checked
====================================  ======================================================================
common_*                              FIFOs, credits, the arbiter (with its age bound) and the RAM wrappers
                                      against plain models
regs_unit, regs_events                register map, access rules and event counters of the register unit
top_regs, top_regs_channels           every register through APB against the specification's tables,
                                      PSLVERR on unmapped, read-only and refused writes
top_commit_wait, top_recommit_misses  a commit held by a transaction in flight, a window recommitted with
                                      misses in flight
top_random_*                          random traffic on all four host ports against the model, in normal,
                                      bypass and non-cacheable windows, with remap, aliasing windows,
                                      DECERR, memory errors, late W data and backpressure; every slice reached
top_target2                           first R beat of an idle read hit, at most 16 cycles
top_wlast*, top_unc_*                 early and late WLAST, uncached stream order, uncached copy with W data
                                      held for the read
top_reset_traffic, top_first_cycle*   reset in the middle of traffic, accesses in the first cycle after reset
top_target4                           target 4 at full size: the working set's hit rate from the partition
                                      counters, alone and beside a 16 MiB stream with the non-temporal
                                      hint on and off, within 2 points of the solo rate
top_partition_masks                   random traffic through partitions with disjoint and empty masks:
                                      occupancy within the mask's ways, none for an empty mask
top_maint_*                           every maintenance operation and scope under traffic and on known
                                      lines, a full set cleaned (DR-01), a window made non-cacheable
                                      while dirty (DR-04), the whole-cache clean time at full size, a
                                      reset during a walk
host_*                                the host port alone: bursts of every type and size, ID order, full
                                      reorder buffer, errors, line ops, uncached pieces, commit hold, reset
xbar_smoke                            crossbar hash, per-path order, both classes, two-cycle latency
mem_*                                 memory port: full ID pools, coalescing, read and write errors,
                                      uncached order
slice_*                               the slice alone: random ops, collisions, full MSHR, pending and
                                      write-back pools, ECC in data, tag and state, the review cases
slice_arrays                          SECDED codecs and the slice arrays against plain models
track_random_*, track_directed        the sequence tracker alone against a model of section 10.2:
                                      interleaved streams with reorder, duplicates, gaps, wrap,
                                      enable, disable and resync, a lost burst arriving late, the
                                      first two bursts swapped, full rate and backpressure
model_unit, bfm_self                  the reference model and the BFMs themselves
====================================  ======================================================================

3 Cases still to be written
===========================

The following cases belong to units that are not built yet. Each rule is
already in the specification, and each case becomes a test when its unit
lands.

=========================================================  ==========================================
case                                                       unit and rule
=========================================================  ==========================================
target 1: 4 KiB bursts at 25.6 GB/s for 200,000 cycles     stash ingress, full size
with no backpressure, hosts reading at 40% elsewhere
target 3: 2% each of truncated, duplicate, reordered and   stash ingress, tracker, records
CRC-corrupt bursts plus single-bit SRAM errors; every
record matches the model, no good burst lost, every host
request done within 4,000 cycles
a burst that wraps the ring end while the consumer         rings, section 10.3
pointer sits in the same line
a duplicate that arrives after its gap was declared lost   tracker, section 10.2
a range clean that races a stash into the same ring        maintenance engine, section 10.5
an SLVERR on write-back of a line being consumed           rings and slice, section 6.3
a channel's first two bursts swapped after enable or       tracker start sequence, section 10.2
resync (SR-5)
a full record ring while a commit holds the consumer's     record slot reserved before ring space,
read of a counted burst (SR-4)                             section 10.4
a burst waiting for backpressure ring space while its      ring decision and commit, section 4
window is committed (DR-03)
back-to-back 4 KiB bursts at the full port rate (DR-13)    staging drain, section 15
=========================================================  ==========================================

4 Coverage
==========

Line, branch and cover-point coverage are not collected in this release.
The testbench builds in Verilator one test group at a time with
dv/scripts/verilator.sh, which can collect line coverage, and the coverage
target of the project is still to be written.
