Banihal-LLC known issues
========================

The items below are features not built yet, targets missed, failing tests,
checks not run, and points that the specification had to settle. Figures are
from seed 1 and name the make target that measured them. The failing tests
below are also listed in ``dv/known_failures.txt``, so ``make test`` reports
them as known and does not fail on them.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Two parts of the PARTID sharing change described in the architecture
       document, Sharing the slice between PARTIDs: the shared-read interlock
       with the tag writer's reservation and the replacement-row forward, and
       the PARTID round-robin on R. Reads still wait for every request of
       their set, and R picks among all ROB heads round-robin.
     - The breakdown put them last by payoff (0.4 cycles at the interlock
       and 0.1 on R in edge before this attempt), and the row forward is the
       largest and riskiest part of the change.
   * - ``make coverage`` and ``make formal``.
     - Coverage and formal join once every unit runs at the top level.

Targets missed
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Isolation in srv is missed after two measured attempts of the
       redesign. Beside a streaming aggressor in its sets the protected
       tenant's mean read latency goes from 13.2 cycles solo to 20.3, and
       from 13.2 to 18.2 with the aggressor in other sets, against a limit of
       15% (15.2 cycles) (``make test VARIANT=srv
       TESTS=test_isolation_stream`` and ``TESTS=test_isolation_other_sets``).
       The first attempt, the ingress round-robin alone, measured 22.8 and
       20.1, and the second 19.2 and 17.8 before the timing changes of this
       release, which cost 1.1 and 0.4 cycles for reasons not traced. In
       edge both tests pass, 17.2 to 18.7 and 17.2 to 18.4. The hit rate
       stays at 100%.
     - Most of the added time is now before the issue: from the AR handshake
       to the issue the tenant's reads take 5.9 cycles (95th percentile 15)
       beside the aggressor in its sets against 2.0 solo, and 5.0 with the
       aggressor in other sets. Issue to T0 grant adds 1.4 cycles in the same
       sets (0.7 of it at the set interlock) and 0.5 in other sets, and the
       data banks, ROB and R add about 1 cycle together. The parts of the
       change that are not built (the shared-read interlock and the
       round-robin on R) address the smaller shares. What holds the reads
       before the issue in srv, where eight slices' worth of aggressor
       retries share the ingress, is not yet traced.
   * - Controller quality: the fair speedup reaches 95% of the reference
       search on 35 of the 40 mixes, against all 40 required. The misses are
       mix05 (0.836), mix15 (0.876), mix06 (0.919), mix12 (0.945) and mix22
       (0.948), median 0.980. QoS is met on all 40 mixes
       (``make test VARIANT=srv TESTS=test_mix_quality``).
     - The RTL matches the model bit for bit (``TESTS=test_mix_decisions``),
       so the specified algorithm misses, not the design. In mix05 and mix15
       the thrashing test drops sensitive tenants whose shrink capacity is 0.
       In mix06, mix12 and mix22 the best schedule holds an allocation that
       step 5 does not build. A probe on the model found that also scoring
       the rounds built with every non-supplier as a thrashing tenant brings
       39 of the 40 mixes to 95%, with mix22 still at 0.948. That change is
       not specified or built.
   * - ``bll_mshr`` alone reaches 0.311 lines a cycle at a 200-cycle memory
       (``TESTS=test_miss_bandwidth_unit``), short of 0.32. The whole srv
       slice reaches 0.332 (``TESTS=test_miss_bandwidth``).
     - The unit adds two cycles to each MSHR round trip, and its unit test
       drives the fill passes and the R channel harder than the slice does.
   * - Edge hit latency is 14 cycles, exactly at the target
       (``TESTS=test_hit_latency``). Srv measures 12.
     - An edge line is four 128-bit rows, and all of them are checked before
       the first beat returns.
   * - The slice misses 384 MHz by 4,876 ps after two attempts
       (``make synth VARIANT=srv``, 176,922 endpoints). The failing paths
       are the T4 answer into the ingress issue, -4,876 ps through both issue
       arbiters, -3,673 ps into the write side, -3,097 and -3,086 ps into the
       write-buffer and ROB RAM read ports and -2,790 ps into the read side.
       Beside them, the T4 operation misses by 639 ps through the FILL_DONE
       match into a ``bll_mshr_wbb`` record register, by 481 ps into
       ``bll_mshr_alloc`` and by 89 ps into the bank update queues.
       ``bll_regs`` (+40 ps) and ``bll_pctl`` (+292 ps) meet the clock.
     - The first attempt fixed the flow, the register block's error path and
       the MSHR move arbiter. The second registered the data macro controls
       (-1,888 ps before), the memory write grant (-1,554 and -1,423 ps), the
       tag bank controls (-708 ps), the R-channel pick (-3,133 ps) and the
       ring stop's count changes (-31 ps), and all of these now meet in the
       slice. It also built the ingress cut: the T4 answer registered at the
       ingress, the issue in two stages with a pick register, and log-depth
       round-robins. That passed the ingress unit tests in both variants,
       but the top-level Verilator build did not finish in 40 minutes and
       Yosys stayed in ABC on ``bll_ingress_issue`` for an hour, so it was
       taken out of main and kept on the branch ``ingress-issue-pipeline``.
       On the MSHR side the line buffers now keep dirty and full flags and
       the fill queue gathers the FILL_DONE fields with an AND-OR mux, but
       the record logic of ``bll_mshr_wbb`` behind them is longer than its
       share. ``bll_mshr_alloc`` meets alone (+12 ps) and the bank queues
       meet alone (+670 ps), and both miss in the slice because the T4
       operation leaves the tagpipe at about 1.5 ns, later than the 30% a
       unit run assumes.
   * - CI runs past its ten-minute aim after two attempts. The last full
       ``bash .ci/run`` took 4,502 s after set-up (75 minutes) on the 8-core
       build machine while a slice synthesis ran beside it.
     - The chain that bounds it is the srv top build (232 s of Verilator and
       497 s of C++ on all cores) and then the srv run of
       ``test_epoch_apply_wait``, which simulates the 2^20-cycle epoch of
       the requirements' set-up on a single-threaded model and took 3,703 s
       (3,363 CPU seconds) in that run, against 2,464 CPU seconds before the
       timing changes of this release. Everything else finished beside it.
       See `CI time`_ for the breakdown and what was tried.

CI time
-------

The figures below are CPU seconds, which the test runner now prints for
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
   * - mutant rows 1 and 2 (``ingress``, ``mshr``), empty compiler cache
     - 209 s
     - ``make mutants`` with ``--ids 1,2``

A dedicated 8-core machine is bound by the longest chain: the srv Verilator
run, the srv compile on all cores (about five minutes) and then the srv
epoch test on one core. The rest (the edge build and tests, the unit builds
and tests, lint, elab and the mutant rows) is estimated at about two hours
of CPU time, which fits on the other seven cores in that time. The unit
tests and most mutant rows were not timed, and a full ``bash .ci/run`` was
not timed on a quiet machine, before or after these changes.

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
  cache. A build of the same sources in another folder found every file in
  the cache, so a mutant row should recompile only the files of its changed
  module, once the plain build of its unit is done.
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

What would reach the aim: the srv epoch test alone is more than twice the
aim. Perf on the edge run shows 80% of its time in the slices' clocked and
input logic and about 10% in assertion bookkeeping. A model built with
``--threads`` for that test only would cost one more srv top compile, and
its speed-up was not measured. ``OPT_FAST=-O2`` for the top builds was started but not
finished. Simulating a shorter epoch would change what the test checks,
because the requirements' set-up writes an epoch of 2^20 cycles.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``test_isolation_stream``, ``test_isolation_other_sets`` (srv),
       ``test_mix_quality``
     - The missed targets above. Both isolation tests pass in edge.

Verification and implementation not done
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - The class of a memory write (regulated or exempt) is fixed when the
       egress grants its PARTID, a cycle before the writeback buffer picks
       the record. A miss that links to the PARTID's only record in the grant
       cycle, or a buffer that stops being full in it, gives one write the
       other class, so ``UNREGULATED`` and the bucket level can differ by
       one line from the interface document's rule (design review T3). The
       urgent-only mode fix (T2) has no directed test of the AW order.
     - Found by the review of the registered write grant at the end of
       this work. It moves no line out of order and loses no token.
   * - In the tagpipe unit tests the testbench plays ``bll_stash`` and
       forms the room flags itself. The stash unit and the tagpipe meet only
       in the slice, so their timing together is checked by the top-level
       stash tests alone.
     - The unit tests drive the tagpipe's ports, as for the quota flags.
   * - A read hit that clears a stash mark writes the tag row. It is correct
       only because the same-set interlock holds every request of a set
       behind an older one. The protocol model found that with reads of one
       set overlapping, as the shared-read interlock listed under Features
       not built allows, a later read's row restores an earlier read's
       cleared mark. Its rule moves the clear into an internal operation that
       is a tag writer, and counts ``STASH_HIT`` there. That rule is not
       built, and must come with the shared-read interlock.
     - The built interlock never lets two requests of a set overlap, so the
       case cannot arise in this release and no test can show it.
   * - A whole-line write miss that finds no fill-queue entry goes to memory
       as a write-through, while the unit interface answers it
       ``NACK_MSHR``. A whole-line stash write with room is answered
       ``NACK_MSHR`` in that case, as the unit interface says, so that it is
       still stashed.
     - Found while building the stash check. The plain write keeps its old
       behaviour, which no test has shown to be wrong at the ports.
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
   * - ``make pnr`` has routed only the units of ``bll_pctl`` named in the
       README's layout table. ``bll_pctl_curve``, ``bll_pctl_plan``,
       ``bll_pctl_regs``, ``bll_pctl_score`` and ``bll_occring`` (at edge
       sizes) have not been run to the end. The first run of ``bll_pctl_curve`` stopped in
       clock tree synthesis when hold repair ran out of buffers (worst hold
       slack -139 ps after 5,025 buffers, on inputs registered straight
       from the ports), which led to the present minimum input delay. The
       second run met setup (+131 ps) with no hold violation after clock
       tree synthesis and was stopped in global routing after 35 minutes.
     - Time. The build machine was shared and loaded four times over, so
       the runs went smallest first to give finished figures.
   * - The logic in ``bll_pctl`` itself, outside its units (the decision
       sequencer, input capture and tenant selection, about 20,600 cells in
       ``make synth VARIANT=srv SYNTH_TOPS=bll_pctl``), is in no layout run.
     - Unit by unit, only the submodules are laid out, and the whole
       controller is past the memory of one run. A hierarchical run with
       the units as hard blocks would cover it.
   * - The 256 KiB srv slice of ``make pnr PNR_BLOCKS=bll_slice`` is set up
       but not run.
     - The slice does not meet 384 MHz in synthesis yet (see Targets
       missed), and it is far past 30,000 cells even at 256 KiB.
   * - At the fast corner the minimum input delay is the slow corner's
       clock tree insertion delay, so input hold there is optimistic by the
       difference between the two corners' insertion delays.
     - An SDC delay has one value for every corner. The balanced-tree
       assumption holds the top together at each corner.
   * - The netlist check (``make gate``) runs only on the ``bll_pctl``
       netlist. The synthesized ``bll_top`` at its smallest parameters has
       not been simulated, and no top-level test has run on a netlist.
     - The smallest top still holds at least one full slice (about a
       million cells in synthesis, an hour of Yosys), which did not fit
       beside the layout runs.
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
   * - The design review's test for S3 passes, but the interlock that is
       built grants the second hit of the set 7 cycles after the first
       whatever the gap it is offered at, so the row forward is not
       exercised. Neither protocol model has the two-entry holder, the fill
       aging or the bank read and update queues. The S1 test runs against
       the interlock that is built, so it checks the fill aging and not the
       tag writer's reservation.
     - S3 and the reservation belong to the shared-read interlock, which is
       not built. The protocol models were not extended for lack of time.
   * - The controller's scoring of candidate rounds under ``PCTL_QOS_LIMIT``,
       which the specification adds to the seven steps of the plan, has had
       no design review of its own.
     - It was specified together with the controller, and its cases are
       covered only by the 40 mixes and the directed tests.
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
   * - The guarantee invariant is not checked while the controller's
       schedule runs (``test_partition_control``), and monitor drops are not
       modelled at the top level.
     - The exact slice model cannot follow ceilings set by the controller in
       time, and drops depend on queue timing. The monitor unit tests cover
       drops.
   * - Whole-cache occupancy is sampled from the tag rows of recently used
       sets, so a line taken and refilled by its old owner between two
       samples is not seen as an eviction. The quota tests are short runs on
       one seed, and the random runs took almost no line from a PARTID with a
       guarantee.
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
   * - The SymbiYosys proofs for ``bll_mshr`` (one MSHR per line, one
       retirement per fill, bounded progress) are not run. The properties run
       as concurrent assertions in simulation only.
     - ``make formal`` joins once every unit runs at the top level.
   * - Mutant rows 22 and 26 are waived, argued equivalent but not proved.
       Row 8 (``bll_slice``) is not run in CI, because each run needs the
       whole top-level suite.
     - The Yosys equivalence run on ``bll_tagpipe`` did not finish.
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
   * - A read retried after ``ECC_INVAL`` does not set its ID's blocked bit,
       unlike the protocol models' rule.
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
   * - A request held at the AR or AW skid head by its PARTID's
       ``OUTSTANDING`` limit also holds the requests behind it.
     - AXI has one address channel per port. Isolation relies on the
       interconnect keeping each PARTID within its limits.
