# Henley-LLC 1.3 pre-release

## 1 Design

Henley-LLC is a 4 MiB last-level cache for a multi-channel digitizer SoC. It is written in SystemVerilog for one
450 MHz clock on ASAP7 and is built from eight 512 KiB slices of 512 sets by 16 ways with 64-byte lines. Four AXI4
host ports share the cache through a table of sixteen address windows, which gives each window its mode, partition,
ring and remap. Two AXI4-Stream stash ports, one for each of two digitizers, take ADC bursts, check their header,
length, CRC-32 and per-channel sequence, and store good bursts in rings inside the cache with one record per burst. A ring in capture mode keeps the bursts
around a software trigger in a locked segment until software frees it. Two AXI4 memory ports face an
LPDDR5 controller, and each of them regulates the memory reads and writes of every partition with token buckets, so
that a partition that misses heavily cannot take the bandwidth that the others need. A maintenance engine cleans and
invalidates by range, partition or the whole cache beside traffic. Registers, rings and counters are reached over
APB4. Every data input of the AXI4, AXI4-Stream and APB4 ports ends at a flop before any decode or check.

The following table lists the ports of the top, hly_llc.

| port      | protocol                | data | count | notes                                               |
| --------- | ----------------------- | ---- | ----- | --------------------------------------------------- |
| host      | AXI4 subordinate        | 256  | 4     | 6-bit IDs, at least 64 reads and 64 writes open     |
| stash     | AXI4-Stream subordinate | 512  | 2     | burst header in the 160-bit TUSER of the first beat |
| memory    | AXI4 manager            | 512  | 2     | 7-bit IDs, 64 reads and 64 writes in flight         |
| registers | APB4 completer          | 32   | 1     | 16-bit byte address                                 |
| o_irq     | level, active high      | 1    | 1     | registered OR of the enabled interrupt causes       |
| i_clk     | clock                   | 1    | 1     | 450 MHz, the only clock                             |
| i_rst_n   | reset                   | 1    | 1     | synchronous, active low, resets the whole block     |

Addresses are 40 bits. The parameters SLICES and SETS set the size. The full build (8 x 512) is the product, most
tests run the test build (8 x 64), and the layout runs take the layout build (2 x 64). The block diagram below shows
the units and the buses between them. hly_regs holds the settings that every unit reads.

```
                           +-------------------- uncached pieces ---------------------+
                           |                                                          |
                           |                                                          v
 host 0..3 AXI4 256b --> hly_host_port x4 --+--> hly_xbar <--> hly_slice x8 <--> hly_mem_port x2 --> AXI4 512b x2
                                            |                   ^        |
 stash AXIS 512b x2 ---> hly_stash x2 ------+             walks |        | events
                           ^                                    |        v
                      hly_ring_mgr                          hly_maint hly_events
                                                                ^        |
                                                                |        v
 APB4 -----------------> hly_regs (windows, partitions, rings, channels, error log) --> o_irq
```

## 2 Features

The following table gives every feature of the specification, its state in this release and the tests that check
it. Each test is an entry of dv/tests.list, and a pattern such as `top_maint_*` stands for every entry it matches.

| feature                                                                                         | state                              | tests                                                                                        |
| ----------------------------------------------------------------------------------------------- | ---------------------------------- | -------------------------------------------------------------------------------------------- |
| Sixteen windows with base, limit, remap, partition and ring, DECERR for an address in no window | implemented and tested             | top_regs, top_random_*, top_partition_masks                                                  |
| Shadow window table, commit after the transactions in flight to changed windows drain           | implemented and tested             | top_commit_wait, top_recommit_misses, host_commit_*, top_race_commit_remap                   |
| Clean-invalidate at commit of every window made non-cacheable                                   | implemented and tested             | top_maint_commit_unc, top_commit_clean, top_maint_commit_multi, top_maint_commit_race*       |
| Normal, ring and bypass modes, uncached strictly ordered pass-through                           | implemented and tested             | top_random_*, top_unc_order, top_unc_stream, top_unc_dma_copy*, host_uncached_*              |
| Consume-and-drop of whole-line reads in discard windows                                         | implemented and tested             | host_ops, top_stash_consume_race, top_stash_consume_slverr                                   |
| Host ports with FIXED, INCR and WRAP bursts, narrow transfers, 64 reads and 64 writes open      | implemented and tested             | host_bursts_*, top_random_stress, top_rob_full                                               |
| Reorder buffer, same-ID order across slices, DECERR and SLVERR, early and late WLAST            | implemented and tested             | host_rob, host_errors_*, top_wlast*, top_unc_wrap_wlast, top_random_faults                   |
| Crossbar with the slice hash and separate queues and credits for host and stash classes         | implemented and tested             | xbar_smoke, top_random_*                                                                     |
| Isochronous priority with aging in every request arbiter, up to the memory ports                | implemented and tested             | top_iso_latency, common_arb, xbar_smoke, slice_iso_*, mem_port_iso, mem_port_wr_*            |
| Slices of 512 sets by 16 ways, 2-bit RRIP within the partition's way mask                       | implemented and tested             | slice_random*, top_partition_masks, top_target4*                                             |
| Issue window of four entries per class, same-set order, write data in fixed slots, tag writes in stage 5 | implemented and tested  | slice_window_*, slice_random*, top_bw_isolation, top_stash2_target                          |
| Non-temporal hint, insertion at distant re-reference                                            | implemented and tested             | top_target4_shared, top_target4_shared_small                                                 |
| 32 MSHRs per slice with secondary misses in per-line order, 8 kept for host reads               | implemented and tested             | slice_collide_*, slice_mshr_full, slice_pend_full, `make formal`                             |
| 16-entry write-back buffer seen by every read                                                   | implemented and tested             | slice_wbb_*, slice_superseded, slice_evict_twice                                             |
| SECDED on data, tag and state, correction in place, poison, background scrub                    | implemented and tested             | slice_ecc_*, slice_tagstate_dirty, slice_fix_storm*, top_maint_random_ecc, top_stash_target3 |
| Two memory ports, 64 reads and 64 writes in flight each, write-back coalescing                  | implemented and tested             | mem_port_*, mem_smoke, top_maint_full_clean                                                  |
| Poison on a failed fill, error responses on write-back                                          | implemented and tested             | slice_mem_err*, slice_poison_partial, mem_port_errors, top_maint_ops_evict                   |
| Stash header, length, TKEEP, TLAST and CRC-32 checks, 256-line staging buffer                   | implemented and tested             | stash_rx_*, top_stash_faults*, top_stash_long_burst                                          |
| Sequence tracker per channel with a 64-burst window and five classes                            | implemented and tested             | track_*, top_stash_tracker, `make formal`                                                    |
| One record per burst in the record ring                                                         | implemented and tested             | top_stash_basic, top_stash_rec_full, top_stash_target3, stash_rec_*                          |
| Eight rings with backpressure, overwrite-oldest and drop-newest policies, loss counts           | implemented and tested             | top_stash_policy_*, top_stash_wrap_cons_*, ring_mgr_*                                        |
| Trigger capture (RING_CTRL.POLICY 3): segments, trigger and refusal, post-trigger count, lock at the end burst's retirement, frees, missed-trigger counters, record word 10 | implemented and tested, not closed (section 7) | top_cap_*, top_capture_*, ring_mgr_cap_*, ring_mgr_two_port_cap, ring_mgr_port1_cap_random, regs_capture, regs_events, stash_rec_capture_*, model_capture, `make formal` |
| Ring watermark interrupt                                                                        | implemented and tested             | top_regs, regs_unit                                                                          |
| Record-ring watermark interrupt                                                                 | implemented and tested             | top_stash_rec_wmark, regs_unit                                                               |
| Window, channel, ring and consumer-pointer writes during stash traffic                          | implemented and tested             | top_race_*, ring_mgr_commit, track_directed                                                  |
| Record-ring enable and disable during stash traffic                                             | implemented and tested             | top_race_record_enable, ring_mgr_enable, ring_mgr_size_hold                                  |
| Second stash port with its own channels and record ring, rings owned by a port, shared decision stage | implemented, two cases miss (section 5) | top_stash2_*, top_regs, top_regs_header, ring_mgr_two_port_*, ring_mgr_port1_*, stash_rec_port1, regs_record_rings, regs_channels |
| RING_CTRL.PORT refused while the ring has bursts in flight, RING_CTRL.INFLIGHT                   | implemented and tested             | regs_ring_port, top_stash2_sp1                                                               |
| Maintenance by range, partition or whole cache beside traffic                                   | implemented and tested             | top_maint_*, maint_unit, slice_walk_*                                                        |
| Occupancy, hit and miss counters per partition, class counters per channel, snapshot            | implemented and tested             | regs_events, top_partition_masks, top_target4*, top_stash_faults                             |
| Error log with exact count, interrupt causes and enables                                        | implemented and tested             | top_regs, top_race_errlog, mem_port_err_storm, top_maint_ops                                 |
| APB4 register map and the C header sw/hly_regs.h                                                | implemented and tested             | top_regs, top_regs_channels, top_regs_header                                                 |
| Reset in the middle of traffic, access in the first cycle after reset                           | implemented and tested             | top_reset_traffic, top_first_cycle*, top_stash_reset, top_maint_reset, host_reset_*, top_bw_reset, top_reset_sweep* |
| Every port's data inputs registered before decode, commit hold of an address in the register    | implemented and tested             | host_commit_register, host_commit_*, top_commit_wait, stash_rx_*, regs_unit, top_regs        |
| Bandwidth regulation: read and write buckets per partition and memory port, off, soft and hard  | implemented and tested             | mem_bw_bucket, mem_port_bw, top_bw_rate_*, top_bw_soft, top_bw_change, top_bw_random_*, `make formal` |
| Hard read holds at the MSHRs and uncached streams, exemptions, no hold while a commit is pending | implemented and tested             | slice_rd_hold, slice_rd_exempt, host_bw_hold, top_bw_overwrite_held, top_bw_commit_held      |
| Lowest group for over-budget reads and write-backs in the slice and memory-port arbiters         | implemented and tested             | common_arb, slice_bw_low, mem_port_bw, mem_port_wr_low, mem_port_wr_age, mem_port_rd_order, top_bw_soft, top_bw_ring_writeback |
| MSHR cap of held and returned fills per partition and slice, at-cap hold at the host ports   | implemented, one case misses (section 5) | slice_at_cap, slice_at_cap_filled, host_bw_hold, top_bw_isolation_slice, top_bw_share_cap |
| Stash share of a loaded slice: waited stash entries ahead of fills, owed fills, write-back claims of fills, visits and aged host writes | implemented, one case misses (section 5) | slice_stash_share, slice_stash_fill_bound, slice_wbb_claim, slice_offer_wait, top_bw_isolation_slice, top_stash2_share, top_stash2_faults |
| BW_CTRL registers with refused settings, read and write line counters per partition and port    | implemented and tested             | regs_unit, regs_events, top_regs, top_regs_header, top_bw_unc_narrow, top_bw_*               |

## 3 Use

The specification is doc/interface.rst. The review findings and their tests are kept in doc/design_review.rst, the
tests and cover points in doc/test_plan.rst, the protocol models of the slice in doc/slice_model.rst and the formal
proofs in formal/README.rst. Software sees the registers through sw/hly_regs.h. The top's file list is rtl/hly_llc.f,
and simulation also needs the macro models of rtl/common/macros/macros.f. Synthesis and layout are described in
syn/README.rst. The tools behind each step and their versions are listed in tools/README.rst.

The following table lists the make targets.

| command                              | what it runs                                                                                                    |
| ------------------------------------ | --------------------------------------------------------------------------------------------------------------- |
| `make lint`                          | Verilator -Wall and slang on the full, test and layout builds                                                   |
| `make test`                          | the self-checking tests of dv/tests.list in the simulator, in parallel, but those of dv/regress.list (`TESTS`, `JOBS`) |
| `make elab`                          | synthesis reads every build and refuses latches, loops, undriven and multiply driven nets                       |
| `make mutants`                       | the planted test faults of dv/mutants/mutants.tsv, each against its test, but the rows of dv/regress.list      |
| `make formal`                        | every SymbiYosys proof of formal/, each of which must pass                                                      |
| `make coverage`                      | line and branch coverage of rtl/ in Verilator and the cover points of the test plan                             |
| `make regress`                       | the entries and mutant rows of dv/regress.list, then `make coverage`, at every release (outside CI)             |
| `make model`                         | the two Murphi models of the slice (outside CI, needs the Debian package rumur)                                 |
| `make synth`                         | synthesis and static timing of the full build at 450 MHz (outside CI)                                           |
| `make pnr`, `make equiv`, `make gls` | layout of the layout build, its equivalence with the RTL, and eight top-level tests on its netlist (outside CI) |
| `make sim`                           | one simulation, for example `make sim SIM_F=dv/unit/xbar/xbar_tb.f SIM_TOP=xbar_tb SEED=3`                      |

The CI test command is `make lint test elab mutants formal`.

## 4 Results

The figures of this section were measured on the RTL of release 1.2, commit 304525d, before trigger capture. The
capture policy (section 2) has only the figures of its own tests, and its closure runs have not been made
(section 7).

### 4.1 Targets

The following table gives the measured figure of each target, with the make target and test that measured it. Target
2 and target 3 are read from the logs of a `.ci/run` of commit 6183b72, whose RTL differs from that of release 1.2 only in
assertions, and the other rows of `make test` from the `.ci/run` of commit baac203, the RTL before the stash share,
except where a row is marked (1.2). The full-size entries of `make regress`, marked (1.2), come from one
`make regress` run of commit 1b6b7b1, whose RTL is that of release 1.2.

| figure                                                                                        | target                                        | measured                                                                   | make target (test)                    |
| --------------------------------------------------------------------------------------------- | --------------------------------------------- | -------------------------------------------------------------------------- | ------------------------------------- |
| target 1, 4 KiB stash bursts at 25.6 GB/s for 200,000 cycles, full size                       | no backpressure                               | (1.2) TREADY never low in 200,278 cycles of 2,782 bursts (25.60 GB/s)      | `make regress` (top_stash_target1)    |
| target 1, records of the same run                                                             | every record as the model                     | (1.2) 2,782 of 2,782 records as the model                                  | `make regress` (top_stash_target1)    |
| target 1, host reads at 40% into other partitions during the run                              | none                                          | (1.2) worst read 97 cycles over 159,984 reads                              | `make regress` (top_stash_target1)    |
| target 2, first R beat of an idle read hit after the AR handshake                             | 16 cycles or fewer                            | 15 cycles at each of the four ports, at eight and at two slices            | `make test` (top_target2, top_layout_target2) |
| target 3, records and ring data under the fault mix with SRAM bit errors                      | every record as the model, no good burst lost | every record and ring line as the model, 1,529 bursts, 238 SRAM bit errors                                                               | `make test` (top_stash_target3)       |
| target 3, host requests under the same mix                                                    | within 4,000 cycles                           | worst request 706 cycles                                                                 | `make test` (top_stash_target3)       |
| target 4, working-set hit rate beside a 16 MiB non-temporal stream, disjoint masks, full size | within 2 points of alone                      | (1.2) 100.00% alone, 100.00% beside the stream, 100.00% beside a temporal stream | `make regress` (top_target4)    |
| target 4, the same with both partitions on all 16 ways, full size                             | within 2 points of alone                      | (1.2) 100.00% alone, 100.00% beside the non-temporal stream                | `make regress` (top_target4_shared)   |
| the same working set and stream without the non-temporal hint, shared ways                    | none                                          | (1.2) 42.76%                                                               | `make regress` (top_target4_shared)   |
| whole-cache clean of a fully dirty cache, full size                                           | 50,000 cycles or fewer                        | (1.2) 41,539 cycles                                                        | `make regress` (top_maint_full_clean) |
| W beats of write-back bursts with memory always ready                                         | one beat per cycle inside a burst             | no idle W cycle in 192 beats of 48 four-line bursts                                                                    | `make test` (mem_port_wrate)          |

The following table gives the figures of the second stash port, from the same runs.

| figure                                                                                        | target                                        | measured                                                                   | make target (test)                    |
| --------------------------------------------------------------------------------------------- | --------------------------------------------- | -------------------------------------------------------------------------- | ------------------------------------- |
| both stash ports at 25.6 GB/s into 1 MiB overwrite rings, host reads at 40%, 200,000 cycles, full size | no backpressure on either port       | (1.2) TREADY never low on either port in 200,278 cycles, 2,782 bursts each (25.60 GB/s), worst host read 114 cycles | `make regress` (top_stash2_target_full) |
| records of the same run                                                                       | every record as the model                     | (1.2) 2,782 of 2,782 records of each port as the model                     | `make regress` (top_stash2_target_full) |
| the same mix over 20,000 cycles, full size                                                    | no backpressure on either port                | TREADY never low on either port in 20,229 cycles, 281 bursts each, every record as the model, worst host read 96 cycles                                                                  | `make test` (top_stash2_target)       |
| port 1 at 25.6 GB/s while port 0 is held 50,000 cycles by its full ring or full record ring, full size | no backpressure on port 1             | port 1 TREADY never low over the 50,004 cycles of either hold, every record of both ports as the model                                                                   | `make test` (top_stash2_iso_ring_full, top_stash2_iso_rec_full) |
| the same on the test build, and with a commit holding port 0                                 | no backpressure on port 1                     | none with a commit holding port 0; with its full ring or record ring, port 1 low in 7,504 and 7,507 cycles (section 5)                                                                   | `make test` (top_stash2_iso_*)        |
| target-3 fault mix on both ports, records, stored bursts and host requests                   | every record as the model, no good burst lost, within 4,000 cycles | 1,020 and 1,026 records as the model, worst host request 1,349 cycles on the 1.2 RTL (623 before the stash share)                                                      | `make test` (top_stash2_faults)       |
| 64-byte bursts every two cycles on both ports, ring decisions                                 | one decision every two cycles per port        | every decision granted by its third cycle (800 and 795 over 1,706 cycles), TREADY low 699 and 684 cycles (section 5)                                                                        | `make test` (top_stash2_sp2)          |
| largest pair rate without backpressure with both rings spilling to memory, test build        | none, a measured limit                        | 20.53 GB/s per port taken without backpressure, 21.69 and 21.84 GB/s taken at 25.6 GB/s offered                                                                      | `make test` (top_stash2_spill)        |

### 4.2 Bandwidth regulation and class

The following table gives the figures of the bandwidth regulation and the isochronous class, each from the log of its
test in the same `make test` run. A rate figure is the lines that one partition in hard mode, with read misses always
waiting and no writes, sent at each memory port over the window, against RATE x cycles (98% of it minus two lines to
RATE x cycles plus BURST plus 24 lines).

| figure                                                                  | target                                   | measured                                                                 | make target (test)                 |
| ----------------------------------------------------------------------- | ---------------------------------------- | ------------------------------------------------------------------------ | ---------------------------------- |
| rate at 1% of a port (RATE 41, BURST 16), 20,000 cycles                  | 194.2 to 240.2 lines                     | 203 lines at each port (101.4%)                                          | `make test` (top_bw_rate_1pct)     |
| rate at 10% (RATE 410, BURST 64), 20,000 cycles                          | 1,959.9 to 2,090.0 lines                 | 2,002 lines at each port (100.0%)                                        | `make test` (top_bw_rate_10pct)    |
| rate at 50% (RATE 2048, BURST 64), 20,000 cycles                         | 9,798.0 to 10,088.0 lines                | 10,003 lines at each port (100.0%)                                       | `make test` (top_bw_rate_50pct)    |
| rate at RATE 1, BURST 1, 204,800 cycles (50 refills)                     | 47.0 to 75.0 lines                       | 51 lines at each port (102.0%)                                           | `make test` (top_bw_rate_min)      |
| isolation, A hard at 10% over every slice, B reading at 40%, stash at target-1 rate | B within 2%, no stash backpressure | B +0.02% (0.800 to 0.800 lines per cycle), TREADY never low with a beat waiting over 504 bursts | `make test` (top_bw_isolation) |
| isolation, A hard at 10% aimed at one slice                              | B within 2%, no stash backpressure       | B -2.78% (0.800 to 0.778), missed (section 5); TREADY never low with a beat waiting over 504 bursts | `make test` (top_bw_isolation_slice) |
| A in MODE off aimed at one slice, its returned fills at the MSHR cap     | B within 2%, no stash backpressure       | B -27.01% (0.800 to 0.584), missed (section 5); TREADY never low with a beat waiting over 504 bursts, A at the cap in 2,763 of 15,000 cycles | `make test` (top_bw_share_cap) |
| stash at the target-1 rate beside A held at the MSHR cap of one slice and B missing into it | no stash backpressure | TREADY never low with a beat waiting over 337 bursts, every record as the model | `make test` (top_bw_mshr_stash) |
| soft mode, A alone at 10%                                                | at least 90% of its MODE off throughput  | 100.0%                                                                   | `make test` (top_bw_soft)          |
| soft mode, A beside B                                                    | A ranked below B                         | B from 0.476 to 0.527 lines per cycle, B's mean latency from 131.4 to 118.6 cycles | `make test` (top_bw_soft) |
| isochronous read misses beside a saturated memory port, AR to last R beat | ISO figures lower than without the bit  | mean 110.5 against 171.0 cycles, worst 121 against 183                   | `make test` (top_iso_latency)      |

### 4.3 Verification

The following table gives the results of the checks of CI, of `make regress` and of the protocol models.

| figure                                                                       | target                                                | measured                                                         | make target     |
| ---------------------------------------------------------------------------- | ----------------------------------------------------- | ---------------------------------------------------------------- | --------------- |
| self-checking tests passing                                                  | all but the known issues                              | (7532ddd) 322 of 327 entries, the 5 known issues of section 5 failing | `make test`     |
| full-size tests passing                                                      | all                                                   | (1.2) 8 of 8 | `make regress`  |
| planted test faults killed, proved equivalent or waived                      | at least 80 rows, every row settled, at most 2 waived | (306f817) 210 of 210 rows settled, 208 killed, 2 waived, in one `make mutants` of the clean clone after the `.ci/run` of 7532ddd, which had stopped on M618 because that row's test had become a known issue (its test is slice_stash_share from commit 27f925f); 216 rows in the table, 6 of them in dv/regress.list | `make mutants`  |
| planted test faults of the regress list                                      | every row settled                                     | (1.2) 6 of 6 rows, 5 killed, 1 proved equivalent | `make regress`  |
| formal proofs of the tracker, ring pointers, MSHR lists, correction queue, bandwidth bucket and regulator vectors | every task passes          | every task of the tracker, ring pointer, MSHR, bucket and regulator vector jobs passed, the bounded ones to their depth        | `make formal`   |
| line coverage of rtl/                                                        | 90%                                                   | (1.1) 99.0% (3,827 of 3,864)                                                      | `make coverage` |
| branch coverage of rtl/                                                      | 90%                                                   | (1.1) 97.7% (1,301 of 1,332)                                                   | `make coverage` |
| cover points of the test plan                                                | every point                                           | (1.1) 36 of 36 hit over the 42 entries of dv/coverage.list                                                     | `make coverage` |
| message model of the slice miss handling                                     | no error                                              | no error, 1,658,065 states in 159 s                                    | `make model`    |
| pipeline model of the slice, issue windows, stash share, correction queue    | no error within 300 s per plan                        | no error in each of the nine plans, 7,535,055 states in all, the slowest plan 188 s on a loaded machine (doc/slice_model.rst, section 4) | `make model`    |

The figures marked 7532ddd come from one `.ci/run` of that commit, with an empty HOME on a clean clone, which ended
in `make mutants` on row M618, so its `make formal` step was run on its own in the same clone, where every task passed. The rows marked (1.1) come from runs on the RTL of release 1.1 (the `make regress` run of commit 35011ed and
the `make coverage` run of commit ff56c2f) and were not run again on the 1.2 RTL. The mutant table gained rows for the
issue window, the tag-write reservation, the shared decision stage, ring ownership by port, the per-port record path
and the PORT refusal, and lost the five rows whose line text the changes removed (their faults have new rows).

The tracker is proved by k-induction at depth 8 with windows of 4 and 8, and the ring pointers completely. The MSHR
lists and the correction queue are proved by k-induction at 4 MSHRs and 2 queue entries and bounded to depth 8 at 32
MSHRs and 8 entries. At 2 MSHRs and 2 lines, a fill or replay waits 16 cycles or fewer with the stash share and
without correction pushes and visits, when a waited stash op enters a line at most once in 12 cycles (k-induction at
depth 18), and 14 cycles or fewer with correction pushes and visits but no stash ops (bounded to depth 28, 2 queue
entries). The bandwidth
bucket is proved at small widths with refill, saturation at BURST, the floor and the overshoot bound (Formal proofs,
section 4). The regulator's rd_hold, rd_low and wr_low vectors are proved against a reference bucket by PDR at small
widths over two and eight partitions, and checked to 15 cycles from reset at the shipped widths (Formal proofs, section
5). The models were run by one `make model` outside CI on this tree, whose models are those of release 1.2, which checks the pipeline model in nine runs,
one per plan, each within the 300 s limit. They do not model the bandwidth holds.

### 4.4 Synthesis and layout

The following table gives the figures of synthesis at full size, from one `make synth` run of commit 20f10cc, 506 s
of synthesis at a peak of 5.6 GiB and 123 s of static timing. The RTL that synthesis reads (with SYNTHESIS defined)
is the same text in commit 20f10cc and in this tree, whose later commits change only assertion sections, tests,
documents and scripts. The rows marked (1.3) of the layout build (SLICES=2, SETS=64) come from one `make pnr` of commit
df043e0, 47.6 minutes of flow at a peak of 14.1 GiB. Its final report step was run again with the report script of
commit d82699d, which times every input against its budget of 0 ps minimum delay, where the flow's repair steps keep
a reserve of 30 ps (syn/README.rst section 2); the layout files are those of the run. The rows marked (1.2) come from
one `make pnr` of commit 304525d, whose RTL is that of release 1.2. `make equiv` and `make gls` ran on each run's own
routed netlist 6_final.v (syn/README.rst section 8). `make coverage` was not run to its end on the 1.2 RTL or on this
tree.

| figure                                                        | target                               | measured                                                                                | make target  |
| ------------------------------------------------------------- | ------------------------------------ | --------------------------------------------------------------------------------------- | ------------ |
| worst setup slack at the slow corner before layout, 450 MHz   | 0 ps or more                         | +116.3 ps, total negative slack 0 ps; worst hold slack -22.5 ps on a host address input with an ideal clock, before any hold repair, shown and not checked | `make synth` |
| cells                                                         | none                                 | 2,172,138                                                                               | `make synth` |
| area                                                          | none                                 | 311,927 um2 of logic, 1,026 macros                                                      | `make synth` |
| flops                                                         | none                                 | 490,256                                                                                 | `make synth` |
| largest array held in flops                                   | 4,096 bits or fewer                  | within the limit, synthesis at its default memory limit of 4,096 bits                   | `make synth` |
| routed layout build, worst setup slack at WC                  | 0 ps or more                         | (1.3) +76.5 ps, total negative slack 0 ps; (1.2) +97.7 ps                               | `make pnr`   |
| routed layout build, worst hold slack at WC                   | 0 ps or more                         | (1.3) +30.7 ps; (1.2) +21.8 ps                                                          | `make pnr`   |
| routed layout build, worst setup slack at BC                  | 0 ps or more                         | (1.3) +830.3 ps; (1.2) +841.4 ps                                                        | `make pnr`   |
| routed layout build, worst hold slack at BC                   | 0 ps or more                         | (1.3) +18.5 ps; (1.2) +17.9 ps                                                          | `make pnr`   |
| routed layout build, unrouted nets                            | none                                 | (1.3) none                                                                              | `make pnr`   |
| port budgets at WC and BC, from the built tree                | 0 ps or more                         | (1.3) inputs: setup +217.8 ps WC, hold +24.2 ps BC; outputs: setup +375.1 ps WC, hold +44.5 ps BC; (1.2) inputs: setup +288.3 ps WC, hold +19.8 ps BC; outputs: setup +425.7 ps WC, hold +55.4 ps BC | `make pnr`   |
| routing DRC violations                                        | 0                                    | (1.3) 0; (1.2) 0                                                                        | `make pnr`   |
| die area, utilization, cells, flops, macros of the layout build | none                               | (1.3) 688,243 um2, 43.5%, 1,343,782 cells, 249,530 flops, 324 macros, 6 pins over the slew limit (the worst 90.6% over), 47.6 min of flow, 14.1 GiB; (1.2) 607,962 um2, 48.4%, 1,307,008 cells, 246,810 flops, 324 macros, 52.8 min of flow, 14.5 GiB | `make pnr`   |
| routed netlist against the RTL, every unit and the top, after reset | proved                         | (1.3) 16 of 16 jobs proved in 1,027 s, the crossbar's among them, the top with three unread ring manager input bits tied; (1.2) 15 of 16 jobs proved in 295 s, the top with three unread unit inputs tied; the crossbar's job refused, two crossbar output bits that no unit reads have no driver in the routed netlist (section 5) | `make equiv` |
| gate-level tests of the routed netlist from unknown flops     | pass, control outputs known after reset | (1.3) 8 of 8 pass, top_stash2_random_1 among them for stash port 1, each log matching its RTL run, 34 of 34 control output bits unknown before the first clock edge; (1.2) 8 of 8 pass, each log matching its RTL run | `make gls`   |

The following table gives the flops of each unit from the same `make synth` run.

| unit         | instances | flops of all instances |
| ------------ | --------- | ---------------------- |
| slice        | 8         | 285,200                |
| host port    | 4         | 67,312                 |
| memory port  | 2         | 41,605                 |
| crossbar     | 1         | 39,572                 |
| stash        | 2         | 38,580                 |
| events       | 1         | 7,600                  |
| registers    | 1         | 5,811                  |
| ring manager | 1         | 4,381                  |
| maintenance  | 1         | 195                    |

## 5 Known issues

The following table lists the open issues of this tree. Five entries of dv/tests.list fail, and dv/known_issues.list
names them.

| issue | reason |
| ----- | ------ |
| An unregulated partition aimed at one slice slows the others there | In top_bw_share_cap, partition A in MODE off reads one line at a time into slice 0 from two host ports beside partition B at 40% of a port and target-1 stash traffic. A's returned fills raise its at-cap bit at slice 0 in 2,763 of 15,000 cycles and the stash port is never backpressured, but B's read throughput falls by 27.01% against the 2% of isolation. The cap bounds A's MSHRs, not its share of slice 0's issue cycles, and nothing bounds an unregulated partition's reads in flight (specification section 17.4). |
| Both stash ports with 64-byte bursts every two cycles | In top_stash2_sp2 every ring decision of either port is granted by its third cycle, as the shared decision stage requires (specification section 10.9), but TREADY is low in 699 and 684 cycles over 800 bursts per port, against none with either port alone. At that rate each port's request path carries exactly one line a cycle (a ring line and a record per burst), and the two ports' requests to one slice meet at its stash queue, which takes one a cycle, so a lost cycle is never made up (specification section 10.6, `make test TESTS=top_stash2_sp2`). |
| Port 1 slowed beside a held port 0 on the test build | In top_stash2_iso_ring and top_stash2_iso_rec, port 1's 1 MiB ring is larger than the test build's 512 KiB cache and spills to memory, and port 1 at 25.6 GB/s is backpressured in about 15% of the 50,000 cycles in which port 0 waits on its full ring or full record ring. Port 1 already stalls before the hold starts. At full size, where the ring stays in the cache, port 1 is never backpressured (top_stash2_iso_ring_full, top_stash2_iso_rec_full, section 4.1). |
| Crossbar equivalence refused on the routed netlist of release 1.2 | In `make equiv` of the layout run of release 1.2, the crossbar's job was refused: the routed crossbar left o_rsp bits 2093 and 2094 (bits 521 and 522 of the response to host port 3, which host port 3 does not read) without a driver. On the layout of this tree all 16 jobs proved, the crossbar's among them. The RTL still keeps unit outputs that no unit reads, which can let the flow remove a driver again (syn/README.rst section 8). |
| A hard-limited partition aimed at one slice slows the others there by more than 2% | In top_bw_isolation_slice, partition A hard at 10% reads through slice 0 beside B at 40% of a port and target-1 stash traffic. A sends 1,518 lines (RATE x cycles 1,501.5) and is held at its MSHR cap of slice 0 in 12,135 of 15,000 cycles, and the stash port is never backpressured over 504 bursts, but B's read throughput falls by 2.78% (0.800 to 0.778 lines per cycle) against the 2% of isolation. The Verilator build gives -2.74% on the same entry. The cause in the slice has not been analysed. |
| Equivalence holds after reset only | Every unit job starts from two cycles of reset. Without it the checker found no relation between the registers of slice 0, whose netlist may power up in states the RTL cannot reach. |

## 6 Limits and open checks

The design has the following limits, each stated in the specification.

| limit                                                                     | reason                                                                                                                                                                        |
| ------------------------------------------------------------------------- | ----------------------------------------------------------------------------------------------------------------------------------------------------------------------------- |
| Back-to-back 64-byte bursts at one every two cycles fill the stash queues | Each burst needs a ring line and a record, so the request port runs at exactly one line a cycle, and TREADY falls after about 3,600 such bursts on one port, and much sooner with both ports at that rate (section 5, specification section 10.6). |
| A commit that holds one ring's burst holds every later burst of its port  | The ring decision of a port is made in burst order, so that port's bursts of other rings wait behind the held one, and its TREADY can fall during a commit. It cannot hang, and the other port is decided as usual.                             |
| The ring check decodes only the first and last MiB of a ring              | A lower-numbered window over the middle of a ring is seen by neither the commit wait nor the window check (specification section 10.7, review row RC-6).                      |
| Lines lost to an uncorrectable state entry stay in PART_OCC               | The set's valid bits are unknown after such an error (specification section 16.3). A flipped bit in a tag entry's PART field moves the decrement to another partition.        |
| A host that holds W data behind a later read can stop a commit            | An accepted write to a changed window counts until its B, and a later read of a changed window waits for the swap, so hosts must not make such W data wait on such a read (specification section 4). |
| While a commit is pending, a host address channel takes one address every three cycles | Each waiting address is decoded under both tables from a registered copy before its handshake (specification section 4). |
| Host requests of a hard-limited partition can wait past 4,000 cycles      | A held fill waits for its partition's refill, and the host port's later requests and its uncached stream wait behind it (specification sections 17.3, 17.4 and 17.6). The 4,000-cycle bound of target 3 applies with every partition's mode off or soft. |
| A fill's wait behind waited stash ops is bounded by the stash traffic     | A stash entry that has waited STASH_WAIT (8) cycles issues ahead of fills and replays, and any fill or replay pays the debt that it leaves, so a waited stash op can take a waiting fill's set again after another MSHR's fill. Each ring's and record ring's lines reach a slice's sets in order, which bounds that wait, but the issue rule alone does not (specification section 16.3, design review SS-5). |
| Pair rate when both rings spill to memory                                | Every stash line then evicts a dirty line, and the write-back buffers and memory ports set the pair rate without backpressure at 20.53 GB/s per port (section 4.1, specification section 10.6). |

The following checks are weaker than the rest of the verification.

| check                                               | what it leaves open                                                                                                                                                                                                                                   |
| --------------------------------------------------- | ----------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------------- |
| Window over a ring's middle MiB (RC-6)              | top_race_window_mid commits such a window while bursts are staged during a clean, but no burst waits for ring space, because filling its 3 MiB ring would take 49,152 lines.                                                                        |
| Record-ring enable racing bursts (RC-3)             | top_race_record_enable never changes REC_SIZE, so the rule that REC_PROD keeps the size of the grant is checked in ring_mgr_size_hold only.                                                                                                          |
| Consumer write in the cycle of an overwrite move    | top_race_cons_move finds the move cycle from earlier writes and assumes that identical bursts into an identically full ring move in the same cycle.                                                                                                  |
| Error-log order of two sources in one cycle         | top_race_errlog_two takes the cycle in which a DECERR sets its INT_CAUSE bit as the cycle it reaches the log, which the specification states for the refused consumer write only.                                                                    |
| MSHR progress bound                                 | Proved by k-induction (wait of 16 cycles or fewer) with waited stash ops and without correction pushes and visits, under the assumption that a waited stash op enters a line at most once in 12 cycles. Without that limit a wait of 17 cycles occurs. Only bounded (depth 28, wait of 14 cycles or fewer) with correction pushes and visits, and then without stash ops and with 4 of the 7 interlock stages. With both, the wait of one fill lasted to the end of every depth tried (up to 60). All at 2 MSHRs and 2 lines (2 queue entries in the bounded case). The proof models the issue stage's offer rule itself (Formal proofs, section 2). |
| Offer rule of the slice's issue stage               | slice_offer_wait bounds the cycles that a ready fill or replay spends behind requests and visits (0 in the specification, 14 to 35 with the rule removed by mutant M401). The whole wait of a fill is not bounded by a test, because a bound from the design's rules comes to hundreds of cycles. |
| Progress of the slice models                        | The liveness pass (`make model MODEL_SET=CHECK_ENDS=true MODEL_TIME=1200`) finds no error but runs outside `make model`, and shows only that every run can end.                                                                                       |
| Isochronous priority                                | top_iso_latency compares host read misses through an ISO window with the same run with the bit clear, at one load (hosts 0 to 2 with 64 reads open each on memory port 0). With 32 reads open per host the means differ by 0.1 cycle. The memory port's write and coalescing arbiters are checked on AW and at the slice input queues against a reference of the class rule (mem_port_wr_*, mem_port_order_*, test plan section 2.1), and the slice's write-back buffer issue order by unit assertions only. |
| Record-ring watermark interrupt                     | top_stash_rec_wmark reads INT_CAUSE and o_irq at quiet points only, so the cycle in which the cause is set is not checked at the top. |
| Two-slice build in the RTL testbench                | top_layout_target2, top_layout_random_1 and top_layout_stash_basic run the RTL of the layout build. The maintenance and stash-target tests pick slices 2 to 7 themselves and run at eight slices only. |
| Bandwidth regulation                                | Each top_bw_* entry runs one seed and one traffic mix. The overshoot check of every entry allows the specification's BW_OVERSHOOT of 24 lines charged to an empty hard partition, where the runs show at most 8. top_bw_soft checks only that B gains over soft A, because the specification gives no figure for soft mode. The proof of formal/bw takes the number of reads in flight past the hold from the specification, not from the RTL, and the vector proof of formal/bw_vec is bounded to 15 cycles at the shipped widths. The ISO bit of write-backs is checked only for ISO set on a normal line. |
| CI's time and processor time                        | CI's own run of commit 265cd0b passed in 3,284 s (54.7 minutes). A clean-clone `.ci/run` of commit 7532ddd with an empty HOME, on an 8-core machine that ran little else, took 50.2 minutes and 349 processor-minutes (341 user, 7.6 system) for lint, tests, elaboration and mutants, against a budget of about 150, so the budget is not met, and on two cores the run would not end within CI's 120 minutes. The test entries take about 310 minutes of simulation in all, the longest top_stash_random_2 (1,628 s) and top_stash_random_3 (1,084 s), and the mutant rows about 28. |
| Equivalence of the layout's top                     | The top's proof ties unit input bits that no cell reads and the routed top leaves undriven (three bits of the ring manager's i_win_active on this tree's layout, two response bits of host port 3 and one such bit on that of release 1.2), and 60 unit output bits that no reader uses keep the floorplan's dead-logic removal skipped (syn/README.rst). Narrowing those ports in the RTL would remove both. |
| Layout of this tree                                 | The layout figures come from one `make pnr` of commit df043e0, whose final report step was run again with the report script of commit d82699d, which times the inputs against their budget (section 4.4). `make pnr` of the final commit has not been run as one call. |
| Issue window and tag write stage                    | The slice tests check the order and data rules of the window by their effects at the slice's ports and by assertions in the RTL. The pipeline model of `make model` has windows of two entries per class, the tag write in stage 5 and the stash share with both write-back claims, but no maintenance or scrub visit, no aging in the host and stash arbiter, and never reaches a write stopped by a claim or the condition of the slot hold (doc/slice_model.rst, section 5). |
| Second stash port at full size                      | top_stash2_target runs 20,000 cycles in CI and top_stash2_target_full 200,000 cycles under `make regress`. The port-1 corner cases, SP-1, reset and random entries run on the test build only. |
| Coverage                                            | The test entries and mutant rows of `make regress` ran on the RTL of release 1.2, but its coverage step was not run to the end on it, and the coverage figures in section 4 are those of release 1.1. Coverage was not run on the capture RTL, whose tests are not yet in dv/coverage.list. The 1.2 files are in dv/coverage.list (the top_bw_* entries, the two-port fault mix, spill and commit-hold entries). |
| Trigger capture at the top | Each top_cap_* and top_capture_* entry runs one seed on the test build. top_cap_reset resets the block while a trigger is in its post phase, before any end burst can be granted, so a reset while a segment is closing is not checked. top_capture_target1 (full size, in `make regress`) was not run. A capture ring inside a register-race episode and host reads of lines stored after an unresolved trigger are outside the model (dv/model/hly_model.c) and no test makes them. CAP_MISSED saturation is checked only in regs_capture and regs_events, by forcing the counter. |
| Capture segment proof | formal/seg proves the assertions of hly_ring_seg by induction at two rings, with the end-burst decision left free and the register unit's trigger rule assumed from the specification. Five helper properties that tie the proof's model to the module have no simulator twin, and the grant-field assertions (a_grant_in_segment, a_whole_ring_grant, a_segments_in_range) run in simulation only (formal/README.rst section 6). |
| Mutants M016 and M022                               | They survive and are waived, with their reasons in dv/mutants/mutants.tsv.                                                                                                                                                                          |

## 7 Release

This tree is a pre-release of 1.3. Over release 1.2 it adds trigger capture, the fourth ring policy (specification
section 10.10): a capture ring is split into 2, 4, 8 or 16 segments, a CAP_TRIGGER write reserves a free segment,
the end burst after CAP_POST post-trigger lines moves capture there, and the old segment is locked at the end
burst's retirement until software frees it. Refused triggers answer PSLVERR, count in CAP_MISSED and raise
CAP_MISS, and each lock raises CAP_LOCK. Record word 10 gives the segment and the trigger-burst and end-burst flags.
The ring manager is split along its stages (decision, placement, segments, retirement and pointers), every register
word is decoded through a named layout of the register package, and the design review gained section 10 (TC-1 to
TC-3). top_capture_target1, target 1 at full size with its ring in capture, passed in one run on the capture RTL
before the host write mend below: TREADY never
low over 2,782 bursts at 25.6 GB/s, every record as the model, 19 triggers and 19 segments locked, and a locked
segment read back as the model. `make model` passes on the models of this tree.

In this tree an uncached WRAP write inside one line writes every beat up to an early WLAST (specification section
5.3, top_unc_wrap_wlast). Every assertion that reads an earlier cycle is held off in the cycle after a reset of any
length (top_reset_*, top_reset_sweep*, the *_r1 entries), and the MSHR unit's at-cap checks sample each partition's
own counts in the Verilator build too (top_bw_cap_fills). `make synth` fails on negative setup slack, and `make pnr`
on negative setup or hold slack at either corner, on unrouted nets and on routing DRC violations. Its full-size
`make synth` meets 450 MHz (section 4.4). Its layout build routes every net with no DRC violation and meets setup and
hold at WC and BC, with the clock tree's skew bounded at 60 ps and the inputs' hold repaired with a reserve of 30 ps
over their budget (syn/README.rst section 2). `make equiv` proves all 16 jobs on its routed netlist, and its eight
`make gls` tests pass, each log matching its RTL run. The host BFM and the bandwidth tests' read generators change
their state away from the sampling edge, so the simulator and the Verilator build send the same traffic, and with
that top_bw_isolation_slice misses the 2% isolation figure (section 5). Release 1.3 is not closed: that figure and
CI's processor time (section 6) are missed, and coverage and the rest of `make regress` have not been run on it.

Release 1.2 is the RTL of commit 304525d. Over release 1.1 it adds the slice issue window of four entries per class
with the tag write in stage 5 (specification section 16.3), the second stash port with its own channels and record
ring, ring ownership by port and the shared ring decision stage (specification sections 2.3 and 10), the stash share
of a loaded slice with its owed fills and write-back claims, returned fills in the MSHR cap (specification sections
16.3 and 17.4), the isochronous-first rule as one assertion of the common arbiter, the MSHR hold exemption kept as a
count per MSHR, unit ports narrowed to the fields that other units read (syn/README.rst section 5), and sections 8
and 9 of the design review. Its full-size synthesis meets 450 MHz, and one uninterrupted `make pnr` of its layout
build meets setup at WC and hold at BC with no routing DRC violation (section 4.4). `make equiv` proved 15 of its 16
jobs, the crossbar's job being refused for two unread output bits left without a driver (section 5). The test
entries and mutant rows of `make regress` pass on it. Its routed netlist passes the eight tests of `make gls`, each log
matching its RTL run. Its `make coverage` has not been run to the end, so release 1.2 is closed on every figure but
the crossbar's equivalence job and coverage, whose figures in section 4.3 are those of release 1.1.

Release 1.1 added per-partition bandwidth regulation on the memory ports (specification section 17), the isochronous
class in every request arbiter up to the memory ports, input registers at every port ahead of any decode, and port
budgets of the layout build that follow the block's own clock tree at each corner. Its layout build meets setup at WC
and hold at BC with no routing DRC violation, and its routed netlist is proved equal to the RTL unit by unit and at
the top, after reset (section 4.4).

The tree does not contain records that merge timestamps across channels.
