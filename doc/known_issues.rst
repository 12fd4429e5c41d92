Banihal-LLC known issues
========================

The items below are targets missed, failing tests,
checks not run, and points that the specification had to settle. Figures are
from seed 1 and name the make target that measured them. The failing tests
below are also listed in ``dv/known_failures.txt`` with the targets they miss.
``make test`` reports such a run as known only when those targets are all it
missed, and fails it on any other failure.

Targets missed
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Isolation, with the hypervisor set-up of the test plan (tenant with
       a 2 MiB guarantee and 4 reserved MSHRs, aggressor capped at 60 MSHRs
       and 64 reads, testbench interconnect holding it at its limits).
       ``make test VARIANT=srv
       TESTS=test_isolation_stream,test_isolation_other_sets`` (seed 1): the
       tenant's mean read latency goes from 13.0 cycles solo to 15.0
       (+15.3%) beside the aggressor in its sets, against 15%, and to 14.1
       (+8.3%) in other sets, and the aggressor reaches only 0.277 and
       0.278 line reads a cycle against 0.29. ``VARIANT=edge``: the
       aggressor reaches 0.249 in both against 0.22, and the tenant goes
       from 17.0 to 19.4 (+13.9%) in its sets and to 19.3 (+13.3%) in
       other sets. The hit rate is 100% in all four runs. So both edge
       runs pass and the two srv
       runs fail. Before the waiting misses the srv tenant was at +14.7%
       and the edge tenant at +15.3%. The srv figure is from the coverage
       build of ``bash .ci/run`` on this tree and was not worked on. A plain ``make test`` build and
       the coverage build that CI runs give the same cycles at one seed.
     - The srv aggressor is held by the testbench's 64 outstanding reads,
       not by the MSHRs. A trace of slice 0 with the isolation probe
       (``scripts/probe_miss_split.py`` on the probe trace of the same
       command) splits an aggressor read, AR handshake to last R beat, into
       226 cycles solo and 227.4 mixed. Of these, 199 are the testbench's
       memory (197 cycles set, the first beat and one more), about 11 come
       before the MSHR is allocated and about 13 after it is freed (fill
       request, fill pass, target service, ROB and R). The slice holds
       63.4 of the 64 reads, and 63.4 / 226 matches the measured rate. An
       MSHR is held only for 201 cycles, so 60 MSHRs would allow 0.298.
       The fastest aggressor read seen solo took 221 cycles, and 64 / 221
       = 0.2896, so 0.29 cannot be reached with this set-up at this memory
       latency, tenant or not. The tenant adds 1.5 cycles a read (issue
       round-robin 1.1, fill passes losing to the ingress at T0 0.7, ROB
       write port 0.4, less 1.3 of fewer refusals). Serving a read target
       from the line buffer at the last memory beat, before the fill pass,
       would save about 9 cycles (about 0.295 lines a cycle), but it changes
       the request flow and was not built.

       In the tenant's sets the srv tenant's added 2.3 cycles (before the
       data bank give-way) were at the issue (0.5), the T0 interlock (0.7)
       and T0 arbitration (0.2), and the data banks (0.9). The interlock
       wait is for the aggressor's fill passes of the tenant's sets. Letting
       reads of a set pass a fill of it that waits at T0 for a four-cycle
       grace was reviewed (design review, Fills giving way at the data
       banks, B1 and B2) and not built. Reverting each of the R burst-room
       rule, the registered maintenance broadcast and the round-robin target
       service alone leaves the srv figures unchanged to the last digit, so
       none of them costs the tenant here. Between landings the figure
       moves by about 0.3 cycles with arbitration timing.

       In edge the tenant's hits waited at the data banks for fills that
       waited for the one line-buffer port, which carries four rows a line
       and is busy in nearly every cycle at the aggressor's 0.25 lines a
       cycle (10.8 cycles from T4 to the first data beat mixed, against
       6.0 solo). A fill that waits for the port now gives way to up to four
       reads (architecture document, Data banks, rules 5 and 6), which took
       the tenant from 21.8 and 21.1 cycles to about 19.5 and 19.1. The
       edge figure sits at the limit: +15.3% at seed 1 and +14.4% at seed
       2 in the tenant's sets. Of the added 2.5 cycles, 1.4 are still
       between T4 and the first data beat (fills already writing rows) and
       1.1 between the issue and the T0 grant, where reads now lose to fill
       passes more often. The fill queue's occupancy was not probed, so
       that cause is not confirmed. These split figures are from the run
       of the branch that built the give-way.
   * - Outside the 40 mixes the controller can miss 95% of the reference
       search. In a four-tenant mix of the design review (Q2) it keeps
       sharing alone at 0.903, and on 80 more mixes drawn by the mix
       generator's own code from another seed it misses on three (0.941,
       0.947 and 0.950).
     - No candidate round gives a thrasher its cliff when the other
       tenants' floors leave too little room, and a candidate that does
       would not fit the 20,000-cycle budget with the others. The 40 mixes
       of the target all pass (``TESTS=test_mix_quality``). The extra mixes
       were a probe on the model and are not a test.
   * - ``bll_mshr`` alone reaches 0.3135 lines a cycle with the last R beat
       197 cycles after AR and 0.3085 at 200, with four PARTIDs without
       reservations (``make test VARIANT=srv
       TESTS=test_miss_bandwidth_unit``), short of 0.32. With one PARTID it
       reaches 0.3250. The test passes, as its limits are relative to the
       round trip. The srv slice meets the target (README, Results).
     - With one PARTID nearly every free is staged at the beat before the
       last. With four, a free goes to the oldest waiting miss of any
       PARTID, often through a take, and an MSHR carries its next read 2.09
       cycles after its last R beat on average (worst 15). The unit test
       drives four PARTIDs at their full rate, which the slice tests do
       not.
   * - Edge hit latency is 14 cycles, exactly at the target
       (``TESTS=test_hit_latency``). Srv measures 12.
     - An edge line is four 128-bit rows, and all of them are checked before
       the first beat returns.
   * - CI runs past its half-hour aim. On two cores ``bash .ci/run``
       took 79 minutes after set-up on this tree (README, CI time), inside
       the 100 minutes that a two-core CI machine allows.
     - The two top builds alone took 1,483 CPU seconds to compile in that
       run, and the edge run of ``test_epoch_apply_wait`` took 722 in an
       earlier one. The srv run of that
       test and the other runs listed under `Tests run only in make
       regress`_ are left to ``make regress``. See `CI time`_ for the
       breakdown and what was tried.

CI time
-------

CI now runs on two cores. Each top and each unit harness is built once per
run, with the coverage counters, because the tests that run on it feed the
coverage report. The mutant rows build without them. The runs that CI
leaves out are listed under `Tests run only in make regress`_.

The two-core run of the README (``taskset -c 0,1 bash .ci/run`` on a fresh
clone, so ``JOBS=2``) took 4,743 s after set-up. Its test stage ended after
4,159 s, and the mutant rows, which run at a lower priority, took the last
ten minutes. An earlier cut of the share took 3,843 s, with 5,251 CPU
seconds of tests and 1,467 of mutant rows, so with lint, elab and formal
the two cores are busy throughout.

Verilator threads were measured on the srv top with coverage, on two cores
that nothing else used (``taskset -c 0,1``), with the same three tests on
each build (``make test VARIANT=srv
TESTS=test_hit_latency,test_quota_even,test_isolation_stream`` with the
manifest's ``threads`` entry set for the threaded build). The rest of the
machine was loaded by other work, which may account for part of the
difference between the two compiles.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - srv top with coverage, two cores
     - One thread
     - ``--threads 2``
   * - Verilator output
     - 294 MB in 400 files
     - 330 MB in 438 files
   * - Verilator run
     - 128 CPU s (178 s wall)
     - 124 CPU s (144 s wall)
   * - C++ compile on two jobs
     - 889 CPU s (455 s wall)
     - 666 CPU s (340 s wall)
   * - ``test_hit_latency``
     - 6 CPU s (7 s wall)
     - 9 CPU s (6 s wall)
   * - ``test_isolation_stream``
     - 33 CPU s (34 s wall)
     - 57 CPU s (32 s wall)
   * - ``test_quota_even``
     - 27 CPU s (28 s wall)
     - 41 CPU s (28 s wall)

The threaded model is no faster in wall time and costs 40% to 70% more CPU,
and each of its tests holds both cores. The 18 srv tests of CI took 880 CPU seconds on one thread in the
two-core run, so two threads would add about 350 to 600 CPU seconds to them
against about 220 saved in the compile. The single-threaded
build was kept.

The figures below are earlier CPU seconds, which the test runner now prints for
every Verilator run, C++ compile and test (the ``TIME`` lines of
``make test``, and of ``make mutants`` for each row). Wall times on the
shared build machine mean little, because its load average stayed between
35 and 65 on 8 cores during every measurement. CPU time is steadier but not
exact under that load: two runs of the edge epoch test took 662 s and
782 s.

.. list-table::
   :header-rows: 1
   :widths: 50 15 35

   * - Step
     - CPU time
     - Measured by
   * - srv top, Verilator
     - 108 s
     - ``make test VARIANT=srv TESTS=test_epoch_apply_wait``
   * - srv top, C++ compile of 187 MB
     - about 2,300 s
     - estimated at the edge rate
   * - edge top, Verilator
     - 51 s
     - ``make test VARIANT=edge``
   * - edge top, C++ compile of 73 MB
     - 892 s
     - ``make test VARIANT=edge``
   * - edge top tests, the 73 without the epoch test
     - 661 s
     - ``make test VARIANT=edge``
   * - ``test_epoch_apply_wait``, edge
     - 662 s and 782 s
     - ``make test VARIANT=edge TESTS=test_epoch_apply_wait``
   * - ``test_epoch_apply_wait``, srv
     - about 1,500 s
     - estimated as twice the edge figure
   * - one unit build (``occring_srv``, with the options tried below)
     - 129 s
     - ``make test VARIANT=srv TESTS=test_occring``
   * - ``make lint``, srv and edge
     - 107 s and 43 s
     - ``make lint``
   * - ``make elab``, srv and edge
     - 327 s and 138 s
     - ``make elab``
   * - ``make formal``, five SymbiYosys tasks
     - 85 s (523 s wall at a load average near 38)
     - ``make formal``
   * - mutant rows 1 and 2 (``ingress``, ``mshr``), empty compiler cache
     - 209 s
     - ``make mutants`` with ``--ids 1,2``
   * - srv top with coverage on four threads, Verilator
     - 170 s
     - ``make test VARIANT=srv TESTS=test_random_one_slice``
   * - srv top with coverage on four threads, C++ compile of 258 MB on two
       jobs
     - 1,577 s
     - ``make test VARIANT=srv TESTS=test_random_one_slice``
   * - ``test_random_one_slice`` on that model, srv
     - 645 s (946 s wall)
     - ``make test VARIANT=srv TESTS=test_random_one_slice``

The generated functions are split (``--output-split-cfuncs 3000``, with
``--output-split 20000``), because two of the edge slice files held single
functions of about 15,000 lines, which gcc compiled for more than 20 minutes
each with coverage. With the split the largest function of either top with
coverage is the cold coverage set-up of a slice, at about 6,000 lines. The
figures below come from one srv top build of each kind with the split, made
one after the other on four jobs under a load average of 27 to 41, so the
compile ratio is rough, and from
``test_epoch_apply_wait`` in a scratch copy whose epoch was cut to 2^15
cycles (33,437 cycles from reset to the end).

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - srv top, one thread
     - Without coverage
     - With ``--coverage-line``
     - Ratio
   * - Verilator output
     - 210 MB in 297 files
     - 203 MB in 292 files
     -
   * - Verilator run
     - 164 CPU s
     - 143 CPU s
     -
   * - C++ compile
     - 1,441 CPU s
     - 1,573 CPU s
     - 1.09
   * - Epoch test cut to 2^15
     - 122 CPU s (228 s wall)
     - 136 CPU s (267 s wall)
     - 1.11
   * - Cycles per CPU second
     - 274
     - 246
     -

Both builds are smaller and compile in less time than the 187 MB and about
2,000 CPU seconds measured before the split. The rates include the start
of Python and the model, and are lower than the 351 cycles per CPU second
of the whole epoch in the last full CI run, because CPU time stretches on
a machine this loaded. At 11% slower the whole srv epoch test on the
coverage build should take about 3,300 CPU seconds on a quiet machine.

The coverage build reports three UNOPTFLAT warnings on
``bll_tagpipe.wq_force`` that the plain build does not, so that loop
settles by iteration there. Its cost is inside the 11% above.

The C++ compile costs about 12 CPU seconds per megabyte of Verilator output
at the default ``-Os``. The top builds are large because Verilator emits the
clocked logic of every slice instance separately. The functions differ in
their constant slice number and in the bits of the top-level ring and
configuration buses they read. Making the slice's ports or ``slice_id``
public did not merge them.

What changed:

* Lint, elab, the tests of both variants and the mutant rows start
  together. One scheduler in ``scripts/run_tests.py`` runs both variants'
  builds and tests on ``nproc`` slots, with the Verilator run and the C++
  compile as separate steps. A compile gets one slot per minute of expected
  CPU time, up to all of them, so the top builds compile on every core
  instead of the four jobs that the cocotb runner gives make. Tests start
  longest first, using the rough CPU seconds in the manifests' ``seconds``
  fields, so the srv epoch test starts as soon as the srv top is built.
  Lint and elab run at nice 5 and the mutant rows at nice 10, so they
  mostly take the cores that the tests leave idle.
* With ccache the first compile finishes before any other starts, so every
  other build finds the Verilator runtime (about 27 CPU seconds) in the
  cache. The mutant rows run one at a time in a copy at a fixed path, so a
  row finds the files that the row before it compiled for the same unit.
  Verilator writes source paths into a few of its files, which would miss
  the cache in a new folder.
* A build whose runner process is killed from outside is built once more.
  In the first two-core CI run on the shared machine the runner process of
  the srv top compile died after 236 s with no message while its compilers
  ran on, and every srv top test then failed. The build of mutant row 8
  that failed in an earlier run ended the same way, with 1 s of CPU time.
* Test processes stay in the runner's session. With the kernel's
  autogroups every session is a scheduling group of its own, so with one
  session per test a niced job still got an equal share of the CPU.

What was tried and not kept:

* ``--unroll-count 16`` with ``-fno-expand`` cuts the C++ of the top builds
  by 40% (srv from 187 to 110 MB, edge from 73 to 44 MB) and the srv
  compile to 1,023 s, with no new warning. The model ran slower, though:
  ``test_monitor_curves`` in edge took 58 s against 46 s with the default
  options, run side by side, and the srv epoch test had used more than
  1,660 s when the runner's 2,400 s wall-clock time-out stopped it. Because
  that test ends the longest chain, the faster compile does not pay. Which
  of the two options costs the speed was not measured.
* ``--unroll-count 4`` (46 MB in edge) and ``8`` with ``-fno-expand``
  (40 MB) shrink the code further, but bring UNOPTFLAT warnings on
  ``bll_mshr_table.done_pick``, ``bll_tagpipe.slot_needed`` and
  ``bll_tagpipe.wq_force``, which make those loops settle by iteration.
* ``OPT_FAST=-O0`` compiles a top-level file in 58% of the time of ``-Os``,
  but in a top test the model takes about 45% of the CPU (perf on
  ``test_random_one_slice``), and the epoch test is all model. ``-O1`` saves
  only 10% of the compile.
* Hierarchical Verilation of ``bll_slice`` would compile one slice instead
  of eight. It was not tried, because the error-injection tests reach the
  RAM arrays inside every slice through VPI, and it is not established that
  signals inside a hierarchical block stay reachable.

Verilator threads were tried on the srv top (``--threads 4`` with
coverage). The runner supports it through a ``threads`` entry in a
manifest, and holds back a threaded test until as many slots are free as it
has threads, because the threads spin. A rate probe with the epoch test's
set-up (idle ports, reset, then a ``Timer`` wait of 6,000 cycles) took
68.5 CPU seconds and 73.4 s of wall time, 12.2 ms a cycle, under a load
average of about 27 on 8 cores. The single-threaded model without coverage
took 3.5 ms a cycle (3,703 s for the 2^20-cycle epoch) in the last full CI
run under a load average of 35 to 65. ``test_random_one_slice`` took 645
CPU seconds on the threaded model, against an estimate of 50 for one
thread. On a loaded machine the threads wait for each other, so the
threaded build was not kept. A comparison on a quiet machine was not made.
A second four-thread srv build with coverage and the split functions (236
MB in 330 files, 172 CPU seconds of Verilator and 1,268 of C++) ran the
epoch test cut to 2^15 cycles in 465 s of wall time and 658 CPU seconds,
against 267 s and 136 CPU seconds on one thread, under a load average of
16 to 26. Two threads were not measured.

The epoch test does not use the AXI drivers. It holds the ports idle,
drives APB by hand and waits with one ``Timer`` per phase, so Python runs
only for the clock. cocotb 2.1 picks its Python clock unless
``COCOTB_TRUST_INERTIAL_WRITES`` is set. On the register block harness the
Python clock took 24.4 CPU seconds for 200,000 cycles against 13.5 s for
the clock in the GPI layer (``impl="gpi"``), so it costs about 55 µs a
cycle, or about 58 s of the 2^20-cycle epoch (2% of the srv run). The test
was left unchanged.

The srv epoch test alone is more than twice the half-hour aim, so it runs
in ``make regress`` only. Perf on the edge run shows 80% of its time in the
slices' clocked and input logic and about 10% in assertion bookkeeping.
``OPT_FAST=-O2`` for the top builds was started but not finished.
Simulating a shorter epoch would change what the test checks, because the
requirements' set-up writes an epoch of 2^20 cycles.

The teardown occupancy check in ``test_tenant_setup``,
``test_monitor_curves`` and ``test_controller_registers``, and the guarantee
check in the tests that set a guarantee, were timed in one run of the tree
before them and one after, at seed 1, from the ``TIME`` lines of ``make
test`` on the loaded build machine. The watcher's own row reads and checks
took 0.1 to 2.1 CPU seconds a test (the bench prints them with the sample
count), so the differences below are mostly load. Tests named together ran
in one process.

.. list-table::
   :header-rows: 1
   :widths: 52 12 18 18

   * - Tests
     - Variant
     - Before, CPU s
     - After, CPU s
   * - The four isolation tests, ``test_guarantee_two_slices``,
       ``test_set_held_by_guarantees``, ``test_merge_after_bypass`` and
       ``test_recycle_own_lines``
     - edge
     - 73
     - 60
   * - ``test_controller_registers`` and ``test_partition_control``
     - edge
     - 73
     - 70
   * - ``test_monitor_curves``
     - edge
     - 24
     - 25
   * - ``test_tenant_setup``
     - edge
     - 12
     - 10
   * - ``test_ce3a_same_id_nack_writeback_credit``,
       ``test_ce3b_same_id_nack_line`` and
       ``test_ce4_write_merged_after_bypass`` (three processes after)
     - edge
     - 13
     - 16
   * - ``test_isolation_stream``, ``test_isolation_stress_same_sets``,
       ``test_guarantee_two_slices``, ``test_set_held_by_guarantees``,
       ``test_merge_after_bypass`` and ``test_recycle_own_lines``
     - srv
     - 91
     - 98
   * - ``test_partition_control``
     - srv
     - 238
     - 245
   * - ``test_monitor_curves``
     - srv
     - 90
     - 75
   * - ``test_tenant_setup``
     - srv
     - 34
     - 33
   * - ``test_ce3a_same_id_nack_writeback_credit``,
       ``test_ce3b_same_id_nack_line`` and
       ``test_ce4_write_merged_after_bypass``
     - srv
     - 35
     - 41

Partial coverage
----------------

The only top-level run with coverage data is ``test_random_one_slice`` in
srv, on the four-thread build. Merged alone by ``scripts/coverage.py`` (the
report behind ``make coverage``) with the SECDED exclusions, it gives the
figures below. The unit tests of both variants were started with coverage
but no test had run before the work stopped, so they are not in it.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measured from
     - Lines of ``rtl/``
     - Branches
     - Cover point bins hit
   * - ``test_random_one_slice``, srv
     - 83.1% of 4,691
     - 87.8% of 3,268
     - 31 of 74

Most partition controller files are the lowest (29% to 60% of lines), which
is expected, because its own tests run at unit level. The bins not hit
include every ECC injection kind, the register commit outcomes other than
``applied``, the memory error responses, poisoned writes and most PARTID
values, which other top-level tests are written to reach.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``test_isolation_target`` (srv)
     - Its set-up is not met. The aggressor reaches 0.282 to 0.283 line
       reads a cycle per slice against 0.29 (``make test VARIANT=srv
       TESTS=test_isolation_target``), with the interconnect holding it at
       64 reads outstanding a slice as in the short tests above. In the
       same run the tenant's hit rate is 100% solo and mixed, and its mean
       read latency goes from 13.00 to 13.68 cycles (+5.2%), within both
       targets at the rate reached. The known-failures file lists it for
       srv and ``isolation_aggressor_rate`` only. Edge passes with the
       aggressor at 0.249 to 0.250 against 0.22, a hit rate of 100% in both
       runs and a latency of 17.00 to 19.20 cycles (+13.0%).
   * - ``test_isolation_stream``, ``test_isolation_other_sets`` (srv)
     - The missed target above. In srv both fail on the aggressor's miss
       rate (0.277 and 0.278), and ``test_isolation_stream`` also on the
       tenant's latency (+15.3%). Both pass in edge. The known-failures file
       lists each test for srv and these targets only, so an edge failure
       or any other failure fails the run.

Tests run only in make regress
------------------------------

CI must finish within 100 minutes on a two-core machine, so it runs the
share of the suite that ``dv/ci_tests.txt`` sets and leaves the rest to
``make regress``, which runs every test of both variants before each
release. Every measurement of a target except the whole-cache isolation
run, every corner case of the requirements and the test of every design
review finding stays in CI in at least one variant.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Runs left to ``make regress``
     - Reason
   * - ``test_epoch_apply_wait`` in srv
     - It simulates the 2^20-cycle epoch of the requirements' set-up on the
       eight-slice model, which took 2,993 CPU seconds on a plain build and
       4,857 on a coverage build (5,262 s of wall time) in earlier runs, and
       1,540 CPU seconds on a plain build in the last ``make regress``. On a coverage build
       it alone would hold one of CI's two cores for 81 of the 100 minutes.
       The edge run, which checks the same sequence on four slices, stays in
       CI.
   * - The srv runs of the 85 top-level tests that ``dv/ci_tests.txt`` runs
       in edge only
     - The logic they reach is the same in both variants, and their edge
       runs stay in CI. The srv runs kept in CI are those of the targets,
       the controller, the register map and PARTIDs 16 to 31. After the
       two-core CI run the 85 srv runs were made on its srv coverage build
       (``scripts/run_tests.py --variant srv --coverage`` with their names,
       on the same two cores beside a mutant check). They took 2,747 CPU
       seconds, which ``dv/ci_tests.txt`` gives test by test, and 84 passed
       with ``test_r_partid_round_robin`` failing as known. Merged with the
       CI runs they hit no further line and no further cover bin, and 68
       further branches (97.8% to 98.1% of 20,740), 27 of them in
       ``bll_tagpipe_decide.v``. CI does without these branches.
   * - ``test_isolation_target`` in both variants
     - It drives the ports of every slice for about 163,000 cycles in edge
       and 158,000 in srv. On a plain build beside other runs it took 739
       and 990 CPU seconds in edge (two runs, the second on a busier machine)
       and 2,623 in srv (``make test VARIANT=edge
       TESTS=test_isolation_target``, and ``VARIANT=srv``). The short
       isolation tests, with the same PARTID set-up on slice 0, stay in CI
       in both variants.
   * - The edge runs of the unit tests (136 runs on 12 edge unit builds)
     - Each unit is built at srv sizes in CI, and the edge top-level suite
       reaches the edge parameter branches. Their CPU time and the coverage
       that they alone reach were not measured.

Verification and implementation not done
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - A waiting miss that joins another PARTID's read of its line waits for
       that PARTID's fill token, because the joined MSHR is charged to the
       reader (design review, W5). A heavily regulated reader thus delays
       the joined miss, as it delays any read that joins its fetch.
     - Accepted. Sharing one fetch between tenants couples them in the same
       way whichever request comes first, and the reader pays for the line.
       No test measures the delay.
   * - In a cycle in which a waiting miss takes an MSHR, ``mshr_alloc_ok``
       and ``mshr_fq_ok`` are low for every PARTID, so a reserved PARTID's
       miss or a whole-line write miss of that cycle waits or is refused
       although its resource is free (design review, H8).
     - Accepted, so that the MSHR budget never takes two allocations in one
       cycle. Takes happen only for frees that are not handed over.
       ``test_reserved_beside_waiters`` passes with the reservation bound.
   * - A full writeback buffer makes writes urgent only while a write ID is
       free (design review, E4). No top-level test runs a regulated
       writeback stream at the write-ID limit.
     - The rule is checked by reading and by the egress and record unit
       tests only.
   * - Of two write records of one line, the older is not urgent when a
       miss links to the younger, so a throttled PARTID's write can hold
       another PARTID's miss until its token comes (design review, E5).
     - Found by the design review of the write IDs and not changed with
       them. No test covers it.
   * - The MSHR table property (one MSHR, fill-queue entry or waiting miss
       per line in every cycle, no MSHR for a locked or marked waiting miss
       where the rules forbid it, one retirement per fill, line buffers held
       once) is checked by ``make formal`` as a bounded check to 10 cycles
       with 2 MSHRs, 2 fill-queue entries and 2 waiting misses, not
       proved. With
       the wait queue the unbounded proof did not finish in 12 minutes, and
       at 4 fill-queue entries, where a staged hand-over can happen, it
       timed out at 40 minutes. A stage needs three free fill-queue
       entries, so neither the bounded check nor its cover task reaches a
       stage.
     - The staged hand-over is checked by the unit tests of
       ``dv/unit/mshr`` and ``dv/unit/egress`` and by the checkers of
       ``bll_mshr`` and ``bll_egress`` in every simulation. The budget
       proof (``mshr_alloc``) proves the wait queue's cap, reservation and
       pool compares at 2 MSHRs, and the progress bound at 4 MSHRs without
       them.
   * - ``test_waiting_lines_random`` leaves some outcomes unchecked. A
       whole-line stash write that falls back to a write-through is not
       traced by its write-through-first check, because its memory write
       looks like a bypassed fill with a merged whole-line write. A waiting
       miss that fails to join and fetches its line again later is only
       reported, and its completion bound is loose (the slowest request
       used at most 15% of it). Its checks were not run against a planted
       fault.
     - The stash fallback and the join are checked at the MSHR unit
       (``test_wait_line``) and by the checkers of ``bll_mshr``. The
       specification leaves the retry time of a refused read open.
   * - The unit test of the walk-end bit of a joined waiting miss
       (``test_snapshot_keeps_joined``) expects ``mt_drained`` low only
       until FILL_DONE and the data unit's fill of the entry that holds the
       miss, not until its last row is served, because no port of the unit
       shows that row being read from the line buffer.
     - ``mt_drained`` rose in the cycle the last row's handshake began in
       one run, which the specification allows if rows are read ahead.
   * - A COMMIT that lowers a cap between a staged hand-over and its last R
       beat does not withdraw the stage, so that one hand-over follows the
       cap of the cycle of the stage.
     - Found by reasoning. The stage is made one beat before the free, and
       no test places a COMMIT in that cycle.
   * - The data banks' give-way (architecture document, Data banks, rules 5
       and 6) has unit tests, top-level tests of the review's cases and
       bound assertions, but the tag pipeline's protocol model does not
       model the data banks' give-way and was not run again for it. The
       fill's started bit and give-way count are cleared only when it
       writes its last row. A fill leaves the update queue only there, so
       no stale bit was found by reading, but no assertion checks that a
       new fill at the head starts with both clear.
     - The model covers the tag pipeline's stalls and bypasses and the
       bank queues' order rules, which the give-way does not change.
       The top-level tests cannot place a hit exactly on a fill's port turn
       or grant cycle, and sweep offsets instead.
   * - The specification gives no bound on how soon a miss refused for
       want of an MSHR is retried once one is free, so the MSHR progress
       tests (``test_mshr_progress``) bound it by one MSHR lifetime. In
       srv, ``test_own_waiters_crowded_sets`` sees the first of 26 waiting
       misses, all of one PARTID in three crowded sets, reach memory 159
       cycles after the first MSHR freed, 33 cycles after the 64th free,
       with 8 refusals counted (``make test VARIANT=srv
       TESTS=test_own_waiters_crowded_sets``). Edge takes 21 cycles. Every
       other wait that these tests measure is 20 cycles or less after the
       first free.
     - The first waiting miss waits for its set, not for an MSHR. A trace
       of slice 0 with the bound probe shows it refused with ``NACK_MSHR``
       once, before any MSHR freed, and issued again 6 cycles after the
       first free. It then waits 145 cycles at T0 in the older holder entry,
       in every cycle for a fill pass of its own set, as the same-set
       interlock requires (architecture, Same-set interlock). In srv a line
       returns every 2 cycles, so each of the three sets gets a fill pass
       every 7 cycles, and each pass holds reads of its set for 7 cycles
       (2 at the head of the fill holder, 5 in T1 to the write stage). The
       set is never free until the fills end. The fill queue stays full
       meanwhile, so the MSHRs free up to 17 cycles after their last R
       beat. In edge a line takes 4 beats, so a set sees a fill every 12
       cycles and the read passes between them. No rule of the
       specification bounds how long a read waits behind fill passes of its
       set. The wait ends with the fills, and while the set is never free
       no other miss of it passes T0 to add a fill.
   * - A T0 grace for fill passes (reads of a set may pass a fill of it
       that has waited fewer than four cycles) was reviewed and not built
       (design review, Fills giving way at the data banks, B1 and B2).
     - Its prototype was not finished in time, and the review showed that
       its bound must also count the stash clears and invalidations that
       reads in the grace can start.
   * - The refusal lists (architecture document, Per-ID order) add 2,752
       flops per slice and an insert and shift of one write slot's list
       beside the T4 decision. Neither has been through ``make synth``, so
       their area and timing at 384 MHz are not measured.
     - Not run in the time of the change. The refusal compare at T4 is the
       same equality compare as before, and the list update only takes the
       answer as a late select.
   * - The order proof (``make formal``, ``tagpipe_order``) is at 2 ID slots,
       3-bit sequence numbers and 2 locks. It proves safety and the bound.
       That the head of a list is retried at all, and that no write reaches
       T4 older than the head of its list, is the ingress's part, and is
       checked by ``a_refused_only_behind_older`` in simulation only.
     - The ingress pointer and its windows are not in the harness. With
       4-bit sequence numbers the two-lock task took 12 minutes, over the
       10-minute time-out. A task with 3 locks passed by hand in 200 s on
       an idle machine and in 489 s on a loaded one, too near the time-out
       for CI, so it is not in the job.
   * - The PARTID turn on R puts a 32-way round-robin (16 in edge) and a
       PARTID compare per ROB entry in front of the 128-entry pick, and the
       ROB keeps a row mask per entry for the fill-row rule. Neither has
       been through ``make synth``, so their timing at 384 MHz and their area
       are not known. The same holds for the rule that holds the pick while
       the R queue is backed up, which brings RREADY into the pick's enable
       and into a burst's start from an incoming beat.
     - Not run in the time of the change. The pick was already the longest
       path of the R channel.
   * - The guarantee check sees an allocation when its tag row is written,
       a few cycles after the decision. A change of the victim's count
       decided in those cycles can be counted on either side of the taking,
       and between an accepted GO and the apply the lower of the two
       guarantees applies. The three cycles after an apply, in which no line
       of another PARTID may be taken, are not tested apart.
     - The interface document gives the gap between a count change and the
       tag write only as a few cycles, and the bench learns of an apply by
       polling ``COMMIT``.
   * - In srv ``test_partition_control`` the guarantee check takes the words
       of either neighbouring position from the cycle before each epoch
       boundary until 150 cycles after it, when the test reads the position
       back.
     - The controller's words are known from its model, but the test
       confirms which position applied only by reading ``PCTL_SCHEDULE``.
   * - Mutant row 8 (``bll_slice``, run with the edge test
       ``test_ce1_victim_after_queued_dirty_bit``) did not build in the last
       ``bash .ci/run``. Its build stopped after 163 s with 1 s of CPU time,
       and the build output was not kept. Run again by hand on the same
       tree, it built and the test's idle bound killed it. The mutant runner
       now prints the end of the build output of a row that does not build
       and builds it once more before it counts.
     - The cause was not found. The machine ran a layout and a slice
       synthesis beside CI at the time.
   * - Lines (99.5% of 5,018) and branches (97.8% of 20,867) meet the goal
       in the merge of the last two-core ``bash .ci/run``, and all 74 cover
       bins are hit. The 494 lines and branches never hit
       (``build/coverage/missed.txt``) were not worked through. The CI share
       leaves out 68 branches that the srv runs of ``make regress`` reach,
       27 of them in ``bll_tagpipe_decide.v`` (counted on an earlier tree).
     - The counts of the edge unit builds and of the srv top-level runs
       left to ``make regress`` are not merged, because those runs are
       built without the counters.
   * - Five counter kinds of the configuration stop (``EVICTED``,
       ``STASH_HIT``, ``STASH_UNREAD``, ``WRITEBACK``, ``UNREGULATED``) stay
       in flops, 5 x 1,024 per srv slice, each with one incrementer. In edge
       the requester counters stay in flops as well (4,096 bits).
     - These kinds can name different PARTIDs in one cycle, which a RAM with
       one write port cannot take, and each array is below the 4,096 bits at
       which the RAM wrapper uses a macro.
   * - The ring stop's view, slack and threshold tests are still made for
       every PARTID in every cycle. Only the ring's view sums are shared.
     - A sweep would let a flag miss up to 34 decisions of its slice against
       a slack of 8. The architecture document, Occupancy counts and the
       ring, gives the arithmetic.
   * - The 4,976 shadow broadcast nets from ``bll_regs`` to every slice have
       no top-level timing constraint of their own. They need a multicycle
       path once the slices and the register block are placed together.
     - The slices and the register block are not laid out together. The nets hold still from GO to the apply,
       which the register block's checker asserts.
   * - The slice, ``bll_regs`` and edge were not synthesized again after the
       size changes. The README gives the unit figures of
       ``bll_cfgstop`` and ``bll_occring`` in srv only, and the edge figure
       for review finding Z7 is not measured.
     - A slice run takes about 65 minutes of Yosys, more than was left.
   * - The registered ingress issue side failed two top-level tests in one
       earlier ``bash .ci/run`` and passed the others. In edge
       ``test_monitor_curves`` stopped on the skid checker of the tagpipe's
       fill holder (``a_input_held`` in slice 2). The fill queue offered its
       flags live from the line buffer, so a write merged while the request
       waited could set ``dirty`` under it (design review, I7). In srv
       ``test_random_one_slice`` found a line of a command's scope installed
       while the command ran. The slice's ``mt_cmd_busy`` rose a cycle after
       the register block's ``BUSY`` (I8), so a fill at T4 in the second
       cycle after the GO write could install in scope. Both faults are
       fixed and covered at unit level (``make test VARIANT=srv
       TESTS=test_bll_mshr,test_maint``): ``test_merge_while_fill_waits``
       fails on the old MSHR unit, and four ``test_maint`` cases fail on the
       old maintenance engine.
     - With the fixes, edge ``test_monitor_curves`` passes. Srv
       ``test_random_one_slice`` still failed, on a CLEAN ALL whose line
       appeared in the tag array 3 cycles after the GO write, which is the
       testbench's window described below, and passes with the check
       changed as described there (``make test VARIANT=srv
       TESTS=test_random_one_slice,test_random_several_slices``).
   * - The top-level maintenance check counts as present at the GO every
       line in the tag arrays 8 cycles after the GO write (``GO_SETTLE`` in
       ``dv/env/maintenance.py``), because a fill decided at T4 in the cycle
       of the GO write or the next two may install and its tag row reaches
       the array a few cycles later. A fill wrongly installed in scope in
       those 8 cycles is therefore not caught at the top level, except by
       ``test_flush_meets_fill_at_t4``, which times one fill at T4 in each
       of the first four cycles after the GO write and checks its
       ``BYPASS`` count. The maintenance unit test checks the command's busy flag and scope in the
       cycle of ``mt_go`` (``make test TESTS=test_maint``).
     - Without it, srv ``test_random_one_slice`` with the registered ingress
       issue reported a line of a CLEAN ALL's scope, which a probe found in
       the tag array 3 cycles after the GO write had returned, as installed
       while the command ran. The backdoor sees the tag arrays only, not the
       write stage or the bank write queues, so the testbench cannot tell
       the T4 cycle of such a fill.
   * - The protocol models do not contain the ingress answer register, the
       pick register or the direct path, so the window they open (a younger
       request of a refused slot picked before the refusal is registered) is
       argued in the architecture document and its review, and tested at
       unit level, but not model-checked.
     - The models follow the message order at T4, which the window does not
       change as long as the refusal lists refuse such requests.
   * - In the tagpipe unit tests the testbench plays ``bll_stash`` and
       forms the room flags itself. The stash unit and the tagpipe meet only
       in the slice, so their timing together is checked by the top-level
       stash tests alone.
     - The unit tests drive the tagpipe's ports, as for the quota flags.
   * - The tagpipe unit testbench sees a stash clear only by its
       ``STASH_HIT`` at T4, since the operation has no port of its own. A
       clear that finds no mark shows nothing there, so the testbench
       decides it in its model only at the next clear that counts, or at the
       end of a drain, where it must find no mark either.
     - A clear that wrongly did nothing would then be reported against the
       next clear, or at the drain, and the report would name the wrong
       cycle.
   * - No test shows the case the stash-clear operation exists for, a later
       read's row restoring an earlier read's cleared mark.
       ``test_ce17_stash_marks_two_reads`` reads two marked lines of one set
       0 to 6 cycles apart, and a restored mark would show there as a
       ``STASH_UNREAD`` when the 16 later lines evict it.
     - The pipeline model found the case (protocol models document). A read
       hit no longer clears a mark, so the case cannot arise in the RTL.
   * - A whole-line write miss that finds no free fill-queue entry is now
       refused with ``NACK_MSHR`` and retried, where it used to go to memory
       as a write-through. The tagpipe unit test
       (``test_bll_tagpipe::test_decision_table``) drives that refusal and
       the later allocation, but no top-level test has been shown to reach
       it, so the retry through the ingress has not been checked for this
       case.
     - The top-level write, stash and random tests pass in both variants
       with the change, but they do not count these refusals.
   * - The maintenance unit test drives ``bll_maint`` against a tagpipe stub
       written from the unit interfaces, with 16 or 32 sets. The engine's
       cycle figures in the architecture document are counted from the
       pipeline, not measured at the top level.
     - The top-level tests check the outcomes of the commands, and their
       time limits are looser than the cycle figures.
   * - The maintenance ports (``mt_*``, ``scrub_interval``) and the ring
       ports (``ring_in_*``, ``ring_out_*``) now have half a cycle on each
       side, but the slice has not been synthesized with these budgets.
     - Only ``make synth VARIANT=srv SYNTH_TOPS=bll_pctl`` was run with the
       new constraints. A slice run takes about an hour.
   * - Hold between blocks is not met for ``bll_occring``,
       ``bll_pctl_update``, ``bll_tagpipe_admit``, ``bll_tagpipe_wq`` and
       ``bll_egress``. Both runs of each stopped in clock tree synthesis on
       RSZ-0060, when hold repair had inserted buffers for 20% of the
       instances (``make pnr PNR_BLOCKS=...``). The slack below is the worst hold slack left at
       that point, with parasitics estimated from placement, from the flow
       log (``4_1_cts.log``). These runs stopped before global routing, so
       ``make pnr_grt`` has no route to read for them. ``bll_pctl_regs``
       stopped in the same way at a margin of 20 ps and was routed with
       every figure met at 10 ps. ``bll_pctl_curve`` and
       ``bll_tagpipe_compare`` were routed at their second run and miss hold
       at the fast corner by 2 ps (the row on the clock uncertainty below).
       The second run of ``bll_regs`` repaired hold and stopped in global
       routing (the row on ``bll_regs`` below).

       .. list-table::
          :header-rows: 1

          * - Block
            - Endpoints below the margin before repair, worst slack
            - First run
            - Second run
          * - ``bll_occring``
            - 2,401 at 20 ps, -220 ps
            - margin 20 ps, -150 ps after 6,657 buffers
            - margin 10 ps, -114 ps after 6,664 buffers (TNS -25.0 ns)
          * - ``bll_pctl_update``
            - 517 at 20 ps, -58 ps
            - margin 20 ps, -48 ps after 879 buffers
            - margin 0 ps, -41 ps after 877 buffers (TNS -2.0 ns)
          * - ``bll_pctl_curve``
            - 3,264 at 0 ps, -261 ps
            - margin 0 ps, -52 ps after 5,015 buffers (TNS -103 ps)
            - margin 0 ps at 50% utilization, repaired with 4,380 buffers,
              routed
          * - ``bll_tagpipe_admit``
            - 2,430 at 0 ps, -133 ps
            - margin 0 ps, -79 ps after 3,774 buffers (TNS -44.0 ns)
            - margin 0 ps at 50% utilization, -70 ps after 3,730 buffers
              (TNS -31.1 ns)
          * - ``bll_tagpipe_wq``
            - 2,601 at 0 ps, -121 ps
            - margin 0 ps, -86 ps after 3,056 buffers (TNS -26.1 ns)
            - margin 0 ps at 50% utilization, -15 ps after 3,033 buffers
              (TNS -1.8 ns)
          * - ``bll_tagpipe_compare``
            - 1,127 at 20 ps, -92 ps
            - margin 20 ps, -39 ps after 1,915 buffers (TNS -5.8 ns)
            - margin 0 ps at 50% utilization, repaired with 1,714 buffers,
              routed
          * - ``bll_egress``
            - 2,970 at 0 ps, -162 ps (50% utilization)
            - margin 0 ps at 50% utilization, -86 ps after 6,149 buffers
              (TNS -55.3 ns)
            - margin 0 ps at 60% utilization, -66 ps after 6,124 buffers
              (TNS -20.1 ns)
          * - ``bll_regs``
            - 3,684 at 20 ps, -162 ps
            - margin 20 ps, -42 ps after 4,702 buffers (TNS -11.1 ns)
            - margin 0 ps at 50% utilization, repaired with 3,538 buffers,
              then stopped in global routing on congestion

       Nearly every such endpoint is a flop fed from an input through one
       or two gates: the limit registers of the quota flags in
       ``bll_occring`` (``over_guarantee_limit_reg`` and its kind, from
       ``act_guarantee`` and ``act_ceiling``), the slice words of
       ``bll_pctl_curve``, the allocation and PARTID registers of
       ``bll_pctl_update``, the holding registers of ``bll_tagpipe_admit``
       (``u_fill_hold`` and ``u_ig_hold``), the queued tag rows of
       ``bll_tagpipe_wq`` (``tag_row_reg``, from ``push_tag_row``) and the
       T3 entry row of ``bll_tagpipe_compare`` (from the row inputs through
       the ECC correction). In ``bll_egress`` the worst were the write beat
       queue, which takes ``wbb_rd_data`` from its inputs, and the token
       bucket levels. ``bll_egress`` ran with 16 PARTIDs, both runs on the
       tree of commit 0e683a1, whose egress (memory write IDs, staged read)
       is the one of this tree. Its earlier egress stopped at -124 and -65
       ps. The first run of ``bll_tagpipe_admit``
       ran on the tree of commit 22752a6 with the SDC of commit f51f00f and
       the second on the tree of commit 9ddb794. ``bll_tagpipe_wq`` ran on the
       trees of commits 9ddb794 and a58059d, and ``bll_tagpipe_compare`` on
       9ddb794 and 0046a75. Repair run again outside the flow, on the saved
       clock tree of ``bll_occring`` and of ``bll_pctl_update`` in an
       OpenROAD session of its own with one thread, repaired every
       endpoint, which was not followed up. A third run of
       ``bll_occring``, with hold repair after global routing instead
       (``SKIP_CTS_REPAIR_TIMING=1``), stalled at -96 ps on the ring's
       own receiving flop (``ring_out_origin[0]``, the origin bit of
       ``out_origin_reg``) after 4,102 buffers and was stopped. It is not
       counted as an attempt. The ring between two stops has been timed
       only on a stop laid out without hold repair (the row on the ring
       below).
     - An input path must be delayed by up to the block's own clock
       insertion delay plus the flop's hold time less 52 ps, at the slow
       corner as well (the row on the hand-over below), and these blocks
       have hundreds or thousands of such paths. The flow has no setting for
       the buffer limit. Registering the configuration inputs of
       ``bll_occring``, or a hand-over tied to each block's own clock tree,
       would remove most of these paths. The clock and the port budgets were
       not relaxed, and no block had a third run.
   * - The one routed layout of ``bll_tagpipe_wq`` (the README's table of
       earlier runs) was timed with an input minimum of 391 ps, which no
       output check backs, and its hold figures do not hold under the
       present constraints. ``bll_tagpipe_scope`` and
       ``bll_tagpipe_compare`` were laid out again with the present
       constraints, which replaces their earlier rows. ``bll_tagpipe_decide`` was stopped in global
       placement to free the machine for ``bll_occring``. The table gives
       the figures of ``make pnr_grt`` after global routing of another
       stopped run of that time, with parasitics estimated from the route
       guides.

       .. list-table::
          :header-rows: 1

          * - Block
            - Stopped in
            - Cells
            - Area (um2)
            - Setup WC (ps)
            - Setup BC (ps)
            - Hold WC (ps)
            - Hold BC (ps)
          * - ``bll_pctl_plan``
            - detailed routing, at its start (stopped after 20 minutes for
              lack of machine time)
            - 15,680
            - 2,064
            - -148
            - 425
            - 56
            - 1

     - The build machine was shared with two slice syntheses, a top-level
       synthesis and the test builds (load average 8 to 35 on 8 cores, and
       at times less than 1 GB of memory free). Small units ran beside the
       one run that was below 30,000 cells, and the larger runs went one at
       a time.
   * - ``bll_maint`` laid out alone misses setup only on paths that run
       straight from its ``mt_*`` inputs to its ``mt_cmd_*`` outputs, worst
       ``mt_lo_line[21]`` to ``mt_cmd_busy`` at -549 ps at the slow corner
       and -280 ps at the fast corner. In the slice these ports are nets,
       not slice ports. The slice registers ``mt_*``
       before ``bll_maint``, and ``mt_cmd_*`` go into the tag pipeline, so
       the path is timed properly only in a slice run.
       The earlier run of ``bll_tagpipe_admit`` missed in the same way by
       135 ps at the slow corner and 90 ps at the fast corner, from
       ``init_done`` straight to ``mt_iop_ready``, which in the slice goes
       to ``bll_maint``, and its flop-to-flop paths had 740 ps to spare.
       Its second run ended setup repair in clock tree synthesis at -149 ps
       on the same output.
     - The shared-port rule of the SDC matches ports by name, and a unit
       laid out alone cannot tell a slice port from a slice net. Both ends
       of the path then get half a cycle, which leaves nothing for the
       logic in between. The port budgets are not relaxed for a unit run.
   * - ``bll_pctl_plan`` misses setup at the slow corner by 148 ps on a path
       from port to port, ``mul_product[1]`` through 1,140 ps of logic to
       ``div_dividend[47]``, which leaves 992 ps between the two external
       delays of 30% and the clock uncertainty (the run stopped at the start
       of detailed routing, in the table above). In ``bll_pctl`` the path
       runs from the product register of ``bll_pctl_mul`` through the plan
       logic and the operand select into the start check of
       ``bll_pctl_div``. A correct run holds ``bll_pctl_plan`` with
       ``bll_pctl_mul`` and ``bll_pctl_div`` as ``bll_pctl`` connects them,
       and no module of the design holds just these three, so it was not
       run again.
     - The whole controller (76,139 cells in ``make synth VARIANT=srv
       SYNTH_TOPS=bll_pctl``, where its worst slack is 357 ps) is past the
       size of one run. A layout wrapper around the three units, or a
       hierarchical run of ``bll_pctl`` with its units as hard blocks, would
       time the path.
   * - The SDC's clock uncertainty of 50 ps applies to hold as well as to
       setup. At the fast corner a flop's clock to output (about 47 ps)
       only just covers it, so nearly every flop-to-flop path without logic
       sits just above zero hold slack. ``make pnr_hold`` counts, at the
       fast corner with ideal clocks, 4,093 endpoints below 20 ps in
       ``bll_pctl_curve`` (3,689 of them below 2 ps), 3,414 in
       ``bll_tagpipe_wq`` and 2,843 in ``bll_tagpipe_admit``. With hold
       repair aiming at 20 ps, each of these ran out of hold buffers after
       clock tree synthesis (RSZ-0060 at 20% of the instances, after 5,014
       buffers in the first of the earlier runs of ``bll_pctl_curve``, 3,056
       in ``bll_tagpipe_wq`` and 3,727 in ``bll_tagpipe_admit``), so the
       three now repair to zero. The earlier runs read the stop as repair stuck
       on one endpoint (``level_tag_reg[3][6]``), but the progress table
       names the worst endpoint, which only changes when a pass comes back
       to it, and the pass ran out of buffers on the other endpoints first.
     - A separate, smaller hold uncertainty would change the hold check of
       every block and of synthesis, so it was not brought in. With the
       margin at zero and 50% utilization, repair after clock tree
       synthesis inserted 4,380 buffers for 2,576 endpoints in
       ``bll_pctl_curve`` and 1,714 for 988 in ``bll_tagpipe_compare``, and
       repair after global routing ended above zero in both. With the
       parasitics extracted after detailed routing they miss at the fast
       corner (``make pnr``), ``bll_pctl_curve`` by 1.9 ps from
       ``running_reg[28]`` through three gates into the write data of a
       fakeregfile_32x46 tile of the curve RAM, whose one timing view asks
       for 50 ps of hold at both corners, and ``bll_tagpipe_compare`` by
       2.4 ps from ``t3_entries[253]`` straight into ``t4_entries[253]``.
       Both have had their two runs and are listed misses.
   * - The fast-corner library of the simple cells
       (``asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120``) is a link to a later
       release (250407) in the platform, and OpenSTA warns that timing
       groups of the XOR2, XNOR2 and half-adder cells do not match those of
       the slow corner's library. The earlier runs named this as a possible
       cause of the hold repair stop, which the row above traces to the
       buffer limit.
     - The platform is used as installed.
   * - ``bll_umon`` is not laid out. The flow's synthesis gives 67,701 cells
       at 256 KiB. It has no units to run apart, and its eight monitors are
       fixed in the RTL rather than set by a parameter, so no run of it
       stays below the size of one run.
     - A monitor-count parameter, or the counters in a module of their own,
       would let it run in parts.
   * - ``bll_cfgstop`` is set up with 8 PARTIDs (35,818 cells in the flow's
       synthesis) but not run. At 16 PARTIDs it still has 66,260 cells,
       because its count rows then come to 4,096 bits, which it keeps in
       flops instead of a RAM.
     - Machine time. The run is past 30,000 cells, so it can share the
       machine with no other run.
   * - ``bll_ingress``, ``bll_data`` and ``bll_mshr`` outside its fill
       queue (``bll_mshr_fq``) are not laid out, and neither is the logic of
       ``bll_tagpipe`` and ``bll_tagpipe_rows`` outside the units that are
       run. ``bll_egress`` has been run only with 16 PARTIDs, and both runs
       stopped in hold repair (the row on hold between blocks above).
     - The first three are far past the size of one run (about 200,000
       cells each in the srv slice synthesis), and runs of their submodules
       were not set up in this release. Unit by unit, only the submodules
       are laid out.
   * - The logic in ``bll_pctl`` itself, outside its units (the decision
       sequencer, input capture and tenant selection, about 20,600 cells in
       ``make synth VARIANT=srv SYNTH_TOPS=bll_pctl``), is in no layout run.
     - Unit by unit, only the submodules are laid out, and the whole
       controller is past the memory of one run. A hierarchical run with
       the units as hard blocks would cover it.
   * - The minimum delays hand every port over at 102 ps after the ideal
       edge at the block's ``clk`` pin, one figure for both corners. A
       receiving block must delay a path from an input by up to its own
       clock insertion delay plus the flop's hold time less 52 ps, and
       that is largest at the slow corner, where a sender's outputs in fact
       change far later than 102 ps. The insertion delays after clock tree
       synthesis were 122 ps (slow) and 64 ps (fast) in ``bll_maint``,
       157 ps and 97 ps in ``bll_pctl_regs`` and 297 ps and 213 ps in
       ``bll_occring``. The contract also needs the top to bring the clock
       to every block's ``clk`` pin within the 50 ps uncertainty, which no
       run checks, because the top is not laid out.
     - An SDC delay has one value for every corner, and the flow times both
       corners in one session from one SDC. OpenSTA's ``-reference_pin``,
       which would tie an input's minimum to the block's own tree, is
       ignored for propagated clocks by the platform's OpenSTA and left out
       by ``write_sdc``.
   * - The ring between two ``bll_occring`` stops has been timed only on
       a stop laid out without hold repair (``HOLD_SLACK_MARGIN=-1000``,
       tree of commit 4be78ee, whose ``bll_occring`` RTL and SDC are those
       of this tree). ``make pnr_ring`` on it gives the ring 108.4 ps of
       hold slack at the slow corner and 18.9 ps at the fast corner, from
       ``ring_in_valid`` into ``update_valid_reg``, and 1,427.9 ps and
       2,032.8 ps of setup slack, from ``ring_in_count[0]`` into
       ``delta_down_reg[14]``. The target takes the earliest and the latest
       arrival over the stop's ``ring_out_*`` ports (325.6 ps and 372.7 ps
       slow, 177.0 ps and 203.7 ps fast) as the delays of every
       ``ring_in_*`` port of the same stop. It stands for identical stops
       whose ``clk`` pins get the clock together, within the 50 ps
       uncertainty, joined by wires without delay, and it times no path
       inside the stop. That stop misses hold inside by 138 ps (slow) and
       70 ps (fast) in ``make pnr``, and these misses stand.
     - No ``bll_occring`` with hold repaired reached routing (the row on
       hold between blocks above). Repair changes the placement and routing
       of the stop, so the ring must be timed again on a repaired stop. The
       wires and the clock skew between stops are timed only by a layout
       of the top, which is not run.
   * - ``bll_regs`` has no routed layout. It is run with 4 PARTIDs
       (``PARTID_W`` 2) and the srv 8 slices, 22,787 cells in the flow's
       synthesis, because the srv block has 86,997 cells in ``make synth
       VARIANT=srv`` and 34,337 in the flow's synthesis at 8 PARTIDs. Its
       first run stopped in clock tree synthesis on RSZ-0060 at a hold
       margin of 20 ps. The second, at zero and 50% utilization, repaired
       hold after clock tree synthesis with 3,538 buffers and then stopped
       in global routing on congestion (GRT-0116, 29 overflows on M2 to
       M7). On that clock tree layout, with parasitics estimated from
       placement, ``make pnr_out_hold PNR_BLOCKS=bll_regs PNR_STAGE=cts``
       gives every output into the slices at least 95.7 ps of hold slack at
       the fast corner and 240.7 ps at the slow corner (``cfg_apply``
       105.5 ps and 250.9 ps, ``cfg_epoch`` 96.2 ps and 240.9 ps), so these
       outputs hold past the 102 ps hand-over. ``make pnr_cts
       PNR_BLOCKS=bll_regs`` gives setup 15.8 ps (slow) and 253.2 ps (fast)
       and hold 6.8 ps and -0.0 ps on the same layout. These figures are
       not from a routed layout, and the 28 srv shadow rows left out are
       in no run.
     - Both runs were made, and there was no third. At 40% the first run
       did not reach global routing, so we do not know whether the
       congestion comes from the higher utilization.
   * - The netlist checks (``make gate GATE_TOP=bll_top`` and ``make
       gate_test``) run on one top size only, one edge slice
       (``GATE_TOP_PARAMS`` in the Makefile), and with one top-level test,
       ``test_netlist_hit_miss``. No srv netlist, no ring between slices and
       no maintenance, error or regulation path has been simulated at gate
       level, and the idle reset run never raises a VALID, so it does not
       see the responses. The RTL does not check its parameters. With
       ``PARTID_W`` other than ``SET_W`` - 6 it elaborates, but the fields of
       a new tag entry land on the wrong bits (Verilator ``-Wall`` reports
       WIDTHEXPAND in ``bll_tagpipe_decide``), and with ``PARTID_W`` 1 a
       read hit went to memory in ``make gate_test GATE_RTL=1`` with
       ``GATE_TOP_PARAMS`` changed. ``DATA_W`` 64 elaborates as well, but
       the first read miss of the same test returned wrong data on the RTL,
       which was not traced. ``make lint`` with ``TOP_PARAMS`` at the netlist
       size fails in slang on the one-input error log arbiter of
       ``bll_regs`` (``bll_rr_arb`` with ``N`` 1, shift-count-overflow),
       while Verilator is clean.
     - Memory and time. A gate-level run of the netlist top takes about
       9.7 GB and runs at 5 to 8 cycles a second, and flattening it takes
       10.8 GB, so the checks stay outside CI. A second slice would double
       all of these.
   * - The 256 KiB slice of ``make pnr`` (``SET_W`` 8 with the srv
       ``PARTID_W`` 5) is outside the rule above, because its tag is three
       bits longer than at 2 MiB and the 31-bit tag entry has no room for
       them. Its units elaborate and lay out, but their tag entry fields
       land on the wrong bits, so the runs show the size and timing of that
       logic and not a working 256 KiB slice.
     - The tag entry width is a constant of both shipped variants. A slice
       reduced for layout needs the entry and the tag RAM tiles sized from
       ``SET_W`` and ``PARTID_W``, which was not done.
   * - The MSHR line buffers keep five 72-line RAM copies and 72 x 64
       merge-mask bits in flops. In the slice run (``make synth
       VARIANT=srv``) ``bll_mshr_lb`` is 23,752 um2 with its 48 register
       files (85,916 cells, 12,582 flops). The slice is 1,070,115 um2, of
       which ``u_data`` is 887,647, so the line buffers take 13.0% of the
       182,468 um2 outside the data array and the whole of ``u_mshr``
       (41,910 um2) takes 23.0%. In the slice run before this one the five
       RAM copies were 12,312 um2 of the line buffers, and the masks, target
       lists and their logic the rest.
     - Not restructured, because the line buffers do not dominate the area
       outside the data array.
   * - ``bll_slice.v`` has 1,115 lines, past the guideline of about 600
       lines of logic, but about 90 of them are logic (the counter-event
       mux, the idle count and the error sources). The rest are its ports,
       wires and one line per port of its ten instances.
     - Splitting the slice into wrappers would add port lists without
       shortening any logic, so it stays whole. The other large files are
       split along their seams: the tagpipe (``bll_tagpipe_admit.v``,
       ``bll_tagpipe_rows.v``, ``bll_tagpipe_compare.v``), the R channel
       (``bll_ingress_rchan.v``), the data bank (``bll_data_seq.v``,
       ``bll_data_results.v``, ``bll_data_queues.v``), the MSHR table
       (``bll_mshr_fq.v``) and writeback buffer (``bll_mshr_wbb_data.v``),
       the register block (``bll_regs_part.v``, ``bll_regs_errlog.v``) and
       the controller (``bll_pctl_regs.v``, ``bll_pctl_round.v``).
   * - The message model has neither the two-entry holder, the fill aging
       nor the bank read and update queues. The pipeline model has all
       three, with both interlocks.
     - The message model checks the message protocol between the units,
       and the pipeline model the tagpipe and the bank.
   * - The pipeline model has one set and one bank. With the built
       interlock both holder entries of a set are eligible together, so the
       holder's pass between sets is not model-checked. The bank's
       read-first aging, the fill's wait for line-buffer data, the bank's
       register and check stages and the tagpipe's write stage are left
       out, and the starvation that the fill aging and the reservation
       prevent cannot be shown by a deadlock check over a finite set of
       requests.
     - A second set or a second bank multiplies the state count, and the
       two runs of the pipeline model already take about as long as the
       message model.
   * - No bound checker asserts that the replacement row a request decides
       on at T4 is the current one, as the pipeline model does. The forward
       is checked by the RRPV rows that the tagpipe unit tests read back
       (``test_two_hits_one_set`` and the random tests' image check).
     - A checker needs a copy of every set's row, written in T4 order, and
       was left out for time.
   * - ``test_set_held_by_hits`` was checked in srv only against the tag
       writer's reservation removed in a copy of ``bll_tagpipe_admit.v``.
       The fill of the set was then decided after 1,715 cycles and the
       write after 1,708, against 100 allowed, and the test failed. With
       the reservation they take 14 and 7 cycles.
     - The edge run was left out for time.
   * - ``test_model_bank_cases`` was checked against three faults planted
       in a copy of ``bll_data_queues.v``: a read behind a queued update of
       its way sent to the read queue, an update allowed to start past a
       queued read of its way, and four late operations counted for the
       almost-full flag instead of five. Each fails the test in srv and in
       edge. These faults are not rows of the mutant table.
     - The mutant table is drawn by its own process. In srv a read drains in
       two row cycles, so the second and third faults are caught only by the
       parts that stall hit reads through a full internal-operation path.
   * - The controller's read-out test places one boundary in the cycle of
       the last read-out request, which abandons the decision, and one 152
       cycles after the decision's boundary, just past the drain bound of the
       architecture document, which does not. No boundary is placed in the
       cycle in which the read-out drains.
     - The ports do not show that cycle, and the specification gives the
       drain only as a bound.
   * - The register block's side of the update port is tested at unit level
       in srv only (``test_update_races_apb``).
     - Edge has no controller.
   * - Monitor drops are not modelled at the top level.
     - Drops depend on queue timing. The monitor unit tests cover drops.
   * - Whole-cache occupancy is sampled from the tag rows of recently used
       sets, so a line taken and refilled by its old owner between two
       samples is not seen as an eviction. A row is read every cycle for 128
       cycles after the last transaction of its set, and an install written
       later than that is seen only at the next sample of its row. The quota
       tests are short runs on one seed, and the random runs took almost no
       line from a PARTID with a guarantee. The tests that gained the
       guarantee check take no line from a PARTID with a guarantee at seed 1
       in either variant, so they show only that none is taken. Lines are
       taken from such a PARTID in ``test_guarantee_margin_two_slices`` (6 in
       edge).
     - Reading every row each cycle would slow the simulation several times
       over, and top-level tests must stay within a few minutes each.
   * - The write lower bound of the regulators is not checked at the top
       level. In ``test_regulator_three_rates`` the writers stay at 0.8 of
       the write rates.
     - Dirty evictions beyond the write rates fill the writeback buffer, and
       then every fill waits for a writeback credit and no read waits at the
       memory AR, which the read bound needs. The egress unit tests compare
       every take with a bucket model.
   * - The regulator tests use slice 0 only. A writeback rate of zero is
       tested at unit level only, as ``RATE`` 1 (``test_full_buffer_zero_rate``).
     - A COMMIT with ``RATE`` 0 and ``UNLIMITED`` clear is rejected.
   * - The downward ring slack is not a concurrent assertion in
       ``bll_occring_sva.sv``. The unit testbench checks it in every cycle.
     - An invalidation after an uncorrectable error may go past it, and the
       stop cannot tell it from a chosen eviction.
   * - The proofs of one entry per line and one retirement per fill run at 2
       MSHRs, 2 fill-queue entries and 4 line buffers, not at 4 MSHRs.
     - At 4 MSHRs and 2 fill-queue entries ``abc pdr`` had not converged
       after several minutes, which does not fit the time of ``make formal``.
   * - That every fill retires at all is not proved, only that it is found
       once, retires once and is never dropped.
     - Retirement waits for the line buffers, the data unit and the memory
       side, which the table harness leaves free.
   * - The wait bound for a PARTID with reserved room is proved with MSHRs
       that free within 2 cycles (4 MSHRs) or 3 cycles (2 MSHRs). In
       simulation only its settled form runs (``a_reserved_progress``).
     - Memory latency, and so the MSHR lifetime, has no fixed bound in
       simulation.
   * - The turn hold of the R channel (design review B2) costs one R cycle
       each time a PARTID with no head waiting gets a head's first row while
       another PARTID streams. Before each quiet burst the srv unit tests
       log R without a beat in 2 of 26 cycles with RREADY high under RREADY
       high, 4 of 73 with a drop on a last beat and 6 of 70 with a drop on a
       first beat, against none before the hold. In edge the same tests log
       2 of 74, 2 of 200 and 6 of 185. Under a RREADY pattern of
       high, high, low, the review's cycle model has R carrying no beat in
       about 17% (srv) and 11% (edge) of the cycles with RREADY high (B3).
       The unit tests log none there, but only over the few cycles before
       each quiet burst. With the hold, srv gives a hit latency of 12
       cycles and R busy 97.2% on all-hit reads. The hit waits for no burst
       besides the one on R at its AR in ``test_r_partid_round_robin``, and
       for at most one in ``test_r_stall_last_beat``
       (``make test VARIANT=srv TESTS=test_performance.test_hit_latency,test_r_busy_all_hits,test_r_partid_round_robin,test_r_stall_last_beat``).
     - A rate measurement under RREADY patterns with several PARTIDs
   * - Two costs of the ingress PARTID level, found by a design review and
       not measured in the RTL. PARTIDs without reserved MSHRs all count the
       same freed MSHR of the shared pool as credit, so with eight such
       PARTIDs parked on ``NACK_MSHR`` one freed MSHR can send up to eight
       retries to the tag pipeline and up to seven come back ``NACK_MSHR``
       (a cycle model of the section gave 2,901 refusals for 5,806
       allocations). A read parked on ``NACK_ORDER`` behind a read parked on
       ``NACK_MSHR`` is retried without a credit check, so it can take a
       third tag pipeline slot per miss. The MSHR credit is now a register
       whose MSHR side is one cycle old, so it overstates a PARTID's credit
       by one in the second cycle after each of its allocations and for a
       cycle after another PARTID takes a shared MSHR. In srv
       ``test_writeback_bandwidth`` 26 of 282 read issues were refused
       ``NACK_MSHR``, in bursts of 8 or 9 right after the 64th allocation
       of each of the first three waves of misses, and the share that the
       register causes was not measured.
     - A slice-wide count of picks in flight that draw on the shared pool,
       and a credit check for those retries, not built
   * - No formal proof covers the per-ID order of the ingress.
     - It was not attempted. The order rules run as concurrent assertions in
       ``bll_ingress_sva`` and in the protocol models.
   * - Mutant rows 22 and 26 stay waived, argued equivalent but not proved.
     - Their lines moved into ``bll_tagpipe_admit``, which sends the changed
       fields out on ``grant_payload``, so an equivalence check of that unit
       cannot hold. The fields reach only receivers that ignore them for those
       operations, so no test can kill them. The Yosys equivalence run on the
       whole ``bll_tagpipe`` did not finish.
   * - ``make model`` runs both protocol models with three IDs of one
       request each, so that the maintenance command fits in five minutes.
       The per-ID order rules are checked only at two requests per ID with
       maintenance and stash off, and the runs with maintenance at two
       requests per ID were stopped without an error and without finishing.
       The order case with three requests of one ID, found by the ingress
       unit testbench, is fixed in the RTL but not modelled.
     - The state count grows many times over with a command that can start
       at any point, and a third sequence number was not tried for the same
       reason.
   * - A read retried after ``ECC_INVAL`` is not put in its ID's refusal
       list, unlike the protocol models' rule.
     - The internal operation carries no sequence number. Reads of one ID may
       be served in any order, so order at the port is kept by the ROB.
   * - A range or way command waits at its end for every MSHR and fill that
       was busy when its walk ended, in scope or not. A PARTID command waits
       only for those of its PARTID. A fill of a throttled tenant outside
       the range can therefore hold ``MAINT_DONE`` for its read's token wait.
     - Checking 72 entries against the range would need 72 pairs of 34-bit
       comparators, and a way command cannot know a fill's way before its
       fill pass.
   * - Forced reclaim serves one PARTID at a time, the lowest first. When an
       apply leaves several PARTIDs above their ceilings, the reclaim time of
       the interface document applies to each in turn.
     - One RECLAIM operation names one PARTID, and the engine has one
       operation in flight.
   * - A slice whose view stays above the ceiling after its own lines of the
       PARTID are gone keeps walking its sets, one operation per set, until
       the ring brings the view down.
     - The view is the only stop condition the interface document gives.
   * - The checks that the design review names for the target service
       rows (F2 to F4) are only partly in place.
       ``test_ecc_refetch_during_target_service`` and
       ``test_fixed_full_width`` do not exist yet, and
       ``test_fill_under_hit_streams`` does not yet check the wait bound of
       the R channel section on every fill row. The one-line property of
       ``make formal`` (``bll_mshr_table_formal``) still leaves out closed
       fill-queue entries whose fill installed the line, and the protocol
       models still let such an entry match nothing.
     - The top-level tests are written from the specification separately.
       The formal harness and the models were not changed with the RTL. The
       ``mshr_table`` proof with closed entries included was run once by
       hand on the new RTL and passed, but the harness was not changed.
   * - The isolation set-up of the interface document (Targets) does not
       put the tenant's guarantee to work. With the tenant's ``GUARANTEE``
       at 0 instead of 32768, an edge run of ``test_isolation_target`` gave
       the same figures to the last digit (no tenant line fetched again,
       17.00 to 19.20 cycles). With the guarantee in place the occupancy
       watch saw no line of any PARTID taken by another.
     - SRRIP alone keeps the reuse set. An aggressor line enters at RRPV 2
       and is never read again, while every tenant read sets its line back
       to 0. Between two reads of a tenant line its set takes in about ten
       aggressor lines in edge, and in this run no tenant line ever reached
       the highest RRPV of its set. So the ring lag, ``MARGIN``, the over
       guarantee flag and the victim classes are not exercised by this
       test. The run with the guarantee at 0 was a probe on a local edit of
       the test and was not repeated in srv.

Points settled by the specification
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - The 200-cycle memory latency of the miss-bandwidth target is taken as
       the MSHR round trip. The testbench memory answers in 197 cycles.
     - With 64 MSHRs, 0.32 lines a cycle needs a round trip of at most 200
       cycles. A memory that alone took 200 cycles would allow at most
       64 / 203 = 0.315.
   * - After an uncorrectable tag error, ``OCCUPANCY`` of the lost line's
       owner stays one too high until reset.
     - The owner field is part of the lost entry, and no counter can be
       corrected.
   * - After an uncorrectable tag error on a stashed line, ``STASH_OCC`` of
       its owner also stays one too high, and no ``STASH_UNREAD`` is counted.
     - As for ``OCCUPANCY``. The interface document does not state this yet.
   * - The stash count of a whole-line stash write is taken when the write
       is decided, not when its fill pass installs the line, and is given
       back if the fill pass installs nothing.
     - Two stash writes in flight could otherwise both pass a quota with
       room for one.
   * - Writebacks are regulated only while the writeback buffer has room.
       When dirty evictions outrun the writeback rates, the buffer fills and
       every write goes out without a token, counted in ``UNREGULATED``.
     - A full buffer must drain, or fills get no writeback credit and the
       slice stops. Read bandwidth stays regulated.
   * - After an apply the MSHR unit rebuilds its total of unused
       reservations for ``NUM_PARTIDS`` cycles. A lowered cap holds from the
       cycle after the apply, and a raised cap or a changed reservation from
       the (``NUM_PARTIDS`` + 1)th cycle.
     - The unit used to decide with the old caps during the rebuild, which
       ``test_mshr_caps`` found as one or two reads over a lowered cap. It
       now takes the smaller of the old and the new cap.
   * - ``SLICE_STATUS.IDLE`` waits for lines that wait for tokens. At
       ``RATE`` 1 a PARTID's last write can hold ``IDLE`` low for up to 65536
       cycles.
     - ``IDLE`` promises that no writeback is left in the slice.
   * - ``SLICE_STATUS.IDLE`` waits for a forced reclaim and for a
       maintenance command in progress. With no traffic a reclaim takes up to
       16 x ``SETS`` + 16 x ``n`` cycles for ``n`` lines, and a command up to
       its ``MAINT_DONE`` bound.
     - Both change ``OCCUPANCY`` without using a port. Without the wait a
       reclaim of clean lines ran on after ``IDLE`` (test_partition_control
       in srv read ``OCCUPANCY`` below the tag array), and an INVAL walk did
       the same (``test_walk_then_idle`` read 254 of 256 lines still held).
   * - The ring slack is kept against the count of a message still on the
       ring as well as the acknowledged count.
     - Other slices may already use the count on the ring. Kept against the
       acknowledged count alone, a slice could end up 16 lines away from it.
   * - The quota flags keep 2 lines in hand on the view and 3 on the slack.
       A PARTID with a ceiling of 2 or less therefore never allocates, and a
       slice whose counts are quiet blocks allocation at 6 lines above the
       acknowledged count.
     - The flags reach T4 two decisions after the counts they are formed
       from, and the stop cannot see those decisions.
   * - Over ceiling requires over guarantee.
     - With a guarantee within ``MARGIN`` of the ceiling, a stale view can
       show a PARTID over its ceiling while it is at its guarantee.
   * - For three cycles after an apply the over flags are held low, and a
       PARTID whose ceiling is lowered can gain 3 more lines per slice.
     - Flags formed from the old values can still reach T4 in those cycles.
   * - A bank's almost-full flag must count the request granted at T0 as
       well as T1 to T4.
     - The pipeline model overran an update queue with the count of T1 to
       T4 alone (protocol models document, Bank queue overrun). The RTL
       already counts five late operations.
   * - Under the shared-read interlock a tag writer in the younger holder
       entry does not reserve the set against the older entry's read.
     - A read and a younger tag writer of one slot would hold each other.
       The holder's slot compare includes the write bit, so this matters
       only for the model, where reads and writes of an ID share a slot.
   * - The stash clears wait in an ordered holder of eight entries, and a
       read is granted only while the entries held plus the reads in T1 to
       T4 are fewer than eight. Two reads of one marked line make two
       clears, and the second does nothing. The pipeline model keeps one
       pending clear per way instead. ``STASH_HIT`` and the stash count
       therefore change when the clear is decided, at the earliest one cycle
       after the read's T4, not at the read hit as the interface document
       has it.
     - The holder needs a bound, and T4 cannot wait. A clear that finds no
       mark changes nothing, so a duplicate costs one tagpipe slot.
   * - A tag writer other than a lock pass waits at T0 while the stash-clear
       holder has a clear of its set, not only while that clear is at the
       head.
     - Without it a fill of the set could pass a clear that waits behind the
       clear of another set, evict the read line and count
       ``STASH_UNREAD`` for a line that was read. A lock pass cannot meet a
       clear of its set, because a partial-write lock holds every request
       of its set.
   * - A tag ECC error can be logged twice. A read of another line of the
       set that was already in T1 to T3 when the first read found the error
       read the same bad row, and corrects or drops the entry again at its
       own T4, with its own error log entry.
     - The architecture document lets that read correct the entry itself
       rather than wait. No test reads two lines of a set with a planted tag
       error so close together, so the double entry is not seen in a test.
   * - A row write of a set already in the tag-write queue replaces the
       queued row, unless the queue wrote that row to the bank in the same
       cycle.
     - Two reads of one set can each queue a row, and the younger row
       already holds the older one's promotion. Drained in the other order,
       the older row would undo it.
   * - A request held at the AR or AW skid head by its PARTID's
       ``OUTSTANDING`` limit also holds the requests behind it.
     - AXI has one address channel per port. Isolation relies on the
       interconnect keeping each PARTID within its limits.
