# Henley-LLC

Henley-LLC is a 4 MiB, eight-slice, 16-way last-level cache IP for a multi-channel digitizer SoC, written in
SystemVerilog for one 450 MHz clock on ASAP7. Four AXI4 host ports share the cache through a table of sixteen
address windows with remap, per-window modes and partitions, and two AXI4 memory ports face an LPDDR5 controller.
An AXI4-Stream stash port takes ADC bursts, checks their header, length, CRC-32 and sequence per channel, and writes
good bursts to rings in the cache, with one record per burst. A maintenance engine cleans and invalidates by range,
partition or the whole cache beside traffic.

```
 host 0..3 AXI4 256b --> hly_host_port x4 --+-----------------+---> hly_slice x8 --> hly_mem_port x2 --> AXI4 512b x2
                         uncached pieces ---|-----------------|-------^------------------^
 stash AXIS 512b --> hly_stash -------------+-- hly_xbar -----+       | walk
                     hly_ring_mgr (rings, records)                    |
 APB4 --> hly_regs (windows, partitions, rings, channels, error log) -+- hly_maint
          hly_events --> o_irq
```

## Features

The following table lists the features of the specification and their state in this release.

| feature | state |
| --- | --- |
| Sixteen address windows with remap, shadow copy and a commit that drains transactions in flight | built |
| Commit clean-invalidate of every window made non-cacheable, before the swap | built |
| Normal, bypass and non-cacheable windows, discard-on-consume reads | built |
| Four AXI4 256-bit host ports, 64 reads and 64 writes outstanding, FIXED, INCR and WRAP bursts | built |
| Reorder buffer per host port, same-ID order, DECERR and SLVERR, early and late WLAST handling | built |
| Crossbar with per-class slice queues and credits, isochronous priority with aging | built |
| Slices of 512 sets by 16 ways, 2-bit RRIP within partition way masks, non-temporal insertion | built |
| 32 MSHRs per slice (8 kept for host reads), 16-entry pending buffer, 16-entry write-back buffer | built |
| SECDED on data, tag and state arrays, correction in place, poison, background scrub | built |
| Two AXI4 512-bit memory ports, 64 reads and 64 writes in flight, write-back coalescing | built |
| Stash port with header, TKEEP, TLAST and CRC-32 checks and a 256-line staging buffer | built |
| Sequence tracker per channel with a 64-burst window, good, gap, late, duplicate and corrupt classes | built |
| Eight rings with backpressure, overwrite-oldest and drop-newest policies, record ring, watermarks | built |
| Maintenance engine: clean, invalidate and clean-invalidate by range, partition or the whole cache | built |
| Per-partition occupancy, hit and miss counters, per-channel class and per-ring loss counters, error log, interrupt | built |

## Use

The specification is doc/interface.rst. The review findings and their tests are kept in doc/design_review.rst, and
the tests and cover points in doc/test_plan.rst. The protocol models of the slice are described in
doc/slice_model.rst and the formal proofs in formal/README.rst. Software sees the registers through sw/hly_regs.h.
The top is hly_llc (rtl/top/hly_llc.sv) with the parameters SLICES and SETS, and its file list is rtl/hly_llc.f.
Simulation also needs the macro models of rtl/common/macros/macros.f. The following table lists the make targets.

| command | what it runs |
| --- | --- |
| `make lint` | Verilator -Wall and slang on the full (8 x 512), test (8 x 64) and layout (2 x 64) builds |
| `make test` | every self-checking test of dv/tests.list in the simulator, in parallel |
| `make elab` | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | the planted faults of dv/mutants/mutants.tsv, each against its test |
| `make formal` | every SymbiYosys proof of formal/ (formal/README.rst), each of which must pass |
| `make coverage` | the top-level tests of dv/coverage.list in Verilator, line and branch coverage of rtl/ against 90% and the cover points of doc/test_plan.rst section 4 |
| `make model` | the two Murphi models of the slice (outside CI, needs the Debian package rumur) |
| `make synth` | synthesis and static timing of the full build at 450 MHz (outside CI, see syn/README.rst) |
| `make pnr`, `make equiv`, `make gls` | layout of the 2 x 64 build at 450 MHz, its equivalence with the RTL, and three top-level tests on its netlist (outside CI, see syn/README.rst) |
| `make sim` | one simulation, for example `make sim SIM_F=dv/unit/xbar/xbar_tb.f SIM_TOP=xbar_tb SEED=3` |

The CI test command is `make lint test elab mutants formal coverage`. The tools behind each step and their versions
are listed in tools/README.rst.

## Measured results

The following figures were measured on this release. Each names the make target (and test) that measured it.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| 4 KiB stash bursts at 25.6 GB/s for 200,000 cycles beside host reads at 40% elsewhere (target 1), full size | no backpressure | 0 cycles of TREADY low over 200,278 cycles, 2,782 bursts | `make test` (top_stash_target1) |
| first R beat of an idle read hit after the AR handshake, each host port (target 2) | 16 cycles or fewer | 15 cycles at each of the four ports | `make test` (top_target2) |
| 4 KiB stash bursts at 25.6 GB/s for 200,000 cycles beside host reads at 40% elsewhere (target 1), full size | no backpressure | 0 cycles of TREADY low over 200,278 cycles, 2,782 bursts, all 2,782 records as the model | `make test` (top_stash_target1) |
| first R beat of an idle read hit after the AR handshake, each host port (target 2) | 16 cycles or fewer | 14 cycles | `make test` (top_target2) |
| fault mix of 2% truncated, duplicate, reordered and CRC-corrupt bursts with single-bit SRAM errors (target 3) | every record as the model, no good burst lost, host requests done within 4,000 cycles | every record and ring line as the model, worst host request 609 cycles | `make test` (top_stash_target3) |
| working-set hit rate beside a 16 MiB non-temporal stream in another partition (target 4), full size | within 2 points of alone | 100.00% alone, 100.00% beside the stream, 100.00% beside a temporal stream | `make test` (top_target4) |
| working-set hit rate with both partitions on all 16 ways, beside a non-temporal stream (target 4, shared ways), test size with a 128 KiB working set and a 2 MiB stream | within 2 points of alone | 100.00% alone, 100.00% beside the non-temporal stream | `make test` (top_target4_shared_small) |
| the same working set beside the same stream without the non-temporal hint, test size | none | 83.43% | `make test` (top_target4_shared_small) |
| whole-cache clean of a fully dirty cache, full size | 50,000 cycles or fewer | 41,028 cycles | `make test` (top_maint_full_clean) |
| self-checking tests passing | all but the known issues | 173 of 173, measured before slice_ovl_reuse and slice_walk_redirty were added (each passes when run alone) | `make test` |
| planted faults killed, proved equivalent or waived | every row, at most 2 waived | 75 of 76 rows: 71 killed, 2 proved equivalent, 2 waived, M045 survives | `make mutants` |
| formal proofs (sequence tracker, ring pointers, MSHR lists) | every task proved | every task proved: tracker (k-induction, depth 8, windows of 4 and 8), ring pointers (complete), MSHR lists (k-induction at 4 MSHRs, bounded depth 8 at 32) | `make formal` |
| line and branch coverage of rtl/ in Verilator | 90% each | 98.5% of lines (3,531 of 3,583) and 97.2% of branches (1,202 of 1,236) over 37 top-level tests; 24 of 36 cover points hit | `make coverage` |
| worst setup slack at the slow corner before layout, full size, 450 MHz | 0 ps or more | -823.9 ps, total negative slack -355,444 ps, on 514 endpoints of the memory ports' write job FIFO (151.3 ps and no failing endpoint with the host-port address register slices before the memory-port register-file changes, -488 ps when this release began) | `make synth` |
| cells, area and flops of the full-size design | none | 1,828,245 cells, 264,828 um2 of logic and 1,772,359 um2 of macros, 428,708 flops | `make synth` |
| flops by unit | none | slices 257,440 (8), host ports 64,420 (4), memory ports 40,230 (2), crossbar 38,148, stash 18,166, registers 4,854, events 2,824, ring manager 2,431, maintenance 195 | `make synth` |
| W beats of write-back bursts with memory always ready | one beat per cycle inside a burst | 192 beats of 48 four-line bursts in 206 cycles from the first beat, no idle W cycle inside a burst | `make test` (mem_port_wrate) |
| self-checking tests passing | all but the known issues | 173 of 173 | `make test` |
| planted faults killed, proved equivalent or waived | every row, at most 2 waived | 37 of 37 rows: 33 killed, 2 proved equivalent, 2 waived | `make mutants` |
| formal proofs (sequence tracker, ring pointers, MSHR lists and correction queue) | every task proved | every task proved: tracker (k-induction, depth 8, windows of 4 and 8), ring pointers (complete), MSHR lists and correction queue (k-induction at 4 MSHRs and 2 queue entries, bounded depth 8 at 32 MSHRs and 8 entries) | `make formal` |
| line and branch coverage of rtl/ in Verilator | 90% each | 98.5% of lines (3,531 of 3,583) and 97.2% of branches (1,202 of 1,236) over 37 top-level tests; 24 of 36 cover points hit | `make coverage` |
| worst setup slack at the slow corner before layout, full size, 450 MHz | 0 ps or more | -55.1 ps on six host-port address paths (-488 ps when this release began) | `make synth` |
| cells, area and flops of the full-size design | none | 1,963,979 cells, 285,064 um2 of logic and 1,769,145 um2 of macros, 467,749 flops | `make synth` |
| flops by unit | none | slices 257,440 (8), memory ports 75,912 (2), host ports 63,336 (4), crossbar 38,148, stash 22,609, registers 4,854, events 2,824, ring manager 2,431, maintenance 195 | `make synth` |
| flops of the memory ports and the stash with slot lines and the stash line queue in register files | none | memory ports 40,230 (2, from 75,912), stash 18,166 (from 22,609), 428,708 flops in all, no flop memory over 4,096 bits | `make synth` (synthesis only, on the tree that merges these changes with the host-port timing work) |
| message model of the slice miss handling | no error | no error, 1,658,065 states | `make model` |
| pipeline model of the slice, with the correction queue and uncorrectable words | no error | no error, 1,682,449 states | `make model` |

## Known issues

Every item below is open in this release.

| item | reason |
| --- | --- |
| Timing at 450 MHz is not met | make synth gives a worst setup slack of -823.9 ps at the slow corner before layout, on 514 endpoints of the memory ports' write job FIFO (head register to the FIFO body); every other unit meets |
| No routed layout | make pnr has not reached routing: the 2 x 64 build (881,022 cells) ran into the machine's memory limit, and the earlier tree's run showed the ports missing setup by 427 ps and hold by 891 ps after the clock tree, because the port budgets do not carry the tree's latency of up to 929 ps (syn/README.rst section 7); the equivalence of a routed netlist is unchecked, and make equiv on the synthesized netlist gave no answer within its 1,650 s budget |
| Back-to-back 64-byte bursts at one every two cycles fill the stash queues | each burst needs a line and a record, so the request port runs at exactly one line a cycle and TREADY falls after about 3,600 such bursts (section 10.6 of the specification states the limit) |
| 12 of the 36 cover points were missed by the last measured coverage run | the corrupt class, the drop reasons of CRC, header, partial beat, truncation, overlong, no ring, no window and ring full, the backpressure and drop-newest shortfalls and a host with all 64 reads open. Shorter entries that reach them in the simulator (top_stash_faults_short, top_stash_policy_bp_short, top_stash_policy_drop_short, top_rob_full) are now in dv/coverage.list, and no coverage run with them has finished yet. Verilator counts only the lines it instruments |
| The MSHR proof is bounded at full size | it is unbounded at 4 MSHRs and 4 pending entries, bounded at depth 8 with 32 MSHRs, and its progress bound is proved at 2 MSHRs only (formal/README.rst) |
| Target 4 with shared ways has no full-size figure | top_target4_shared (1 MiB working set, 16 MiB stream, both partitions on all 16 ways) is in the test list but was not run to completion for this release. The figures above come from the same test at test size |
| Some races are not predicted by the model and not tested at the top | a commit that changes a ring window's REMAP with bursts in flight, channel enable or resync racing bursts, a ring disabled and re-enabled with bursts in flight (the ring manager's unit tests cover the last) |
| The refusal of a consumer-pointer write in the cycle of an overwrite move has no test | found by reading the register block (review row WK-6); the fix is in, the race is not provoked by any test |
| Target 4 shows isolation, not what the non-temporal hint is worth | the 1 MiB working set fits its 12 ways and the masks are disjoint, so all three hit rates are 100% |
| A record-ring enable during traffic and a window over the middle of a ring have no top-level test | the model refuses REC_CTRL writes inside a race episode, and top_race_random keeps every ring inside one window (review rows RC-3 and RC-6) |
| A consumer write taken in the cycle of an overwrite move would pass the model | taking it before or after the move ends in the same pointer and loss, so only top_race_cons_overwrite's demand for at least one refusal in that cycle shows that the check exists |
| The first error-log entry of two sources that log close together is not predicted | top_race_random checks the count exactly and the first entry's cause against the causes logged in the episode |
| A walk that drops a line and an uncorrectable tag error in the same visit count one drop | PART_OCC can be off by one after that double event |
| 12 of the 36 cover points are not hit by the coverage run | the corrupt class and the drop reasons of CRC, header, partial beat, truncation, overlong, no ring and no window, the backpressure and drop-newest shortfalls and a host with all 64 reads open are reached by tests outside dv/coverage.list (top_stash_faults, top_stash_policy_*), whose Verilator runs are too long for CI; Verilator counts only the lines it instruments |
| The MSHR proof is bounded at full size, and its progress bound leaves out scrub and walk visits | it is unbounded at 4 MSHRs and 4 pending entries, bounded at depth 8 with 32 MSHRs, and its progress bound is proved at 2 MSHRs only and without scrub and walk visits or correction pushes, for which a bound of 12 cycles fails within 28 cycles of reset (formal/README.rst) |
| Target 4 shows isolation, not what the non-temporal hint is worth | the 1 MiB working set fits its 12 ways and the masks are disjoint, so all three hit rates are 100% |
| Some races are not predicted by the model and not tested at the top | a commit that changes a ring window's REMAP with bursts in flight, channel enable or resync racing bursts, a ring disabled and re-enabled with bursts in flight (the ring manager's unit tests cover the last) |
| The refusal of a consumer-pointer write in the cycle of an overwrite move has no test | found by reading the register block (review row WK-6); the fix is in, the race is not provoked by any test |
| Lines lost to an uncorrectable state entry stay in PART_OCC | the set's valid bits are unknown after such an error, so the count keeps those lines (section 16.3 of the specification) |
| The slice model's progress argument is not checked by the tool | the checker's liveness pass ran past five minutes |
| The pipeline model of the slice holds a one-entry correction queue | at that size a queued correction stops every other op for want of an entry, so the set hold is not what stops an op (doc/slice_model.rst section 5); unit tests cover the eight-entry queue |
| Mutants M016 and M022 survive | waived, with their reasons in the table |
| Mutant M045 survives, so `make mutants` fails | a slot that leaves the host reorder buffer keeps its done bit until it is allocated again, and nothing reads that bit while the slot is free; no test can show it and no equivalence proof has finished |
