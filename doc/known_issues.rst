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
   * - ``bll_stash``. The stash hint is ignored, stash writes are ordinary
       writes and the stash counters read 0.
     - Stash comes last in the build order.
   * - ``bll_maint``: maintenance commands, forced reclaim and the scrubber.
       Its registers read 0 and ``MAINT_CMD.GO`` gets PSLVERR. A lowered
       ceiling only stops growth.
     - Maintenance comes last in the build order.
   * - Most of the PARTID sharing change described in the architecture
       document, Sharing the slice between PARTIDs. Only the PARTID
       round-robin at the ingress issue is built. The two-entry holder, the T0
       source order with fill forcing and aging, the shared-read interlock
       with the tag writer's reservation and the row forward, the MSHR count
       at issue, the bank read and update queues and the round-robin on R are
       specified and reviewed but not built.
     - The redesign was reviewed and its first part built and measured. The
       rest did not fit.
   * - ``make coverage``, ``make formal`` and ``make pnr``.
     - Coverage and formal join once every unit runs at the top level. The
       layout belongs to a release.

Targets missed
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Isolation: the protected tenant's mean read latency grows from 13.3 to
       22.8 cycles in srv and from 17.2 to 20.5 in edge beside a streaming
       aggressor in its sets, against a limit of 15%
       (``make test TESTS=test_isolation_stream``). With the aggressor in
       other sets srv measures 13.2 to 20.1 and edge 17.2 to 19.2, which is
       within the limit (``TESTS=test_isolation_other_sets``). The hit rate
       stays at 100%. Before the ingress round-robin srv measured 13.3 to 45.7.
     - The architecture document, Where the cycles went, gives the breakdown
       per step. Most of the remaining cost is in the ingress issue and the
       data banks, which the unbuilt parts of the sharing change address.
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
   * - Fills of one PARTID into one srv slice faster than the ring publishes
       run into the upward ring slack, and the excess fills recycle the
       PARTID's own lines instead of taking invalid ways. In the
       miss-bandwidth run 225 of 320 fetched lines stay installed in srv
       (``TESTS=test_miss_bandwidth``), and the writeback-bandwidth run sees
       154 writebacks for 256 dirty victims, 0.196 lines a cycle
       (``TESTS=test_writeback_bandwidth``). Edge is not affected at its
       port limit.
     - The slack of 8 lines is kept against the count in flight as well as
       the acknowledged one, so a slice can move about 6 lines ahead in two
       ring round trips (16 cycles in srv). The specification now waives it
       for one PARTID per slice that is far below its ceiling, and the ring
       stop has it (its unit tests pass in both variants,
       ``make test TESTS=test_occring``), but these srv top tests have not
       been rerun with it. The srv top build ran past the runner's time limit
       twice on the loaded build machine.
   * - ``bll_mshr`` alone reaches 0.311 lines a cycle at a 200-cycle memory
       (``TESTS=test_miss_bandwidth_unit``), short of 0.32. The whole srv
       slice reaches 0.332 (``TESTS=test_miss_bandwidth``).
     - The unit adds two cycles to each MSHR round trip, and its unit test
       drives the fill passes and the R channel harder than the slice does.
   * - Edge hit latency is 14 cycles, exactly at the target
       (``TESTS=test_hit_latency``). Srv measures 12.
     - An edge line is four 128-bit rows, and all of them are checked before
       the first beat returns.
   * - ``bll_regs`` misses its port budget by 538 ps from ``err_valid`` to
       ``err_ready`` (``make synth VARIANT=srv``). Register to register it
       has 1,120 ps of slack.
     - The error-log arbiter decides ``err_ready`` from every slice's
       ``err_valid`` in the same cycle, and the shared ports get half a cycle
       on each side. A register on ``err_ready`` removes the path.
   * - ``bll_mshr`` misses 384 MHz at the slow corner, timed alone
       (``make synth VARIANT=srv SYNTH_TOPS=bll_mshr``). The worst path is
       -2,610 ps from the move arbiter of ``bll_mshr_table`` through
       ``bll_mshr_alloc``, then -1,650 ps from ``mop_lb`` into a
       ``bll_mshr_wbb`` register, -1,207 ps from ``mw_take_partid`` to
       ``mw_mask`` and -837 ps inside ``bll_mshr_table``.
     - No fix has been attempted yet. Registering the move grant is the
       suggested fix for the worst path. The port paths are timed with 30% of
       the cycle outside the unit and need rechecking inside the slice.
   * - CI runs past its ten-minute aim. ``bash .ci/run`` took about 40
       minutes on the 8-core build machine with other jobs running.
     - The srv top build took 1,126 s and the edge top 815 s, and
       ``test_epoch_apply_wait`` simulates a 2^20-cycle epoch. Lint, elab,
       the mutant rows and the tests run side by side, tests start when
       their build is done, and C++ compiles go through ccache. A lower
       optimization level for the top builds is the next step, once its
       effect on the top tests' run time is measured.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``test_isolation_stream``, ``test_isolation_other_sets`` (srv),
       ``test_mix_quality``
     - The missed targets above.
   * - ``test_miss_bandwidth``, ``test_writeback_bandwidth``
     - In edge they compare against 0.32, which the specification asks of
       srv slices only, and an edge port carries at most 0.25 lines a cycle
       (edge measures 0.250 and 0.249). In srv the ring slack case above
       leaves fewer lines installed than the exact slice model expects.
   * - ``test_ce7_pinned_copies_fill_queue_full``, ``test_outstanding_limit``,
       ``test_regulator_burst`` (srv)
     - The end-of-test check finds 1 to 6 fewer lines of the busy PARTID in
       slice 0 than the exact slice model, the ring slack case above. They
       pass in edge. Whether the model or the slice follows the
       specification's slack timing exactly is not settled.
   * - ``test_ce2_partial_write_meets_invalidate``
     - Its stimulus writes all 8 bytes of the bad word, which the
       specification treats as a whole-word write that replaces the word, so
       the case it names is not reached.

Verification and implementation not done
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - ``bll_slice`` is not synthesized or timed. The suspected long paths (the tagpipe's T0 set compare to the RAM address, the
       ingress issue arbiter, the T3 CAMs and the T4 decision, the
       line-buffer read mux, the configuration stop's counter read mux, the
       ring stop's view update, the controller's 40-bit sums, 45-bit
       compares and 56-bit leading-one search) are not timed.
     - ``make synth VARIANT=srv SYNTH_TOPS="bll_slice bll_regs"``, run on the
       design before the ingress round-robin, took 57 minutes in Yosys and
       gave 898,503 cells, 141,099 flops and 1,059,811 um2 for the slice
       with its 500 macros (256 fakeram7_2048x39 of them for the data
       array). OpenSTA then stopped on the netlist: 64 ``$mux`` cells, one in
       each ``bll_egress_bucket`` instance, were left unmapped, so no slice
       path has been timed. ``bll_pctl`` and ``bll_occring`` have not been
       run alone either.
   * - The MSHR line buffers use five 72-line RAM copies and keep 72 x 64
       merge-mask bits in flops. In ``bll_mshr`` alone ``bll_mshr_lb`` is
       24,359 of 40,911 um2 and 12,456 of 24,149 flops.
     - Not restructured. Whether they dominate the slice's non-data area is
       open until the slice is synthesized.
   * - ``bll_tagpipe.v`` (about 950 lines) and ``bll_ingress_read.v`` (about
       720) are over the guideline of about 600 lines of logic, and
       ``bll_slice.v`` is past it in port lists and instances. So are
       ``bll_pctl_plan.v`` (about 710 lines) and ``bll_pctl.v`` (about 690).
     - The tagpipe and ingress split waits for the rest of the sharing
       change, which rewrites exactly the T0 admission, the row-update path
       and the R channel. The controller files were not split for lack of
       time.
   * - The design review's tests for the sharing change (S1, S2, S3, S7 and
       S8 in the design review document) are not written, and neither
       protocol model has the two-entry holder, the fill aging or the bank
       read and update queues.
     - They cover parts of the change that are not built.
   * - The ring stop's waived slack has run at the top level in edge only,
       where ``test_quota_even``, ``test_quota_skewed``,
       ``test_quota_one_slice``, ``test_guarantee_margin_two_slices``,
       ``test_regulator_burst`` and ``test_outstanding_limit`` pass. The srv
       top tests, including the five listed as failing for the ring slack,
       were not rerun. The review findings W2 and W3 have no directed test of
       their own (see the design review document).
     - It was built at the end of this work, after its review, and the srv
       top build did not fit in the time left.
   * - The controller's scoring of candidate rounds under ``PCTL_QOS_LIMIT``,
       which the specification adds to the seven steps of the plan, has had
       no design review of its own.
     - It was specified together with the controller, and its cases are
       covered only by the 40 mixes and the directed tests.
   * - The controller has no unit test of software writes racing an update
       at the register block, of a boundary exactly at the end of the
       read-out, or of a decision that completes while an update is on the
       bus.
     - Its bound checker covers the update handshake in every test, and
       ``test_controller_updates`` covers the register block's side on empty
       curves.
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
   * - The protocol models keep two sequence numbers per ID. The order case
       with three requests of one ID, found by the ingress unit testbench, is
       fixed in the RTL but not modelled. ``make model`` took 355 s for the
       message model at a load average near 50, past the five-minute limit,
       and 95 s at a load near 30.
     - A third sequence number was not tried, for its state count.
   * - A read retried after ``ECC_INVAL`` does not set its ID's blocked bit,
       unlike the protocol models' rule.
     - The internal operation carries no sequence number. Reads of one ID may
       be served in any order, so order at the port is kept by the ROB.
   * - Test ``test_flush_throttled_eviction`` (review case C4) and the flush
       race of the requirements.
     - Maintenance is not built.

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
