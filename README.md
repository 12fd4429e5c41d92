# Banihal-LLC

Banihal-LLC is a shared last-level cache for a multi-tenant SoC, written in
Verilog-2005. It is built from identical slices, each with its own AXI4 slave
port from the interconnect and its own AXI4 master port to memory, and it
partitions capacity, miss buffers and memory bandwidth among 32 partition IDs
(PARTIDs). One RTL source gives two variants:

| variant | capacity | slices | AXI data | PARTIDs | partition controller |
|---|---|---|---|---|---|
| srv | 16 MiB | 8 x 2 MiB | 256 bits | 32 | yes |
| edge | 4 MiB | 4 x 1 MiB | 128 bits | 16 | no |

Both are 16-way with 64-byte lines and run on one clock near 384 MHz.

```
             upstream AXI4 (one port per slice)                 APB4   sideband
                   |                                              |       |
   +---------------v----------------------------------+     +-----v-------v---+
   | bll_slice                                        |     | bll_regs        |
   |  bll_ingress --> bll_tagpipe --> bll_data        |<--->| shadow/active,  |
   |   (ROB, write   (T0..T4, tags,   (4 banks,       | cfg | COMMIT, epochs, |
   |    buffer, IDs)  victims)         SECDED, RMW)   | bus | error log, IRQ  |
   |        ^          |  |  |           |            |     +--------^--------+
   |        |          |  |  +-> bll_umon (monitors)  |              |
   |        |          |  +----> bll_occring <--------+-- ring --+   |
   |        |          v                   |          |  to the  |   v
   |        +------ bll_mshr <-------------+          |  other   | bll_pctl
   |                (MSHRs, fill queue,               |  slices  | (srv only,
   |                 writeback buffer)                |          |  reads the
   |                      |                           |          |  monitors)
   |                  bll_egress     bll_cfgstop      |
   |                  (token buckets)                 |
   +----------------------|---------------------------+
                          v
                 memory AXI4 (one port per slice)
```

## Documents

- [doc/interface.rst](doc/interface.rst): ports, registers and ordering rules, the
  specification that tests are written from
- [doc/architecture.rst](doc/architecture.rst): the microarchitecture
- [doc/design_review.rst](doc/design_review.rst): review findings and the tests that cover them
- [doc/protocol_models.rst](doc/protocol_models.rst): the Murphi models of the ordering protocol
- [doc/testplan.rst](doc/testplan.rst): the test plan and its cover points
- [doc/known_issues.rst](doc/known_issues.rst): what does not work yet, and why
- [sw/bll_regs.h](sw/bll_regs.h): the register map for software

## Running the checks

The tools are Verilator 5.052, Yosys with read_slang, SymbiYosys, slang,
Verible and Python 3 with the packages pinned in `dv/requirements.txt`.

```
make lint  VARIANT=srv            # Verilator -Wall and slang
make test  VARIANT=srv            # the srv share of the CI suite
make test  VARIANT=edge TESTS=test_regs SEED=11
make regress                      # every unit and top-level test of both variants, before a release
make elab  VARIANT=srv            # Yosys: latches, loops, undriven nets
make coverage                     # line, branch and cover point coverage of both variants' CI suites
make model                        # Murphi protocol models (rumur), outside CI
make formal                       # SymbiYosys proofs on bll_mshr and the T4 refusal lists at small sizes
make mutants VARIANT=srv          # planted faults against their tests (IDS=3,7 for some rows)
make synth VARIANT=srv            # ASAP7 synthesis and slow-corner timing, outside CI
make pnr FLOW_HOME=/opt/orfs/flow # ASAP7 layout of the controller units, bll_occring and the slice units, outside CI
make pnr_grt FLOW_HOME=/opt/orfs/flow PNR_BLOCKS=bll_pctl_score  # figures of a stopped layout run after global routing
make pnr_hold FLOW_HOME=/opt/orfs/flow PNR_BLOCKS=bll_pctl_curve  # endpoints near zero hold slack in the flow's synthesized netlist
make pnr_ring FLOW_HOME=/opt/orfs/flow                            # the ring path between two routed bll_occring stops
make gate VARIANT=srv GATE_TOP=bll_pctl  # synthesized netlist from X through reset in Icarus, outside CI
bash .ci/run                      # what CI runs: lint, test with coverage, elab and formal for both variants, and the CI mutant rows
```

`make test` builds each test area once per variant and starts its tests as
soon as that build is done, one process per test function. Named tests
(`TESTS=...`) run in the variant asked for.

CI runs a share of the suite, which `dv/ci_tests.txt` sets. A top-level
test runs in edge, because most of the logic is the same in both variants
and the edge top builds and runs its tests in less than half the CPU time
of the srv top. It runs in srv as well where srv behaves differently (the
partition controller, PARTIDs 16 to 31, the register map) or where it
measures a target at srv sizes (hit latency, R busy, miss and writeback
bandwidth, isolation, quotas). A unit test runs on its srv build, so the srv
parameters of every unit are covered. A new test follows these defaults
until it gets a line in the file. A test that leaves CI for `make regress`
gets a line that gives its CPU seconds, and the known issues list it. `make
regress` runs every test of both variants, the long runs included, and must
pass before each release.

`make synth` needs `FLOW_HOME` to point at the OpenROAD flow, whose ASAP7
platform gives the cell and macro libraries.

`make coverage` merges the Verilator line and branch counts of every test run
of both variants' CI suites with `verilator_coverage` and reports them for
`rtl/` without the bound checkers, together with the hit counts of the test
plan's cover points. Every exclusion is a line of
`dv/coverage_exclusions.txt` with its reason. The goal is 90% of the lines
and of the branches, and every cover bin hit. A figure below 90% passes only
at or above the floor listed for it in `dv/coverage_known_misses.txt`, and a
bin never hit must be listed there too. Missing, cut or unreadable data fails
the target. CI runs its share of the suite on the coverage builds, so one build
of each top and of each unit harness serves the tests and the report, which
names the suite and every test run it merged. The goal holds on that share
alone, so a test that leaves CI must not take coverage with it. The mutant
rows and `make regress` build without the counters.

## CI time

CI must finish within 100 minutes on a machine with two cores. The figures
below are wall times after set-up (apt and pip), from a fresh clone with an
empty `HOME`.

| Run | Machine | Result | Time | Measured by |
|---|---|---|---|---|
| CI suite on the tree with the open lines of waiting misses (commit fe1b37b) | two cores of the build machine (`taskset -c 0,1`, so `JOBS=2`), beside the netlist checks on the other six for its first 45 minutes | 476 passed, 0 failed: 426 test runs with 2 known failures (the srv `test_isolation_stream` and `test_isolation_other_sets`, listed in Measured results), 46 mutant rows (43 killed, row 16 proved equivalent, rows 22 and 26 waived), lint and elab of both variants, coverage (99.6% lines, 98.3% branches, 74 of 74 bins) and formal | 4,743 s (79 min) | `bash .ci/run` |
| `make regress` of an earlier tree of this release | six cores of the build machine (`taskset -c 2-7`, `JOBS=4`) | 620 passed, 0 failed, 6 known failures | 3,336 s (56 min) | `make regress SEED=1` |

The run was made on a fresh clone of commit fe1b37b. Its later commits
change documents only. `make regress` was not run on this tree. The run's
compiler cache started empty (36% hits within the run).

The stages of the run overlap, so each has its own wall time and the time
after the start of CI at which it finished.

| Stage | Own wall time | Finished after the start of CI |
|---|---|---|
| `make elab VARIANT=edge` | 494 s | 494 s |
| `make lint VARIANT=edge` | 560 s | 560 s |
| `make formal` (seven tasks) | 589 s | 589 s |
| `make elab VARIANT=srv` | 1,113 s | 1,113 s |
| `make lint VARIANT=srv` | 1,664 s | 1,664 s |
| tests of both variants on coverage builds | 4,159 s | 4,159 s |
| coverage merge | 10 s | 4,169 s |
| mutant rows | 4,743 s | 4,743 s |

## What works on main

- Both variants from one source: eight or four slices, each with the ingress
  (ROB, write buffer, per-ID order, retries), the tag pipeline (SECDED tags,
  SRRIP, partition-aware victims, shared-read interlock), MSHRs with the fill
  queue and the writeback buffer, SECDED data banks with read-modify-write,
  and the memory egress with per-PARTID token buckets on line reads and
  writes.
- Reads and writes, hits and misses, merges into pending misses, full-line
  write allocation, partial-write write-through, WRAP and narrow bursts,
  error bursts, ECC correction and the uncorrectable-error rules, memory
  error and poison handling.
- The register block with shadow and active configuration, COMMIT at epoch
  boundaries with its rejection rules, per-slice counters, the error log and
  interrupts, and the C header in `sw/bll_regs.h`.
- The occupancy ring: exact per-slice counts, whole-cache views and quota
  flags with a slack of 8 lines each way, widened to 32 upward for one PARTID
  per slice while it is far below its ceiling.
- Token-bucket regulators on memory reads and writes per PARTID.
- The utility monitors in every slice.
- The partition controller in srv: all seven decision steps on one
  sequential divider, with up to 13 candidate rounds scored in step 7, its
  registers, and updates of the chosen round through the shadow registers
  and COMMIT.
- The maintenance engine in every slice: clean, invalidate and clean and
  invalidate by range, PARTID, way or all with `MAINT_DONE` after the walk's
  writebacks and racing fills, forced reclaim after a lowered ceiling, and
  the background scrubber.
- I/O stashing: whole-line stash writes allocate within a per-PARTID stash
  quota in each slice and fall back to memory when it is full, with the
  stash hit, unread and fallback counters and the stash occupancy.

## Measured results

Seed 1, from the run of `bash .ci/run` on commit 73873ac given under CI
time (coverage builds), both variants unless noted. Figures of tests that CI does
not run come from `make test` on this release's tree, which runs the same
cycles as the coverage build at one seed. Each figure names the test that measured it (`make test
VARIANT=... TESTS=...`).

| Figure | Target | srv | edge | Measured by |
|---|---|---|---|---|
| Hit latency, AR to first R beat | at most 14 cycles | 12 | 14 | `test_hit_latency` |
| R channel busy, all-hit reads over 16 IDs | at least 90% per srv slice | 97.2% | 98.8% | `test_r_busy_all_hits` |
| R turns: stream bursts that a read hit of another PARTID waits for behind a stalled R, besides the one on the channel | at most one | 0 in each of 4 rounds (`make test`, not in the CI share) | 0 in each of 4 rounds | `test_r_partid_round_robin` |
| R turns with RREADY dropped on a burst's last beat, 12 rounds, counted from the hit's first row | at most one | worst 1 | worst 1 | `test_r_stall_last_beat` |
| Miss bandwidth at the target set-up: whole-line reads over 64 sets, 120 open over 32 ARIDs, memory answering 197 cycles after AR, AR handshakes in 1,800 cycles after a 700-cycle ramp | 0.32 lines a cycle per srv slice (edge: port kept busy, 0.24) | 0.321 | 0.250 | `test_line_miss_bandwidth` |
| Miss bandwidth, single-beat reads over 1,152 sets, steady window after the first 128 fills | as above | 0.322 | 0.250 | `test_miss_bandwidth` |
| Miss bandwidth of `bll_mshr` alone, four PARTIDs without reservations (one PARTID: 0.3250) | 0.32 | 0.3135 at a 197-cycle and 0.3085 at a 200-cycle last R beat (missed) | | `test_miss_bandwidth_unit` |
| Writeback bandwidth at the target set-up, every miss evicting a dirty line, B 195 cycles after the last W beat, AW handshakes in the same window | 0.32 lines a cycle per srv slice (edge: 0.24) | 0.321 | 0.249 | `test_line_writeback_bandwidth` |
| Writeback bandwidth, single-beat reads, the same window as `test_miss_bandwidth` | as above | 0.321 | 0.250 | `test_writeback_bandwidth` |
| Isolation, the Targets table's set-up (16,384-line reuse set over every slice): hit rate solo and mixed | within 2 points of solo | 100% and 100%, set-up not met (aggressor 0.282 to 0.283 against 0.29) | 100% and 100% | `test_isolation_target` (`make regress` only) |
| Isolation, the Targets table's set-up: mean read latency | within 15% of solo | 13.00 to 13.68, +5.2% | 17.00 to 19.20, +13.0% | `test_isolation_target` (`make regress` only) |
| Isolation regression check (128 tenant lines of slice 0, the test plan's hypervisor set-up): mean read latency, aggressor in the same sets | within 15% of solo | 13.0 to 15.0, +15.3% (missed) | 17.0 to 19.4, +13.9% | `test_isolation_stream` |
| The same, aggressor in other sets | within 15% of solo | 13.0 to 14.1, +8.3% | 17.0 to 19.3, +13.3% | `test_isolation_other_sets` |
| The same: aggressor line reads a cycle, same and other sets | full miss bandwidth, at least 0.29 (edge 0.22) | 0.277 and 0.278 (missed) | 0.249 and 0.249 | `test_isolation_stream`, `test_isolation_other_sets` |
| Isolation stress, aggressor unconfigured with 96 reads outstanding: mean read latency, same and other sets | reported only | 13.0 to 19.9 and 18.3 | 17.1 to 26.2 and 25.8 | `test_isolation_stress_same_sets`, `test_isolation_stress_other_sets` |
| Quotas: worst whole-cache overshoot of a ceiling, evenly spread addresses | at most 8 lines per slice (64 srv, 32 edge) | 6 lines | 1 line | `test_quota_even` |
| Quotas: the same, skewed addresses | as above | 5 lines | none (1 under) | `test_quota_skewed` |
| Quotas: the same, one slice | as above | none (21 under) | none (1 under) | `test_quota_one_slice` |
| Controller fair speedup against the reference search, 40 mixes | at least 95% on every mix | worst 0.956, median 0.997, 40 of 40 mixes at 95% | no controller | `test_mix_quality` |
| Controller QoS no worse than -5% | on at least 95% of mixes | 40 of 40 mixes | no controller | `test_mix_quality` |
| Controller decision time | at most 20,000 cycles | worst 12,539, median 8,586 | no controller | `test_mix_decisions` |
| Protocol models | no error | no error at the reduced size, and the one-number blocked bit fails as it must | | `make model` |
| Formal checks on `bll_mshr` (one MSHR, fill-queue entry or waiting miss per line in every cycle, no MSHR for a locked waiting miss, one retirement per fill, reservation progress, the wait queue's budget compares) | every task PASS, unbounded | 5 of 5 tasks PASS: budget proved (`abc pdr`) at 4 MSHRs and, with the wait queue's compares, at 2; table checked to 10 cycles only (`smtbmc`, 2 MSHRs, 2 fill-queue entries, 2 waiting misses), not proved (known issues) | | `make formal` |
| Formal proof of per-ID write order at T4 (refusal lists and their bound) | every task PASS, unbounded | prove and cover PASS (`abc pdr`), 2 ID slots, 3-bit sequence numbers, 2 locks | | `make formal` |
| Planted faults, rows run in CI | all killed or settled | 46 of 46 killed or settled in the `bash .ci/run` under CI time (43 killed, row 16 proved equivalent, rows 22 and 26 waived, argued equivalent) | | `make mutants` |
| Line and branch coverage of `rtl/`, CI suite of both variants merged | at least 90% each, and every cover point bin hit | 99.6% of lines, 98.3% of branches, 74 of 74 cover bins, from the test runs of the CI suite in the `bash .ci/run` under CI time | | `make coverage`, from the test runs of `bash .ci/run` |

The last two rows come from the same run. The missed targets and the failing tests are
listed in [doc/known_issues.rst](doc/known_issues.rst).

## Synthesis and timing

`make synth` maps the design to ASAP7 RVT cells with Yosys (read_slang,
hierarchy kept) and times it with OpenSTA at the slow corner (SS, 0.63 V,
100 C) at 384 MHz (2,604 ps). Carries are built as Kogge-Stone trees. Every
RAM wrapper over 4,096 bits is tiled with the platform's fakeram7 and
fakeregfile macros, which are black boxes timed from their Liberty files.
`bll_top` only wires the slices, the register block and (in srv) the
partition controller together, so a slice, `bll_regs` and `bll_pctl` are
synthesized and timed apart, and `SYNTH_TOPS` can name a single unit instead
(`make synth VARIANT=srv SYNTH_TOPS=bll_mshr`).

Synthesis and layout read the same constraints, `syn/bll.sdc`. AXI, APB and
interrupt ports get 30% of the cycle as maximum input or output delay. The
ports that a slice, `bll_regs` and `bll_pctl` share, the maintenance ports
(`mt_*`, `scrub_interval`) and the ring ports between neighbouring slices
(`ring_in_*`, `ring_out_*`) get half a cycle on each side, so a path through
two of these blocks still fits one cycle at the top.

The minimum delays hand every port over 102 ps after the ideal clock edge.
An output's hold check asks for an external hold of 52 ps (2% of the cycle),
to which OpenSTA adds the 50 ps clock uncertainty, so every output must hold
its old value until 102 ps. Every input is timed as changing no earlier than
that. The sending block's run thus checks a path between two blocks up to the
hand-over and the receiving block's run checks it from there, at both
corners. The rule covers every port and not only the shared ones, because the
units of a slice are laid out alone and most of their ports are nets between
units. It takes the top's clock to reach every block's `clk` pin within the
clock uncertainty. One figure serves both corners, so a receiving block pads
its inputs for its own clock tree at the slow corner, where the tree is
slowest. For example, an input that goes straight into a flop needs a delay
of at least that flop's clock insertion delay plus its hold time, less 52 ps,
in the block. `make pnr_ring` times the ring between two routed
`bll_occring` stops at each corner directly (Layout).

A unit timed alone has 30% on each of its ports, so its port-to-port paths
are only indicative until the slice is timed. The timing script stops when OpenSTA's
`check_setup` finds a port without delays or an endpoint without a clock.
`rst_n` is the one timing exception in synthesis: it fans out to every
control flop and gets its buffer tree only at placement, so it is left out
of the synthesis timing and timed by the layout flow.

The figures are from synthesis without placement or wire load. The flow
stops when the netlist holds an unmapped internal cell (a `$`-prefixed
type), and the summary script fails when a report section is missing or a
line is not understood.

Both slices were synthesized on the current tree, with `make synth
VARIANT=srv SYNTH_TOPS=bll_slice` and `make synth VARIANT=edge
SYNTH_TOPS=bll_slice`. `bll_regs` and `bll_pctl` come from `make synth
VARIANT=srv` and `VARIANT=edge` of an earlier tree of this release, whose
later changes do not touch them. Both slices meet 384 MHz, the srv slice
with 37 ps to spare and the edge slice with 22 ps.

| Block | Cells | Flops | Macros | Area (um2) | Worst slack (ps) | Worst path |
|---|---|---|---|---|---|---|
| srv `bll_slice` | 1,037,229 | 144,755 | 256 x fakeram7_2048x39, 8 x fakeram7_256x32, 144 x fakeram7_256x34, 39 x fakeregfile_128x64, 36 x fakeregfile_32x46, 29 x fakeregfile_64x64 | 1,075,172 | 37 (TNS 0 over 174,611 endpoints) | a data bank's slot flop into the ingress read side |
| edge `bll_slice` | 891,851 | 132,225 | 128 x fakeram7_2048x39, 4 x fakeram7_256x32, 72 x fakeram7_256x34, 42 x fakeregfile_128x64, 24 x fakeregfile_32x46, 20 x fakeregfile_64x64 | 597,548 | 22 (TNS 0 over 150,227 endpoints) | an ingress read side flop into the ingress PARTID level |
| srv `bll_regs` | 86,997 | 16,813 | none | 13,204 | 40 | `slice_partid_err` into the PARTID error count |
| edge `bll_regs` | 48,188 | 9,149 | none | 7,245 | 9 | an APB address bit into the epoch pulse |
| `bll_pctl` | 76,139 | 8,637 | 5 x fakeregfile_32x46 | 10,013 | 357 | a `bll_pctl_plan` sequencer flop into `bll_pctl_mul` |

The units of the two slices, from the same runs:

| Unit | srv cells | srv flops | srv worst slack (ps) | edge worst slack (ps) | Worst path (srv) |
|---|---|---|---|---|---|
| `u_mshr` | 280,559 | 30,856 | 99 | 121 | a `bll_tagpipe` flop into the write records |
| `u_data` | 207,602 | 36,006 | 344 | 360 | an update queue head through the queue choice, the sequencer and the ECC encoder into the issue stage |
| `u_ingress` | 199,804 | 24,628 | 37 | 22 | a data bank's slot flop into the ingress read side |
| `u_tagpipe` | 118,993 | 20,480 | 411 | 357 | a T3 compare flop into a `bll_tagpipe` flop |
| `u_umon` | 69,274 | 10,167 | 546 | 691 | a configuration read address into the monitors |
| `u_occring` | 60,611 | 6,567 | 454 | 386 | `ring_in_base` into the ring stop |
| `u_cfgstop` | 50,660 | 10,729 | 607 | 579 | `err_ready` into the configuration stop |
| `u_egress` | 39,594 | 4,280 | 132 | 309 | a `bll_mshr_table` flop into the egress |
| `u_stash` | 8,197 | 672 | 209 | 324 | a T3 compare flop into the stash counts |
| `u_maint` | 1,488 | 244 | 596 | 781 | `scrub_interval` into the scrubber |

The worst slack of the slices moved as follows over this release's runs of
the same targets:

| Tree | srv | edge |
|---|---|---|
| Before the changes of this release | not finished | -795, from the fill queue through `mshr_fq_ok` into the ingress PARTID level |
| MSHR credit from a register, MSHR budget with the free held a cycle, free ROB entry from a scan, R turns under stalls, fill rows | -492, in the R channel's pick | -312, the same |
| R channel picks made for both outcomes of the take guess | -274, into a write record | -246, the same |
| Free write records picked ahead of the T4 operation, records compared with the operation line and the conversion line side by side | -25, into a write record | -70, into the ROB's read side |
| The ingress entry level back on `mshr_fq_ok` and `mshr_wbb_ok` as they arrive (released) | -7, into a bank read queue | -32, into the ROB's read side |
| Fills give way to reads in the data banks | -47, from the T4 victim choice through `dop_way` into a bank's key compare | 1, into a write record |
| Each data bank's own copy of `dop_way` and `dop_op` | -1, into the blocked MSHRs | not run |
| Read links matched on the operation line alone, and EVICT's victim line compared beside it | 37, in the R channel | -21, through the conversion line into a write record |
| The same, with the conversion picking between the fill queue's line match and the victim line match by its kind (reverted) | -128, from the T4 line buffer index through the fill flags and the conversion kind into a write record | -102, the same |
| Read misses waiting for an MSHR with the staged hand-over, write IDs in the egress, 96 records in srv compared with the operation, victim and fill queue lines apart, each match reduced before the pick | 28, in the R channel | -6, from a data bank into the ingress read side |
| A waiting miss leaves its line open: the T2 compare carried to T4 in the wait queue, marks and MSHR records for write-throughs | 37, from a data bank into the ingress read side | 22, from the ingress read side into its PARTID level |

The step that put the ingress entry level back on the MSHR levels changed
only the ingress issue side, so the smaller figures of the other units in
that run are synthesis variation. The step after the give-way changed only
`bll_data`. Its worst path, into the blocked MSHRs of the write records, has
the same start, end and slack as in the run before it. The last two steps
changed only the write records and, in the reverted one, the fill queue. The
srv R channel path that now leads (+88 ps before, +37 ps) and the edge egress
path (+242 ps before, 0 ps) run through neither, so their change is synthesis
variation. The reverted step gained in `bll_mshr` alone (below), but in both
slices the T4 line buffer index then took about 300 ps to drive its load, and
the fill flags behind it reached the records late. The last step changed only `bll_mshr`
and one connection in the slice. The ingress paths that now lead (in edge
the data bank path that missed by 6 ps before has 47 ps) run through
neither, so their change is synthesis variation.

Units timed alone show the same changes with their ports at the unit
budget. `make synth VARIANT=srv SYNTH_TOPS=bll_ingress` goes from -1,074 ps
(the MSHR credit into the PARTID level) to +201 ps in the PARTID level, and
the R channel from -550 to +36 ps. `make synth VARIANT=srv
SYNTH_TOPS=bll_mshr_alloc` with the T4 fields at 1,600 ps (`SYNTH_EXTRA_SDC`)
goes from -202 to +38 ps. `make synth VARIANT=srv SYNTH_TOPS=bll_data`
with `dop_way`, `dop_op` and `dop_valid` driven by an AO221x1 at 1,457 ps
(`SYNTH_EXTRA_SDC`), as the T4 decision drives them in the slice, goes from
-27 to +381 ps on the paths from those ports. The netlists of `make synth
VARIANT=srv SYNTH_TOPS=bll_mshr` before and after the read-link step, timed
with the victim line and owner driven by an AO21x1 at 1,489 ps,
`mop_installed` and `mop_victim_dirty` by a BUFx2 at 1,497 ps and the other
T4 fields at 1,600 ps (`SYNTH_EXTRA_SDC`), give +29 and +201 ps on the worst
path from the victim line into the write records and -24 and +63 ps from the
two flags. The reverted step's netlist gives +199 and +180 ps. These are
OpenSTA's worst paths from each group of ports, which the summary of `make
synth` does not list. The unit runs' remaining
negative slack is on port paths, which the slice runs time against their
real sources.

## Layout

`make pnr` takes blocks through the stock OpenROAD flow on ASAP7, from
synthesis to the routed and filled layout, with one flow configuration
(`syn/pnr/config.mk`) and the synthesis constraints (`syn/bll.sdc`).
`PNR_BLOCKS` names the blocks to run, one after the other, each in its own
folder under `build/pnr`. Every block is timed at the slow corner (SS, 0.63 V,
100 C) and the fast corner (FF, 0.77 V, 25 C) at 384 MHz. The fakeram7 and
fakeregfile macros have a single timing view, which both corners use. After
the flow, `syn/pnr_report.py` prints one row per block and fails when a
report is missing, a line is not understood, a slack is negative, a net is
left unrouted or the router leaves a DRC violation.

A block past 40,000 cells is run at reduced size or unit by unit, so that a
run stays below about 50,000 cells in the flow's synthesis, and below 30,000
when two runs share the machine. The configuration gives each reduced block
its parameters (`VERILOG_TOP_PARAMS`) and the reason for them.

| Block | Cells in synthesis (srv) | How it is run |
|---|---|---|
| `bll_pctl` | 76,273 | unit by unit at srv sizes: `bll_pctl_curve`, `bll_pctl_plan` (with `bll_pctl_round`), `bll_pctl_regs`, `bll_pctl_score`, `bll_pctl_update`, `bll_pctl_mul` and `bll_pctl_div`. The decision sequencer and input capture in `bll_pctl` itself (about 20,600 cells) are not laid out. |
| `bll_occring` | 60,436 | at edge sizes (`NUM_SLICES` 4, `PARTID_W` 4) |
| `bll_regs` | 86,997 | with 4 PARTIDs (`PARTID_W` 2) and the srv 8 slices. The outputs into the slices other than `cfg_shadow` come from the same flops and logic at any PARTID count, and `cfg_shadow` carries 4 of its 32 rows. |
| `bll_slice` | 970,554 at 2 MiB | unit by unit at 256 KiB (`SET_W` 8), each unit with the other parameters that the srv slice gives it. At that size the tag is three bits longer than the tag entry holds (known issues). `bll_maint` is run whole and `bll_cfgstop` with 8 PARTIDs. `bll_tagpipe` is run as `bll_tagpipe_admit`, `bll_tagpipe_compare`, `bll_tagpipe_scope` and `bll_tagpipe_decide`, and `bll_tagpipe_rows` as one of its four bank write queues (`bll_tagpipe_wq`). The logic of `bll_tagpipe` and `bll_tagpipe_rows` outside these units is not laid out. |

A unit laid out alone has 30% of the cycle on each port that is not in the
shared-port rule, as in synthesis. The rule matches ports by name, so a
unit's `mt_*` ports get half a cycle on each side even where they are nets
inside the slice, and a path that runs straight from such an input to such
an output has no time left for its logic. Every input starts at the 102 ps
hand-over (Synthesis and timing), so hold repair delays the paths from the
inputs by up to the block's own clock insertion delay, and a block with
many flops fed straight from its inputs needs many hold buffers.

The flow's own synthesis gives these sizes (cells before placement). They
come from the flow's first step, within `make pnr PNR_BLOCKS=...` or run
alone as the flow's `synth` target in the same build folder.

| Block | Parameters | Cells |
|---|---|---|
| `bll_maint` | `SET_W` 8 | 1,495 |
| `bll_tagpipe_scope` | `SET_W` 8 | 3,327 |
| `bll_mshr_fq` | srv | 6,085 |
| `bll_pctl_score` | srv | 6,384 |
| `bll_tagpipe_compare` | `SET_W` 8 | 7,325 |
| `bll_pctl_regs` | srv | 8,898 |
| `bll_stash` | srv | 9,887 |
| `bll_tagpipe_wq` | `SET_W` 8 | 13,634 |
| `bll_pctl_plan` | srv | 15,123 |
| `bll_tagpipe_admit` | `SET_W` 8 | 17,330 |
| `bll_regs` | `NUM_SLICES` 8, `PARTID_W` 2 | 22,787 |
| `bll_pctl_curve` | srv | 23,976 |
| `bll_tagpipe_decide` | `SET_W` 8 | 24,598 |
| `bll_egress` | `PARTID_W` 4 | 28,985 |
| `bll_occring` | `NUM_SLICES` 4, `PARTID_W` 4 | 32,209 |
| `bll_regs` | `NUM_SLICES` 4, `PARTID_W` 3 | 33,091 |
| `bll_regs` | `NUM_SLICES` 8, `PARTID_W` 3 | 34,337 |
| `bll_cfgstop` | `SET_W` 8, `PARTID_W` 3 | 35,818 |
| `bll_egress` | srv, before the write IDs and the staged read | 38,240 |
| `bll_tagpipe_rows` | `SET_W` 8 | 59,772 |
| `bll_cfgstop` | `SET_W` 8, `PARTID_W` 4 | 66,260 |
| `bll_umon` | `SET_W` 8 | 67,701 |
| `bll_cfgstop` | `SET_W` 8, `PARTID_W` 5 | 67,931 |
| `bll_tagpipe` | `SET_W` 8 | 155,639 |

Hold repair aims at 20 ps above zero (`HOLD_SLACK_MARGIN`), because the fast
corner is only timed after detailed routing and a routed block once came out
at -2 ps without the margin. It may insert hold buffers up to 20% of the
instances, and the flow stops on RSZ-0060 when it needs more.
`bll_pctl_regs` and `bll_occring` aim at 10 ps, because at 20 ps repair
after clock tree synthesis stalled on one endpoint and ran into that limit.
`bll_pctl_curve`, `bll_pctl_update`, `bll_tagpipe_admit`,
`bll_tagpipe_compare`, `bll_tagpipe_wq`, `bll_regs` and `bll_egress` aim at
zero, and all
of these but `bll_pctl_update` are placed at 50% utilization instead of 40%,
for a shorter clock tree. The SDC's 50 ps clock uncertainty holds for
hold checks as well, and at the fast corner a flop's clock to output (about
47 ps) only just covers it, so most flop-to-flop paths without logic sit
just above zero. With the earlier input minimum of 391 ps, `make pnr_hold
PNR_BLOCKS=bll_pctl_curve` counted 4,093 endpoints of that unit below 20 ps
at the fast corner with ideal clocks, 3,689 of them below 2 ps, and the same
target counted 3,414 in `bll_tagpipe_wq` and 2,843 in `bll_tagpipe_admit`.
Repairing all of them to 20 ps needed more hold buffers than the limit.

The table below was printed by `syn/pnr_report.py` over the build folders
of the finished runs with the present constraints, one `make pnr PNR_BLOCKS=<block>
FLOW_HOME=/opt/orfs/flow` with `NUM_CORES=2` per block. `bll_maint` and
`bll_pctl_score` ran on the tree of commit f51f00f, `bll_pctl_mul` on
8109133, `bll_pctl_regs` and `bll_pctl_div` on 4be78ee, `bll_pctl_curve` on
ecd523d, `bll_tagpipe_scope` on 9ddb794, `bll_tagpipe_compare` on
0046a75, `bll_mshr_fq` on 6ec7f97 (with the waiting misses, the staged
hand-over and the write IDs) and `bll_stash` on 5f10bde. The RTL of
each block and `syn/bll.sdc` are the same on its tree and on this one, and
the commits in between change only the settings of other blocks, the hold margin or the
utilization of blocks that were run a second time, and the scripts. The
open lines of waiting misses changed the wait queue, table, line buffers and
write records of `bll_mshr` and one connection in `bll_slice`. None of these
is laid out, so no layout was run again for that change. Its timing is that
of the slice syntheses (Synthesis and timing). The
script ends on a miss for `bll_maint`, `bll_pctl_curve` and
`bll_tagpipe_compare`. Cells leave out fill, tap and decap cells, and
slacks are the worst over all paths at each corner after routing and
extraction. Run time is the sum of the flow's steps on the shared 8-core
build machine, which ran up to two layouts at a time beside syntheses and
test builds.

| Block | Cells | Macros | Area (um2) | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) | Unrouted nets | DRC | Run time (min) | Peak memory (GB) |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `bll_maint` | 2,238 | 0 | 282 | -549 | -280 | 24 | 18 | 0 | 0 | 10 | 1.5 |
| `bll_pctl_regs` | 11,002 | 0 | 1,212 | 63 | 271 | 25 | 8 | 0 | 0 | 38 | 3.4 |
| `bll_pctl_score` | 8,118 | 0 | 934 | 162 | 608 | 30 | 16 | 0 | 0 | 44 | 2.6 |
| `bll_pctl_mul` | 3,303 | 0 | 418 | 500 | 1202 | 51 | 12 | 0 | 0 | 11 | 3.1 |
| `bll_pctl_div` | 1,641 | 0 | 197 | 1163 | 1492 | 25 | 16 | 0 | 0 | 6 | 1.3 |
| `bll_pctl_curve` | 28,237 | 5 | 4,249 | 144 | 317 | 49 | -2 | 0 | 0 | 60 | 8.1 |
| `bll_tagpipe_scope` | 3,812 | 0 | 425 | 234 | 649 | 98 | 45 | 0 | 0 | 5 | 1.3 |
| `bll_tagpipe_compare` | 10,687 | 0 | 1,422 | 393 | 728 | 9 | -2 | 0 | 0 | 27 | 3.2 |
| `bll_mshr_fq` | 6,769 | 0 | 819 | 54 | 282 | 28 | 20 | 0 | 0 | 84 | 3.8 |
| `bll_stash` | 11,071 | 0 | 1,297 | 1156 | 1507 | 52 | 18 | 0 | 0 | 20 | 3.4 |

`bll_maint` misses setup only on paths that run straight from its `mt_*`
inputs to its `mt_cmd_*` outputs, worst `mt_lo_line[21]` to `mt_cmd_busy`.
These ports are nets inside the slice (see above). `bll_pctl_curve` and
`bll_tagpipe_compare` miss hold at the fast corner by 2 ps after their
second runs, on a path inside the block (known issues). Both are listed
misses.

The other runs stopped in clock tree synthesis, when hold repair reached
its limit of buffers (RSZ-0060), except the second run of `bll_regs`, which
stopped in global routing. Each block had at most two runs. The slack is
the worst hold slack left when repair stopped, with parasitics estimated
from placement, from the flow log (`4_1_cts.log`). `make pnr_grt` has no
route to read for these runs.

| Block | First run | Second run |
|---|---|---|
| `bll_occring` | margin 20 ps, stopped at -150 ps after 6,657 buffers | margin 10 ps, stopped at -114 ps after 6,664 buffers |
| `bll_pctl_regs` | margin 20 ps, stopped at -13 ps on `busy_reg` after 2,009 buffers | margin 10 ps, routed (table above) |
| `bll_pctl_update` | margin 20 ps, stopped at -48 ps after 879 buffers | margin 0, stopped at -41 ps after 877 buffers |
| `bll_pctl_curve` | margin 0, stopped at -52 ps after 5,015 buffers | margin 0 at 50% utilization, routed (table above) |
| `bll_tagpipe_admit` | margin 0, stopped at -79 ps after 3,774 buffers | margin 0 at 50% utilization, stopped at -70 ps after 3,730 buffers |
| `bll_tagpipe_wq` | margin 0, stopped at -86 ps after 3,056 buffers | margin 0 at 50% utilization, stopped at -15 ps after 3,033 buffers |
| `bll_tagpipe_compare` | margin 20 ps, stopped at -39 ps after 1,915 buffers | margin 0 at 50% utilization, routed (table above) |
| `bll_egress` | margin 0 at 50% utilization, stopped at -86 ps after 6,149 buffers | margin 0 at 60% utilization, stopped at -66 ps after 6,124 buffers |
| `bll_regs` | margin 20 ps, stopped at -42 ps after 4,702 buffers | margin 0 at 50% utilization, hold repaired after 3,538 buffers, stopped in global routing on congestion (GRT-0116, 29 overflows) |

`bll_occring`, `bll_pctl_update`, `bll_tagpipe_admit`, `bll_tagpipe_wq`,
`bll_egress` and `bll_regs` are misses, which the known issues give in
full. The first run of `bll_tagpipe_admit` ran on the tree of commit 22752a6 (maintenance
operations wait at T0 for room in their data bank) with the `syn/bll.sdc`
of commit f51f00f, in a copy of that tree outside this checkout, and its
second run on 9ddb794. `bll_tagpipe_wq` ran on 9ddb794 and a58059d,
`bll_tagpipe_compare` first on 9ddb794, `bll_regs` on 0e8d525 and
5f10bde, and `bll_egress` on 0e683a1, whose egress is the one of this tree
(with the memory write IDs and the staged read; on the earlier egress the
runs stopped at -124 and -65 ps).

`make pnr_cts PNR_BLOCKS=bll_regs` times the second run of `bll_regs`
after clock tree synthesis, with parasitics estimated from placement:
25,887 cells, 3,417 um2, setup 15.8 ps (slow) and 253.2 ps (fast), hold
6.8 ps and -0.0 ps (just below zero). `make pnr_out_hold PNR_BLOCKS=bll_regs PNR_STAGE=cts
PNR_PORTS=...` gives the hold slack of its outputs on the same layout. The
outputs into the slices hold until the 102 ps hand-over at both corners:

| Output | Hold slack WC (ps) | Hold slack BC (ps) |
|---|---|---|
| `cfg_apply` | 250.9 | 105.5 |
| `cfg_epoch` | 240.9 | 96.2 |
| `cfg_shadow` | 247.7 | 100.4 |
| `cfg_shadow_bind` | 260.8 | 108.4 |
| `cfg_rd_valid`, `cfg_rd_slice`, `cfg_rd_addr` | 240.7 | 95.7 |
| `mt_*` (`mt_go`, `mt_busy`, `mt_op`, `mt_scope`, `mt_partid`, `mt_way`, `mt_lo_line`, `mt_hi_line`) | 241.9 | 96.4 |
| `scrub_interval` | 247.0 | 99.6 |
| `err_ready` | 308.2 | 125.3 |
| all 1,042 output bits | 68.0 | 32.8 |

The worst output overall is `pctl_reg_strb[2]`, which `s_apb_pstrb[2]`
drives through logic alone.

The row below comes from an earlier run of `bll_tagpipe_wq` in this
release, in which every input started at 391 ps after the edge, a minimum
that no output check backs. It is the only routed layout of that unit, and
its hold figures do not hold under the present constraints.

| Block | Cells | Macros | Area (um2) | Setup WC (ps) | Setup BC (ps) | Hold WC (ps) | Hold BC (ps) | Unrouted nets | DRC | Run time (min) | Peak memory (GB) |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `bll_tagpipe_wq` | 14,509 | 0 | 2,043 | 545 | 794 | 54 | 2 | 0 | 0 | 22 | 4.9 |

`bll_tagpipe_decide` was stopped in placement in an earlier run, and
`bll_cfgstop` (35,818 cells at 8 PARTIDs) was not started for lack of
machine time. `bll_umon` is not run, because no parameter brings it below
the size of one run. `bll_pctl_plan` is not run again, because its miss is
a path between units that only a run holding all of them can time.
`bll_mshr_fq` and `bll_stash` are run whole with the srv parameters, and
`bll_egress` with 16 PARTIDs. `bll_ingress`, `bll_data` and the rest of
`bll_mshr` are not laid out. Each is far past the size of one run in the
slice synthesis (Synthesis and timing), and runs of their submodules were
not set up in this release. `make pnr_grt PNR_BLOCKS=...`
prints the cells, area and slack per corner of a stopped run from its
global route, with parasitics estimated from the route guides, and `make
pnr_cts` the same from its clock tree, with parasitics estimated from
placement. `make pnr_out_hold` gives the hold slack of a block's outputs per
corner, on the routed layout or (`PNR_STAGE=cts`) on the clock tree.

`make pnr_ring` (`syn/pnr/ring_timing.tcl`) times the ring between two
`bll_occring` stops on one routed stop, with its extracted parasitics and
propagated clock. At each corner it takes the earliest and the latest
arrival over all `ring_out_*` ports as the minimum and maximum input delay of
every `ring_in_*` port of the same layout, and reports the worst hold and
setup path from those inputs. It thus stands for a ring of identical stops
whose `clk` pins get the clock at the same time (the 50 ps uncertainty still
applies) and whose ring wires have no delay. It does not time those wires, a
clock skew between the stops, or any path inside the stop.

No `bll_occring` with the present constraints reached routing with hold
repaired. The only routed stop is a measurement layout without hold repair
(`HOLD_SLACK_MARGIN=-1000 BUILD_DIR=build/occring_measure`, commit 4be78ee,
whose `bll_occring` RTL and SDC are unchanged on this tree). `syn/pnr_report.py`
gives it 31,775 cells, setup 181 ps (slow) and 316 ps (fast), hold -138 ps
and -70 ps, in 72 minutes and 10.6 GB. Those hold misses are inside the stop
and stand. On it `make pnr_ring BUILD_DIR=build/occring_measure
FLOW_HOME=/opt/orfs/flow` printed:

| Corner | Earliest `ring_out_*` (ps) | Latest `ring_out_*` (ps) | Ring hold slack (ps) | Ring setup slack (ps) |
|---|---|---|---|---|
| WC | 325.6 | 372.7 | 108.4 | 1,427.9 |
| BC | 177.0 | 203.7 | 18.9 | 2,032.8 |

At both corners the worst hold path runs from `ring_in_valid` into
`update_valid_reg` and the worst setup path from `ring_in_count[0]` into
`delta_down_reg[14]`. A stop with hold repaired is placed and routed
differently, so these figures hold for this layout only.

## Netlist check

The netlist checks simulate synthesized netlists in Icarus Verilog 13 with
the ASAP7 cell models of the flow's platform
(`platforms/asap7/verilog/stdcell` under `FLOW_HOME`) and behavioral models
of the fakeram7 and fakeregfile macros (`dv/gate/bll_macro_models.v`). Every
flop and macro word starts at X. They run outside CI, one after the other,
because each one needs several GB.

```
make synth SYNTH_TOPS=bll_top FLOW_HOME=/opt/orfs/flow          # flat netlist of the smallest top
make gate GATE_TOP=bll_top FLOW_HOME=/opt/orfs/flow             # reset from X
make gate_test FLOW_HOME=/opt/orfs/flow                         # top-level test on the netlist
make gate_test GATE_RTL=1                                       # the same test on the RTL
make gate VARIANT=srv GATE_TOP=bll_pctl FLOW_HOME=/opt/orfs/flow  # after make synth VARIANT=srv SYNTH_TOPS=bll_pctl
```

### The netlist top

Neither variant's top fits a gate-level run on the build machine (four edge
slices are over three million cells), so `SYNTH_TOPS=bll_top` builds the smallest
top that the RTL takes, whatever `VARIANT` says. It is one edge slice:

| Parameter | Value | Why |
|---|---|---|
| `NUM_SLICES` | 1 | the fewest slices |
| `SET_W` | 10 | The monitors sample the sets whose five low bits equal their five high bits, which needs 10 set bits. The init walk still takes 256 cycles below that, because of the 256 monitor rows. |
| `PARTID_W` | 4 | The 31-bit tag entry holds the valid, dirty and stashed bits, the owner and the tag exactly, so `PARTID_W` must be `SET_W` - 6. |
| `DATA_W` | 128 | the edge width |
| `HAS_PCTL` | 0 | no partition controller |

The Makefile holds this set as `GATE_TOP_PARAMS`. Synthesis keeps the
hierarchy for ABC as in every other run and writes
`build/synth/bll_top_min.hier.v`. `dv/gate/flatten.tcl` then flattens it in
a Yosys run of its own into `build/synth/bll_top_min.v`, which both checks
simulate.

| Netlist | Cells | Flops | Macros | Area (um2) | Worst slack (ps) | Run |
|---|---|---|---|---|---|---|
| `bll_top` at the netlist size | 945,032 | 141,197 | 290 | 605,105 | 111 (TNS 0 over 159,457 endpoints) | Yosys 922 s (564 s CPU, 2.9 GB), flattening 176 s (11.4 GB), 1,235 s for all of `make synth` |

The macros are 128 fakeram7_2048x39, 72 fakeram7_256x34, 4
fakeram7_256x32, 42 fakeregfile_128x64, 20 fakeregfile_64x64 and 24
fakeregfile_32x46. The worst path runs from an ingress read side flop into
the ingress PARTID level. The netlist and every result below come from the
RTL of commit fe1b37b, with the waiting misses and their open lines.

### Reset from X

`dv/gate/bll_top_reset_tb.v` holds `rst_n` low for four cycles with every
input idle, the memory side ready and upstream BREADY and RREADY high. It
then checks the outputs between clock edges in each of the 640 cycles after
the release, and reads `STATUS` over APB once at cycle 400. These outputs
must be known in every cycle:

| Side | Outputs |
|---|---|
| upstream AXI | `s_axi_awready`, `s_axi_wready`, `s_axi_bvalid`, `s_axi_arready`, `s_axi_rvalid` |
| memory AXI | `m_axi_awvalid`, `m_axi_wvalid`, `m_axi_bready`, `m_axi_arvalid`, `m_axi_rready` |
| APB and interrupt | `s_apb_pready`, `s_apb_pslverr`, `irq` |

The responses and LAST bits (`s_axi_bresp`, `s_axi_rresp`, `s_axi_rlast`,
`m_axi_wlast`) are payload. In a four-state simulation of the RTL they are
X while their VALID is low, so each is checked in the cycles in which its
VALID is high. In the idle run that is none, and the top-level test below covers
them. After the check passes, `make gate` runs the same testbench again with
`+skip_reset`, which never asserts `rst_n`, and the target fails unless that
run fails on X.

### Top-level test

`make gate_test` runs `test_netlist_hit_miss` of `dv/gate/test_netlist.py`
in cocotb 2.1 on Icarus (`dv/gate/run_netlist_test.py` builds and runs it).
The test uses the top-level environment of `dv/env` as the tests in
`dv/top` do: cocotbext-axi upstream and memory ports, the APB agent, the bus
monitor and the scoreboard against the reference model in `dv/model`. The
netlist size is not a shipped variant, so the test adds it to the model's
variant table as `min`, from the parameters that the Makefile passes. The
test

1. holds reset for eight cycles and checks that every READY and VALID
   output, `s_apb_pready`, `s_apb_pslverr` and `irq` stays low in reset, that
   upstream READY rises 256 to 266 cycles after the release and that
   `STATUS.INIT_DONE` is set, as in every top-level test,
2. reads `ID` and `CONFIG` and the reset values of all eight `PART_CFG`
   registers of PARTIDs 0, 1 and 15 in the shadow and active copies (48
   reads),
3. reads a line that misses and then hits, with one memory read between
   them,
4. writes a whole line that misses, which allocates without a memory read,
   and reads it back,
5. writes 7 bytes across two words of the first line (a hit) and reads the
   merged line,
6. writes 5 bytes of a line that is not in the cache, which must reach
   memory once as a partial write, and reads that line back through a miss.

Every read's data and response and every write response are compared with
the model, and the test checks that every read it issued was compared. An X
on any output that the monitor or the AXI agents read in a handshake fails
the test.

### Results

| Check | Result | Cycles | Wall time | Speed | Measured by |
|---|---|---|---|---|---|
| Reset from X, `bll_top` netlist | PASS, outputs known in all 640 cycles, upstream READY from cycle 257 | 644 | build 101 s, run 121 s | | `make gate GATE_TOP=bll_top` |
| The same without reset | FAIL in the first cycle, as required | 1 | 52 s, nearly all of it loading | | `make gate GATE_TOP=bll_top` |
| `test_netlist_hit_miss`, netlist | PASS, 5 reads and 320 bytes compared with the model | 774 (3,096 ns at 4 ns) | build 98 s, test 189 s of which 134 s simulating | 5.8 cycles a second | `make gate_test` |
| `test_netlist_hit_miss`, RTL | PASS, the same 3,096 ns | 774 | build 2 s, test 3 s | | `make gate_test GATE_RTL=1` |
| Reset from X, `bll_pctl` netlist (srv) | PASS, control outputs (`pctl_reg_err`, `umon_rd_valid`, `upd_req`, `upd_wr_valid`, `upd_go`, `pctl_enable`, `pctl_done`) known in the 200 cycles after reset, 76,139 cells | 204 | build 6 s, run 4 s | | `make gate VARIANT=srv GATE_TOP=bll_pctl`, on an earlier tree of this release, not run again |

The netlist and the RTL leave reset and run the test in the same number of
cycles. The machine was shared with CI, so the times are only a guide. What the checks do not
cover is listed in [doc/known_issues.rst](doc/known_issues.rst).
