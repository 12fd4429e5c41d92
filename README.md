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

## Status

See [doc/known_issues.rst](doc/known_issues.rst).
