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
   * - The occupancy ring in ``bll_occring``. Quota flags come from the
       slice's local count scaled by ``NUM_SLICES``.
     - The ring follows the first complete slice in the build order. Until
       then the guarantee invariant holds per slice only, and a PARTID whose
       lines are spread unevenly can lose lines below its whole-cache
       guarantee.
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
   * - Isolation: the protected tenant's mean read latency grows from 17.2 to
       20.5 cycles in edge beside a streaming aggressor in its sets, against a
       limit of 15% (19.8), with the PARTID round-robin at the ingress issue
       (``make test VARIANT=edge TESTS=test_isolation_stream``). Before that
       change edge measured 22.4 and srv 13.3 to 45.7. Srv was not measured
       with the change. The hit rate stays at 100%.
     - The aggressor's requests go ahead of the tenant's at the ingress
       issue, in the data banks and at T0 (the architecture document, Where
       the cycles went, has the breakdown per step). Of the changes described
       there under Sharing the slice between PARTIDs, only the PARTID
       round-robin at the ingress issue is built. The two-entry holder, the
       T0 source order with fill forcing and aging, the shared-read interlock
       with the tag writer's reservation and the row forward, the MSHR count
       at issue, the bank read and update queues and the PARTID round-robin
       on R are specified but not built.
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
   * - ``test_isolation_other_sets``
     - The same target with the aggressor in 16 other sets of the slice. It
       passes in edge with the ingress round-robin (17.2 to 19.2 cycles,
       ``make test VARIANT=edge TESTS=test_isolation_other_sets``), and was
       22.5 before. It was not run in srv with the change, so it stays
       listed.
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
   * - The srv isolation breakdown was taken before the ingress round-robin
       only, with the aggressor in the same sets
       (``make test VARIANT=srv TESTS=test_isolation_stream``). It puts 32.9
       of the 35.5 added cycles between the AR handshake and the issue, and
       the cause is not found yet.
     - The srv top build takes about an hour on the loaded shared machine.
       The architecture document, Where the cycles went, lists the
       candidates.
   * - The srv top-level tests were not run with the PARTID round-robin at
       the ingress issue (``test_isolation_stream``,
       ``test_isolation_other_sets``, ``test_hit_latency``,
       ``test_r_busy_all_hits``, ``test_miss_bandwidth``,
       ``test_writeback_bandwidth``, ``test_outstanding_limit``). The ingress
       unit tests pass in srv and the whole edge top-level suite passes apart
       from its listed failures.
     - The srv top rebuild recompiles nearly every file and did not fit in
       the time.
   * - ``make model`` took 355 s for the message model at a load average near
       50, past the five-minute limit.
     - It takes 95 s at a load near 30. The model was not cut further.
   * - Test ``test_flush_throttled_eviction`` (review case C4) and the flush
       race of the requirements.
     - Maintenance and regulators are not built.
   * - No synthesis or timing run. The long paths named by the designers
       (the tagpipe's T0 set compare to RAM address, the ingress issue
       arbiter over 160 entries, the AXI accept paths, where ARREADY and
       AWREADY depend on AxUSER and on the ID through a 32-entry compare) are
       not timed.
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
   * - ``bll_tagpipe.v`` (about 950 lines with comments and blank lines) and
       ``bll_ingress_read.v`` (about 720) are over the guideline of about 600
       lines of logic. They are not split yet.
     - Not done in this change. The planned seams are the T0 admission and
       interlock, the pipeline and the row-update path for the tagpipe, and
       the R channel for the read side. The shared-read interlock and the R
       round-robin, not built yet, change exactly those parts.
   * - The design review's tests for the PARTID sharing change (the design
       review document, S1, S2, S3, S7 and S8) are not written.
     - They test parts of the change that are not built. S1 and S2 cannot
       occur in the present RTL, where every request of a set waits for the
       whole set and fills go ahead of the ingress.
   * - Neither protocol model has the two-entry holder, the fill aging or the
       bank read and update queues, and the pipeline model has a single T0
       stage that cannot show a tag writer starved by reads.
     - The arguments for them are made in the architecture document only.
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
   * - A request held at the AR or AW skid head by its PARTID's
       ``OUTSTANDING`` limit also holds the requests behind it.
     - AXI has one address channel per port. Isolation relies on the
       interconnect keeping each PARTID within its limits.
