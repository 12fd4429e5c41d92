Banihal-LLC design review
=========================

The architecture was reviewed before any design work. The reviewers worked
concrete cases through it step by step (operations meeting on the same state,
full queues, errors and resets in mid-operation) and recomputed its budgets,
and they reported only faults they could show with a failing case. The
architecture was then fixed. A second reading of the architecture found six
more cases, listed as C1 to C6. The redesign for sharing the slice between
PARTIDs had its own review before its RTL, listed as S1 to S9, and so did
the waived ring slack, listed as W1 to W3. Three of the timing changes
(the registered memory write grant, the tag bank controls registered at T0
and the controller's registered answers) were reviewed while their RTL was
being written, listed as T1 to T5. The widened candidate rounds of the
partition controller, with the scoring under ``PCTL_QOS_LIMIT``, had their
own review before their RTL, listed as Q1 to Q5. The change that cut the slice's
configuration, counter and ring state was reviewed before its RTL, listed as
Z1 to Z7. The registered ingress issue, rebuilt for the clock, was reviewed
before its RTL, listed as I1 to I6, with two later findings as I7 and I8.
The refusal lists that replaced the one-number blocked bit at T4 were
reviewed before their RTL, listed as L1 onwards. The target service that
sends each fill target only the rows its burst reads was reviewed before its
RTL, listed as F1 to F4. A queue of misses waiting for an MSHR, with a
hand-over of each MSHR at its last R beat, was reviewed before its RTL and
not taken, listed as M1 to M5. The queue as built, with the memory write IDs
apart from the write records, was reviewed before its RTL, listed as H1 to
H12 and E1 to E6.

The registered maintenance broadcast was reviewed before its RTL and had no
finding.

Each row names the test or run that covers it. Top-level tests are in
``dv/top/test_review.py`` and unit tests in ``dv/unit/tagpipe/``,
``dv/unit/mshr/``, ``dv/unit/ingress/``, ``dv/unit/data/``,
``dv/unit/regs/`` and ``dv/unit/occring/``. A test marked
"not yet written" does not exist in this release, and the known issues
document lists it.


First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A write hits clean line A and its dirty-bit tag write waits in the
       bank queue. A fill to the same set, let through by the T1 to T4
       interlock, reads the stale tag and evicts A as clean, dropping the
       write. A read can likewise hit a tag already evicted, and two fills can
       take the same invalid way.
     - data corruption
     - The T0 interlock also covers queued tag and replacement writes of the
       set. Queues hold four writes, and a queued write to a set that a
       waiting lookup needs takes the bank first.
     - ``dv/unit/tagpipe/test_same_set.py::test_same_set_write_fill_read``
       (passes in srv and edge). Murphi pipeline model.
   * - R2
     - PARTID q holds G + 1 lines. Fills in two slices, or two fills in a row
       in one slice, both see q over its guarantee and each evict one of its
       lines, leaving G - 1.
     - invariant broken, isolation
     - Unpublished count changes bounded to 8 lines either way, the largest
       change published first, counts changed at T4, q over its guarantee
       only above G + 8 x (slices - 1), stale flags read as not over.
     - ``test_guarantee_two_slices`` (passes in srv and edge) and
       ``test_guarantee_margin_two_slices``, which checks the whole-cache
       rule in every cycle while two slices evict a tenant just over its
       guarantee plus ``MARGIN``. It failed with the per-slice quota flags and
       has not yet run against the ring (see the known issues).
   * - R3
     - W1 and W2 share an ID and a line. W1 is refused at T4 while W2 enters
       T0. W2 is accepted, and W1's retry later writes over it.
     - data corruption
     - Per-ID sequence numbers and a blocked bit per ID at T4. Younger requests
       of a refused ID are refused until the oldest is accepted.
     - ``dv/unit/tagpipe/test_order.py::test_same_id_refusal_alignment``
       (passes in srv and edge). Murphi message model.
   * - R4
     - Dirty B is evicted to full-line entry E1. A partial write to B goes
       through as P2 and gets its B. A later read of B matches both and
       copies E1, losing P2's bytes.
     - data corruption
     - The youngest matching record decides. A full-line record is copied,
       otherwise the memory read waits until no record of the line is valid.
     - ``dv/unit/mshr/test_records.py::test_youngest_record_decides`` and
       the top-level ``test_evict_writethrough_read`` (passes in srv and edge)
   * - R5
     - A read matches full-line entry E at T3. Memory's B frees E a cycle
       later and E is reused before the copy, and the read gets another line.
       Or the MSHR waits for a B that already came and hangs.
     - data corruption or hang
     - A matched entry is pinned until its copy ends. The memory read waits
       on "a record of this line is valid", checked at issue.
     - ``test_b_around_match`` and ``test_b_each_cycle_around_match`` in
       the MSHR unit tests, which place B in every cycle from T3 - 3 to
       T3 + 5 (pass in srv and edge). Formal progress property, later.
   * - R6
     - R1 misses A. W2 of another ID merges and gets OKAY. Memory answers
       with an error, all targets get SLVERR and the line is dropped. W2's bytes are lost after its B.
     - data corruption
     - Read targets get SLVERR. Merged bytes go to memory as a write-through
       with strobes on the fill's writeback credit, and a line that merged
       writes cover whole is installed dirty.
     - ``test_fill_error_merged_write`` (passes in srv and edge)
   * - R7
     - Dirty A has an uncorrectable word. A fill evicts A and the bad word
       goes to memory as good data, and a later read returns it with OKAY. A
       partial write onto a bad word of a clean line makes it worse by
       dirtying the line.
     - data corruption
     - Poison per 64-bit word in WUSER and RUSER, and a poisoned fill handled
       as a memory read error. A partial write onto a bad word of a clean
       line invalidates it and is served as a miss.
     - ``test_dirty_victim_uncorrectable`` (passes in srv and edge)
   * - R8
     - After reset all active PART_CFG values are zero. The first miss fails
       "count below cap", is refused and waits forever. A zero token rate
       does not issue a read.
     - hang
     - Usable reset values (cap 64, reservation 0, guarantee 0, ceiling the
       whole cache, regulators unlimited). Writes a miss waits on skip the
       regulator.
     - ``test_first_cycle_after_reset`` (passes in srv and edge)
   * - R9
     - A streaming aggressor with all 64 MSHRs busy spends three tagpipe
       slots per miss (refusal, retry, fill), 0.96 slots a cycle. The
       protected tenant's hits wait about 12 cycles more.
     - isolation target missed
     - Refused requests are kept off the pipeline until their resource is
       free, and a PARTID with a request parked for an MSHR and no credit
       issues nothing new.
     - ``test_isolation_stream``, reporting tagpipe slots per miss. It fails
       on mean read latency, listed in the known issues
   * - R10
     - An MSHR held through fill and target service lives about 212 cycles
       at a 200-cycle memory, and 64 MSHRs give 0.302 lines a cycle.
     - miss bandwidth short
     - MSHRs free at the last R beat. Line buffer and targets move to an
       8-entry fill queue that is CAM-checked like the MSHRs.
     - ``test_miss_bandwidth``, 0.332 lines a cycle in srv. At unit level
       ``test_miss_bandwidth_unit`` measures 0.311 at a 200-cycle memory,
       listed in the known issues
   * - R11
     - Writeback entries held until memory's B live about 203 cycles, and 32 of
       them sustain only 0.158 lines a cycle of dirty evictions, and writebacks
       bypass the regulator all the time.
     - bandwidth and isolation
     - Data entries free at the last W beat. 64 write records (address only,
       AWID = index) stay until B for the hazard checks.
     - ``test_writeback_bandwidth``, 0.320 lines a cycle in srv


Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - A set is full of other tenants' lines at their guarantees. A read of X
       misses and its fill bypasses. While the fill-queue entry is still
       serving its read targets, a write to X matches the entry, merges and
       gets OKAY. The entry retires and the write is in neither the cache nor
       memory.
     - data corruption
     - A fill-queue entry closes to merging at its fill pass. Lookups of a
       line whose fill was not installed are refused until the entry retires,
       then retried.
     - ``test_merge_after_bypass`` (passes in srv and edge)
   * - C2
     - Four tenants hold their 4 MiB guarantees in a full cache. A tenant
       changing its working set finds no invalid way and nobody over a
       guarantee. All misses bypass and the contents freeze. A lone
       PARTID at reset settings cannot cache a seventeenth line in a set.
     - caching stops
     - The requester replaces one of its own lines in the set before
       bypassing. Its count is unchanged and no guarantee shrinks.
     - ``test_recycle_own_lines`` (passes in srv and edge)
   * - C3
     - PARTID 1 has an MSHR cap of 1. Its reads of Y and Z are parked. Y is
       installed by PARTID 2, then PARTID 1's MSHR frees and wakes the read of
       Y, which hits. Nothing wakes Z, and a master waiting for Z hangs with
       an MSHR free.
     - hang
     - Wake-up by level. A parked request retries whenever its resource is
       available, including at the moment it is parked.
     - ``test_wakeup_without_release`` (passes in srv and edge)
   * - C4
     - A throttled dirty eviction of PARTID 7 waits for tokens. FLUSH_PARTID 7
       does not find it in the tags, the walk ends and ``MAINT_DONE`` is
       raised with the line still on its way. A reset then loses it.
     - data loss
     - ``MAINT_DONE`` waits for the B of each write record valid at the end
       of the walk, and those writes skip the regulator.
     - ``test_flush_throttled_eviction`` (passes in edge)
   * - C5
     - A throttled tenant sends 200 missing reads and holds all 128 ROB
       entries. ARREADY falls and a protected tenant's hits wait hundreds of
       cycles at the port.
     - isolation target missed
     - Per-PARTID ``OUTSTANDING`` limits on ROB and write-buffer entries,
       which the interconnect must respect.
     - ``test_outstanding_limit`` (passes in srv and edge)
   * - C6
     - Clean line X has a bad word 3. A partial write to word 3 hits, sets the
       dirty bit and gets OKAY, and a second write to word 0 also gets OKAY.
       The read-modify-write then finds the error, and one of the two
       acknowledged writes is lost whichever way the line is treated.
     - data corruption
     - B of a partial-word write hit waits for the ECC check. A clean line's
       set stays locked until then and the dirty bit is set only after a
       clean check. On a bad word the way is invalidated and the write
       retried as a write-through.
     - ``test_partial_write_bad_clean_word`` (passes in srv and edge)


Sharing the slice between PARTIDs
---------------------------------

The review worked the redesign's cases with the cycle of each step (granted
at T0 in c, T4 in c+4, write stage in c+5, tag-write queue from c+6). The
cases it found correct are the same-set hit and fill in both orders, a
``NACK_MSHR`` retry against a fill of the same line or set, the full fill
queue at 6, 7 and 8, two reads of one set with a fill between them, the
holder's pass rule, the bank rules against evicting fills and partial-write
RMWs, R busy, and reset and ECC errors under the new interlock.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - Hits to lines A and B of set S, one every three cycles, keep some read
       of S in T1 to the write stage in every cycle. A fill of S at the
       fill-holder head is never eligible, every fill behind it waits, the
       fill queue reaches 8 and every miss of the slice ends in
       ``NACK_MSHR``. A write of S in the holder, an ``ECC_INVAL`` pass and
       the read waiting for its ``RETRY`` starve the same way.
     - hang
     - A tag writer waiting at T0 reserves its set. New reads of the set wait
       until it is granted, so the set drains within six cycles plus its
       queued rows.
     - ``dv/unit/tagpipe/test_same_set.py::test_set_held_by_hits``, hits of
       two lines of one set every three cycles for 2,000 cycles with a fill
       and a write of the set waiting, each of which must be decided within
       100 cycles (pass in srv and edge).
   * - S2
     - One fill-queue entry waits while other tenants send all-hit reads at
       one a cycle. With the fill queue below 6 the ingress wins T0 in every
       cycle, and the fill and its read target wait without bound.
     - hang
     - The fill-holder head goes ahead of the ingress after four cycles in
       which it was eligible and lost.
     - ``dv/unit/tagpipe/test_same_set.py::test_fill_among_hits``, one fill
       while the ingress takes T0 in every cycle, and
       ``test_fill_under_hit_streams``, one miss of PARTID 3 under 10,000
       cycles of hit streams of PARTIDs 1 and 2. Through the port the
       streams reach only 0.25 reads a cycle in edge, because every hit
       writes all four rows of its line into the ROB, so the top-level test
       does not hold T0 the way the case does.
   * - S3
     - Hits X (line A) and Y (line B) of set S are granted three cycles
       apart. When X decides at T4, Y is in T1 and compares only with the
       queue and the write stage, and at T2 the forward comes from the
       request granted after X. Y's row lacks A's promotion and overwrites
       it. Gaps of 1, 2 and 5 or more cycles are correct.
     - minor (replacement state lost)
     - The T1 compare includes the row T4 writes in the same cycle, with
       priority over the queue and the write stage. The pipeline model
       already forwarded into T1, and the architecture's table now agrees.
     - ``make model``. With the forward limited to T2 and T3 the pipeline
       model fails its "replacement row at T4 is out of date" assertion.
       ``dv/unit/tagpipe/test_row_forward.py::test_two_hits_one_set`` offers
       the hit of B 1 to 7 cycles after the hit of A is taken and checks
       that the RRPV row afterwards has both ways at 0 and the others
       unchanged, and ``test_write_then_read_hit_one_set`` does the same
       with a whole-line write hit first (pass in srv and edge). The first
       test also checks that the second hit is decided as many cycles after
       the first as it was offered, so every gap from 1 to 7 goes through
       the forward.
   * - S4
     - An srv aggressor at 0.32 lines a cycle needs all 64 MSHRs. Its
       MSHR-available flag is set a cycle after an MSHR frees and clears
       only when a retry allocates at T4, so the retries issued in between
       are refused again. A miss costs about three tagpipe slots, 0.96 a
       cycle, which with the victim's 0.30 exceeds one lookup a cycle. Edge
       needs only 50 MSHRs and does not show it.
     - target missed (srv isolation)
     - ``bll_mshr`` gives a count per PARTID of MSHRs it may still take, and
       the ingress issues a retry, or a new request of a held PARTID, only
       while that PARTID's requests between issue and T4 are fewer.
     - ``make test VARIANT=srv TESTS=test_isolation_stream`` with the
       breakdown
   * - S5
     - The hit-latency plan of 12 cycles does not match the edge breakdown,
       14.2 cycles from the AR handshake to the first beat, with the data
       bank at 6.1 cycles against 3 planned.
     - target at risk (edge hit latency)
     - The budget table gives the measured edge figures beside the plan. The
       redesign adds no cycle to an unloaded hit. The data-bank cycles in
       edge were not reduced.
     - ``make test TESTS=test_hit_latency`` in both variants
   * - S6
     - The skid-head PARTID is in the arbiter's vector while its read cannot
       issue (PARTID at its ``OUTSTANDING`` limit, ID without a slot, PARTID
       held). The arbiter names it in every cycle and issue falls back to
       the old retries-first arbiter for a whole miss round trip.
     - minor
     - The skid-head bit is set only for a read that is allocated and could
       take the direct path, and the PARTID arbiter moves past the named
       PARTID whether or not it issued.
     - ``dv/unit/ingress/test_ingress.py::test_partid_round_robin``
       (passes in srv and edge, and fails on the previous arbiter with a
       share of 0.227 for the PARTID with fewer IDs)
   * - S7
     - A second read of a line matches only an earlier read of that line
       still in the bank. Rule 1 sends it to the update queue behind fills of
       other ways, which is the wait the redesign meant to remove.
     - minor (latency of repeated reads)
     - An operation goes to the update queue only when an update of its set
       and way is queued or in progress.
     - ``dv/unit/data/test_bll_data.py::test_reads_pass_fills`` (fails on the
       single bank queue, where the first read lets two fills start before
       its first beat)
   * - S8
     - With two bank queues and almost-full taken over their sum, every
       operation in T1 to T4 can be bound for an update queue that is
       already full, and ``dop`` is never refused.
     - minor (overflow)
     - Each queue takes the whole in-flight margin, and almost-full is set
       when either queue is short of it.
     - Assertions ``a_read_queue_room`` and ``a_update_queue_room`` in the
       bank checker, bound in every data unit and top-level test
   * - S9
     - The interface between units still said that a bank runs its operations
       in arrival order, and the protocol models document justified serving
       a hit at T4 by that order. Neither model has the holder, its pass rule
       or the bank queues.
     - minor (documents)
     - Both texts corrected. The protocol models document states that the
       holder, the fill aging and the bank queues are argued in the
       architecture only.
     - Not model-checked, listed in the known issues


Waived ring slack
-----------------

The review worked the change against the quota target and the third
invariant with the cycle of each step, and checked the bounds on a cycle
model of the specified timing with fill timing and search choices picked at
random. It found the bounds held for bursts at one decision a cycle in every
slice from just below the far below edge (worst C + 53 in srv and C + 24 in
edge against the stated 56 and 24), several PARTIDs changing in one slice, a
ceiling lowered by an apply during a burst, two slices evicting a tenant at
its guarantee plus ``MARGIN`` + 3, and reset with the first fills. Its
findings were all in the text of the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - W1
     - The architecture document put the publish override two cycles behind
       the counts, the interface document one. Read as two, a waived install
       at t goes out at t + 3 at the earliest, the last stop has it by
       t + 2N + 5, and ``WAIVE_MARGIN`` needs 345 in srv and 129 in edge
       against 344 and 128, a bound of C + 57 and C + 25.
     - minor (documents)
     - The architecture document now says the override judges the counts of
       the cycle before the send and is registered once, as the interface
       document has it.
     - ``test_publish_order`` and ``test_waiver_burst`` in the ring stop unit
       tests check every send against the rule, override included.
   * - W2
     - The architecture document said a holder filling one line a cycle
       wins the override in every round. One round adds at most N - 1
       installs, so the override fires at most every other round, and in srv
       the search takes the holder in the other rounds from about 0.7 lines
       a cycle.
     - minor (documents)
     - The hard cases are reworded with the real mechanism.
     - ``dv/unit/occring/test_ring_review.py::test_holder_beside_partid_at_slack``
       (passes in srv and edge). The holder's fills evict the other PARTID
       as far as its downward slack allows. Every send is checked against
       the publish rule, the override must never hold at two sends of the
       slice in a row, and the quota bounds are checked in every cycle. In
       srv the other PARTID reaches 8 lines from its sent count, and at all
       5 sends where the override held the search named the holder too. In
       edge the two PARTIDs take turns at the sends, the other PARTID gets
       no further than 5 lines, and the override never holds
       (``make test TESTS=test_holder_beside_partid_at_slack`` in each
       variant).
   * - W3
     - The architecture document gave the far below threshold as the
       ceiling less ``WAIVE_MARGIN`` + 2 with no sign. Held unsigned, a
       ceiling of 64 in edge wraps, every slice waives, and the occupancy
       reaches C + 64. The apply window threshold wraps the same way.
     - quota target missed, if built as described
     - Both documents state that the thresholds saturate. The ring stop
       keeps a valid bit for the far below threshold and clamps the at
       ceiling threshold at 0.
     - ``test_random_quota`` (ceilings of a sixth of the unit's lines, below
       ``WAIVE_MARGIN``), ``test_waiver_apply_lowers`` and
       ``dv/unit/occring/test_ring_review.py::test_small_ceiling_thresholds``
       (passes in srv and edge). The last sets ceilings of 0, 64, 3M + 1,
       3M + 2 and W + 1 to W + 3 on two PARTIDs, from reset and through an
       apply, while every slice fills them as fast as the flags allow. It
       recomputes at ceiling from the view and ceiling of every cycle, and
       requires that no slice gets more than 8 lines ahead of another's copy
       under a ceiling below W + 2, that the apply window adds no line
       beyond the 3 a slice of the old flags, and that the occupancy stays
       within C + ``MARGIN``.


Timing changes
--------------

The review read the three specification changes only, and worked grants
under back-pressure, tokens that change between grant and take, urgent
writes, T0 grants held after the bank controls are registered, tag writes
next to reads of the same row, and decisions that straddle a boundary. The
tag bank change held in every case worked, with edge hit latency still at
14 cycles. The faults were in the text of the other two.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - The write grant text set no limit on grants while AW or W is held
       low. Grants in N, N+1 and N+2 with AWREADY low bring records the
       egress has no room for, and a record it drops never gets its B.
       The egress also holds granted writes already charged to their
       bucket, so the write bound of r x W + b + 1 fails for two or more.
     - hang, if built as written
     - The egress grants only with room in its four-entry AW queue,
       counting the grants whose records have not arrived. The unit
       interfaces document says so, and the interface document gives
       writes a bound of r x W + b + 4.
     - ``test_random_traffic`` of the egress unit (AWREADY at 0.2 for some
       phases, every record checked through B), ``test_regulator_three_rates``
       with the write bound.
   * - T2
     - The held-out PARTID did not count for urgent-only mode. With two
       exempt records of PARTID 3 and a regulated PARTID 9 with tokens, the
       grant after 3's first went to 9, so AW carried R1, R9, R2 where the
       interface allows R1, R2, R9.
     - minor
     - Urgent-only mode now counts every PARTID with a pending urgent
       record, the held-out one included, and grants nothing when only it
       is urgent.
     - ``a_urgent_set`` in the egress checker, bound in every egress and
       top-level test, and
       ``dv/unit/egress/test_regulators.py::test_urgent_only_order``, which
       expects grants of 3, 3 and 9 two cycles apart and AW in the order R1,
       R2, R9.
   * - T3
     - The exemption is fixed at the grant in cycle N, but the record is
       chosen at the take in N+1. A miss that links to p's only record in N,
       or a buffer that stops being full in N, changes the class of the
       write, so ``UNREGULATED`` and the bucket level can differ from the
       interface's rule by one line.
     - minor (counter and bucket level)
     - The MSHR unit takes the record from the ready and urgent vectors of
       cycle N, which it registers, so the write and its class are both
       those of the grant. The interface document places the rule in the
       grant cycle, with the two cases above as its example.
     - ``dv/unit/egress/test_regulators.py::test_class_at_grant`` (both
       cases, ``UNREGULATED`` and the write bucket level against the model
       in every cycle) and ``dv/unit/mshr/test_records.py::test_take_as_granted``
       (a link in the grant cycle does not change the record taken).
   * - T4
     - The controller's capture row was one cycle short, and the
       scoring row did not match its own formula, 10 x (8 x (2 x 34 + 6) +
       34 + 2) plus up to 72 reads, which is 6,352 and not 6,127.
     - minor (documents)
     - The budget table now gives 4 and 6,352 cycles and a total of
       14,893, which leaves more than 5,100 of the 20,000.
     - ``make test VARIANT=srv TESTS=test_mix_decisions`` (worst 12,335)
       and ``TESTS=test_pctl_directed``.
   * - T5
     - The directed-test figures of the controller were given in the
       specification change before the RTL existed.
     - minor (documents)
     - They are the figures of the run on the changed RTL, 5,695 and 8,294
       cycles.
     - ``make test VARIANT=srv TESTS=test_pctl_directed``.


Candidate rounds of the controller
----------------------------------

The review worked the specification of steps 5 to 7 with the wide
partitions, single partitions and the wide rotation, by hand and with its
own script of the interface document. It checked a mix with no supplier,
eight thrashing tenants, weights at 0 and 255, ``PCTL_QOS_LIMIT`` of 0 and
0xFFFF, epoch boundaries during the decision and its rebuilds, ties between
groups and the short division at its limits, and recomputed the budget. The
cases in the rows are five- and four-tenant mixes with the reset registers.
The unit tests are in ``dv/unit/pctl/``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - Q1
     - A sensitive tenant with s = 0 that fails the thrashing test sits at
       s in every other epoch of the wide rotation, so the rotation misses
       the QoS limit. In one mix X ended empty and the controller chose
       sharing alone at 89.1% of the search's best, and in a mix with no
       supplier it reached 83.5%.
     - target missed
     - Candidate 5 is each wide partition alone with three sharing epochs
       (M = 1, N = 4) instead of each partition of X with two. The two
       mixes reach 99.4% and 95.5%, the 40 mixes still all pass, and the
       candidate count stays at 13 at most.
     - ``test_model_review_cases`` and ``test_review_cases`` (RTL against
       the model, registers and updates), ``test_mix_quality``.
   * - Q2
     - A thrasher whose cliff lies past what the other tenants' floors leave
       (g of the suppliers and F, s of X) gets its cliff in no candidate.
       In a four-tenant mix the controller keeps sharing alone at 90.3% of
       the search's best.
     - target missed (outside the 40 mixes)
     - Not fixed. A candidate that builds such a partition does not fit the
       cycle budget together with Q1's fix, and the review found none that
       does. The 40 mixes are not affected, and the known issues list the
       weakness.
     - ``test_model_review_cases`` and ``test_review_cases`` check the
       specified round, not the 95%.
   * - Q3
     - The architecture document still gave decision times measured before
       the change (5,695 and 8,294 cycles).
     - minor (documents)
     - The figures were removed with the change and replaced by those of
       the run on the changed RTL.
     - ``make test VARIANT=srv TESTS=test_pctl_directed``.
   * - Q4
     - The example in step 7 said the wide rotation differs from candidate 3
       only when the weights make M differ from P. With weights 3 and 1, M
       is 2 but partition 0 takes both positions.
     - minor (specification)
     - The text now says the two are the same round exactly when step 6
       gives each partition one position.
     - ``test_model_candidates``.
   * - Q5
     - The change was described as keeping sensitive tenants with no shrink
       capacity out of the thrashing set, but step 4 has no such rule.
     - minor (specification)
     - Step 4 now says that any non-supplier, one with s = 0 included, can
       be in X. Such a tenant is kept at s in the wide partitions of the
       others instead.
     - ``test_model_review_cases`` (tenant 1 of the Q2 mix, s = 0, is in
       X).


Size reduction
--------------

The review read a first version of the change that streamed the shadow to
the slices one PARTID a cycle at the apply, with the ring thresholds formed
from the stream. It worked two events of one PARTID in consecutive cycles
against a register read, shadow writes around the boundary, an apply that
lowers a ceiling half way through the stream, a PARTID at its guarantee plus
``MARGIN`` evicted in two slices, the MSHR unit and the controller across
the stream, monitor rebinding, the requester counter rule and the ring base.
The counter pipeline, the held shadow writes, the guarantee margin and the
monitors held. The stream itself did not, so the shadow is now broadcast in
full and the apply is a single cycle as before, which removes Z4 to Z6.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - Z1
     - A slice sends PARTID 3 in consecutive rounds while its count rises.
       The base was defined as the acknowledged count, which is written only
       at the end of the cycle in which the previous message returns, so the
       second message carried the base of the round before and every other
       view counted the previous round's growth twice, for good.
     - invariant broken (quota target, guarantee rule)
     - The base is the count last sent for the PARTID, which the publish
       search keeps and which needs no path from the returning message.
     - ``test_ring_base_rounds`` (rising, falling and override sends), and
       the base check on every send in every ring stop test.
   * - Z2
     - The counter RAMs and the forward register are not reset, so the first
       event of a PARTID after reset adds one to whatever the RAM held, and
       the read copy holds different contents.
     - data corruption (counter values)
     - A written bit per row, cleared by reset, makes an unwritten row read
       as 0 and start from 0. The forward register has a valid bit that reset
       clears.
     - ``test_reset_values`` and ``test_reset_mid_operation`` of the register
       unit, from random initial state.
   * - Z3
     - The ring stop's thresholds, formed only from the stream, had no reset
       value, and zero would set at ceiling for every PARTID, so no fill
       would allocate until the first COMMIT.
     - spec unclear
     - The stream is gone, and the thresholds are formed every cycle from the
       active copy, whose reset values are given, as before.
     - ``test_small_ceiling_thresholds`` and every top-level test that fills
       lines before any COMMIT.
   * - Z4
     - ``cfg_apply`` meant row 0 at the config stop and every row at the ring
       stop. Wired to row 0 only, the over flags of PARTID 20 were unmasked
       while formed from its old guarantee, and a line of PARTID 20 at its
       guarantee could be taken.
     - invariant broken (guarantee rule)
     - No stream, so ``cfg_apply`` is one pulse at every unit, as before.
     - ``test_apply_mid_traffic`` and ``test_guarantee_edge_two_slices``.
   * - Z5
     - With a short epoch, boundaries passed during the stream, so epochs ran
       with some PARTIDs new and others old, and PARTID 31 took its values 33
       cycles after the boundary, against the requirement that the shadow
       takes effect in every slice at the next epoch boundary.
     - invariant broken (customer requirement)
     - The register block broadcasts the whole shadow, and every slice loads
       all of it in the apply cycle.
     - ``test_commit_apply`` (one change in every stop in one cycle, with
       ``act_apply`` in it).
   * - Z6
     - The MSHR unit had no signal to freeze its previous reservations
       before row 0, and a second apply could land during its rebuild, so a
       reservation could be given away for up to 60 cycles.
     - invariant broken (reservation rule)
     - No stream, so the MSHR unit sees one apply as before.
     - The MSHR unit's apply tests, unchanged.
   * - Z7
     - In edge the two copies of 16 x 256 bits stay in flops, 4,096 more
       than the counters they replace.
     - bound wrong (area)
     - Edge keeps one flop array, indexed by the update and the register
       read.
     - ``make test VARIANT=edge TESTS=test_regs`` runs the single array. Its
       synthesis in edge has not been run, and the known issues list it.


Registered ingress issue
------------------------

The review worked the change with the cycle of each step (answer in c,
processed in c + 1, a pick in p on ``ig_req`` in p + 2). It found per-ID
order kept when the oldest request of an ID is refused while a younger one is
in the pick register, picked in c or c + 1 beside the pull-back, or taken on
the direct path, for read and write NACKs and both kinds of ``RETRY``,
except in the case that the ingress unit testbench found later (I6), which
the refusal lists fix. It
also found correct the level wake-up with the C3 case, a release and a hop
of one entry, a full ROB of parked reads with credit returning for one MSHR,
the counts under four events in one cycle, and the unloaded hit latency.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - I1
     - Read Y of ARID 3 is picked from the table and sits in the pick
       register. Fresh read F of ARID 3 finds the slot with nothing waiting
       and its PARTID quiet, and goes ahead of Y. F is refused
       ``NACK_MSHR`` at T4 and Y ``NACK_ORDER``. The pointer returns to Y,
       which is refused again on every retry, while F can only be picked
       while Y is in flight, when the PARTID has no credit left.
     - hang
     - The direct path also needs the pick register not to hold a request
       of the read's slot.
     - ``dv/unit/ingress/test_ingress.py::test_fresh_read_behind_pick``
   * - I2
     - The registered hop over done read D at its pointer steps in the cycle
       in which the answer register holds D's late ``RETRY``. D is parked
       behind the pointer and never retried, and its ID stops in the ROB.
     - hang
     - A refusal for an entry at or older than the pointer, as the forward
       moves leave it, pulls the pointer back and overrides the hop, the
       pick step and the release step of the slot.
     - ``test_ingress.py::test_late_retries_one_id`` and the at-pointer
       assertions in the ingress checker
   * - I3
     - A read that took the direct path leaves its slot without a pointer.
       Its refusal is older than no pointer as written, so it is parked but
       can never be picked.
     - hang, if built as written
     - A slot without a pointer keeps the sequence number of its next
       request, so a refusal there always sets the pointer.
     - ``test_ingress.py::test_wakeup_at_park`` and
       ``test_mshr_hold_window``, whose first refusals all hit direct reads
   * - I4
     - Eight MSHR-bound PARTIDs each hold a read parked without credit and a
       younger read parked on ``NACK_ORDER``. Their counts make them
       nameable, and each naming finds nothing, so a ninth PARTID's table
       requests get one cycle in nine.
     - target at risk (isolation, throughput)
     - Counts split by the level they wait for, and a PARTID whose naming
       found nothing stays dormant until something that can let one of its
       entries go has happened.
     - ``test_ingress.py::test_dormant_partids``
   * - I5
     - With the pick register always full, a quiet PARTID's second fresh read
       in a row is stopped by the once flag and allocated as ready. It
       reaches the tagpipe 3 cycles later than on the direct path, and the
       PARTID is no longer quiet for the reads after it.
     - bound wrong (isolation latency)
     - Such a read stays at the skid head for the cycle and goes ahead in
       the next.
     - ``test_ingress.py::test_quiet_reads_beside_table``
   * - I6
     - Found by the ingress unit testbench after the review, against the
       review's reading of case 1. W32 waits for its retry with the blocked
       bit on 32. W33, accepted with ``ACCEPT_LATE``, gets its ``RETRY``,
       and W34 is picked in that answer's cycle. W32 is accepted on retry
       and clears the bit, then W34 is accepted ahead of W33's retry.
     - data corruption (writes of one line, two refusals in one slot)
     - T4 keeps a refusal list per slot, every refused number that still
       waits, oldest first, up to nine for a write slot (architecture
       document, Per-ID order). It had its own review (see Refusal lists).
     - ``test_ingress.py::test_late_retries_one_id``, whose tagpipe
       stand-in follows the lists,
       ``test_order.py::test_late_retries_one_slot`` of the tagpipe unit,
       and the ``tagpipe_order`` proof
   * - I7
     - Found by an edge top-level run with this change, not by the review.
       The fill queue offers a fill pass with the dirty, full and error
       flags read live from the line buffer. A write merged into the entry
       while the request waits for the tagpipe's fill holder changes
       ``dirty`` or ``full`` under a waiting request, which the holder's
       skid checker stops on (``a_input_held``). The decide stage ORs
       every merge of the entry into the flags at T4, so the fill's outcome
       was right, but the channel broke its rule.
     - protocol (checker stop)
     - The MSHR unit holds the flags of the first cycle in which the request
       is offered until it is taken.
     - ``dv/unit/mshr/test_bll_mshr.py::test_merge_while_fill_waits``, and
       the stand-in tagpipe of every MSHR unit test, which checks that a
       waiting fill pass does not change and compares its flags with the
       merges seen when it was first offered
   * - I8
     - Found by reading, after an srv top-level run with this change failed
       ``test_random_one_slice`` on a line installed in scope while a command
       ran. The slice's ``mt_cmd_busy`` rose a cycle after the register
       block's ``BUSY``, so a fill pass at T4 in the second cycle after the
       GO write was compared with no command at T3 and installed.
     - target at risk (maintenance scope)
     - ``bll_maint`` passes the broadcast command to the tagpipe in the
       cycle of ``mt_go``, and its busy flag falls with ``BUSY``. The range
       compare at T3 then also takes the broadcast nets in that one cycle.
     - ``dv/unit/maint/test_maint.py``, which checks the busy flag and the
       scope in the cycle of ``mt_go`` and the busy flag's fall. Whether this was the cause of the
       top-level failure was not confirmed by a run (see the known issues)


Refusal lists
-------------

The review worked the refusal lists (architecture document, Per-ID order)
with the cycles of the registered ingress issue: the three examples of the
specification, a write list at nine entries and a tenth refusal, the head's
retry accepted with ``ACCEPT_LATE`` and failing its check again, NACKs of the
head with younger entries listed, deadlock through a lock or the write
buffer, the claim that no write reaches T4 older than the head, sequence
wrap, reset in mid-traffic and two answers in one cycle. It recomputed the
bound of nine and found it and all of these correct, except for reads.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - Read R10 of ARID 3 hits a clean line and gets ``ACCEPT``. R11 of the
       same ID is refused ``NACK_MSHR``, so the read list is {11}. The data
       unit then finds an uncorrectable word under R10, and ``ECC_INVAL``
       answers ``RETRY`` without listing R10. The ingress pulls its pointer
       back to R10 and retries it. R10 is older than the head, gets
       ``NACK_ORDER``, and with the table as first written the list stayed
       {11}, so R10 was refused for ever and R11 never retried.
     - hang
     - A refusal of a number older than the head puts it in front, so R10's
       ``NACK_ORDER`` makes it the head of the one-entry read list in place
       of R11, as the one-number blocked bit did. The decision keeps the
       equality compare. The assertion that a refused request has an older
       refusal waiting covers writes only.
     - ``dv/unit/tagpipe/test_order.py::test_read_retried_behind_younger_refusal``,
       which fails without the fix (the RTL and the model part on the
       retried read)

Registered maintenance broadcast
--------------------------------

Every slice registers the maintenance broadcast where it enters, and the
register block shows ``BUSY`` from the cycle after ``mt_go`` (architecture
document, Command walk). The review worked the change with the cycle of each
step, W being the first access cycle of the GO write, and found no failing
case. The table lists the cases it worked and the tests that cover them.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Case worked
     - Outcome
     - Test or run
   * - A fill in scope at T4 in W, W + 1 or W + 2
     - Installs, at the latest in the first cycle of ``BUSY``, and the walk
       finds the line
     - ``test_flush_meets_fill_at_t4``
   * - A fill in scope at T4 from W + 3 on, with merged bytes
     - Bypasses, and the walk-end snapshot holds ``MAINT_DONE`` until the
       write's B
     - ``test_flush_meets_fill_at_t4``, ``test_flush_races_fill``
   * - Way scope at T4 in W + 2 and W + 3
     - The T3 flag and the way register belong to one command in each cycle
     - Not covered by a test of its own
   * - A GO decoded in the first cycle of ``BUSY`` clear
     - The old scope is used at T3 up to that cycle, none in the next, and
       the new one from the cycle after. A fill at T4 in the cycle after
       ``MAINT_DONE`` may still bypass
     - Not covered by a test of its own
   * - APB reads and a second GO from W to W + 3
     - The earliest access is in W + 3 and sees ``BUSY``, and a second GO
       there gets PSLVERR
     - ``test_maint_registers``, and the ``BUSY`` check after every GO in
       ``dv/env/maintenance.py``
   * - An empty scope
     - ``BUSY`` is set for at least one cycle and ``MAINT_DONE`` follows
     - ``test_maint_clean_invalidate``, unit ``test_maint::test_empty_scope``
   * - ``SLICE_STATUS.IDLE`` after a command
     - The quiet count restarts a cycle after ``BUSY`` falls, which can only
       delay ``IDLE``
     - ``test_walk_then_idle``

R channel burst room
--------------------

The R channel takes on a new burst only while at most one beat waits
(architecture document, R channel). The review was made while the RTL was
being written, from the documents alone, with a cycle model of the R path
that reproduces the figures measured before the change. Its counts rest on
that assumed path, so each row says what was measured against it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - B1
     - PARTID 3 streams with RREADY high. In the cycle before RREADY falls
       the rule still allows a pick, because one beat is held besides the
       one taken, so a further burst is picked. RREADY falls while R shows
       the last beat of a burst, and the picked burst is loaded behind the
       next one. A hit of PARTID 1 that arrives during the stall then waits
       for two further bursts in srv (half of the stall phases) and in edge
       (one phase in four), against one.
     - bound wrong (isolation)
     - Fixed. A picked burst is taken on only when it leaves the next-burst
       register under the room rule, and it is picked again in every cycle
       until then, so the stalled hit replaces it. The PARTID turn and the
       entry pointer move at the take. Stalls shorter than the path from a
       row to its pick are covered by the fix of B2.
     - ``test_r_turn_long_stall`` and ``test_r_turn_last_beat_drop`` in
       ``dv/unit/ingress/test_ingress_read_side.py`` (pass in srv and edge),
       and ``test_r_stall_last_beat`` at the top level (pass in srv and
       edge)
   * - B2
     - RREADY high. The hit's PARTID bit is registered a cycle after its
       row arrives, and a pick reaches R four cycles later, so in the cycle
       model the hit waits for two further bursts in srv and in two of four
       phases in edge.
     - bound wrong
     - Fixed. The first row of a head sets its PARTID's bit in the same
       update as the other bits, so the pick in the next cycle can name it.
       If that PARTID had no head waiting, the burst in the next-burst
       register is also held for that cycle, because srv takes on a
       two-beat burst every second cycle and would otherwise start it ahead
       of the new head. The hold costs one R cycle for each such arrival.
       Before the fix the srv unit tests measured two further bursts in most
       trials of every pattern except the long stall.
     - ``test_r_turn_ready_high``, ``test_r_turn_last_beat_drop``,
       ``test_r_turn_first_beat_drop``, ``test_r_turn_alternating`` and
       ``test_r_turn_high_high_low`` in
       ``dv/unit/ingress/test_ingress_read_side.py`` (pass in srv and edge,
       at most one further burst in every trial)
   * - B3
     - RREADY high, high, low repeating. The queue drains to empty before
       the next burst's first beat arrives, so in the cycle model 17% of the
       cycles with RREADY high carry no beat in srv and 11% in edge, against
       almost none before. After a long stall RVALID is low for two cycles.
     - performance
     - Not fixed. No target uses R backpressure, and the fixes of B1 and B2
       do not change the room rule. The cost is listed in the known issues.
     - ``test_random_one_slice`` and ``test_random_several_slices`` (RREADY
       low 20% of the time) pass, but measure no rate. The R turn unit tests
       log the cycles with RREADY high and no beat before each quiet burst.

Fill target rows
----------------

The review worked the target service (architecture document, Target
service) with the cycle of each step, against the R channel, the retirement
of fill-queue entries, the MSHR CAM and the burst rules of the interface
document. All four findings were gaps in the specification, and the
documents were fixed before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - F1
     - An edge whole-line write miss with no read joined is bypassed at T4
       in cycle c. Its copy reads the four rows on the service port from
       c+2 at the earliest, but the entry has no target and shows
       ``lb_tgt_empty`` from c+1. Under the retire rule as then written it
       could retire in c+1, an ALLOC_LINE of another line could take the
       buffer in c+2 or c+3, and the copy would send part of that line to
       memory. A bypassed fill with merges and one single-row target gets
       there when its row is read before the copy starts.
     - data corruption
     - The write-through copy is part of the retire rule in both documents:
       an entry retires once its targets are served, ``dt_fill_done`` has
       arrived if the line was installed, and its copy has ended. The
       architecture document says when a copy starts and that it takes the
       service port ahead of the service.
     - ``dv/unit/mshr/test_service.py::test_copy_before_retire``, a
       bypassed whole-line write and a bypassed fill with merges and a
       one-row target, each followed by whole-line writes that could take
       the buffer (passes in srv and edge)
   * - F2
     - Two edge tenants hit at 0.25 reads a cycle, so every cycle of the ROB
       write port carries a data-unit row, and the one row of a third
       tenant's miss waits in the ingress skid buffer. No document said
       when the fill-stall throttle starts, what it holds back or how long
       the row can wait, so a test could only check that the read ended
       within its time limit.
     - bound missing
     - The R channel section gives the trigger (15 cycles of waiting), the
       action (no new read issued, parked reads may retry) and the bound
       (16 + 128 x 4 cycles in edge, 16 + 128 x 2 in srv).
     - ``test_fill_under_hit_streams`` with the bound checked on every fill
       row (passes in edge, the bound check not yet written), and
       ``dv/unit/ingress/test_rob.py::test_fill_row_under_data_beats``
       (passes in srv and edge)
   * - F3
     - Entry E installs line X at T4 in cycle c and still serves its
       targets. A hit on X finds an uncorrectable word, ``ECC_INVAL``
       removes X and the read is retried while E is closed. The MSHR CAM
       section answers ``NACK_LINE``, but the protocol models document, and
       the RTL, let a closed entry that installed its line match nothing,
       so the read allocated a second MSHR for X beside E.
     - invariant broken
     - Every closed entry matches lookups of its line until it retires,
       and a lookup that misses the tags gets ``NACK_LINE``. The protocol
       models document was corrected, and the late-target case gives the
       outcome.
     - ``test_ecc_refetch_during_target_service`` (not yet written), and
       the one-entry-per-line assertion of ``bll_mshr_sva``, which now
       includes closed entries. The one-line property of ``make formal``
       still leaves out closed entries that installed their line (see the
       known issues).
   * - F4
     - A FIXED read of 4 beats of 4 bytes at 0x14 in edge. The target
       service section read one row whatever the length, while the
       interface document makes every FIXED burst of more than one beat an
       error burst that never reaches the cache.
     - documents disagree
     - A FIXED burst has one beat and reads the row of its start address.
     - ``test_fixed_full_width`` (two-beat FIXED reads get SLVERR, not yet
       written), and ``dv/unit/ingress/test_rob.py::test_read_rows_decode``
       over every legal burst (passes, 5,090 bursts in srv and 4,928 in
       edge)

Fills giving way at the data banks
----------------------------------

A started fill that waits for the line-buffer port lets up to four reads of
its bank start ahead of it (architecture document, Data banks, rules 5 and
6). The proposal also let the head of the fill holder reserve its set at T0
only after four cycles of waiting. The review worked both from the
documents alone, cycle by cycle, against the port round-robin, victim
read-outs, corrected rows, scrubs, full queues, ECC invalidations, stash
clears and maintenance. The bank part was built with the fixes below. The T0
part was not built, so B1 and B2 stand as findings on a proposal.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - A1
     - In edge the port carries four rows a line and is busy in nearly every
       cycle. Bank 1's line ends at t-1 and its next fill first asks at
       t+1, while bank 0's waiting fill gives way to a hit at t. Nobody asks
       at t and the port is idle for a cycle, which costs fill bandwidth
       when it happens often.
     - bandwidth
     - None in the RTL. The Data banks section states the cost and that it
       did not show in measurement. Giving way only while the port serves
       another bank's line would remove it, and is left as an option.
     - ``test_miss_bandwidth`` (edge 0.250, needs 0.24),
       ``test_isolation_stream`` and ``test_isolation_other_sets`` (edge
       aggressor 0.249 and 0.250, needs 0.22)
   * - A2
     - With all four banks' fills asking, a hit reaches bank 0 on each of
       its fill's port turns, so the fill gives its turn away four times.
       The fill then waits about 74 cycles in edge and 42 in srv, against
       about 26 and 18, and the updates behind it wait as long.
     - bound
     - The Data banks section states the longer bound. The fix of A1 would
       also restore the old one.
     - ``test_fill_bound_port_turns``: hits swept over the port turns of a
       bank-0 fill with banks 1 to 3 streaming fills, fill and a partial
       write behind it within the bound (passes in srv and edge)
   * - A3
     - The give-way decided from the read queue's start condition would put
       the queue choice back in front of the line-buffer port, which the
       wait state keeps off it.
     - timing
     - The give-way is decided from a register set in the cycle before, so
       the port request sees only flops.
     - Read in the RTL. In ``make synth VARIANT=srv SYNTH_TOPS=bll_slice``
       the bank queues have +387 ps.
   * - A4
     - If a fill could give way after its grant, the line-buffer row that
       arrives a cycle later, with no back-pressure, would be lost. If a
       started fill left the update queue, going back to its head could
       overflow the queue.
     - data corruption
     - Rule 5 says that a fill gives way only before its grant, holds the
       bank from the grant to its last row write and keeps its entry.
     - ``test_fill_grant_cycle_hits``: hits swept over the grant cycle and
       the row gaps of a fill, with whole-line writes queued behind it
       (passes in srv and edge), and the unit tests
       ``test_fill_gives_way`` and ``test_fill_holds_after_four``
   * - A5
     - A hit with a correctable word starts at t in place of the fill. If
       the fill asked at t+1, its row writes could meet the read's
       corrected row write at t+3.
     - data corruption
     - None needed. A fill asks for the port only while the bank is quiet,
       with no corrected row pending and no read that may correct one in
       the register or check stage, which the Data banks section now says.
     - ``test_giveway_corrected_row``: the word is clean in the array after
       one ``DATA_CORR`` and the filled line matches the model, with a
       read and with a scrub (passes in srv and edge)
   * - A6
     - A scrub at the head of the read queue takes one of the fill's four
       give-ways without gaining any hit latency.
     - clarity
     - Rule 5 names scrubs as reads that a fill gives way to. Scrubs come
       at most one per scrub interval.
     - ``test_fill_beside_scrubber``: the scrubber at interval 1 beside
       fills of bank 0, fills within the bound (passes in srv and edge)
   * - B1
     - Four reads of set S granted in a fill's grace hit stash-marked
       lines and push four stash clears of S. The clears are internal
       operations that go before fills, about 7 cycles each, so the fill
       waits about 42 cycles at T0 rather than the 14 claimed.
     - bound
     - Not built. A grace at T0 must either count these operations in its
       bound or end when a read in it starts one.
     - ``test_fill_grace_stash_clears``: four stash hits of one set just
       before a fill of it, the fill pass at T4 within 52 cycles of the
       last memory beat and ``STASH_HIT`` counted (passes in srv and edge
       without the grace)
   * - B2
     - "Waited four cycles" does not say when the count starts or whether
       a read in the fourth cycle is still granted.
     - clarity
     - Not built. The count would be a register started when the fill
       reaches the head of the fill holder.
     - None, since the grace was not built

MSHR hand-over to waiting misses
--------------------------------

To reach 0.32 line read misses and writebacks a cycle per srv slice, read
misses that find no MSHR wait in an eight-entry queue in ``bll_mshr``, and an
MSHR that frees passes straight to the oldest waiting miss of its PARTID
(interface specification, MSHR reservations). The memory write IDs moved to
the egress and the write records grew to 96 in srv (architecture document,
Write records and the writeback buffer). An earlier form of the queue was
reviewed and not taken, because the write records, each held from the fill's
credit to the write's B, bounded writebacks at 0.294 lines a cycle whatever
the MSHRs did (M1 to M5 below). The change as built was reviewed before its
RTL from the documents alone, and its findings are H1 to H12 and E1 to E6.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H1
     - At the target set-up an MSHR freed at its last R beat in cycle h
       reaches the slice in h + 1 through the egress R register, and a
       hand-over in that cycle puts the next AR on the same ID in h + 3. An
       ID then carries one line every 201 cycles, 0.318 lines a cycle.
     - target missed
     - Stage the hand-over at the second-to-last R beat at the memory port
       and load the egress AR register from the stage at the last R
       handshake, so the next AR is valid in h + 1 (199 cycles a line).
     - ``test_line_miss_bandwidth``, ``test_handover_timing``, unit
       ``test_staged_reads``
   * - H2
     - A take decided from registers and a hand-over in the same cycle pick
       the same waiting miss, giving two MSHRs for one line.
     - rule broken at the ports
     - The hand-over skips the entry the take picks, and falls back to a
       normal free when it was the only one.
     - ``make formal`` (``mshr_table``, one MSHR, fill-queue entry or
       waiting miss per line), checker of ``bll_mshr``
   * - H3
     - A read of P2 refused for want of an MSHR later ends as a hit. A
       refused-read state that nothing clears stops P1's hand-overs and
       takes for ever, and P1's waiting reads hang.
     - hang
     - The tagpipe reports each refusal of a read for want of an MSHR. The
       hold it sets clears at the PARTID's next ALLOC_READ or ALLOC_WAIT, or
       after two 64-cycle epochs.
     - ``test_refused_reads_hit``, unit ``test_refused_read_first``
   * - H4
     - P1's new misses take freed MSHRs at T4 ahead of P1's own waiting
       misses and of another PARTID's retry.
     - unfair
     - A PARTID with a waiting miss takes no MSHR at T4 for a newer miss,
       and a hold of another PARTID stops hand-overs above a reservation.
     - ``test_waiting_fairness_refused``, ``test_waiting_fairness_queued``,
       unit ``test_take_older_waiter``
   * - H5
     - A throttled PARTID at its cap fills all eight entries, and other
       PARTIDs gain nothing from the queue.
     - unfair
     - A PARTID that already waits takes a further entry only while three
       are free.
     - ``test_waiting_fairness_queued``
   * - H6
     - A read miss whose line has a write record may not wait, and while its
       PARTID's frees are all handed over it is refused for ever.
     - hang
     - A refusal for a write record holds its own PARTID's hand-overs and
       takes for up to two epochs, so the next free counts and the read
       takes the MSHR with its record link.
     - ``test_record_miss_at_cap``
   * - H7
     - A waiting miss holds its line against other PARTIDs, whose requests
       of that line are refused with NACK_LINE until it has its MSHR.
     - cost
     - First accepted. Mended since: the line stays open to other requests
       and the waiting miss joins their outcome (Open lines of waiting
       misses, below).
     - ``test_waiting_line`` and the tests of W1 to W10
   * - H8
     - A take holds ``mshr_alloc_ok`` and ``mshr_fq_ok`` low for every
       PARTID for a cycle, so a reserved PARTID's miss may wait or be
       refused with its MSHR free.
     - cost
     - Accepted and listed (known issues).
     - ``test_reserved_beside_waiters``
   * - H9
     - The walk-end snapshot has no rule for the cycle of a hand-over or for
       ALLOC_WAIT, so ``MAINT_DONE`` can come before a tracked fill.
     - rule broken at the ports
     - At a hand-over the MSHR's bit is replaced by the waiting miss's bit
       and the fill-queue entry takes the old bit. Waiting misses are part
       of the ``MAINT_DONE`` conditions.
     - ``test_flush_beside_waiting_miss``, unit ``test_snapshot_waiter``
   * - H10
     - A hand-over and a T4 allocation in the same cycle both need a line
       buffer.
     - rule broken inside
     - The hand-over takes the highest free buffer and the T4 allocation
       the lowest.
     - checker of ``bll_mshr`` (buffers apart)
   * - H11
     - The ingress credit counts every free queue entry for every PARTID,
       so several PARTIDs retry into the last entries and all but one are
       refused again.
     - cost
     - The credit counts only the entries the PARTID may take (H5).
     - none beyond R5
   * - H12
     - ``CAP(p)`` >= 1 in the admission rule always holds, and the rules
       did not say which cap applies during the rebuild after a COMMIT.
     - text
     - Dropped, and the rules use the cap and reservations that
       ``mshr_alloc_ok`` uses.
     - ``test_lowered_cap_waiters``, unit ``test_lowered_cap``
   * - E1
     - With the write's rows read only after it goes on AW, an ID is held 3
       cycles longer than its memory time, which leaves no margin at 0.32.
     - target at risk
     - The egress reads a write's rows while it waits for an ID, and an ID
       freed by a B can go on AW in the next cycle.
     - ``test_line_writeback_bandwidth``, unit ``test_id_pool_order``
   * - E2
     - A B whose ID is reused at once is reported for the new write's
       record if the table is read a cycle late.
     - data lost
     - The record is read in the B handshake cycle, and the table is written
       only when a write is placed on AW.
     - unit ``test_b_to_record``, ``test_id_pool_random``, checker of
       ``bll_egress`` (each record answered once, by its own ID)
   * - E3
     - 96 records lengthen the record compares that already missed the
       clock in edge.
     - timing
     - 96 records in srv and 64 in edge, which needs about 55 at 0.25 lines
       a cycle.
     - ``make synth VARIANT=edge SYNTH_TOPS=bll_slice``
   * - E4
     - Writes that wait for IDs fill the writeback buffer, and a full
       buffer sends writes without tokens although tokens are not the
       limit.
     - unfair
     - A full buffer makes writes urgent only while a write ID is free.
     - none at top level (listed)
   * - E5
     - Of two records of one line, the older is not urgent when a miss
       links to the younger, so a throttled PARTID's write can hold another
       PARTID's miss.
     - unfair
     - Not fixed in this change (known issues).
     - none
   * - E6
     - The specification still gave the record as the write ID.
     - text
     - Memory port, Write records and the writeback buffer, Walk-end
       snapshot, Memories and Budgets updated.
     - none

The earlier form of the queue, reviewed before its RTL and not taken:

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - M1
     - P1 holds all 64 MSHRs and a miss of P2 waits at the head of the
       queue. The hand-over is armed for the head, and a take may not pop
       an armed head, but P2 has no MSHR whose last beat could hand one
       over. Once P1 stops, P2's miss waits with 64 MSHRs free, and a
       FLUSH_PARTID of P2 never reaches ``MAINT_DONE``.
     - hang
     - Arm only while the head's PARTID has an MSHR at memory, let a take
       pop the head in any cycle without a hand-over, and hand over to the
       oldest entry of the MSHR's own PARTID.
     - ``test_mshr_queue_foreign_head``, not written
   * - M2
     - A fill with merged bytes fails while its ID is handed over, so the
       bytes become a write-through record waiting for a ``WB_BW`` token.
       The master's re-read finds the record and no MSHR and may not wait,
       so it is refused ``NACK_MSHR`` every ten cycles while every P1 MSHR
       is handed over and none frees. The record never becomes urgent and
       waits up to 65,536 cycles.
     - rule broken at the ports
     - A ``NACK_MSHR`` of a record miss stops its PARTID's hand-overs and
       takes until its next direct allocation.
     - ``test_mshr_queue_record_miss``, not written
   * - M3
     - P1 streams and keeps the queue full, and a COMMIT gives P7 a
       reservation of 4. Every P1 last beat is handed over, so no MSHR ever
       frees and P7, below its reservation and not allowed to wait, is
       refused for as long as P1 streams, against the bound of one MSHR
       lifetime.
     - hang
     - Arm a hand-over only when the allocation after the free passes the
       whole reservation and cap rule.
     - ``test_mshr_handover_reserve_commit``, not written
   * - M4
     - With 80 line buffers the target handles come to 4,480 bits, over the
       4,096 bits above which an array goes behind a RAM wrapper, and the
       target load becomes a 640-way select.
     - minor
     - Keep the handles of the eight new buffers in an array of their own.
     - ``make synth VARIANT=srv``, not run
   * - M5
     - All MSHRs are free and P2's misses wait, but a take needs a cycle in
       which T4 holds no ingress read, and P3's hits fill every cycle. P2
       waits with free MSHRs for as long as the hits go on.
     - hang
     - Block a take only with a read miss at T4.
     - ``test_mshr_queue_take_hit_stream``, not written

The review also checked the budget. A handed-over round trip is 199 cycles
(64 / 199 = 0.3216), which leaves one cycle in 199. A round trip that falls
back to a take lasts at least 203 cycles, so no more than a quarter may fall
back, and the proposal did not budget the fallbacks caused by a fill queue
above half full or by a take that blocks the next hand-over.

Open lines of waiting misses
----------------------------

A waiting miss first closed its line, so another tenant's read or write of
that line waited for the waiting PARTID's MSHR cap and fill tokens (H7). The
line now stays open: a request of it is decided as if no miss were waiting,
and the waiting miss joins the outcome (interface specification, MSHR
reservations; architecture document, Lines of waiting misses). The change
was reviewed before its RTL from the documents alone, and its findings are
W1 to W10.

.. list-table::
   :header-rows: 1
   :widths: 5 35 12 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - W1
     - A waiting miss marked by a write-through waits for the write's B
       before it may take an MSHR. A tenant that writes part of the line
       every 200 cycles moves the mark to each new write, and the miss (and
       a flush that tracks it) never finishes.
     - hang
     - A marked miss takes or is handed an MSHR as any waiting miss, but is
       never staged. Its MSHR keeps the record and sends the memory read
       after that record's B. Later writes of the line merge into the MSHR
       and make no record.
     - ``test_waiting_line_partial_write`` (a second write-through),
       ``test_waiting_line``, unit ``test_write_through_holds``, checker of
       ``bll_mshr`` (a mark or an MSHR's record outlasts no record)
   * - W2
     - A stage bit registered in the cycle of a join or a mark could stage
       the entry one cycle later, giving a second MSHR for the line or a
       read beside an outstanding write.
     - rule broken at the ports
     - Every registered candidate bit is checked again against the entry's
       valid bit, lock and mark of its own cycle.
     - ``make formal`` (``mshr_table``: one waiting miss, MSHR or
       fill-queue entry per line in every cycle, no MSHR or stage for a
       locked or marked entry)
   * - W3
     - A miss that joined another PARTID's MSHR before the walk ended is not
       in the snapshot, and a join in the snapshot cycle was undefined.
     - rule broken at the ports
     - A miss that joined before the walk end counts as part of the entry it
       joined, in that entry's scope. A miss in the snapshot, one joining in
       the snapshot cycle included, keeps its bit on the new MSHR or line
       buffer until it is served.
     - ``test_flush_beside_waiting_miss``, ``test_waiting_lines_random``
       (flushes in mid-traffic), unit ``test_snapshot_keeps_joined``
   * - W4
     - The record that marks a waiting miss is not linked to a miss, so it
       waits for the writer's write tokens, and the waiting miss with it.
     - unfair
     - A write-through that marks a waiting miss goes to memory without a
       token, like a write that a later miss waits for.
     - unit ``test_write_through_holds`` (the record is urgent)
   * - W5
     - A waiting miss that joins a regulated tenant's read waits for that
       tenant's fill tokens.
     - unfair
     - Not changed, listed (known issues). A read that joins another
       tenant's fetch waits for that fetch in the same way.
     - none
   * - W6
     - A reader that has its own waiting misses may not allocate, is refused
       for as long as the line's miss waits, and so waits on the other
       tenant after all.
     - unfair
     - Such a refusal counts as one for a write record. It holds the
       reader's own hand-overs, so its next free counts and the retried read
       allocates and takes the waiting miss along.
     - ``test_waiting_line_reader_waits``, which failed on a copy with this
       hold removed (958 cycles against a bound of 120)
   * - W7
     - Refused retries lock the oldest waiting miss for three cycles each,
       and a free in a locked cycle went to a younger miss of the PARTID, as
       often as the timing allowed.
     - unfair
     - A locked entry still counts as its PARTID's oldest. A free in a
       locked cycle is neither handed over nor staged to a younger miss and
       counts, and the oldest takes it after the lock.
     - unit ``test_lock_t2_to_t4``, which also found that a free at T4 went
       to a younger miss when the T4 request took the locked one along
       (mended), ``make formal`` (``mshr_table``)
   * - W8
     - A marked miss, excluded from hand-overs, stays older than another
       PARTID's waiting misses and blocks their hand-overs for as long as
       the mark lasts.
     - target missed during the mark
     - Ended by W1, since a marked miss takes MSHRs like any other.
     - ``test_waiting_lines_random``
   * - W9
     - The specification passed a free to "the next waiting miss", which
       could be the third oldest, while the design keeps bits for the two
       oldest only.
     - text
     - Ended by W7, since a free is never passed over a locked miss.
     - none
   * - W10
     - The outcome table left out the refused read, the rule that such a
       refusal follows was misnamed, the regulation text still said "a
       later miss", and the ingress copy of ``mshr_wait_ok`` was not named.
     - text
     - Corrected.
     - none
