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

The following figures were measured on the tree of this README. Each names the make target (and test) that
measured it. The simulation figures come from one `make test` run of every entry of dv/tests.list, the synthesis
figures from one `make synth` run, and the layout figures from the runs described in syn/README.rst.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| 4 KiB stash bursts at 25.6 GB/s for 200,000 cycles beside host reads at 40% elsewhere (target 1), full size | no backpressure | 0 cycles of TREADY low over 207,974 cycles, 2,782 bursts, every one of the 2,782 records as the model, worst host read 102 cycles | `make test` (top_stash_target1) |
| first R beat of an idle read hit after the AR handshake, each host port (target 2) | 16 cycles or fewer | 15 cycles at each of the four ports | `make test` (top_target2) |
| fault mix of 2% truncated, duplicate, reordered and CRC-corrupt bursts with single-bit SRAM errors (target 3) | every record as the model, no good burst lost, host requests done within 4,000 cycles | every record and ring line as the model over 1,534 bursts and 240 SRAM bit errors, worst host request 659 cycles | `make test` (top_stash_target3) |
| working-set hit rate beside a 16 MiB non-temporal stream, disjoint way masks (target 4), full size | within 2 points of alone | 100.00% alone, 100.00% beside the stream, 100.00% beside a temporal stream | `make test` (top_target4) |
| working-set hit rate beside a 16 MiB non-temporal stream, both partitions on all 16 ways (target 4, shared ways), full size | within 2 points of alone | 100.00% alone, 100.00% beside the non-temporal stream | `make test` (top_target4_shared) |
| the same working set beside the same stream without the non-temporal hint, shared ways, full size | none | 41.53% | `make test` (top_target4_shared) |
| whole-cache clean of a fully dirty cache, full size | 50,000 cycles or fewer | 41,540 cycles | `make test` (top_maint_full_clean) |
| W beats of write-back bursts with memory always ready | one beat per cycle inside a burst | no idle W cycle inside a burst, 192 beats of 48 four-line bursts | `make test` (mem_port_wrate) |
| self-checking tests passing | all but the known issues | 193 of 193 on the tree before the testbench's check of control outputs after reset was added; with it, top_race_random_1 fails (a known issue) and the other 80 top-level entries pass | `make test` |
| planted faults killed, proved equivalent or waived | at least 80 rows, every row settled, at most 2 waived | 111 of 111 rows: 107 killed, 2 proved equivalent, 2 waived | `make mutants` |
| formal proofs (sequence tracker, ring pointers, MSHR lists and correction queue) | every task proved | every task proved: tracker (k-induction, depth 8, windows of 4 and 8), ring pointers (complete), MSHR lists and correction queue (k-induction at 4 MSHRs and 2 queue entries, bounded depth 8 at 32 MSHRs and 8 entries), progress of replays with fills only (k-induction, depth 12) | `make formal` |
| line and branch coverage of rtl/ in Verilator, and the cover points of the test plan | 90% each, every cover point | 99.0% of lines (3,645 of 3,683) and 97.8% of branches (1,241 of 1,269) over the 42 entries of dv/coverage.list, 36 of 36 cover points hit | `make coverage` |
| worst setup slack at the slow corner before layout, full size, 450 MHz | 0 ps or more | +162.3 ps, total negative slack 0 ps (-55.1 ps on host-port address paths before the address register slices) | `make synth` |
| cells, area and flops of the full-size design | none | 1,829,802 cells, 264,989 um2 of logic and 1,772,359 um2 of macros, 429,793 flops (467,749 before the memory-port slot lines and the stash line queue moved into register files) | `make synth` |
| flops by unit | none | slices 257,760 (8), host ports 64,756 (4), memory ports 40,260 (2, 75,912 before), crossbar 38,148, stash 18,166 (22,609 before), registers 4,837, events 3,168, ring manager 2,503, maintenance 195 | `make synth` |
| largest array held in flops | 4,096 bits or fewer | 4,096 bits, with synthesis at its default memory limit | `make synth` |
| gate-level tests of the 2 x 64 build from unknown flops, on the synthesized netlist and on two netlists written from the layout after clock tree synthesis (with and without filler and decap cells) | pass, control outputs unknown before reset and known after it | top_target2 (15 cycles at each port), top_random_1 and top_stash_basic pass on each netlist, 32 of 33 control output bits unknown before reset, logs the same as the RTL's (syn/README.rst section 6) | `make gls GLS_NETLIST=...` |
| message model of the slice miss handling | no error | no error, 1,658,065 states | `make model` |
| pipeline model of the slice, with the eight-entry correction queue reserved at issue, a burst of eight ops of other sets and uncorrectable words | no error | no error, 2,556,036 states, the queue full and a request refused for want of an entry reached | `make model` |

The synthesis figures were taken on the tree before its last changes, which touched comments, names of constants
and documents only. The layout figures are in the known issues, because no run has reached routing.

## Known issues

Every item below is open.

| item | reason |
| --- | --- |
| No routed layout | make pnr on the 2 x 64 build (881,022 cells) has not reached routing. Each flow step needs 5 to 9 GB, and the run was stopped during the timing repair after the clock tree, at -112 ps of setup slack. An earlier run showed the ports missing setup by 427 ps and hold by 891 ps after the clock tree, because the port budgets are set against an ideal clock and do not carry the tree's latency of 0.66 to 0.93 ns (syn/README.rst section 7) |
| No equivalence proof of a netlist | make equiv on the synthesized netlist of the 2 x 64 build gave no answer within its 1,650 s budget, and there is no routed netlist to check |
| Gate-level tests have not run on a routed netlist | the layout run of this tree was stopped in global routing, so the runs used the synthesized netlist and netlists written from the layout after clock tree synthesis, and every run is without timing checks |
| Two reads past the end of one-entry arrays in the 2 x 64 build | where a memory port serves one slice, rtl/mem/hly_mem_rd.sv and rtl/mem/hly_mem_coal.sv each index a one-entry array with an index of one bit, which gives X in the equivalence reference of that build |
| Back-to-back 64-byte bursts at one every two cycles fill the stash queues | each burst needs a line and a record, so the request port runs at exactly one line a cycle and TREADY falls after about 3,600 such bursts (section 10.6 of the specification states the limit) |
| A commit that holds one ring's burst holds every later burst | the ring decision is in burst order, so bursts of other rings wait behind the held one and TREADY can fall during a commit; it cannot hang |
| The ring check decodes only the first and last MiB of a ring | a lower-numbered window over the middle of a ring is seen by neither the commit wait nor the window check (review row RC-6, stated in section 10.7 of the specification), which top_race_window_mid checks |
| The first error-log entry of two sources that log close together is predicted only for a refused consumer write beside another error | the specification orders only that pair within one cycle, and the model knows the cycle of host errors only where top_race_errlog_two reads it from the interrupt. top_race_random checks the count exactly and the first entry's cause against the causes logged in the episode |
| Lines lost to an uncorrectable state entry stay in PART_OCC | the set's valid bits are unknown after such an error (section 16.3 of the specification), and a flipped bit in a tag entry's PART field moves the decrement to another partition |
| The MSHR proof is bounded at full size, and its progress bound leaves out scrub and walk visits and correction pushes | it is unbounded at 4 MSHRs, bounded at depth 8 with 32 MSHRs and 8 queue entries, and with scrub, walks and corrections a replay waited more than 12 cycles within 28 cycles of reset, because the replay arbiter keeps offering an MSHR whose line is held while the other waits; no bound is shown for that case (formal/README.rst) |
| The slice model's progress argument is not checked by the tool | the checker's liveness pass ran past five minutes |
| The pipeline model of the slice holds a one-entry correction queue | at that size a queued correction stops every other op for want of an entry, so the set hold is not what stops an op (doc/slice_model.rst); unit tests cover the eight-entry queue |
| Mutants M016 and M022 survive | waived, with their reasons in the table |
