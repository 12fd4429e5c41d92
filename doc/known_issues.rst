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
   * - Monitor snapshots at the top level. ``bll_regs`` does not yet send
       ``cfg_epoch`` or forward snapshot reads to the slices, so ``bll_top``
       ties ``cfg_epoch`` low. The monitors sample and count, but take no
       snapshot, and the snapshot offsets read 0 over APB.
     - The register block is being changed together with the controller.
       It needs an output ``cfg_epoch`` registered from the boundary cycle
       like the apply pulse, and the snapshot offsets added to the slice
       reads it forwards. The monitors are verified at unit level only
       (``make test TESTS=test_bll_umon``).
   * - The monitor read-out at the top of srv. ``bll_top`` feeds the
       controller 0 for every slice's answer, so decisions run on empty
       curves.
     - The slices get their ``bll_umon`` from the monitor work, which then
       drives ``umon_rd_data``. ``bll_pctl`` itself is built and runs on
       injected curves at unit level.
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
   * - Controller quality: the fair speedup reaches 95% of the reference
       search on 35 of the 40 mixes, against all 40 required. The misses are
       mix05 (0.836), mix15 (0.876), mix06 (0.919), mix12 (0.945) and mix22
       (0.948), the worst ratio is 0.836 and the median 0.980
       (``make test VARIANT=srv TESTS=test_mix_quality``). QoS is met on all
       40 mixes, and decisions take at most 12,332 cycles (median 8,208).
     - The RTL matches the model bit for bit on every mix
       (``TESTS=test_mix_decisions``), so the specified algorithm misses, not
       the design. In mix05 and mix15 the thrashing test drops sensitive
       tenants whose shrink capacity is 0. Its loss term counts their full
       slowdown once for every other partition, and the set ends with one
       tenant or none. Keeping all four as thrashing tenants would give 1.254
       in mix05, which is the search's best. In mix06, mix12 and mix22 the
       best schedule holds one allocation that step 5 does not build for a
       few epochs of a round and shares in the rest. In mix06 it is
       (0, 3, 3, 0, 10) for 3 epochs of 7.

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
   * - ``test_mix_quality``
     - The missed controller quality target above.
   * - ``test_monitor_curves``, ``test_tenant_setup``,
       ``test_partition_control``
     - In edge every monitor snapshot reads 0 over APB, where the shadow-tag
       model counts the sampled accesses (for example slice 0, monitor 3,
       epoch 0 of ``test_monitor_curves``: 22 hits at position 0, 14 at 1 and
       37 misses in the model). The first run was on the register block
       without the epoch pulse to the slices, and ``test_partition_control``
       failed the same way in a build made after the controller merge. The
       COMMIT, PENDING, APPLIED and ``PART_ACTIVE`` checks of the set-up
       passed. None of them has run in srv.
   * - ``test_epoch_apply_wait`` and ``test_controller_registers`` in srv
     - Not yet run. The srv top-level build ran past the runner's 40-minute
       build limit on the shared machine. Both pass in edge, where the
       2^20-cycle epoch took 383 s of a loaded machine.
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
   * - The guarantee invariant is not checked while the controller's
       schedule runs (``test_partition_control``). Read data is checked
       throughout, and occupancy against the tag arrays at the end.
     - The exact slice model stops following the slices once the controller
       sets ceilings it cannot predict in time, and sampled occupancy cannot
       tell a line taken by another tenant from one the tenant replaced
       itself.
   * - Monitor drops are not modelled at the top level. The top-level tests
       bind each PARTID to one monitor, where the specification rules drops
       out.
     - Drops depend on queue timing. The monitor unit tests cover them.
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
   * - ``bll_pctl`` has not been through synthesis. Its widest single-stage
       paths are the 40-bit running sum of the read-out, the 40-bit sharing
       gain, the 40 by 5 products and 45-bit compare of a sharing candidate,
       the 56-bit leading-one search for ``sh`` and the divider's saturation
       compare behind the 56-bit shifter. Each is wider than one 32-bit add,
       and none is timed.
     - ``make synth`` belongs to a release. Each can take a second stage at a
       cost of a few hundred cycles of the decision budget.
   * - The controller has no unit test of software writes racing an update
       at the register block, of a boundary exactly at the end of the
       read-out, or of a decision that completes while an update is on the
       bus. Its bound checker covers the update handshake in every test.
     - The directed tests cover the worked example, eight thrashing tenants,
       short and aborted decisions, a rejected COMMIT and the position-by-
       position updates. The register-block side is covered by
       ``test_controller_updates`` at the top (srv).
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
   * - A request held at the port by its PARTID's ``OUTSTANDING`` limit also
       holds the requests behind it.
     - AXI has one address channel per port. Isolation relies on the
       interconnect keeping each PARTID within its limits.
