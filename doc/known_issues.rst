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
   * - ``make coverage`` and ``make formal``.
     - They join once all units run at the top level. ``make mutants`` runs,
       and CI runs the rows of every unit except ``bll_slice``.
   * - ``make pnr``.
     - It belongs to a release, not to this landing.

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
       and in the ingress. The target runs the aggressor at full miss
       bandwidth, so its regulators stay ``UNLIMITED`` in this test.
   * - Controller quality (95% of the exhaustive fair speedup, QoS on 95%
       of mixes) is not measured yet.
     - The 40 mixes, the bit-exact model and the exhaustive search come with
       ``test_pctl_mixes``, which is not in this branch yet. The controller
       time is within its target in the directed cases (5,692 and 8,291
       cycles, ``make test VARIANT=srv TESTS=test_pctl_directed``) and
       14,664 cycles by count in the worst case.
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
   * - ``test_pctl_mixes``
     - The controller's mix test is listed in the unit manifest but its
       module is not in this branch yet, so the run reports it as not found.
   * - ``test_identity_and_reset_values``
     - Not yet run with the regulators merged. Before them, counter slot 14
       (``UNREGULATED``) answered PSLVERR.
   * - ``test_guarantee_margin_two_slices`` (review case R2)
     - Not yet run in its present form against the ring. With quota flags
       formed from each slice's own count, PARTID 1, holding its guarantee
       plus ``MARGIN`` in two slices, lost lines in both and ended below its
       whole-cache guarantee (62 lines against 64 at the first failing
       eviction in edge).
   * - ``test_regulator_three_rates``, ``test_regulator_burst``,
       ``test_regulator_rate_change``, ``test_regulator_writeback_full``
     - Not yet run against the regulators. Without them every PARTID was
       served at full bandwidth (0.113 reads a cycle against 0.1 and 0.025 in
       ``test_regulator_rate_change``).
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
     - Maintenance is not built.
   * - Whole-cache occupancy is sampled from the tag rows every cycle (every
       second cycle in the random tests and in
       ``test_quota_cut_whole_cache``). A line of one PARTID taken and
       refilled by its old owner between two samples is not seen as an
       eviction.
     - Reading every row of a slice each cycle would slow the simulation
       several times over, so only rows with recent traffic are read.
   * - The quota tests are short runs on one seed (1200 requests in edge,
       2400 in srv) and give a regression figure, not a statistical one. In
       the seed-1 random runs no line of a PARTID with a guarantee was taken
       by another PARTID, so the random tests exercise the guarantee check
       only weakly.
     - Top-level tests must stay within a few minutes each in CI.
   * - The regulator tests use slice 0 only, and check the lower bound on
       writes only in windows where no write went without a token.
     - The specification's lower bound does not hold while writes bypass
       the regulator.
   * - The top-level tests of whole-cache quotas, reservations and
       regulators have run in edge only. The srv build did not finish on the
       loaded machine.
     - A srv top build took over an hour at a load average above 100.
   * - ``bll_occring`` has no rows in the mutant table yet.
     - Rows are drawn by the mutant script, which is run separately.
   * - The downward slack is not a concurrent assertion in
       ``bll_occring_sva.sv``. The unit testbench checks it in every cycle.
     - An invalidation after an uncorrectable error may go past it, and the
       stop cannot tell such an invalidation from a chosen eviction.
   * - ``test_miss_bandwidth`` and ``test_writeback_bandwidth`` have not been
       run since the regulators were added. The figures in the targets table
       above come from the design before them.
     - The top-level srv build did not finish on a loaded machine. With every
       PARTID ``UNLIMITED`` (the reset value) each token bit is held at 1, so
       the arbiters see the same requests as before.
   * - A writeback rate of zero stands for ``RATE`` 1 in
       ``test_regulator_writeback_full`` and in the unit test
       ``test_full_buffer_zero_rate``.
     - A COMMIT with ``RATE`` 0 and ``UNLIMITED`` clear is rejected
       (``ERR_BW_RANGE``). The slowest rate software can set is ``RATE`` 1,
       one line per 65536 cycles.
   * - ``bll_slice`` is not synthesized or timed yet. ``make synth`` runs,
       and ``bll_regs`` has been synthesized and timed with it, but the slice
       run had not reached technology mapping after 45 minutes on the shared
       build machine. The long paths named by the designers (the tagpipe's
       T0 set compare to the RAM address, the ingress issue arbiter over 160
       entries, the T3 CAMs and the T4 decision, the line-buffer read mux,
       the configuration stop's counter read mux, the AXI accept paths where
       ARREADY and AWREADY depend on AxUSER and on the ID) are not timed.
     - The slice needs a run on a quiet machine, or one Yosys run per unit.
   * - ``bll_regs`` fails its port budget by 538 ps on the path from
       ``err_valid`` to ``err_ready`` (``make synth VARIANT=srv``). The
       error-log arbiter decides ``err_ready`` from every slice's
       ``err_valid`` in the same cycle.
     - The slice and the register block are timed apart with half a cycle
       on each side of their shared ports, and a combinational path from one
       of those inputs to one of those outputs gets no time at all. A
       register on ``err_ready`` (or a skid buffer in front of the arbiter)
       removes it. ``bll_regs`` is being extended in another change, so the
       fix waits for that.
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
       position updates. The register-block side (grant, owned words, the
       controller's COMMIT) is covered at the top by
       ``test_controller_updates`` (``make test VARIANT=srv
       TESTS=test_registers``), on empty curves only.
   * - ``bll_tagpipe.v`` (about 840 lines) and ``bll_ingress_read.v`` (about
       630) are over the guideline of about 600 lines of logic.
     - Most of the excess is port lists and instance connections.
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
       and keep 72 x 64 merge-mask bits in flops. In ``bll_mshr`` alone
       (``make synth VARIANT=srv SYNTH_TOPS=bll_mshr``) ``bll_mshr_lb`` is
       24,359 of 40,911 um2, 12,456 of 24,149 flops and 48 register-file
       macros.
     - They are not restructured. Whether they dominate the slice's
       non-data area is open until the slice is synthesized.
   * - ``bll_mshr`` misses 384 MHz at the slow corner (``make synth
       VARIANT=srv SYNTH_TOPS=bll_mshr``, the unit alone). The worst paths
       are listed below, and none has been attempted yet.
     - The paths need pipelining in the RTL.
   * - ``bll_mshr``: -2,610 ps from the ``bll_rr_arb`` move arbiter in
       ``bll_mshr_table`` through the table's grant mux into
       ``bll_mshr_alloc``.
     - The arbiter's priority chain and the alloc logic behind it take about
       two cycles. Registering the move grant before ``bll_mshr_alloc``
       uses it is the suggested fix.
   * - ``bll_mshr``: -1,650 ps from the input ``mop_lb`` into a
       ``bll_mshr_wbb`` register, and -1,207 ps from ``mw_take_partid`` to
       the output ``mw_mask``.
     - Port paths with 30% of the cycle outside the unit on each end. They
       may pass or fail inside the slice, which is not timed yet.
   * - ``bll_mshr``: -837 ps inside ``bll_mshr_table``, from the move
       arbiter's state to a table register.
     - Same arbiter chain as above.
   * - CI is not yet shown to meet its ten-minute aim. ``bash .ci/run``
       took 21 minutes before the runner changes, and the run with them has
       not been timed on a quiet machine.
     - CI is bound by compile time. Each variant's top build is the longest
       item (the edge top alone generates 62 MB of C++), and every Verilator
       build used to compile the same runtime files again, about 31 CPU
       seconds each. Lint, elab and test now run side by side, tests start
       when their own build is done, one process per test function, C++
       compiles go through ccache, and a mutant run stops at its first
       failing test. With these changes the edge suite gave the same
       results as before (114 passed, 4 known failures) and every CI mutant
       row was still killed or settled. The srv top build is the floor: it
       generates 155 MB of C++ in 137 files, roughly 2,300 CPU seconds of
       g++ at Verilator's default ``-Os`` (from one 1.9 MB file taking 28
       seconds, against 23 at ``-O1`` and 7.5 at ``-O0``), and the runner
       compiles it with four jobs. A lower optimization level or more
       compile jobs for the top builds are the next steps, once their effect
       on the top tests' run time is measured.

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
   * - A request held at the port by its PARTID's ``OUTSTANDING`` limit also
       holds the requests behind it.
   * - A request held at the AR or AW skid head by its PARTID's
       ``OUTSTANDING`` limit also holds the requests behind it.
     - AXI has one address channel per port. Isolation relies on the
       interconnect keeping each PARTID within its limits.
