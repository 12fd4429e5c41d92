# Banihal-LLC

Banihal-LLC is a shared last-level cache for a multi-tenant SoC, written in
Verilog-2005. It is built from identical slices, each with its own AXI4 slave
port from the interconnect and its own AXI4 master port to memory, and it
partitions capacity, miss buffers and memory bandwidth among 32 partition IDs
(PARTIDs). One RTL source gives two variants:

| variant | capacity | slices | AXI data | PARTIDs | partition controller |
|---|---|---|---|---|---|
| srv | 16 MiB | 8 x 2 MiB | 256 bits | 32 | yes (not built yet) |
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
   |        ^             |                |          |     +-----------------+
   |        |         bll_mshr <-----------+          |
   |        +-------- (MSHRs, fill queue,             |
   |                   writeback buffer)              |
   |                      |                           |
   |                  bll_egress     bll_cfgstop      |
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
bash .ci/run                      # what CI runs: lint, test, elab for both variants
```

## What works on main

- Both variants from one source: eight or four slices, each with the ingress
  (ROB, write buffer, per-ID order, retries), the tag pipeline (SECDED tags,
  SRRIP, partition-aware victims, same-set interlock), MSHRs with the fill
  queue and the writeback buffer, SECDED data banks with read-modify-write,
  and the memory egress.
- Reads and writes, hits and misses, merges into pending misses, full-line
  write allocation, partial-write write-through, WRAP and narrow bursts,
  error bursts, ECC correction and the uncorrectable-error rules, memory
  error and poison handling.
- The register block with shadow and active configuration, COMMIT at epoch
  boundaries with its rejection rules, per-slice counters, the error log and
  interrupts, and the C header in `sw/bll_regs.h`.
- Not built yet: the occupancy ring, monitors, partition controller, stash,
  maintenance and token-bucket regulators. Quota flags come from each slice's
  own count. See the known issues.

## Measured results

Seed 1, both variants unless noted.

| Figure | Target | srv | edge | Measured by |
|---|---|---|---|---|
| Hit latency, AR to first R beat | at most 14 cycles | 12 | 14 | `make test TESTS=test_hit_latency` |
| R channel busy, all-hit reads over 16 IDs | at least 90% per srv slice | 98.7% | 99.2% | `make test TESTS=test_r_busy_all_hits` |
| Miss bandwidth, 200-cycle memory | 0.32 lines a cycle per srv slice | 0.332 | 0.250 (port limit) | `make test TESTS=test_miss_bandwidth` |
| Miss bandwidth of `bll_mshr` alone | 0.32 | 0.311 at 200 cycles | | `make test TESTS=test_miss_bandwidth_unit` |
| Writeback bandwidth | 0.32 lines a cycle per srv slice | 0.320 | 0.249 (port limit) | `make test TESTS=test_writeback_bandwidth` |
| Isolation: hit rate | within 2 points of solo | 100% and 100% | 100% and 100% | `make test TESTS=test_isolation_stream` |
| Isolation: mean read latency | within 15% of solo | 13.3 to 45.7 (missed, before the ingress round-robin) | 17.2 to 20.5 (missed) | `make test TESTS=test_isolation_stream` |
| Protocol models | no error | no error | | `make model` |
| Planted faults | all killed or settled | 26 killed, 1 proved equivalent, 2 waived, 1 not run | | `make mutants` |

The missed targets and the failing tests are listed in
[doc/known_issues.rst](doc/known_issues.rst).
