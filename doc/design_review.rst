Banihal-LLC design review
=========================

The architecture was reviewed before any design work. The reviewers worked
concrete cases through it step by step (operations meeting on the same state,
full queues, errors and resets in mid-operation) and recomputed its budgets,
and they reported only faults they could show with a failing case. The
architecture was then fixed. A second reading of the architecture found six
more cases, listed as C1 to C6.

Each row names the test or run that covers it. Top-level tests are in
``dv/top/test_review.py`` and unit tests in ``dv/unit/tagpipe/`` and
``dv/unit/mshr/``. A test marked "not yet written" does not exist in this
release, and the known issues document lists it.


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
     - ``test_flush_throttled_eviction``, not yet written. Maintenance is
       not built.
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
