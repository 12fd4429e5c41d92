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

The tools are Verilator 5.052, Yosys with read_slang, slang, Verible and
Python 3 with the packages pinned in `dv/requirements.txt`.

```
make lint  VARIANT=srv            # Verilator -Wall and slang
make test  VARIANT=srv            # every unit and top-level test
make test  VARIANT=edge TESTS=test_regs SEED=11
make elab  VARIANT=srv            # Yosys: latches, loops, undriven nets
make model                        # Murphi protocol models (rumur), outside CI
make mutants VARIANT=srv          # planted faults against their tests
make synth VARIANT=srv            # ASAP7 synthesis and slow-corner timing, outside CI
bash .ci/run                      # what CI runs: lint, test, elab for both variants, and the CI mutant rows
```

`make test` builds each test area once per variant and starts its tests as
soon as that build is done, one process per test function. `make synth` needs
`FLOW_HOME` to point at the OpenROAD flow, whose ASAP7 platform gives the cell
and macro libraries.

## What works on main

- Both variants from one source: eight or four slices, each with the ingress
  (ROB, write buffer, per-ID order, retries), the tag pipeline (SECDED tags,
  SRRIP, partition-aware victims, same-set interlock), MSHRs with the fill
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
  sequential divider, its registers, and updates of the chosen round through
  the shadow registers and COMMIT.
- The maintenance engine in every slice: clean, invalidate and clean and
  invalidate by range, PARTID, way or all with `MAINT_DONE` after the walk's
  writebacks and racing fills, forced reclaim after a lowered ceiling, and
  the background scrubber.
- I/O stashing: whole-line stash writes allocate within a per-PARTID stash
  quota in each slice and fall back to memory when it is full, with the
  stash hit, unread and fallback counters and the stash occupancy.

## Measured results

Seed 1, from one run of `bash .ci/run` on the merged design, both variants
unless noted. Each figure names the test that measured it
(`make test VARIANT=... TESTS=...`).

| Figure | Target | srv | edge | Measured by |
|---|---|---|---|---|
| Hit latency, AR to first R beat | at most 14 cycles | 12 | 14 | `test_hit_latency` |
| R channel busy, all-hit reads over 16 IDs | at least 90% per srv slice | 97.7% | 99.3% | `test_r_busy_all_hits` |
| Miss bandwidth, 200-cycle memory | 0.32 lines a cycle per srv slice (edge: port kept busy, 0.24) | 0.332 | 0.245 | `test_miss_bandwidth` |
| Miss bandwidth of `bll_mshr` alone | 0.32 | 0.311 at 200 cycles | | `test_miss_bandwidth_unit` |
| Writeback bandwidth | 0.32 lines a cycle per srv slice (edge: 0.24) | 0.327 | 0.250 | `test_writeback_bandwidth` |
| Isolation: hit rate | within 2 points of solo | 100% and 100% | 100% and 100% | `test_isolation_stream` |
| Isolation: mean read latency, aggressor in the same sets | within 15% of solo | 13.2 to 19.2 (missed) | 17.2 to 18.3 | `test_isolation_stream` |
| Isolation: mean read latency, aggressor in other sets | within 15% of solo | 13.2 to 17.8 (missed) | 17.2 to 17.7 | `test_isolation_other_sets` |
| Quotas: worst whole-cache overshoot of a ceiling, evenly spread addresses | at most 8 lines per slice (64 srv, 32 edge) | 5 lines | none | `test_quota_even` |
| Quotas: the same, skewed addresses | as above | 6 lines | none | `test_quota_skewed` |
| Quotas: the same, one slice | as above | none (34 under) | none (1 under) | `test_quota_one_slice` |
| Controller fair speedup against the reference search, 40 mixes | at least 95% on every mix | worst 0.836, median 0.980, 35 of 40 mixes at 95% (missed) | no controller | `test_mix_quality` |
| Controller QoS no worse than -5% | on at least 95% of mixes | 40 of 40 mixes | no controller | `test_mix_quality` |
| Controller decision time | at most 20,000 cycles | worst 12,335, median 8,211 | no controller | `test_mix_decisions` |
| Protocol models | no error | no error at the reduced size | | `make model` |
| Planted faults, rows run in CI | all killed or settled | 41 of 41 killed or settled: 39 in the CI run, and rows 9 and 14 after their lines moved into the split tagpipe and ingress files (row 8 of `bll_slice` not run) | | `make mutants` |

The missed targets and the failing tests are listed in
[doc/known_issues.rst](doc/known_issues.rst).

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

AXI, APB and interrupt ports get 30% of the cycle as input or output delay.
The ports that a slice, `bll_regs` and `bll_pctl` share get half a cycle on
each side, so a path through two of these blocks still fits one cycle at the
top. A unit timed alone has 30% on each of its ports as well, so its
port-to-port paths are only indicative until the slice is timed. `rst_n` is
the one timing exception: it fans out to every control flop and gets its
buffer tree only at placement, so it is left out of the synthesis timing.

The figures are from synthesis without placement or wire load. The flow
stops when the netlist holds an unmapped internal cell (a `$`-prefixed
type), and the summary script fails when a report section is missing or a
line is not understood. Every run below used the srv parameters.

| Block | Cells | Flops | Macros | Area (um2) | Worst slack (ps) | Worst path | Measured by |
|---|---|---|---|---|---|---|---|
| `bll_slice` | 980,184 | 147,149 | 500: 256 x fakeram7_2048x39, 144 x fakeram7_256x34, 8 x fakeram7_256x32, 39 x fakeregfile_128x64, 29 x fakeregfile_64x64, 24 x fakeregfile_32x46 | 1,068,312 | -7,403 | a tagpipe stage flop through the T4 decision (`bll_tagpipe_decide`), the answer to the ingress and both issue arbiters of `bll_ingress_issue` | `make synth VARIANT=srv SYNTH_TOPS=bll_slice` |
| `u_ingress` in the slice | 181,253 | 21,911 | 9 x fakeregfile_128x64, 12 x fakeregfile_32x46 | 27,198 | -7,403 | as above. Into the write side -6,195, into the ROB and write-buffer RAM read addresses -5,645 | as above |
| `u_data` in the slice | 196,760 | 34,462 | 256 x fakeram7_2048x39 | 886,464 | -1,888 | an update-queue flop to the `ce_in` pins of the bank's data macros | as above |
| `u_egress` in the slice | 29,188 | 3,408 | none | 3,997 | -1,554 | a `bll_mshr_wbb` flop through the write arbiter | as above |
| `u_mshr` in the slice | 219,632 | 24,466 | 65 register files | 42,442 | -1,423 | inside `bll_mshr_wbb`, then -851 into `bll_mshr_alloc` from a T4 flop and -514 into `bll_mshr_lb` | as above |
| `u_tagpipe` in the slice | 94,241 | 18,485 | 144 x fakeram7_256x34, 8 x fakeram7_256x32 | 69,644 | -708 | a partial-write lock flop to the tag RAM enable | as above |
| `u_occring`, `u_stash`, `u_cfgstop`, `u_maint`, `u_umon` in the slice | 76,456, 8,167, 110,788, 1,489, 61,856 | | | | -31, 77, 39, 1,116, 694 | | as above |
| `bll_pctl` | 76,273 | 8,688 | 5 x fakeregfile_32x46 | 10,036 | 292 | a `bll_pctl_plan` sequencer flop through the multiplier's operand select into the first stage of `bll_pctl_mul` | `make synth VARIANT=srv SYNTH_TOPS=bll_pctl` |
| `bll_regs` | 88,807 | 16,859 | none | 13,339 | 113 (1,187 register to register) | `slice_partid_err` into the PARTID error count, from a half-cycle input budget. The APB read into PRDATA has 810, the slice read data 949 | `make synth VARIANT=srv SYNTH_TOPS=bll_regs` |
| `bll_regs_part` in it | 66,557 | 13,008 | none | 10,102 | 252 | `s_apb_paddr` through the strobe merge into a shadow PART_CFG word | `make synth VARIANT=srv SYNTH_TOPS=bll_regs` |
| `bll_ingress_rchan`, alone | 28,247 | 4,140 | none | 3,788 | 108 (1,146 register to register) | `in_index` to `burst_done`, port to port | `make synth VARIANT=srv SYNTH_TOPS=bll_ingress_rchan` |
| `bll_mshr`, alone | 213,105 | 24,599 | 24 x fakeregfile_128x64, 29 x fakeregfile_64x64, 12 x fakeregfile_32x46 | 41,901 | -611 (64 register to register) | `mw_take_partid` to `mw_mask`, then -592 from `mop_lb` through the FILL_DONE match into the record update of `bll_mshr_wbb` | `make synth VARIANT=srv SYNTH_TOPS=bll_mshr` |
| `bll_mshr_lb` in it | 86,317 | 12,582 | 24 x fakeregfile_128x64, 24 x fakeregfile_64x64 | 23,762 | 428 | `mem_r_mshr` to a fill RAM write address | `make synth VARIANT=srv SYNTH_TOPS=bll_mshr` |
| `bll_egress` | 29,171 | 3,408 | none | 3,996 | -370 (1,016 register to register) | `mw_pending` to `mw_take_partid` through the write arbiter | `make synth VARIANT=srv SYNTH_TOPS=bll_egress` |
| `bll_cfgstop` | 107,356 | 22,644 | none | 16,785 | 616 | `err_ready` into the error queue | `make synth VARIANT=srv SYNTH_TOPS=bll_cfgstop` |
| `bll_occring` | 61,246 | 9,223 | none | 8,527 | 61 | `slice_id` into the ring stop | `make synth VARIANT=srv SYNTH_TOPS=bll_occring` |
| `bll_umon` | 61,444 | 10,167 | 6 x fakeregfile_128x64 | 10,170 | 1,122 | a state flop to `init_done` | `make synth VARIANT=srv SYNTH_TOPS=bll_umon` |
| `bll_data` | 180,771 | 31,361 | 256 x fakeram7_2048x39 | 884,916 | -1,366 | a bank queue flop to the `ce_in` pins of the bank's 64 data macros, one unbuffered net | `make synth VARIANT=srv SYNTH_TOPS=bll_data` |

The `bll_cfgstop`, `bll_occring`, `bll_umon` and `bll_data` runs alone were
made before the carries were switched to Kogge-Stone trees. The slice run
(Yosys 55 minutes, then OpenSTA) was made on the design with maintenance,
stash, the second isolation attempt and the ring's waived slack, before the
forced reclaim joined `SLICE_STATUS.IDLE`. Its worst negative slack is
-7,403 ps over 175,053 endpoints, so the slice does not yet close at 384
MHz. The known issues list the failing paths.
