Banihal-LLC known issues
========================

The items below are features not built yet in this release, tests not yet
written, and points that the specification had to settle.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - ``bll_umon``. Bindings are stored and committed, and monitor
       snapshots read 0.
     - Monitors come with the controller in the build order.
   * - ``bll_pctl``. Its registers read 0 and ignore writes, and ``PCTL_DONE``
       is not raised.
     - The controller follows the monitors. The controller targets are not
       measured.
   * - ``bll_stash``. The stash hint is ignored, stash writes are ordinary
       writes and the stash counters read 0.
     - Stash comes last in the build order.
   * - ``bll_maint``. Its registers read 0 and ``MAINT_CMD.GO`` gets PSLVERR.
       There are no flushes, invalidations, forced reclaim or scrubbing.
     - Maintenance comes last in the build order. A lowered ceiling only
       stops growth until forced reclaim exists.
   * - Token-bucket regulators in ``bll_egress``. All PARTIDs are served as
       ``UNLIMITED``.
     - Regulators follow the first complete slice. Memory bandwidth is not
       isolated between tenants.
   * - ``make coverage`` and ``make formal``.
     - They join once all units run at the top level. ``make mutants`` runs,
       and CI runs the rows of every unit except ``bll_slice``.
   * - ``make synth`` and ``make pnr``.
     - They belong to a release, not to this landing.

Targets missed
--------------

Each figure was measured by the named test with ``make test``. The figures
are from seed 1.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - ``bll_mshr`` alone reaches 0.311 lines a cycle at a 200-cycle memory
       and 0.316 at 197 cycles (``TESTS=test_miss_bandwidth_unit``), short of
       0.32. The whole srv slice reaches 0.332 (``TESTS=test_miss_bandwidth``).
     - The unit adds two cycles to each MSHR round trip, and its unit test
       drives the fill passes and the R channel harder than the slice does.
   * - Isolation: the protected tenant's mean read latency grows from 13.3 to
       45.7 cycles in srv (17.2 to 22.0 in edge) beside a streaming aggressor,
       against a limit of 15% (``TESTS=test_isolation_stream``). Its hit rate
       stays at 100%.
     - The aggressor's misses queue ahead of the tenant's hits at the port
       and in the ingress, and the token-bucket regulators that would bound
       the aggressor are not built.
   * - Edge hit latency is 14 cycles, exactly at the target
       (``TESTS=test_hit_latency``). Srv measures 12.
     - An edge line is four 128-bit rows, and all of them are checked before
       the first beat returns.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``test_ce2_partial_write_meets_invalidate``
     - Its stimulus writes all 8 bytes of the bad word, which the
       specification treats as a whole-word write that replaces the word, so
       the case it names is not reached. The test stays in the suite until
       its stimulus is corrected.
   * - ``test_isolation_stream``
     - The missed isolation target above.
   * - ``test_guarantee_two_slices`` (edge)
     - The exact slice model still forms the over guarantee flag from the
       scaled local count. With the ring, PARTID 1 is not over its guarantee
       at that count, so slice 1 recycles or bypasses instead of evicting,
       and the tag and counter checks against the model fail. The model and
       the test follow the old rule.
   * - ``test_quota_cut_under_misses`` (edge)
     - The test sets the new ceiling to half of the local count times
       ``NUM_SLICES``, the old scaled view. With the ring the view of a
       PARTID on one slice is its local count, so that ceiling is above the
       occupancy, nothing is cut, and the occupancy grows from 269 to 487
       within the new ceiling of 538.
   * - ``test_miss_bandwidth``, ``test_writeback_bandwidth`` in edge
     - They pass in srv (0.332 and 0.320 lines a cycle). In edge they still
       compare against 0.32, which the specification asks of srv slices
       only. An edge slice's 128-bit port carries at most 0.25 lines a cycle,
       and edge measures 0.250 and 0.249.

Verification and implementation not done
----------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Test ``test_flush_throttled_eviction`` (review case C4) and the flush
       race of the requirements.
     - Maintenance and regulators are not built.
   * - The ring stop is tested at unit level (``make test TESTS=test_occring``,
       10 tests in each variant) and the top-level quota tests written for
       the ring are not in this landing. The top-level model still forms the
       quota flags from the scaled local count.
     - The top-level quota tests and the model are written separately from
       the specification.
   * - After the ring landed, edge was run at the top level with
       ``TESTS=test_directed`` (10 passed) and with the three quota tests of
       ``test_review`` (``test_set_held_by_guarantees`` passed, the two below
       failed). No srv top-level test was run to completion.
     - The srv top build did not finish in the time available.
   * - ``bll_occring`` has no rows in the mutant table yet.
     - Rows are drawn by the mutant script, which is run separately.
   * - The downward slack is not a concurrent assertion in
       ``bll_occring_sva.sv``. The unit testbench checks it in every cycle.
     - An invalidation after an uncorrectable error may go past it, and the
       stop cannot tell such an invalidation from a chosen eviction.
   * - No synthesis or timing run. The long paths named by the designers
       (the tagpipe's T0 set compare to RAM address, the ingress issue
       arbiter over 160 entries, the AXI accept paths, where ARREADY and
       AWREADY depend on AxUSER and on the ID through a 32-entry compare) are
       not timed. In the ring stop the paths to watch are the view update
       (three 19-bit adds in parallel, picked by the T4 count change late in
       the cycle) and the 224-entry last-count read feeding a 19-bit
       subtract.
     - ``make synth`` belongs to a release.
   * - The SymbiYosys proofs for ``bll_mshr`` (one MSHR per line, one
       retirement per fill, bounded progress) are not run. The properties run
       as concurrent assertions in simulation only.
     - ``make formal`` joins once all units run at the top level.
   * - Mutant rows 22 and 26 are waived, argued equivalent but not proved.
       Row 8 (``bll_slice``) is not run in CI, because each run needs the
       whole top-level suite.
     - The Yosys equivalence run on ``bll_tagpipe`` did not finish.
   * - The protocol models keep two sequence numbers per ID. The order case
       with three requests of one ID, found by the ingress unit testbench, is
       fixed in the RTL but not modelled.
     - A third sequence number was not tried, for its state count.
   * - A read retried after ``ECC_INVAL`` does not set its ID's blocked bit,
       unlike the protocol models' rule.
     - The internal operation carries no sequence number. Reads of one ID may
       be served in any order, so order at the port is kept by the ROB.
   * - ``bll_tagpipe.v`` (about 840 lines) and ``bll_ingress_read.v`` (about
       630) are over the guideline of about 600 lines of logic.
     - Most of the excess is port lists and instance connections.
   * - The MSHR line buffers use five 72-line RAM copies, one per read port,
       and keep 72 x 64 merge-mask bits in flops.
     - Each reader has its own port. Area is not optimized yet.
   * - Top-level builds take several minutes (the srv top is eight slices),
       so CI takes longer than its ten-minute aim: ``bash .ci/run`` took 18
       minutes on an 8-core machine, both variants and the mutant rows side by
       side.
     - The simulation build makes only the top's ports and the RAM arrays
       public, which helped. Splitting the srv run is future work.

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
   * - A request held at the port by its PARTID's ``OUTSTANDING`` limit also
       holds the requests behind it.
     - AXI has one address channel per port. Isolation relies on the
       interconnect keeping each PARTID within its limits.
