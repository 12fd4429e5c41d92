Banihal-LLC top-level test plan
========================
The top-level testbench drives ``bll_top`` through its ports, as the
interconnect, the memory controllers and software would. It is written from the
interface specification and never looks inside the RTL, except for two
backdoors that the architecture document provides for the purpose: bit flips in
the RAM models for error injection, and a read of the tag arrays at quiet
points for the ownership check. Every expected value comes from the Python
reference model in ``dv/model``.

Testbench
---------

The bench is a pyuvm test (``BllTest``) with one environment (``BllEnv``) and
one scoreboard component. It is built for each test from ``dv/env/bench.py``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - Upstream ports
     - One cocotbext-axi ``AxiMaster`` on each slice port that the test uses.
       PARTID and stash hint go in AxUSER. Ports a test leaves idle are held
       with VALID low and READY high.
   * - Interconnect limits
     - Optional (``run(..., interconnect=True)``). Per port and PARTID, counts
       the reads and writes handed to the master and not yet answered, and
       holds a request in arrival order while its PARTID is at its active
       ``OUTSTANDING`` limit, as the specification requires of the
       interconnect. Tests of the slice's own hold at the limits leave it off.
   * - Memory ports
     - One slave per used slice, built from the cocotbext-axi channel drivers
       and a shared byte image. Each read waits its own latency, so many can be
       outstanding (``AxiRam`` serves one burst at a time). Latency, random
       stalls on all five channels, RRESP and BRESP errors per line, and poison
       per 64-bit word (stored from WUSER, returned on RUSER) are set by the
       test. A latency of 197 gives the first R beat 197 cycles after the AR
       handshake.
   * - Registers
     - cocotbext-apb ``ApbMaster``. Every address is taken from
       ``sw/bll_regs.h``, parsed at run time, so a name missing from the header
       fails the test that needs it.
   * - Monitor
     - One sampler that wakes every clock, reads the valid and ready vectors of
       all slices and decodes only the channels that fired. It rebuilds each
       upstream read and write with its handshake cycles and checks the memory
       port rules.
   * - Backdoor
     - Tag and data RAM rows at the paths in the architecture document
       (error injection table). A tag codeword is {check[6:0], entry[30:0]},
       the entry {valid, dirty, stashed, owner, tag} from bit 30 down.
   * - Watchdog
     - Every test has a cycle budget. Exceeding it fails the test.

Flattened ports are split per slice by ``dv/env/signals.py``, which keeps a
Python copy of every slice's inputs and always writes the whole vector. The
testbench interconnect hashes a line to slice ``tag mod NUM_SLICES``, with the
tag being the address bits above the set index, so that every set and bank of a
slice is reachable. The variant comes from ``BLL_VARIANT`` and is checked
against ``CONFIG`` at the start of every test.

Reference model
---------------

The model (``dv/model``) keeps the state the specification makes observable.
Later features extend the same classes: ``ConfigModel`` takes the quota and
regulator fields, ``ExactSlice`` the victim rules, and ``LlcModel`` the
expected responses.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Part
     - Content
   * - ``OrderingScoreboard``
     - Every upstream write with its start, B cycle and bytes, and the memory
       image before any of them. Checks every byte of every OKAY read. An
       invalidate may discard dirty lines, so from its GO to ``MAINT_DONE`` the
       reads of those lines are waived, and afterwards memory is their
       reference.
   * - ``OwnershipModel``
     - For each line and slice, the PARTIDs that sent a request able to
       install it (a read, or a write covering the whole line) and whether a
       write reached it.
   * - ``ExactSlice``
     - Tags, owners, dirty bits, stash marks, RRPVs, local counts and all event
       counters of one slice, following the victim rules, quota flags and stash
       quota of the specification. It also takes a whole maintenance walk and a
       forced reclaim of one slice. Exact while the slice sees one request at a
       time and no request meets a walk.
   * - ``MaintCommand``
     - A command as latched at its GO: which valid lines its scope covers, what
       its operation does to them, and the specification's bound on the time to
       ``MAINT_DONE``
   * - ``ConfigModel``
     - Shadow and active ``PART_CFG`` with field masks, PSTRB merging and the
       COMMIT checks in PARTID order. Between an accepted GO and the apply
       either copy may be in force, and checks allow both.
   * - ``OccupancyTracker``
     - Whole-cache occupancy of every PARTID, counted from the tag rows the
       bench samples, with each valid line's owner taken from
       ``OwnershipModel``. Checks ceilings and guarantees at every sample and
       keeps the worst overshoot per PARTID.
   * - ``LlcModel``
     - AxUSER decoding, error bursts, expected RRESP and BRESP per line, and the
       reset rules.
   * - ``MonitorModel``
     - The eight monitors of every slice: sampled sets, 10-bit partial tags,
       16-deep recency stacks, counters and snapshots. ``LlcModel`` feeds it
       every demand burst in the order the monitor sees the requests, and the
       test calls its ``bind`` and ``boundary`` at the apply and the epoch
       boundaries.
   * - Controller model
     - ``dv/model/pctl_model.py`` computes a decision bit for bit from the
       snapshots, ``INST_COUNT``, weights and registers, with the result
       registers and the words of every update. ``dv/model/pctl_search.py``
       is the reference search of the quality target.

Checks and their limits
-----------------------

Read data
  For each byte a read may return the value of a write that no settled write
  is known to follow, or the value before all of them. A write is settled for
  a read when its B came before the read's AR, or when an earlier read that
  ended before this AR returned data only that write could supply. One write
  follows another when it started after the other's B, or when it has the same
  AWID and a later AW. A read that shows one write's data in one byte must not
  show older data in another byte of that write (bursts are atomic). The check
  is per byte. When two overlapping writes carry the same value in a byte it
  cannot tell them apart, and it does not enforce one serialization order
  across bytes that no single read covers together.

Responses
  Error bursts (a burst leaving its line, FIXED over one beat, illegal WRAP,
  size above ``DATA_W``) must get SLVERR on every beat, touch neither cache
  nor memory and are not counted. All other responses are OKAY unless a test
  declares a line's expected error. Every beat of a burst carries the same
  RRESP, R beats of different bursts never interleave, RLAST sits on beat
  ``len`` + 1, and R and B follow AR and AW order per ID.

Memory port
  Every transfer is one full-line INCR burst with fixed attributes and
  AxUSER[7:5] zero, the line belongs to the slice, at most one read per ARID
  and per line and one write per AWID and per line is outstanding, and no read
  and write of one line are outstanding together. No W beat comes before its
  AWVALID. Every byte written to memory, outside words marked poison, must be
  a value some upstream write gave that byte or the value memory started with.
  The PARTID in AxUSER must be one that requested the line. Which of those
  PARTIDs it is cannot be predicted when several requested it.

Ownership and occupancy
  At quiet points (all upstream and memory transactions done, then
  ``SLICE_STATUS.IDLE`` of every used slice) the tag arrays of all slices are
  decoded. Each valid line must belong to its slice, be unique in its set, have
  been requested by its owner with an installing request, and be dirty only if
  a write reached it. No PARTID may own more lines than it could have
  installed. ``OCCUPANCY`` of every PARTID in every used slice must equal the
  valid lines it owns in the tag array, plus one for a line lost to a
  ``TAG_FATAL`` error. Slices that carried no traffic must hold no valid line.
  While ``ExactSlice`` is exact, the tag array must match it entry for entry
  and every counter but ``NACK`` must match too. ``NACK`` is left out because a
  lookup that meets a fill still retiring is refused, and that depends on
  pipeline timing. The exact-occupancy bound is skipped once a ceiling is below
  the whole cache, since a PARTID at its ceiling replaces its own lines before
  its sets are full. Under concurrent traffic the model cannot
  know the decision order, so only the bounds above apply. The owner a count
  is compared against is the model's: the only PARTID that installed the line,
  or the owner field when several did and it is one of them. Every test gets
  this check in its teardown, and tests call it at their own quiet points.
  The quota tests also read ``VIEW`` there, after waiting the quiet time the
  specification gives for views to become exact, and expect the sum of
  ``OCCUPANCY`` over the slices.

Whole-cache quotas
  While a test runs ``watch_occupancy``, the bench reads, every cycle (every
  second cycle in the random tests and in ``test_quota_cut_whole_cache``), the
  tag rows of each set that has had an upstream request or a memory transfer
  within the last 128 cycles. Only these
  rows can change, because an install ends within the 64 cycles that
  ``SLICE_STATUS.IDLE`` allows. After each sample the tracker checks that no
  PARTID holds more than its ceiling plus 8 lines per slice (the Quotas
  target, 32 lines in edge and 64 in srv), and the guarantees as below.
  While a COMMIT is pending the higher ceiling and the lower guarantee of the
  two copies apply. When an apply lowers a ceiling, the PARTID may keep what
  it holds, and until it is back at or under the new ceiling it may not grow
  above the larger of its level at the apply plus ``MARGIN`` and the new
  ceiling plus the target. An eviction is seen as a way
  whose line changed owner between two samples, so a line taken and refilled
  by its old owner within one sample is missed. The replacement
  array is not read, so RRPVs are checked only through the victims they
  choose.

Guarantees
  The interface document (Quota view, Bounds) states the rule on the true
  count, not on the view: a fill takes a line of another PARTID ``q`` only
  while ``q``'s whole-cache occupancy is above ``G(q)``, with the fills of
  the other slices in the same cycle counted as made first. The view can be
  up to ``MARGIN`` above the truth, but the over guarantee flag already
  takes ``MARGIN`` and the two decisions it has not seen off the view, so
  the ring's lag leaves no slack for the check. After every sample in which
  another PARTID took a line of ``q``, ``q`` must therefore still own at
  least ``G(q)`` lines over all slices, counted from the tag arrays with the
  model's owner of each line, and with every other change of the same
  sample counted first. For example, with ``G(q)`` = 56, a sample in which
  two slices each take one line of ``q`` from 57 lines fails, and one in
  which a single slice does passes.

  The check gives way only where the specification leaves room. A count
  changes when a fill or invalidation is decided, a few cycles before the
  tag array is written (interface document, ``OCCUPANCY``), so a change of
  ``q`` decided in those cycles may be seen on either side of the taking.
  Between an accepted GO and the apply the lower guarantee of the two copies
  applies, because the bench learns of the apply by polling and a taking
  decided before it can be written after it. The three cycles after an
  apply, in which no line of another PARTID may be taken at all, are not
  tested apart. An invalidation after an uncorrectable tag error can widen
  the bound by one line, and no test that sets a guarantee injects one, so
  no allowance is made for it.

  Every test that writes a non-zero guarantee gets the check from
  ``Bench.configure``, in a cheaper form when it does not run
  ``watch_occupancy``: a row is read every cycle only from the last R beat
  of a memory read or a whole-line write of its set until 128 cycles later,
  since only installs take lines, and ceilings are not checked. Walks and
  reclaims remove lines without an install, so when a line of a PARTID with
  a guarantee is taken, every sampled row that holds lines of that PARTID is
  read again before its total is judged. ``test_partition_control`` in srv
  feeds the tracker the controller's words from the controller model: the
  words of the next position, or of position 0 before the schedule starts,
  may govern from the cycle before each boundary, and the words read back
  alone from 150 cycles after it.

Guarantees at the victim
  The tag pipeline's bound checker asserts, at every fill that evicts a line
  of another PARTID, that the victim's owner was over its guarantee in the
  quota flags that T4 used. It is bound in every build that holds the tag
  pipeline, the top-level ones included. It reads the design's own flags,
  so it cannot catch a wrong flag, which the tracker above does.

Maintenance
  ``MAINT_DONE`` is taken from ``irq`` with only ``IRQ_ENABLE.MAINT_DONE`` set,
  and the tag arrays are read in that cycle. After an invalidating command no
  line in its scope may be valid. After a clean every byte of each line that
  was dirty and in scope at the GO must be in the memory model, checked
  against the values a read at the GO could return (or newer). The
  scoreboard keeps every write from the GO until this check, so those values
  are still known under heavy traffic. The first line write of each such line
  after the GO must carry its owner's PARTID, and without other traffic
  exactly those lines are written. An invalidate writes none of them. Nothing in scope may be valid at ``MAINT_DONE`` that was
  not valid at the GO, because allocations in scope bypass while any command
  runs. ``MAINT_DONE`` must come within the specification's bound of 16 x
  ``SETS`` cycles plus 16 per line written back or invalidated in the slice
  that acts on most lines, measured from the GO, when nothing else runs. Beside traffic the tests allow
  four times that or more, or that plus the cycles in which traffic shares the
  tag pipeline, and print the time taken.

Stash and scrubber
  Stash marks are read from the tag entries. Whenever the exact model is on,
  the marks must match it entry for entry and ``STASH_HIT``,
  ``STASH_UNREAD``, ``STASH_FALLBACK`` and ``STASH_OCC`` its counts. In tests
  that use the stash, ``STASH_OCC`` of every PARTID must equal its marked
  lines in the tag array at every quiet point. Scrubber errors are planted in
  the RAM models and must be logged within one pass, at most ``SETS`` x
  max(``SCRUB_INTERVAL``, 128) cycles.

Registers
  Reset values, field masks, PSTRB, access types, reserved and unmapped
  addresses, the COMMIT checks and their ``ERR_PARTID``, the apply at the first
  epoch boundary after the check, ``INST_COUNT``, the error log and the
  interrupt. The epoch boundary is checked to within 8 cycles, because an APB
  poll takes several cycles.

Reset
  While ``rst_n`` is low (from the second clock of the reset on) every READY
  and VALID output, ``s_apb_pready``, ``s_apb_pslverr`` and ``irq`` must be
  low. Upstream READY may rise no earlier than ``2^SET_W`` cycles and no later
  than ``2^SET_W`` + 10 cycles after the release. After a reset the memory
  image becomes the reference, since the cache loses its contents.

  The bound checkers stay on through a reset of one clock edge. A check that
  looks back (``$past``, ``$stable``) or keeps its own history takes nothing
  from a cycle with ``rst_n`` low, because outputs there still come from the
  state before the reset.

Cover points
------------

The cover points are sampled with cocotb-coverage. With ``BLL_COVERAGE_DIR``
set, each test writes its coverage database there as YAML. The test runner
sets it to the test's own run folder, and ``make coverage`` adds up the hits
of every bin over all runs of both variants (see `Code coverage`_).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Bins
   * - ``top.read.burst`` x ``top.read.narrow``
     - FIXED, INCR, WRAP, each full size and narrow (FIXED narrow ignored)
   * - ``top.read.resp``, ``top.write.resp``
     - OKAY, SLVERR
   * - ``top.write.kind``
     - whole line, whole words, partial word, wrap
   * - ``top.read_write_overlap``
     - read during a write of the same line, read after its B
   * - ``top.memory.write_strobes``
     - full line, byte strobes
   * - ``top.memory.write_poison``
     - clean, poisoned words
   * - ``top.memory.read_error``
     - RRESP error, poison
   * - ``top.ecc.injected``
     - tag correctable and uncorrectable, data correctable, uncorrectable on a
       clean line, on a dirty line, and on a dirty victim
   * - ``top.config.commit``
     - applied, rejected, applied under traffic
   * - ``top.reset``
     - idle, mid-traffic, first access after the walk
   * - ``top.partid``
     - every PARTID value in AxUSER[4:0]

Code coverage
-------------

``make coverage`` runs the CI share of both variants' suites (the README,
Running the checks) with ``--coverage-line`` builds in a folder of their own (``build/cov``), and
every test run writes its own ``coverage.dat`` next to its log. The plain
``make test`` builds carry no counters. A variant whose recorded suite is
missing, or older than a file in ``rtl/`` or ``dv/``, is run again, and the
merge then reports both.

The data of every unit and top-level test run of both variants is merged by
``verilator_coverage --write-info`` into one lcov file, which carries a line
record for every statement line and a branch record for every arm of an
``if``, ``case`` or ``?:``. Only ``rtl/`` counts. The bound ``*_sva.sv``
checkers and the testbench wrappers under ``dv/`` are left out, and so is
code that no build elaborates, such as a ``generate`` arm for the other
variant, because Verilator emits no point for it. Lines and branches must
each reach 90%.

An exclusion is one line of ``dv/coverage_exclusions.txt`` with its reason.
It names the file and a piece of the source text, so it follows the line
when code above it moves, and an exclusion that no longer matches a point
fails the run. The same file can exclude a cover point bin. A cover point
bin with no hit is a gap and fails ``make coverage`` like a line or branch
below the goal.

``make coverage`` prints the figures per file and in total, the hits of
every cover point bin, the exclusions and how many points each removed, and
writes the full report with the list of test runs and of every point never
hit to ``build/coverage``. Missing or unreadable data of any test run fails
it.

Tests
-----

All tests run in both variants on fixed seeds (the runner's ``SEED``).

.. list-table:: ``test_directed``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_read_write_hit_miss``
     - Read miss and hit (no memory read on the hit), write hit, partial write
       hits inside and across words, whole-line write miss installed without a
       memory read
   * - ``test_eviction_writeback``
     - 18 lines in one set, some dirty, hits steering SRRIP. The written-back
       lines must be exactly the model's dirty victims, and victims read back
       from memory
   * - ``test_partial_write_miss``
     - Write-through with the exact byte strobes and the writer's PARTID, then
       a read of the bytes
   * - ``test_wrap_and_narrow``
     - Every legal WRAP window from each start, narrow INCR of every size,
       aligned and not
   * - ``test_merge_into_pending_miss``
     - A write merges into a slow miss. The miss's read target and a later read
       return the merged bytes, and the line is fetched once
   * - ``test_hit_under_miss``
     - A hit of another ID finishes before a slow miss
   * - ``test_same_id_order_miss_first``
     - Same ARID miss then hit, same AWID write-through then write hit, in
       order
   * - ``test_error_bursts``
     - Line-crossing INCR, FIXED of 16 beats, WRAP over 64 bytes, unaligned
       WRAP, read and write. No memory traffic
   * - ``test_exclusive_and_partid``
     - AxLOCK gets OKAY. PARTID 31 counts a PARTID error in edge only
   * - ``test_same_line_many_ids``
     - Reads and writes of one line from 12 IDs at once
   * - ``test_fixed_full_width``
     - Single-beat FIXED reads at full size from five offsets in every beat
       return the bytes from the start address to the end of the beat. A
       one-beat FIXED write in each beat and one that misses (a
       write-through) land their bytes. Two-beat FIXED reads and writes at
       full size get SLVERR, reach no memory and leave the line unchanged

.. list-table:: ``test_errors``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_tag_correctable``
     - One tag bit flipped. Entry written back corrected, ``TAG_CORR`` with the
       lookup's PARTID and way
   * - ``test_tag_uncorrectable``
     - Two tag bits. Line fetched again, ``TAG_FATAL``, ``OCCUPANCY`` one high
   * - ``test_data_correctable``
     - One data bit. Word written back corrected, ``DATA_CORR``. A read of
       another beat still finds it
   * - ``test_data_uncorrectable_clean``
     - Two bits on a clean line. OKAY with correct data after a refetch,
       ``DATA_CLEAN``
   * - ``test_data_uncorrectable_dirty``
     - Two bits on a dirty line. SLVERR, line kept, ``DATA_DIRTY``. A
       whole-word write repairs it
   * - ``test_memory_read_error``
     - RRESP SLVERR and RUSER poison on fills. SLVERR, not installed,
       ``MEM_READ`` and ``MEM_POISON``. A whole-line write clears the poison
   * - ``test_memory_write_error``
     - BRESP SLVERR on a write-through. Upstream keeps OKAY, ``MEM_WRITE``
   * - ``test_failed_fill_write_through_partid``
     - A read miss of PARTID 4 with 60-cycle memory, and 20 cycles later a
       16-byte write of PARTID 5 in two 8-byte beats that merges into it.
       Memory answers one beat with SLVERR. The read gets SLVERR and the
       write OKAY, and one write-through reaches memory with exactly the
       written strobes and bytes and AWUSER 4. ``WRITEBACK`` is 1 for
       PARTID 4 and 0 for PARTID 5, ``UNREGULATED`` 0 for both
   * - ``test_error_log_and_interrupts``
     - 17 events overflow the 16-entry log. Order, fields, ``OVERFLOW``,
       ``LOG_OVF``, ``CLEAR_OVF``, W1C, ``irq`` against ``IRQ_ENABLE``

.. list-table:: ``test_registers``, ``test_reset``, ``test_random``, ``test_performance``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_identity_and_reset_values``
     - ``CONFIG``, every reset value, the maintenance fields, PSLVERR for
       unmapped, misaligned and read-only addresses and for ``MAINT_CMD.GO``
       with ``OP`` 0
   * - ``test_shadow_and_strobes``
     - Field masks, PSTRB, active copies unchanged without COMMIT
   * - ``test_commit_mid_traffic``
     - COMMIT with traffic running and 700-cycle epochs. ``PENDING`` until the
       boundary after the check, ``APPLIED`` after, shadow writes refused and a
       second GO ignored while pending, ``PART_ACTIVE``, ``EPOCH_COUNT``
   * - ``test_commit_rejected``
     - Every reason bit, ``ERR_PARTID``, ``COMMIT_REJ`` interrupt, nothing
       applied
   * - ``test_sideband_counts``
     - Instruction records summed per PARTID into ``INST_COUNT`` at the
       boundary
   * - ``test_reset_mid_traffic``
     - Reset with reads, writes and memory requests in flight. Registers back
       at reset values, then traffic against the memory image
   * - ``test_reset_one_cycle_mid_traffic``
     - Reads and writes on every slice, three times cut by ``rst_n`` low at
       exactly one clock edge. In the first cycle after it a read and a
       whole-line write are presented, which must be accepted within 8 + 2
       cycles after the walk and answer OKAY. Traffic then runs against a
       model rebuilt from the memory image, and every line is read back at
       the end. A bound checker that fires fails the run
   * - ``test_one_cycle_reset_checkers``
     - Four resets of exactly one clock edge, each at a different point of
       traffic on every slice, with the bound checkers on. Each round first
       applies a configuration, and in the second round the reset comes
       while a further COMMIT is pending. After each reset
       ``STATUS.INIT_DONE`` is clear, the shadow and active ``PART_CFG`` are
       back at their reset values, ``COMMIT`` reads 0 and the walk ends, then
       traffic runs against the memory image
   * - ``test_apb_during_init``
     - Global registers answer during the walk, slice-local reads wait for it,
       every access then within 64 cycles
   * - ``test_first_cycle_after_power_on``
     - The power-on reset, the only one that starts from the random initial
       state. A read and a whole-line write of PARTID 0 are presented from
       the first cycle after the release, with no register written. AR and
       AW must be accepted within 8 + 2 cycles after the walk, both answer
       OKAY, and the written line reads back. The same access after a later
       reset, idle or in traffic, is ``test_first_cycle_after_reset``
   * - ``test_random_one_slice``, ``test_random_several_slices``
     - Mixed legal and error bursts from 8 IDs (or 4 IDs on each of several
       slices) and 6 PARTIDs, random latency and stalls on all ten channels,
       a quiet-point check halfway, and a final read of every line touched.
       In each half a legal ``PART_CFG`` is drawn for every PARTID
       (guarantee, ceiling, reservation, cap, read and write rate) and
       committed in mid-traffic with 256-cycle epochs. The reservations add
       up to at most 63 or 64, drawn evenly. A COMMIT the model rejects must
       read as it predicts, set ``COMMIT_REJ`` and leave ``PART_ACTIVE`` as
       it was. Whole-cache quotas are watched throughout
   * - ``test_random_write_order``
     - Slice 0, PARTID 0, 24 rounds. Each round reads in four fresh lines,
       one per tag bank, gives each an uncorrectable word while it is clean,
       and reads in two more clean lines in each of those sets. AWID 6
       writes inside the bad word of the four lines back to back, so that
       each write is answered ``ACCEPT_LATE`` and then ``RETRY``. After a
       random gap it writes the same bytes of the second line again, then 6
       to 12 more writes anywhere in the four lines. AWIDs 9 and 12 write
       parts of words of the other clean lines, holding their sets' lock
       while the old words are checked, and now and then the four lines.
       Up to 32 full-line reads and 6 full-line writes on the bank of the
       second line delay its check. Three ARIDs read the lines, a planted
       one only after a write to it has its B. W is paused in runs of up to
       24 cycles, and R, B and memory stall at random. Every read is checked
       against the scoreboard and every B must be OKAY. Where two writes of
       one AWID to one line both go to memory as write-throughs, traced by
       their bytes, the later AW must reach memory second. Each round's log
       may hold only ``DATA_CLEAN`` entries, at most one per planted line, at
       least three quarters of the planted words must be found, and every
       line written is read back at the end
   * - ``test_random_every_partid``
     - Every PARTID of the variant installs one line by a whole-line write
       and one by a read miss, and ``OCCUPANCY`` is checked for each. Then
       the traffic of ``test_random_one_slice`` runs over all PARTIDs, each
       with a drawn ``PART_CFG``, and ``IRQ_STATUS.PARTID_ERR`` must stay
       clear. In edge a read and a write with each AxUSER PARTID from 16 to
       31 follow, which must be served as PARTID 0 and add 32 to
       ``PARTID_ERR_COUNT``. This test hits every bin of ``top.partid``.
       Only the srv run uses 16 to 31 as valid PARTIDs, so it must stay in
       the srv suite
   * - ``test_hit_latency``
     - Unloaded hit latency, AR handshake to first R valid, at most 14 cycles
   * - ``test_r_busy_all_hits``
     - 384 full-line hits over 16 IDs. R handshakes over the window, at least
       90% in srv (reported only in edge)
   * - ``test_line_miss_bandwidth``
     - The set-up of the miss bandwidth target. Slice 0 takes 1,024
       whole-line reads of PARTID 1 to distinct lines of 64 sets, with 120
       held open over 32 ARIDs, a new read presented as soon as one returns
       and RREADY high. Memory sends the first R beat 197 cycles after the AR
       handshake and the beats of a line back to back, and B 195 cycles after
       the last W beat. One unloaded fill with a dirty victim must show both
       latencies exactly at the port before the stream starts, and no later
       answer may come earlier. The figure is the number of AR handshakes at
       the memory port in the 1,800 cycles that follow a 700-cycle ramp from
       the first read, over 1,800. It is checked against 0.32 lines a cycle
       in srv and 0.24 in edge. The last read must be presented after the
       window ends, every line must be fetched once and every read must
       return the model's data
   * - ``test_line_writeback_bandwidth``
     - The set-up of the writeback bandwidth target. Whole-line writes first
       make every way of the 64 sets dirty, and the stream of
       ``test_line_miss_bandwidth`` then reads 16 new lines of each set, so
       that every fill evicts a dirty line. The figure counts AW handshakes
       at the memory port in the same window and is checked against the same
       figures. Each written line must go back to memory once, as a full-line
       write with the data written to it

.. list-table:: ``test_quotas``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_quota_even``, ``test_quota_skewed``, ``test_quota_one_slice``
     - PARTIDs 1 to 3 with ceilings of 16, 32 and 48 lines per slice and a
       demand of 96 lines per slice each, on 16 sets per slice. Four IDs per
       PARTID and slice read or write whole lines at random. Lines are dealt
       evenly over all slices, half to slice 0 and the rest shared, or all to
       slice 0. Prints the peak and worst overshoot per PARTID, then checks
       ``VIEW``
   * - ``test_guarantee_margin_two_slices``
     - Review case R2 at the whole-cache bound. PARTID 1 has a guarantee of
       8 lines per slice plus 32 and installs its guarantee plus ``MARGIN``
       plus 8 lines in fresh sets of slices 0 and 1, so that both slices see
       it over its guarantee at first. PARTID 2 then misses into the same
       sets from four IDs on both slices. PARTID 1 must lose lines, and must
       never drop below its guarantee, checked every cycle
   * - ``test_quota_cut_whole_cache``
     - The requirement corner case. PARTID 1 misses hard on every slice, and
       its ceiling is cut to half its occupancy. Its occupancy must stay
       within ``MARGIN`` of its level at the apply, its reads are still
       served, and it still installs lines (over its own)

.. list-table:: ``test_reservations``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_reserved_progress``
     - Slice 0, memory at 300 cycles. PARTID 1 (no reservation, 90 reads in
       flight) must reach exactly 60 memory reads, the pool left by PARTID 2's
       reservation of 4. Three rounds of 4 reads of PARTID 2 must each reach
       memory within one MSHR lifetime (memory latency plus ``BEATS`` plus 3)
   * - ``test_mshr_caps``
     - Caps of 40 and 6 with 72 and 18 reads in flight, then the cap of 40
       lowered to 20 by a COMMIT. At every memory AR the PARTID's outstanding
       line reads must not exceed the larger of its cap in force and its reads
       from MSHRs allocated before the apply. Those are the reads at memory
       when the apply is seen and at most as many later ones as the old cap
       left room for
   * - ``test_reservations_sum_64``
     - Reservations of 32 on PARTIDs 1 and 2 with caps of 64 must be
       rejected with ``ERR_RES_SUM`` and ``ERR_PARTID`` 2, set
       ``COMMIT_REJ`` and leave ``PART_ACTIVE`` at reset. With 32 and 31
       applied, PARTID 3 sends 8 read misses on ARIDs 0 to 7 at 60-cycle
       memory. They share the one pooled MSHR, so never more than one of
       them may be at memory, and all must finish within 8 times twice the
       MSHR lifetime plus 100 cycles

The interface specification gives no cycle count for the retry of a request
that waited for an MSHR, nor for a miss's way from its AR to the memory port.
The tests of ``test_mshr_progress`` therefore hold a waiting miss to one MSHR
lifetime (197-cycle memory, plus ``BEATS`` plus 3), the figure the
specification gives for a reserved PARTID, counted from the first free or
from the AR.

.. list-table:: ``test_mshr_progress``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_foreign_waiting_miss``
     - Slice 0. PARTID 1 holds all 64 MSHRs with 64 read misses and sends
       nothing more, and PARTID 2 (no reservation, reset cap) then misses.
       Its memory read must come after the first of PARTID 1's last R beats
       at the memory port and within one MSHR lifetime of it. A
       FLUSH_PARTID of PARTID 2 started at once must reach ``MAINT_DONE``
       within the walk bound plus one MSHR lifetime
   * - ``test_reservation_under_stream``
     - PARTID 1 keeps 90 read misses open at the reset cap, each reader
       starting its next line in the next set as its last one returns, and
       holds every MSHR when a COMMIT gives PARTID 7 a reservation of 4. Its 4 misses,
       sent after the apply, must each reach memory within one MSHR lifetime
       of the later of the AR and the (``NUM_PARTIDS`` + 1)th cycle after
       the apply. PARTID 1 must go on being served, with at most 60 reads at
       memory once its MSHRs from before the apply have freed. Once PARTID 7
       fills, it can take the waiver and leave PARTID 1 with the ordinary
       upward slack, so each line missed must end installed or counted in
       ``BYPASS``
   * - ``test_own_waiters_crowded_sets``
     - PARTID 1 sends 90 read misses at once from 30 IDs, 30 lines in each of
       three sets, so that 26 wait beyond the pool among fills of their own
       sets. The first of them must reach memory within one MSHR lifetime of
       the first free. The test prints how long after the 64th free it came
   * - ``test_miss_beside_hits``
     - PARTID 3 streams one-beat read hits from 12 IDs. A miss of PARTID 2
       with every MSHR free must reach memory within one MSHR lifetime of
       its AR, and a second one, sent while PARTID 1 holds every MSHR, within
       one MSHR lifetime of the first free. Hits must be accepted while each
       miss waits
   * - ``test_write_through_without_token``
     - PARTID 1 has ``WB_BW`` at ``RATE`` 1 and ``BURST`` 1 and spends its
       token, and its cap of 8 MSHRs is held by slow reads. A write merged
       into a fill that gets SLVERR, and later a plain write-through, must
       stay off the memory port until a miss of the line waits for them. A
       second read of the first line (PARTID 1, at its cap) and a read of
       the second by PARTID 2 must then see their writes reach memory before
       PARTID 1 could hold a token again, return the written bytes, and reach
       memory within one MSHR lifetime of the later of the write's B and the
       first free. ``WRITEBACK`` and ``UNREGULATED`` must end at 3 and 2
   * - ``test_no_mshr_needed``
     - PARTID 1 holds all 64 MSHRs with 600-cycle reads. A read hit, a write
       hit, a whole-line write miss and a partial write miss of PARTID 2 must
       all get their response, and the write-through must reach memory,
       before the first of those MSHRs frees, because none of them needs one

A read miss that finds no MSHR it may take waits in the slice, up to eight
of them in age order, and an MSHR that frees passes at once to the oldest
waiting miss of its PARTID when the fairness rules allow. The tests of
``test_mshr_waiting`` check this at the ports of slice 0, with memory
answering 197 cycles after the AR handshake and ARREADY high. A waiting miss
is held to one MSHR lifetime as above, and a hand-over to 3 cycles from the
last R beat at the memory port: one cycle in the egress R register, the
hand-over in the cycle of the free, and the AR two cycles later.

.. list-table:: ``test_mshr_waiting``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_handover_timing``
     - PARTID 1 at a cap of 8 keeps 24 read misses open on 12 IDs, with the
       reset regulators. Each free in the steady window makes room for the
       next memory read of PARTID 1, which must come 1 to 3 cycles after
       that free's last R beat. The freed MSHR itself passes to the waiting
       miss, so its ARID must carry a read again within 3 cycles of that
       beat. Only six misses of PARTID 1 can wait when the first 8 reads
       free one line apart, so the seventh and eighth frees of that first
       burst may count as usual and are left out. Prints the distribution
       of the gaps
   * - ``test_handover_cap_one``
     - The same at a cap of 1 over 24 frees, as in the example of MSHR
       reservations in the interface specification. Every free finds a
       waiting miss and must be handed over within 3 cycles on its own ARID
   * - ``test_waiting_fairness_refused``, ``test_waiting_fairness_queued``
     - PARTID 1 keeps 84 or 68 read misses open at the reset configuration,
       so it holds every MSHR and keeps as many misses waiting as the queue
       admits, or four. PARTID 2 (no reservation, below its cap) then sends
       six rounds of three misses at once, the later ones refused, or of
       one miss, queued behind older misses of PARTID 1. Each must reach
       memory within one MSHR lifetime of its AR, and PARTID 1 must issue
       memory reads and complete reads in every round. Two PARTIDs filling
       at this rate can use up their upward slack, so each line missed must
       end installed or counted in ``BYPASS``
   * - ``test_lowered_cap_waiters``
     - PARTID 1 at a cap of 40 keeps 72 misses open, memory answers in 150
       to 250 cycles, and a COMMIT lowers the cap to 20. The check of
       ``test_mshr_caps`` holds at every memory AR, so a hand-over after the
       apply may not keep PARTID 1 above the new cap. Once its MSHRs from
       before the apply have freed, PARTID 1 must reach exactly 20 reads
       outstanding
   * - ``test_waiting_line``
     - PARTID 1 holds all 64 MSHRs with 600-cycle reads. A read miss of a
       line by PARTID 2 waits, and 60 cycles later PARTID 3 reads the line
       and writes part of it on other IDs. The write goes to memory as a
       write-through, since the waiting miss holds no fetch, and PARTID 3's
       read is refused until an MSHR is free. Memory must see exactly one
       read of the line, after the B of that write, and both reads must
       return the written bytes
   * - ``test_flush_beside_waiting_miss``
     - PARTID 1 holds all 64 MSHRs for longer than the walk bound, a read
       miss of PARTID 2 waits, and a FLUSH_PARTID of PARTID 2 starts.
       ``MAINT_DONE`` must come after the last R beat of that miss's memory
       read, the checks of a clean and invalidate must hold at
       ``MAINT_DONE``, and a read of the line afterwards must go to memory
   * - ``test_reserved_beside_waiters``
     - PARTID 7 has a reservation of 4, and PARTID 1 keeps 90 misses open,
       so it holds the other 60 MSHRs and keeps misses waiting. In three
       rounds four misses of PARTID 7 must each reach memory within one MSHR
       lifetime of their AR. In three more rounds it sends six, and the two
       beyond the reservation must reach memory within one MSHR lifetime of
       the first free after their AR. PARTID 1 must reach exactly 60 reads
       outstanding and never more, and lines are counted as above
   * - ``test_record_miss_at_cap``
     - PARTID 1 at a cap of 8 keeps 24 misses open, so its frees go to its
       waiting misses. It writes part of a line, which goes to memory as a
       write-through with a B after 400 cycles, and then reads the line,
       which may not wait in the queue because of the write record. The
       read must reach memory within as many MSHR lifetimes as PARTID 1 has
       caps' worth of reads open (3), counted from the later of the write's
       B and the first free after the read's AR, and must return the
       written bytes
   * - ``test_refused_reads_hit``
     - PARTID 1 holds all 64 MSHRs with 600-cycle reads and has 8 more
       misses waiting. Two read misses of PARTID 2 find no MSHR, and PARTID
       3 then writes both lines whole, so that those reads end as hits. The
       8 waiting misses of PARTID 1 must each reach memory within one MSHR
       lifetime of the first free, so a refusal answered by a hit may not
       hold up another PARTID
   * - ``test_waiting_line_other_read``
     - PARTID 1 (cap 1) holds its MSHR on a line that answers after 300
       cycles, and its read of a second line waits. 30 cycles later PARTID 7
       (reservation 4) reads that line. In each of 8 rounds PARTID 7's read
       must complete within 120 cycles of its AR and both reads before the
       held line's data, memory must see one read of the line, by PARTID 7,
       and the line must end owned by PARTID 7
   * - ``test_waiting_line_other_write``
     - The same with a whole-line write of PARTID 7 in 4 rounds. Its B must
       come within 120 cycles, memory must see no read of the line, the
       waiting read must return the written bytes before the held line's
       data, and the line must end owned by PARTID 7 and dirty
   * - ``test_waiting_line_partial_write``
     - The same with a partial write of PARTID 7 and memory B 400 cycles
       after the last W beat, in 3 rounds, the last with a second partial
       write once the first has gone to memory. Each B must come within 120
       cycles, each write must reach memory once, and the one read of the
       line, by PARTID 1, must follow the last write-through's memory B
       within 64 cycles and return every written byte
   * - ``test_waiting_line_regulated``
     - PARTID 1 has ``FILL_BW`` ``RATE`` 16 and ``BURST`` 1 and spends its
       token first, so its held line waits about 4,096 cycles for the next.
       PARTID 7's read of the waiting line must complete within 120 cycles,
       memory must see one read of the line, by PARTID 7, and the waiting
       read must complete before the held line goes to memory
   * - ``test_waiting_line_refused_reader``
     - PARTID 2 (cap 1) has a 900-cycle miss outstanding and reads the
       waiting line. It is refused, and must complete before its own miss's
       data and within 64 cycles of the line's last R beat at memory, with
       one memory read of the line, by PARTID 1
   * - ``test_waiting_line_reader_waits``
     - As in ``test_waiting_line_regulated``, and PARTID 2 (cap 1) holds its
       MSHR for 300 cycles with a 900-cycle miss of its own waiting behind
       it when it reads the waiting line. Its read must complete within 120
       cycles of its own MSHR's free, because the refusal holds its own
       hand-overs, and memory must see one read of the line, by PARTID 2

``test_waiting_lines`` mixes every kind of request on a few lines whose read
misses keep waiting for MSHRs, so that reads and writes of other PARTIDs meet
those waiting misses at random. Its bound on a request counts steps of one
MSHR lifetime at the slowest memory of the test plus the way of a
write-through to its memory B, because a read may wait for both.

.. list-table:: ``test_waiting_lines``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_waiting_lines_random``
     - Slice 0. PARTID 6 keeps 64 reads open at a cap of 56, 58 or 60 in
       other sets, with memory answering in 450 to 650 cycles, so the shared
       pool runs short and its misses take places in the queue. PARTIDs 1 to
       5 have caps of 1 or 2 and drawn stash quotas. Two of them have a
       reservation, and one other has a ``FILL_BW`` of ``RATE`` 0x100, 0x200
       or 0x400 with ``BURST`` 2. Three IDs of each send 40 requests one at a
       time to 32 lines (24 in one set and 8 in the next) whose reads take
       150 to 400 cycles: whole-line and partial reads, whole-line and
       partial writes, whole-line and partial stash writes, and reads of
       fresh lines of those sets. Half of the seeds run a FLUSH_PARTID of one
       of PARTIDs 1 to 5 in mid-traffic, with the checks of a clean and
       invalidate at ``MAINT_DONE``. A request must end within
       ceil(n / cap) + 1 + s steps plus 6 token intervals of the regulated
       PARTID, where n is the requests of its PARTID open when it starts and
       s is 2 more than the largest ceil(3 / cap) + 1 of the five. No two
       memory reads of one line may overlap. A line read must go out after
       the memory B of every partial write-through of the line, traced by its
       bytes, whose write had its B before that line read. The caps must hold
       at every memory AR, and the regulated reads must keep the ``FILL_BW``
       upper bound in every window. After a flush, ``MAINT_DONE`` must follow
       the last R beat of each line read of the flushed PARTID issued before
       the GO, and of each that its reads accepted before the GO went on to
       issue. At least one line read must have followed a write-through while
       a read of the line waited, and one must have served reads of two
       PARTIDs. The pool is read back at the end. Prints how often reads
       waited across a whole-line write and how often a read saw two line
       reads of its line, which is not checked because the retry of a refused
       read has no specified time

.. list-table:: ``test_regulation``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_regulator_three_rates``
     - Slice 0, PARTIDs 1 to 3 with read rates of 1/10, 1/20 and 1/40 and
       write rates of 1/16, 1/32 and 1/64 lines a cycle, burst 4. Reads
       saturate (16, 8 and 6 readers), and two writers per PARTID make 0.8 of
       its write rate in whole-line writes that evict its own dirty lines, so
       the writeback buffer never fills. Over 4000 cycles, reads must lie
       within the regulator bounds of the specification (at most r x W + b +
       1, at least r x W - 2), and a bucket model fed with the observed reads
       must never be full, which shows that a read was waiting. Writes must
       stay under the upper bound, and none may go without a token
   * - ``test_regulator_burst``
     - Rate 1/50, burst 8, a full bucket. 24 reads at once: no read beyond
       the tokens the bucket can have held, and the 16 after the burst no
       slower than the rate
   * - ``test_regulator_rate_change``
     - Rate 1/10 with burst 16, then 1/40 with burst 2 committed in
       mid-traffic. Both windows within the bounds, the second from the
       apply, so the bucket must have been clipped to 2
   * - ``test_regulator_writeback_full``
     - Write rate at ``RATE`` 1 (a rate of 0 is rejected) and burst 1, with
       whole-line writes and reads that evict dirty lines on four sets. 200
       writebacks must reach memory within 6000 cycles. The writes left in
       the buffer are then let out by a COMMIT that sets ``UNLIMITED``,
       because each could wait 65536 cycles for a token. ``WRITEBACK`` must
       equal the memory writes, and ``UNREGULATED`` must count all writes
       before that COMMIT but the tokens the bucket could have held
   * - ``test_regulator_urgent_order``
     - Slice 0 with AWREADY held low. Four write-throughs of PARTID 1
       (unlimited) fill the egress AW queue, and a write-through of PARTID 2
       (rate 1/256, burst 4, tokens left) waits behind them. A clean of
       PARTID 3 (rate 1/65536, burst 1, its one token spent) then turns its
       two dirty lines of sets 2 and 3 into exempt writebacks. After the
       release the two writebacks must be the first writes granted, back to
       back, and the write of PARTID 2 must follow both, which a plain
       round-robin from PARTID 2 would not give. ``WRITEBACK`` and
       ``UNREGULATED`` must grow by 4 and 0, 1 and 0, and 2 and 2

.. list-table:: ``test_sharing``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_r_partid_round_robin``
     - Slice 0, memory at 20 cycles. RREADY is held low while 32 misses of
       PARTID 3 from 16 IDs come back, so that 16 ROB heads of PARTID 3 have
       their data, and a read hit of PARTID 1 then joins them. After the
       release the hit may follow at most one burst of PARTID 3 besides the
       one already presented on R at its AR, since R serves PARTIDs
       round-robin (architecture document, Sharing the slice between
       PARTIDs). Four rounds, each printing the bursts ahead of the hit

.. list-table:: ``test_r_stall``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_r_stall_last_beat``
     - Design review B1. Slice 0, 32 resident lines of PARTID 3 read from 16
       IDs with RREADY low until every row of those reads has reached the
       ingress (``dt_rd``, seen through a probe), then streamed with RREADY
       high. The test drives RREADY itself and drops it in a cycle in which
       R shows a chosen beat of a PARTID 3 burst, checked at the port, for
       16 to 64 cycles. In eight rounds a read hit of PARTID 1 is accepted
       during the stall, and in four more it is accepted a few cycles before
       the drop and is still waiting. The drop is on the last beat in ten
       rounds, with 1 to 4 bursts sent before it, and on an earlier beat in
       the other two (the first and a middle one in edge, the first in srv).
       RREADY stays low for at least the hit latency target (14 cycles)
       after both the hit's AR and the drop, and in the first eight rounds
       the hit's first row must reach the ingress during the stall. From the
       cycle of that row, at most one PARTID 3 burst may be presented on R
       for the first time before the hit, and a burst already on R in that
       cycle is not counted (architecture document, R channel). Each round
       must leave PARTID 3 bursts behind the hit

.. list-table:: ``test_fill_targets``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_fill_wrap_miss``
     - Six WRAP read misses on fresh lines, at full size and narrow, with
       windows of 16 to 64 bytes that start in the middle of the line or of
       the window. Every byte the burst addresses, in its beat and lane, must
       match memory, the line must be fetched once, and the same burst and a
       whole-line read then hit
   * - ``test_fill_fixed_narrow_miss``
     - As above with eight misses: single-beat FIXED reads at sizes 1 to
       ``DATA_W`` from aligned and unaligned starts, and narrow INCR reads of
       sizes 1 to 8 bytes, some starting unaligned
   * - ``test_fill_merged_targets``
     - A miss of ID 1, then reads of IDs 2 and 3 with other PARTIDs,
       shapes and rows of the same line, started from 4 cycles after the
       memory AR to a few cycles past the install (memory at 60 cycles). The line must be fetched once for all
       three and every read must return the memory bytes. Each joining read
       is placed by its AR against the memory R beats of the line and the
       cycle in which the tag RAM shows the line. The sweep must place
       joining reads before the memory data and between its last beat and
       the install
   * - ``test_fill_memory_error_targets``
     - RRESP SLVERR on the fetch of a missing line (memory at 200 cycles)
       with five reads of five IDs and PARTIDs in different rows, all
       accepted before the memory data. Every beat of every one must be
       SLVERR, the line fetched once and not installed, and one
       ``MEM_READ`` logged with the first reader's PARTID. The same reads
       then return the memory bytes from a second fetch. Two lines, each
       led by another shape
   * - ``test_fill_merged_write_rows``
     - A write of part of a line merges into a whole-line read miss
       (memory at 200 cycles). Three writes: across a word and row
       boundary, inside one word, and two whole words. B must come before
       the end of the only memory read of the line. The read target
       accepted before the write, a WRAP read accepted after its B, and
       then a whole-row and a narrow read of every row must all return the
       merged bytes. The line must be held dirty with no memory write
   * - ``test_fill_refetch_targets``
     - A clean resident line gets an uncorrectable word (word 0, then word
       5 of another line). Three reads of different rows and shapes are
       accepted at once, and two more once the refetch has reached memory
       (memory at 80 cycles). Every read must return OKAY and the memory
       bytes, the bad word's codeword must be clean again, the log may hold
       only ``DATA_CLEAN`` of the line with its owner and way (one to
       three entries), and a later read must hit
   * - ``test_ecc_refetch_during_target_service``
     - Design review F3. A whole-row read of ID 1 misses on a fresh line,
       and reads of IDs 2 to 4 with other rows join it while memory answers
       (60 cycles). All-hit 16-byte reads of PARTIDs 1 and 2 from 16 other
       IDs run throughout, so the data unit keeps the ROB write port busy
       and the fill's targets wait. Once the tag RAM shows the line and the
       bank holds the filled word, two bits of one word are flipped, from 0
       to 400 cycles after the install in 30 rounds, and a read of ID 5
       follows. A read of ID 6 starts when the refetch reaches memory, and
       one of ID 7 after all the others. Each of the seven reads has a
       PARTID of its own (3 to 9), so ``READ_HIT`` and ``READ_MISS`` show
       how each was served. Every read must return OKAY and the memory
       bytes. A read that finds the bad word is counted twice, and there
       must be at least one such read. The log must hold one ``DATA_CLEAN``
       for each of them, with the slice, line, way, a non-zero syndrome and
       the PARTID of the line's first memory AR. The line must be fetched,
       counted as ARs of its address at the memory port, at least twice and
       at most once more than there are such reads, because each of them is
       fetched again and shares a fetch only while one is pending. The reads
       of IDs 6 and 7 are counted once, the last as a hit, and the word must
       be clean again. A round is in the window when a target that was
       counted as a single miss, and so joined a fetch, still lacks R beats
       at the AR of ID 5. The sweep must have rounds in the window and after
       it

.. list-table:: ``test_fill_giveway``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_fill_aged_under_hits``
     - Six one-row misses of PARTID 3 to a set in which PARTID 1 hits from 64
       reads in flight, as fast as its bank serves them. Each must return the
       memory bytes within its solo latency plus the waits that the T0 and
       bank rules allow, and every PARTID 1 read must hit
   * - ``test_hit_and_fill_same_line``
     - A PARTID at its ceiling with one line in the set misses on a new line,
       so its fill evicts the old one, and a read of the new line (from 8
       cycles before the memory data to 22 after) and eight reads of the old
       line are placed around the fill. Each must return its own line's bytes,
       with reads of the new line on both sides of the install and a hit of
       the old line whose data leaves after it
   * - ``test_fill_queue_full_under_hits``
     - 48 one-row misses in one bank (memory at 240 cycles) beside hits of
       that bank must each return the memory bytes from one fetch, more than
       13 lines must wait for their fill at once, and the misses must complete
       at no less than the rate of the slowest step of the fill path
   * - ``test_refetch_under_giveway``
     - Correctable, clean uncorrectable and dirty uncorrectable words on nine
       lines of a bank that takes hits and fresh misses, each read sent 0 to
       16 cycles after the memory data of a fill in that bank. The reads must
       return corrected data, memory data from one refetch, or SLVERR on every
       beat with the line kept, and log ``DATA_CORR``, ``DATA_CLEAN`` or
       ``DATA_DIRTY`` with the reader's PARTID and way. A refetched line must
       hold the clean word in the array within the fill wait of the Data
       banks section (74 cycles edge, 42 srv) plus its rows after the read
   * - ``test_fill_bound_port_turns``
     - Fills of banks 1 to 3 keep the line-buffer port busy while a bank-0
       fill waits and four bank-0 hits arrive 0 to 3 x rows + 8 cycles after
       its memory data. The fill must end within 9 x rows + 3 cycles of its
       install, and a partial write of the line queued behind it must get
       OKAY within 14 + rows cycles more
   * - ``test_fill_grant_cycle_hits``
     - One bank-0 hit per round reaches the empty read queue 2 to 4 x rows +
       13 cycles after the memory data of a waiting bank-0 fill, with six
       whole-line writes queued behind the fill. The filled line, the hit and
       the written lines must read back equal to the model, and the fill must
       end within 9 x rows + 3 cycles of its install
   * - ``test_giveway_corrected_row``
     - A read of a line with a correctable word reaches bank 0 0 to 14 cycles
       after the memory data of a fill in that bank, and in a last round the
       scrubber's first step checks such a line beside the fill. The word
       must be clean in the array with one ``DATA_CORR`` entry, a second read
       must log nothing, and the filled line must read back equal to the
       model
   * - ``test_fill_beside_scrubber``
     - The scrubber at an interval of 1 checks bank-0 sets of four valid
       lines while twelve bank-0 fills wait for a busy port. Each fill must
       end within 9 x rows + 3 cycles of its install and the log stays empty
   * - ``test_fill_grace_stash_clears``
     - Four stashed lines of a set are hit in consecutive cycles, from 8
       cycles before to 7 after the memory data of a miss of that set, the
       only fill in flight. The fill pass must reach T4 within 52 cycles of
       the last R beat (grace, drain, queued rows, source aging and four
       stash clears of 7 cycles), and ``STASH_HIT`` must rise by four and
       ``STASH_OCC`` fall by four

``test_review`` holds the design review tests under the names of the review
table (R2, R4, R6 to R11, C1 to C3, C5, C6, and S2 as
``test_fill_under_hit_streams``, C4 being in ``test_maintenance``) and the
requirement corner cases
``test_quota_cut_under_misses``, ``test_stash_to_evicted_line``,
``test_set_held_by_guarantees`` and ``test_guaranteed_set_full``. The
uncorrectable error on a dirty victim is ``test_dirty_victim_uncorrectable``
(R7).

.. list-table:: Checks of some ``test_review`` tests
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_miss_bandwidth``, ``test_writeback_bandwidth``
     - Slice 0 takes 1,152 single-beat reads of distinct lines, with 120
       held open over 32 ARIDs, RREADY high and memory answering 197 cycles
       after the AR handshake. For ``test_writeback_bandwidth``, whole-line
       writes first make every way of 72 sets dirty, and each read then
       fills over one of them, with B also 197 cycles after the write. The
       figure is the rate of line fills (of writebacks) from the 129th to
       the 120th from last, which leaves out the start-up and the drain and
       spans at least 1,800 cycles. It is
       checked against 0.32 lines a cycle in srv and 0.24 in edge, where the
       memory port carries at most 0.25. Every read must return with the
       model's data, and each line must be fetched once (each read must
       write back one dirty line)
   * - ``test_quota_cut_under_misses``
     - Slice 0, eight IDs of PARTID 1 miss on new lines, and its ceiling is cut
       to half its occupancy. While above the ceiling its occupancy must stay
       within ``MARGIN`` of its value at the apply, ``MAINT_STATUS.RECLAIM``
       must be seen, and once the misses stop the reclaim must end at or under
       the ceiling within the specification's reclaim bound
   * - ``test_stash_to_evicted_line``
     - A whole-line stash write (quota 4) to a dirty line whose eviction is
       under way, swept over 40 to 75 cycles. Either outcome of the race is
       legal, a write hit that leaves the line unmarked or a miss that installs
       it marked, and the data and ``STASH_HIT`` must match the one seen. No
       fallback
   * - ``test_guaranteed_set_full``
     - All 16 ways of a set held by two PARTIDs at their guarantees. A third
       PARTID bypasses its reads, its whole-line write and its stash write
       (``BYPASS``, not ``STASH_FALLBACK``), and the guaranteed tenants recycle
       their own lines, one request at a time against the exact model and then
       from several IDs at once. Neither tenant loses a line, checked every
       cycle

``test_protocol_cases`` holds one test per
counterexample of the protocol models in ``dv/tests/cases``. The three data
bank cases (CE18 to CE20) need exact control of the bank's operation order
and run at unit level instead, in ``test_model_bank_cases`` of the data unit
testbench.

.. list-table:: ``test_protocol_cases``
   :header-rows: 1
   :widths: 42 58

   * - Test
     - Notes
   * - ``test_ce1_victim_after_queued_dirty_bit``
     - Gaps 0 to 8, one set and one PARTID per gap. The ceiling of 1 line is
       committed after B is resident, because with the two-line flag margin a
       PARTID with that ceiling cannot install B in the first place
   * - ``test_ce2_partial_write_meets_invalidate``
     - Four bytes of the bad word, so the old word must be checked. Occupancy
       drops by one, memory holds D(B) with the four bytes, ``DATA_CLEAN`` and
       no ``DATA_DIRTY``
   * - ``test_ce3a_same_id_nack_writeback_credit``
     - Gaps 0 to 6, memory AWREADY held for 200 cycles
   * - ``test_ce3b_same_id_nack_line``
     - First write 0 to 20 cycles after the last memory R beat in steps of 4,
       second 0, 3 or 6 cycles later
   * - ``test_ce4_write_merged_after_bypass``
     - Write from 5 cycles before to 20 after the last memory R beat, in
       steps of 3
   * - ``test_ce5_younger_record_decides``
     - Two memory writes of B in order, the second 0x77
   * - ``test_ce6_read_error_with_merged_write``
     - Partial and whole-line merge
   * - ``test_ce7_pinned_copies_fill_queue_full``
     - Stash quota 0, so the 32 stash writes fall back to memory and fill the
       writeback buffer as the case intends
   * - ``test_ce8_failed_check_blocks_same_id`` to ``test_ce10_lookup_while_check_pending``
     - Gaps 0 to 6, a fresh line per gap
   * - ``test_ce11_clean_after_merged_write``,
       ``test_ce12_flush_waits_for_merged_fill``
     - A one-line clean, or clean and invalidate, after a write merged into a
       300-cycle fill. ``MAINT_DONE`` after the fill's last R beat, memory
       holds the merged word, B not installed and ``OCCUPANCY`` unchanged
   * - ``test_ce13_clean_waits_for_write_through``
     - Memory B 500 cycles after the write-through. ``MAINT_DONE`` no earlier
   * - ``test_ce14_invalidate_blocks_allocation``
     - B in set 0, a write-through of A holding the command open, and a
       whole-line write of B 10 to 100 cycles after the GO of a one-line
       invalidate. B not valid at ``MAINT_DONE``, 0x55 in memory and read back
   * - ``test_ce15_walk_without_writeback_entry``
     - 32 write-throughs with memory AWREADY held, a one-line clean of dirty B,
       AWREADY released 1000 cycles later. ``MAINT_DONE`` after the release,
       B written once, B valid and clean
   * - ``test_ce16_invalidate_drops_dirty_line``
     - No memory write of B, D(B) read back, ``OCCUPANCY`` one lower
   * - ``test_ce17_stash_marks_two_reads``
     - Stash quota 2, reads of B and A 0 to 6 cycles apart. ``STASH_HIT``
       grows by 2, and ``STASH_UNREAD`` stays when 16 more lines evict them

In the "bypass set-up" PARTID 1 gets a guarantee of 4096 lines and keeps the
reset ceiling. A 16-line ceiling, as the case text has it, would put PARTID 1
at its ceiling before its first fill and leave set 0 empty.

Maintenance and stash race cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These cases come from the maintenance and stash runs of the protocol models
and join ``test_protocol_cases`` once ``bll_maint`` and ``bll_stash`` are
built. Lines A and B, D(B) and "resident" mean what they mean in the cases
above. A one-line command is a ``MAINT_CMD`` with ``SCOPE`` 1 and start and
end both set to B. "In memory" is read from the memory model directly, not
through the cache. Each case notes the model and the rule it checks.

.. list-table:: Maintenance and stash race cases
   :header-rows: 1
   :widths: 24 44 32

   * - Test
     - Stimulus
     - Expected result
   * - ``test_ce11_clean_after_merged_write``
       (message model, clean command bypass)
     - Memory read latency 300 cycles. ARID 1 reads B (miss). 20 cycles
       later AWID 2 writes 0x44 to word 0 of B, which merges into the miss.
       After its B, a one-line clean (``OP`` 1) is started.
     - The read returns D(B) with word 0 = 0x44. ``MAINT_DONE`` comes after
       the fill has retired, and at that point memory holds word 0 = 0x44.
       B is not installed (``OCCUPANCY`` unchanged)
   * - ``test_ce12_flush_waits_for_merged_fill``
       (message model, ``MAINT_DONE`` waits for fills in scope)
     - As ``test_ce11``, with a one-line clean and invalidate (``OP`` 3)
     - As ``test_ce11``. B is not valid at ``MAINT_DONE``
   * - ``test_ce13_clean_waits_for_write_through``
       (message model, ``MAINT_DONE`` waits for records)
     - Memory BVALID held low for 500 cycles. AWID 1 writes 0x66 to word 0
       of B (a miss, so a write-through). After its B, a one-line clean is
       started
     - ``MAINT_DONE`` comes after memory's B for the write-through, and
       memory then holds word 0 = 0x66
   * - ``test_ce14_invalidate_blocks_allocation``
       (message model, allocations in scope bypass)
     - B resident clean. Memory BVALID held low for 400 cycles, and AWID 1
       writes word 0 of A (a write-through that keeps the command open). A
       one-line invalidate (``OP`` 2) is started, and AWID 2 writes 0x55 to
       all of B. Sweep 10 to 100 cycles from GO to the write, in steps of 10
     - B is not valid at ``MAINT_DONE``. The write to B goes to memory as a
       write-through, and a later read of B returns 0x55
   * - ``test_ce15_walk_without_writeback_entry``
       (message model, walk retried for a writeback entry)
     - B resident dirty with 0x77. Memory AWREADY held low, and partial
       write misses to other lines fill the writeback buffer. A one-line
       clean is started, and AWREADY is released 1000 cycles later
     - ``MAINT_DONE`` comes after the release. Memory receives B exactly
       once and holds 0x77 at ``MAINT_DONE``. B stays valid and clean (a
       later eviction of B writes nothing)
   * - ``test_ce16_invalidate_drops_dirty_line``
       (message model, invalidate semantics)
     - B resident dirty with 0x88. A one-line invalidate is started
     - No memory write of B. After ``MAINT_DONE`` a read of B returns D(B),
       and the owner's ``OCCUPANCY`` has dropped by one
   * - ``test_ce17_stash_marks_two_reads``
       (pipeline model, stash-clear pass)
     - ``STASH_QUOTA`` of PARTID 1 set to 2. AWID 1, PARTID 1, stash hint
       set: whole-line writes of 0xA1 to A and 0xB1 to B, both allocated.
       Then ARID 1 reads B and ARID 2 reads A. Sweep 0 to 6 cycles between
       the two ARs. Then 16 other lines of set 0 are read by PARTID 1
     - Both reads return the written data. ``STASH_HIT`` of PARTID 1 grows
       by exactly 2. When A and B are evicted, ``STASH_UNREAD`` does not
       change

.. list-table:: ``test_tenant_setup``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_tenant_setup``
     - The hypervisor set-up of the requirements: ``PART_CFG`` of PARTID 7
       (1 MiB guarantee, 6 MiB ceiling, 4 reserved MSHRs, a fill token rate),
       monitor 3 bound to PARTID 7, a short epoch and COMMIT early in it.
       ``COMMIT`` reads PENDING until the boundary and APPLIED after it, and
       ``PART_ACTIVE`` and ``UMON_BIND_ACTIVE`` follow. Reads of PARTID 7 to a
       sampled set of every slice before the apply are not counted, and those
       after it are, in every slice. In edge the 6 MiB ceiling must first be
       rejected with ``ERR_CEIL_RANGE``
   * - ``test_epoch_apply_wait``
     - The same set-up with ``EPOCH_LEN`` = 2^20 written before GO. The
       COMMIT stays pending and nothing changes until the boundary 2^20
       cycles after the write, and applies there. It runs without AXI agents
       so that the million cycles take seconds

.. list-table:: ``test_monitors``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_monitor_curves``
     - Three monitors bound to three PARTIDs, one disabled monitor on a
       PARTID with traffic, and a fourth PARTID unbound. Two epochs of reads
       and writes to three sampled sets of two slices, and to a set that is
       not sampled, with line pools of 6 to 22 lines and one pair sharing a
       partial tag. Every snapshot entry of every slice must equal the
       model's after each boundary. No access is issued within 250 cycles
       before or 30 after a boundary

.. list-table:: ``test_controller``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_controller_registers``
     - srv: reset values, writable fields and PSTRB, PSLVERR for read-only
       and unmapped controller addresses. edge: every controller address
       gets PSLVERR and reads 0
   * - ``test_partition_control``
     - Four tenants with supplier, sensitive, thrashing and streaming reuse in
       sampled sets, instructions on the sideband and two weights. srv: the
       controller decides at the end of the traffic epoch. Its registers must
       equal the model's decision on the snapshots, ``INST_COUNT`` and
       weights read over APB in the next epoch, and ``PCTL_CYCLES`` must be
       at most 20,000. Software writes to the tenants' ``GUARANTEE`` and
       ``CEILING`` get PSLVERR. For the whole round and more, ``POSITION`` and
       the tenants' ``PART_ACTIVE`` words must match the model's update of
       that position. edge: software reads the snapshots, checks the summed
       curves against the model and programs the first position itself.
       In both, new lines of every tenant stream into two slices throughout,
       and the sampled occupancy must stay within the ceiling in force plus 8
       lines a slice, or not grow while a cut leaves it above

.. list-table:: ``test_maintenance``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_maint_clean``, ``test_maint_invalidate``,
       ``test_maint_clean_invalidate``
     - One operation in each scope (range, PARTID 7, way 3, all) over fresh
       lines of five owners on slices 0 and 1, dirty and clean. Range and
       PARTID commands run beside one-at-a-time traffic of PARTID 9 in other
       sets, the others alone. The exact model takes the walk, so tags, marks
       and counters must match it, ``UNREGULATED`` included, and reads
       after the invalidate return memory's old data. A clean must leave
       owners and tags as they were. The clean and invalidate also runs a
       range whose end is below its start, which must change nothing
   * - ``test_maint_beside_bank_traffic``
     - Slices 0 and 1. PARTIDs 1 and 2 keep 12 lines in each of sets 0 and 1
       and hit them from six IDs each, with one miss in ten. Each set from 4
       to 255 in the same two data banks (sets 4, 5, 8, 9 and so on) holds
       a dirty line, written again before each command. A clean of a range
       and of all, and a clean and invalidate of PARTID 2, each run beside
       that traffic for its first 2000 cycles.
       Reads are checked against the model, ``MAINT_DONE`` must come within
       the walk bound plus those 2000 cycles and 500 more for the drain, and
       the state at ``MAINT_DONE`` is checked as in the random tests
   * - ``test_maint_registers``
     - Field masks of the maintenance registers, ``GO`` reading 0, PSLVERR and
       no change for ``OP`` 0 and for a GO while ``BUSY``,
       ``STATUS.MAINT_BUSY``, ``MAINT_DONE`` and ``SCRUB_INTERVAL``
   * - ``test_teardown_flush_partid``
     - The teardown of the requirements. PARTIDs 1 to 3 run reads, whole-line
       and partial writes on all used slices while PARTID 7 writes and reads
       its own lines in the same sets and then stops. ``FLUSH_PARTID 7``
       beside the running tenants: at ``MAINT_DONE`` no line of PARTID 7 is
       valid, its ``OCCUPANCY`` is 0 in every slice, and the memory model, read
       directly, holds all its writes. The others run on and every line is
       read back. Whole-cache quotas are watched throughout
   * - ``test_flush_throttled_eviction``
     - Review case C4. PARTID 7 gets a write rate of ``RATE`` 1 and ``BURST``
       1, writes 16 dirty lines in one set and then misses four new lines into
       it, so that at most one of its four dirty victims finds a token. The
       test fails if none waits. ``FLUSH_PARTID 7`` must then put every victim
       and every line in memory by ``MAINT_DONE``, and all but one of its line
       writes count ``UNREGULATED``
   * - ``test_flush_races_fill``
     - The requirement corner case. Misses of PARTID 7 with a 300-cycle
       memory start 200 and 60 cycles before the GO of ``FLUSH_PARTID 7``,
       at it and 100 and 400 cycles after it, and one miss has a write merged
       into it. Every read returns its data, a fill that retires while the
       command runs must bypass (``BYPASS``), each fill either installs or
       bypasses, and the merged bytes are in memory at ``MAINT_DONE``
   * - ``test_clean_merged_write_before_go``
     - The first case of the protocol models for maintenance. A clean of one
       line races the line's fill, which carries a write merged (and answered)
       before the GO, with the GO 40 to 280 cycles ahead of the fill. The fill
       must bypass, and memory must hold the write at ``MAINT_DONE``
   * - ``test_flush_meets_fill_at_t4``
     - A miss of PARTID 7 with a 300-cycle memory and a write merged (and
       answered) before the GO of ``FLUSH_PARTID 7``. A probe of slice 0's T4
       stage and of ``mt_go`` moves the GO until the fill's pass reaches T4
       in each of the first four cycles after the GO write, on a fresh line
       each time. At ``MAINT_DONE`` the line must not be valid, memory must
       hold the write, and a read must return it. ``BYPASS`` must count the
       fill exactly when it reaches T4 from the third cycle after the GO
       write on
   * - ``test_forced_reclaim_victims``
     - Slice 0 alone, PARTID 4 with three lines in each of 13 sets, dirty and
       stashed lines among them, and a ceiling cut by 13 lines. The first
       reclaim after reset walks from set 0, so each set must give up its
       highest-RRPV, lowest-way line of PARTID 4, and at most 3 lines more may
       go. The dirty ones reach memory, ``WRITEBACK``, ``UNREGULATED`` and
       ``STASH_UNREAD`` match the model when exactly 13 went, and ``RECLAIM``
       clears within 16 x ``SETS`` + 16 x 13 cycles
   * - ``test_reclaim_then_idle``
     - Slice 0 alone, PARTID 13 with one clean line in each of the first
       ``SETS`` / 4 sets, then a ceiling of 8 and straight to the quiet-point
       check. ``SLICE_STATUS.IDLE`` must not be seen before ``RECLAIM`` clears,
       ``OCCUPANCY`` must equal the lines PARTID 13 owns in the tag array, and
       it must be 8 or less
   * - ``test_walk_then_idle``
     - Slice 0 alone, PARTID 11 with one clean line in every fourth set of
       the first ``SETS`` sets, then an INVAL of PARTID 11 without waiting for
       ``MAINT_DONE``. From 32 cycles after the GO, ``SLICE_STATUS`` of slice 0
       is read until ``IDLE`` is set. The first read must not show ``IDLE``,
       and once it is set ``OCCUPANCY`` of PARTID 11 must be 0

.. list-table:: ``test_stash``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_stash_quota_and_fallback``
     - Slices 0 and 1, quota 3 per slice. Three whole-line stash writes are
       installed dirty and marked, the fourth and a partial stash miss fall
       back to memory with the writer's PARTID. A write hit keeps a mark and a
       read hit of another PARTID clears it and counts for the owner. A quota
       lowered below the stash occupancy keeps the marks and stops new ones,
       and a stash write merged into a pending fetch installs unmarked. The
       tag array is read only once the slice reads ``IDLE``, the first point
       at which the interface document has it match the requests
   * - ``test_stash_unread_counts``
     - Four unread marked lines replaced by their owner's fills, and two
       dropped by an invalidate of a range, against the exact model. Reads after
       the invalidate return memory's data
   * - ``test_stash_across_flush``
     - Four stashed lines of PARTID 7 in each of two slices, two of them read,
       then ``FLUSH_PARTID 7``. Memory holds them all, each slice counts two
       ``STASH_HIT`` and two ``STASH_UNREAD`` and ``STASH_OCC`` is 0. A stash
       write of PARTID 7 during the flush is not installed, counts ``BYPASS``
       and not ``STASH_FALLBACK``, and is in memory

.. list-table:: ``test_scrubber``
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_scrub_correctable``
     - One bit flipped in the tags of two lines and in two words of two more
       lines, on slices 0 and 1, in sets 1 to 4. With ``SCRUB_INTERVAL`` 64,
       one ``TAG_CORR`` per tag and one ``DATA_CORR`` per line with the
       owner's PARTID and the way, within one pass, and every codeword
       written back corrected
   * - ``test_scrub_uncorrectable``
     - Two bits in a word of a clean line, of a dirty line and in a tag entry.
       The clean line is dropped with ``DATA_CLEAN`` and leaves ``OCCUPANCY``,
       the dirty line stays with ``DATA_DIRTY``, and the tag gives
       ``TAG_FATAL`` with the set as address and PARTID 0. The clean line is
       then fetched again, the dirty one reads SLVERR and leaves by eviction
       with poison and ``VICTIM``, and memory then answers with poison. A
       clean and invalidate of another dirty line with a bad word sends it
       with poison and ``VICTIM`` as well
   * - ``test_scrub_beside_bank_traffic``
     - The traffic of ``test_maint_beside_bank_traffic`` with a dirty line in
       every other set of its two data banks, for 1500 cycles at each
       ``SCRUB_INTERVAL`` of 1, 7, 30 and 64. Before the traffic one data bit
       is flipped in the band lines of sets 4 and 5 in each slice, which no
       request touches, and the scrubber is on only while the traffic runs.
       Reads are checked against the model, the log must then hold exactly
       one ``DATA_CORR`` per planted line with the owner's PARTID and the way,
       every planted word must be written back corrected, and the final read
       of every line must log nothing

In the random tests every drawn ``PART_CFG`` has a stash quota, 30% of the
writes carry the stash hint, the scrubber runs with an interval of 1 to 48
cycles, and one maintenance command of a random operation and scope runs
beside the traffic in each half. An invalidate covers only a range of five
lines around a hot set, and the workers hold back their writes there while it
runs. At each quiet point ``STASH_OCC`` is checked against the marks, and
single data bits are flipped in two valid lines per slice. At the end the
error log may hold only ``DATA_CORR`` entries of those lines.

Tagpipe unit tests of the shared-read interlock
-----------------------------------------------

The tagpipe unit testbench (``dv/unit/tagpipe``) drives ``bll_tagpipe``
through its ports and checks every T4 decision against its own tag model.
Three of its tests are aimed at the shared-read interlock.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_two_hits_one_set`` (design review, S3)
     - Read hits of lines A and B of one set, B offered 1 to 7 cycles after
       A is taken. B must be taken and decided exactly as many cycles after
       A as it was offered, so no interlock wait comes between them, and the
       RRPV row must then have both ways at 0 and the others unchanged.
   * - ``test_write_then_read_hit_one_set``
     - The same with a whole-line write hit of A first. The write is a tag
       writer, so only the RRPV row is checked.
   * - ``test_set_held_by_hits`` (design review, S1)
     - Hits of two lines of one set every three cycles for 2,000 cycles,
       with a write and a fill of the set waiting. Each must be decided
       within 100 cycles of the time it starts to wait, which needs the tag
       writer's reservation.

In every test the testbench expects a read hit on a marked line to leave
the mark and to ask for a stash clear. The clear, when it is decided, must
clear the mark, count ``STASH_HIT`` and lower the stash count of the way's
owner if the way still holds the line marked, and otherwise show nothing.
``test_stash_random`` runs stash and plain traffic on a few sets with
quotas that bind.

Tagpipe unit tests of per-ID order
----------------------------------

Two tests of the same testbench fill the refusal list of one write slot
(architecture document, Per-ID order). In both, every write's first old-word
check fails, and the testbench issues a new write of a slot while a retry of
the slot is in flight, as the ingress may.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_late_retries_one_slot`` (design review, I6)
     - Partial writes W0 and W1 of slot 6 to clean lines A and B, W1 issued
       0 to 11 cycles after W0, and a whole-line write W2 of B issued once
       W0 has its ``RETRY``. Both partial writes must get ``ACCEPT_LATE``
       and then ``RETRY``, and the three must be accepted in sequence order.
       In at least one of the twelve runs W2 must get ``NACK_ORDER`` after
       W0's retry was accepted and W1's ``RETRY`` was given, which is the
       case that one sequence number per slot got wrong.
   * - ``test_nine_refusals_one_slot``
     - Eight partial writes of slot 9 to clean lines of eight sets take all
       eight locks. A whole-line write miss behind them is refused
       ``NACK_MSHR`` while the fill queue has no room, and a whole-line write
       of the fourth partial write's line follows. The checks fail in random
       order, and the fill queue has room again once all eight have failed.
       The model's list must reach nine entries, and the ten writes must be
       accepted in sequence order.

Unit tests of the lines of waiting misses
-----------------------------------------

``dv/unit/mshr/test_wait_line.py`` plays the tagpipe against ``bll_mshr`` as
the other MSHR unit tests do, and its model takes the decisions of the unit
interfaces (MSHR CAM, MSHR levels, MSHR operations) for a line with a waiting
miss.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_adopt_by_read``
     - An ALLOC_READ of PARTID 2 on the line of PARTID 1's waiting miss. One
       memory read, both handles served with the line, the MSHR counted for
       PARTID 2 only
   * - ``test_adopt_by_line``
     - An ALLOC_LINE on the waiting line. No memory read, and the waiting
       handle is served the written line
   * - ``test_write_through_holds``
     - Two WRITE_THRUs of the waiting line. The record is urgent, the marked
       miss still gets the freed MSHR and is never staged, and its memory
       read follows the second B
   * - ``test_lock_t2_to_t4``
     - A free of the waiting PARTID at T2, T3 or T4 of a request of the
       line, with and without a younger waiting miss, for a reader that
       allocates and one that is refused. No younger miss is handed or
       staged the free, and the locked miss takes it after T4 when it is not
       taken along
   * - ``test_staged_line_closed``
     - A read of a staged miss's line is answered NACK_LINE until the last
       beat and then joins the MSHR
   * - ``test_wait_ok_t4``
     - ``mshr_wait_ok_t4`` is low while the T4 line waits and equals
       ``mshr_wait_ok`` otherwise
   * - ``test_snapshot_keeps_joined``
     - A waiting miss in the walk-end snapshot joins an ALLOC_READ and an
       ALLOC_LINE. ``mt_drained`` stays low until FILL_DONE and the data
       unit's fill of the entry that holds it
   * - ``test_random_waiting_lines``
     - Random requests over 16 lines with waiting misses, against the model

Unit tests of staged hand-overs
-------------------------------

The MSHR and egress unit testbenches check the hand-over staged at the
second-to-last R beat (unit interfaces, Egress). The MSHR stand-in plays the
memory port a cycle ahead of ``mem_r`` and stages by default in every MSHR
test. The egress stand-in stages only in the tests below.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_stage_fire_at_last_beat`` (``dv/unit/mshr/test_stage.py``)
     - PARTID 1 at a cap of 1 with one waiting miss. Exactly one stage, to
       that miss and on the holder's MSHR, and its read goes in the cycle of
       the holder's last beat at the port. PARTID 1 never shows in
       ``mr_pending``.
   * - ``test_stage_interleaved``
     - 64 misses of PARTID 1 at a cap of 4, the memory switching lines between
       beats. Every staged read goes exactly with the last beat of its MSHR,
       at least one with other lines' beats in between, and every line's data
       is right.
   * - ``test_stage_ar_busy``
     - The AR register stays busy for 3 cycles after the staged MSHR's last
       beat. The staged read goes 3 cycles later and no take goes before it.
   * - ``test_stage_no_token``
     - PARTID 1 lacks two tokens, PARTID 2 has them. Only PARTID 2 stages,
       and PARTID 1's waiting miss is handed over in the cycle of the free,
       with its read taken in the next.
   * - ``test_stage_fill_queue_full``
     - Fill passes are held back until the fill queue is full, then let
       through slowly. No stage is made while the queue holds six or more
       entries, and the checker finds the reservation at every staged move.
   * - ``test_stage_reset``
     - Reset between a stage and its last beat. Nothing is in flight after
       the reset, and a new stage works from the reset state.
   * - ``test_staged_reads`` (``dv/unit/egress/test_bll_egress.py``)
     - Stages at random second-to-last beats with interleaved R and ARREADY
       low 40% of the time. Each staged read is on AR in the cycle after its
       ID's last beat, or first once AR is free, never with a take in the
       same cycle, and no ARID is sent while outstanding.
   * - ``test_stage_needs_two_tokens``
     - A PARTID whose bucket holds one token is never offered a stage, and
       every other PARTID is.

Unit tests of the target service
--------------------------------

The MSHR and ingress unit testbenches check the target service of the fill
queue (architecture document, Target service) and the rows that the ingress
works out for each burst. The findings of the design review of that change
(Fill target rows) are covered here and by the top-level tests named in the
review table.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - Stimulus and specific checks
   * - ``test_one_target_each_rows`` (``dv/unit/mshr/test_service.py``)
     - One read target per fill with every legal row set of the variant.
       The ingress stand-in must see exactly the target's rows, once each,
       in ascending order.
   * - ``test_several_targets``
     - Several targets of one line with different rows. Targets are served
       one after another, latest first, with no gap and no interleaving of
       their rows.
   * - ``test_copy_before_retire`` (review F1)
     - A bypassed whole-line write miss and a bypassed fill with merges and
       a one-row target, each followed by whole-line writes that could take
       the line buffer. The memory must receive the first line whole.
   * - ``test_read_rows_decode`` (``dv/unit/ingress/test_rob.py``, review F4)
     - Every legal burst of the variant (start, length, size, WRAP, INCR and
       one-beat FIXED) is issued, and its R data is built from the fill rows
       that the request names alone. The rows sent with the request must be
       the rows that the burst reads.
   * - ``test_fill_row_under_data_beats`` (review F2)
     - Data-unit beats on the ROB write port in every cycle while a fill row
       waits. The row must be written within the bound of the fill-stall
       throttle worked out for the bench.

Partition controller unit testbench
-----------------------------------

``bll_pctl`` has its own testbench in ``dv/unit/pctl``. The harness holds
the controller and a table model of the slices' read-out, and the bench plays
the register block's side of the update port: it grants the bus while no
COMMIT is pending, takes the words and GO, holds ``commit_pending`` for a
34-cycle check and applies at the next epoch boundary it raises.

The 40 mixes in ``dv/tests/cases/pctl_mixes.json`` are written by
``pctl_mixes.py`` beside them. Each mix has four to eight tenants built from
supplier, sensitive and thrashing stack profiles, per-slice counters for all
eight slices, instruction counts and weights. Monitors that are not tenants
(disabled, or a second monitor on a tenant's PARTID) and PARTIDs that are not
tenants carry data as well, so a controller that reads them is caught. A few
mixes change the CPI, penalty or margin, and three hold a corner tenant (no
instructions and no samples, saturated counters, or no instructions).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``test_mix_decisions``
     - For each mix one decision and then the schedule for two rounds and a
       position. Every controller address must read as the model says
       (``PCTL_CYCLES`` as the bench's count from the boundary to the cycle
       after ``pctl_done``), every update must carry the model's words in
       order on consecutive cycles after the grant, with GO next, and updates
       whose words repeat the last are skipped. Decisions must take at most
       20,000 cycles
   * - ``test_mix_quality``
     - The quality target on the registers read from the design
   * - ``test_review_cases``
     - The three mixes of the design review of the candidate rounds (Q1 and
       Q2), checked as in ``test_mix_decisions``. Between them they take the
       wide rebuild with an empty and a shrunk thrashing set and choose a
       single wide partition and sharing alone
   * - ``test_model_candidates``, ``test_model_review_cases``
     - On 300 random mixes the model's step 7 candidates come in the
       specified order and shapes, at most 13, sharing alone has QoS 0 and
       the first best round is chosen. The review's mixes give the rounds
       the review worked out, and the Q1 mixes reach 95% of the search
   * - ``test_model_worked_example``, ``test_model_divider``,
       ``test_search_brute_force``, ``test_mix_file``
     - The model against the specification's worked example, its division
       against a bit-serial restoring divider, the search against a literal
       enumeration of every allocation and round shape on small cases, and
       the committed mixes against their generator
   * - ``test_boundary_at_readout_end``
     - A boundary in the cycle of the last read-out request must abandon the
       decision (``ABORTED`` set, ``BUSY`` clear, no done pulse), and one 152
       cycles after the decision's boundary must not
   * - ``test_decision_done_during_update``
     - The grant for the old schedule's next update is held until four
       cycles before the next decision completes. That update must keep its
       words on consecutive cycles with GO next, ``POSITION`` must then read
       0, and the update after the apply must be the new schedule's
       position 0

The register block's side of the update port is tested in
``dv/unit/regs/test_regs_update.py`` (srv). An update requested during a
slice counter read must be granted only after the read, one requested while
a COMMIT is pending only after the apply, and a shadow write that arrives
while the update's words are on the bus must wait for the GO and then get
PSLVERR from the pending COMMIT.

The reference search scores every allocation held for M of N epochs
(N up to 8) with sharing in the rest, and every candidate round of every
thrashing set. For the held allocations it keeps, per tenant and per
sixteenths handed out, only the sums of reciprocal speedup and QoS that no
other point beats in both, which prunes nothing that could win, and it takes
about 0.1 s a mix.

Corner cases and invariants
---------------------------

The requirements name five corner cases. Each has a test of its own, and the
table gives what the test asserts beyond the checks every test gets. All
seven tests pass in both variants at seed 1 (``make test VARIANT=srv
TESTS=test_quota_cut_under_misses,test_quota_cut_whole_cache,test_flush_races_fill,test_stash_to_evicted_line,test_dirty_victim_uncorrectable,test_set_held_by_guarantees,test_guaranteed_set_full``
and the same with ``VARIANT=edge``).

.. list-table::
   :header-rows: 1
   :widths: 30 28 42

   * - Corner case
     - Test
     - What it asserts
   * - A quota cut below occupancy while that tenant misses hard
     - ``test_quota_cut_under_misses`` (slice 0), ``test_quota_cut_whole_cache``
       (every slice)
     - Occupancy stays within ``MARGIN`` of its level at the apply and reads
       are still served. In slice 0 ``RECLAIM`` must be seen and the forced
       reclaim must end at or under the new ceiling within the reclaim bound.
       Across the slices the tenant must still install lines over its own
   * - A PARTID flush racing a miss that will fill into it
     - ``test_flush_races_fill``
     - Fills that retire during the walk bypass, ``FILL`` plus ``BYPASS``
       equals the fills, and the merged write is in memory at ``MAINT_DONE``
   * - A stash write to a line being evicted
     - ``test_stash_to_evicted_line``
     - The write is never lost, and ``STASH_HIT`` and the stash mark agree
       with the outcome of the race, with no fallback
   * - An uncorrectable error on a dirty victim during writeback
     - ``test_dirty_victim_uncorrectable``
     - One full-line writeback with WUSER poison on the bad word only, a
       ``VICTIM`` log entry with the way and the interrupt, then SLVERR and
       ``MEM_POISON`` on the next read of the line
   * - A set whose 16 ways are all held by guaranteed partitions
     - ``test_set_held_by_guarantees``, ``test_guaranteed_set_full``
     - A third PARTID bypasses reads and whole-line and stash writes
       (``BYPASS``), and neither guaranteed PARTID loses a line, also under
       racing misses from several IDs

The three invariants of the requirements are checked by the bench, not by
the tests, so that every test gets them. The table says where each check runs
and where it does not.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Invariant
     - Check
     - Where it runs
   * - Every read returns the last value written, across flushes, stashes
       and ECC refetches
     - The read data check above, on every byte of every OKAY read. Reads of
       lines an invalidate may discard are waived from its GO to
       ``MAINT_DONE``, as the specification allows, and memory is the
       reference afterwards
     - Every test
   * - Occupancy counters equal the valid lines each PARTID owns
     - The quiet-point check of ``OCCUPANCY`` against the tag arrays, in the
       teardown and at the tests' own quiet points
     - Every test
   * - No allocation takes a line from a partition at or below its guarantee
     - The whole-cache tracker after every sample, with no margin (see
       Guarantees above). The tag pipeline's bound checker adds the same
       rule on the design's own flags at every T4 victim
     - Every test that writes a non-zero guarantee, from the write on, and
       ``test_partition_control`` in srv, where the controller writes them.
       The full watch runs in both random tests, every test of
       ``test_quotas``, ``test_teardown_flush_partid``,
       ``test_quota_cut_under_misses`` and ``test_guaranteed_set_full``, and
       the guarantee-only watch in the others. With every guarantee at 0 the
       invariant holds trivially

Formal proofs
-------------

``make formal`` runs the SymbiYosys jobs in ``dv/formal`` on parts of
``bll_mshr`` and ``bll_tagpipe`` at small sizes. Each harness instantiates
one part, plays the units around it under the rules of the unit interfaces,
and states every property as an immediate assertion. The same properties run
as concurrent assertions in the part's bound checker (``bll_mshr_sva``,
``bll_tagpipe_order_sva``) in every simulation of the unit, at full size. Every job has prove tasks (``abc pdr``, unbounded) and a cover task
(``smtbmc`` with Boolector, 16 steps) whose cover points show that the
assumptions leave the interesting cases reachable, such as a full MSHR pool
or a PARTID refused while another one has reserved room. The target fails on any
result but PASS, including a time-out (10 minutes per task).

.. list-table::
   :header-rows: 1
   :widths: 36 22 22 20

   * - Property
     - Harness
     - Assertion in ``bll_mshr_sva``
     - Size
   * - An allocation finds no busy MSHR and no open fill-queue entry of its
       line
     - ``bll_mshr_table_formal``
     - ``a_one_entry_per_line``
     - 2 MSHRs, 2 fill-queue entries, 4 line buffers, 2-bit lines, 2 PARTIDs
   * - FILL_DONE finds exactly one fill-queue entry
     - ``bll_mshr_table_formal``
     - ``a_fill_done_one_entry``
     - as above
   * - Only a busy, closed entry retires, and a busy entry leaves only by
       retiring
     - ``bll_mshr_table_formal``
     - ``a_retire_busy``, ``a_fq_entry_kept``
     - as above
   * - A line buffer retires once, after the FILL_DONE of its fill, and is
       not handed out again before
     - ``bll_mshr_table_formal``
     - ``a_retire_after_fill_done``, ``a_new_lb_free``
     - as above
   * - An ALLOC_READ always finds a free MSHR
     - ``bll_mshr_alloc_formal``
     - ``a_alloc_mshr_free``
     - 2 PARTIDs, and 4 MSHRs that free within 2 cycles or 2 MSHRs that
       free within 3 cycles
   * - Once settled, a PARTID below its reservation has ``mshr_alloc_ok``
     - ``bll_mshr_alloc_formal``
     - ``a_reserved_progress``
     - as above
   * - A PARTID below its reservation waits at most ``NUM_PARTIDS`` + 2
       cycles plus one MSHR lifetime for ``mshr_alloc_ok``
     - ``bll_mshr_alloc_formal``
     - none, see below
     - as above (6 and 7 cycles)
   * - No write is accepted while an older refused write of its slot waits
     - ``bll_tagpipe_order_formal``
     - ``a_write_order``
     - 2 ID slots, 3-bit sequence numbers, 2 locks (lists of 3)
   * - A write whose slot has an older refused write waiting is refused
     - ``bll_tagpipe_order_formal``
     - ``a_refused_behind_older``
     - as above
   * - A write is refused only behind an older refused write of its slot
     - ``bll_tagpipe_order_formal``
     - ``a_refused_only_behind_older``
     - as above
   * - A write slot never has more refusals waiting than locks plus one
     - ``bll_tagpipe_order_formal``
     - ``a_write_list_bound``
     - as above

"Settled" means that ``NUM_PARTIDS`` + 2 cycles have passed since the last
apply and that every MSHR allocated before the end of that window has freed.
A changed reservation governs from the (``NUM_PARTIDS`` + 1)th cycle after
the apply, and the MSHRs handed out under the previous configuration give
their entries back within one MSHR lifetime, so the bound is ``NUM_PARTIDS``
+ 2 cycles plus one lifetime. The budget harness runs twice (tasks
``prove_four`` and ``prove_two``), because with 4 MSHRs that free within 2
cycles the pool never fills, while with 2 MSHRs that free within 3 cycles it
does. Simulation has no fixed MSHR lifetime, because memory latency is open,
so only the settled form runs there.

The table proof is at 2 MSHRs and 2 fill-queue entries. At 4 MSHRs and 2
fill-queue entries (6 line buffers) ``abc pdr`` had not converged after
several minutes on the shared build machine, so that size is not run.
"Exactly one retirement per fill" is proved as its safety half (found once,
retired once, never lost). That every fill retires at all depends on the
data unit, the line buffers and the egress answering, which the harness
leaves free.

Environment rules of the table harness:

* The design is reset in the first cycle.
* The CAM is asked at T2 and answers at T3. An ALLOC_READ or ALLOC_LINE at
  T4 follows a CAM query for its own line two cycles earlier that found no
  entry, and no other allocation of the line comes in the two cycles before
  it (the same-set interlock of T0).
* ALLOC_READ comes only while an MSHR is free, ALLOC_LINE only with
  ``mshr_fq_ok``.
* FILL_DONE names a line buffer whose fill pass was taken and has had no
  FILL_DONE yet, and never installs a fill with ``fd_err`` and without
  ``fd_full``.
* ``mr_take`` names a PARTID with ``mr_pending`` set, R beats come only for
  an MSHR whose read was taken, ``copy_done`` only for a started copy,
  ``credit_grant`` only with ``credit_req``, ``wt_done`` only for a started
  write-through and ``dt_fill_done`` only for an installed fill not yet
  written. Every other input is free.

Environment rules of the budget harness:

* The reset configuration (no reservation, the reset cap) holds until the
  first apply. An applied configuration has caps from 1 to the MSHR count
  and no reservation above its cap, and its reservations add up to at most
  the MSHR count. A COMMIT accepts sums only below that count (64 in the
  RTL), so the proof also covers a configuration that leaves the shared pool
  empty. The active values change only in the cycle of an apply, and two
  applies are at least ``NUM_PARTIDS`` + 2 cycles apart, since the COMMIT
  check alone takes one cycle per PARTID.
* ALLOC_READ comes only with ``mshr_alloc_ok`` of its PARTID. A free names an
  MSHR in use, at most one a cycle, and every MSHR frees within its lifetime
  (2 or 3 cycles) of its allocation.

Environment rules of the order harness:

* One T4 event a cycle: a request of either kind, or a lock pass of a held
  lock. A request that the lists do not refuse is accepted, accepted with
  ``ACCEPT_LATE`` (a write, only with a free lock, which it then holds) or
  refused with a NACK. A lock pass ends its lock and answers ``RETRY`` if its
  check failed.
* A write of a slot uses numbers less than half the sequence space past the
  oldest number that the slot may still use. That oldest number moves on
  only past a write that is neither waiting nor holding a lock.
* A write does not reach T4 while it holds a lock, nor older than every
  waiting refusal of its slot. Numbers may otherwise arrive in any order,
  so the harness allows more than the ingress sends. Reads are free.

Each proof was shown to fail with a fault planted by hand in a scratch copy
of the RTL, never committed:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Planted fault
     - Failing assertion
   * - ``alloc_ok`` ignores the PARTID's own reservation
     - reserved progress, in both budget tasks
   * - FILL_DONE matches an entry in the fill-pass state without comparing
       its line buffer
     - FILL_DONE finds exactly one entry
   * - The CAM ignores busy MSHRs
     - one entry per line
   * - An entry retires without being closed
     - only closed entries retire, line buffer retired after its FILL_DONE
   * - Closed entries drop out of the fill queue without retiring
     - busy entry kept until it retires
   * - The refusal lists keep one number per slot, the oldest refused one,
       and an acceptance of it empties the slot
     - no write passes an older waiting refusal, with a write list emptied
       by the accepted retry of its older entry while the younger one waits

Measured targets
----------------

Each is printed with its figure and fails below its target.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Target
     - Figure
     - Test
   * - Hit latency
     - at most 14 cycles
     - ``test_hit_latency``
   * - R busy on hits (srv)
     - at least 90%
     - ``test_r_busy_all_hits``
   * - Miss bandwidth
     - 0.32 lines a cycle
     - ``test_line_miss_bandwidth``, the target's set-up, AR handshakes over
       1,800 cycles after a 700-cycle ramp. ``test_miss_bandwidth``, 1,152
       single-beat misses with 120 open, memory at 197 cycles, fills after
       the first 128
   * - Writeback bandwidth
     - 0.32 lines a cycle
     - ``test_line_writeback_bandwidth``, the target's set-up, AW handshakes
       in the same window. ``test_writeback_bandwidth``, 1,152 dirty victims
       with 120 reads open, memory R and B at 197 cycles, writebacks after
       the first 128
   * - Isolation
     - 2 points, 15%
     - ``test_isolation_target``, the whole-cache set-up described below,
       in ``make regress`` only
   * - Quotas
     - 8 lines per slice over the ceiling
     - ``test_quota_even``, ``test_quota_skewed``, ``test_quota_one_slice``,
       worst overshoot per PARTID
   * - Controller quality
     - 95% of the search, QoS on 95% of mixes
     - ``test_mix_quality``, unit level, 40 mixes (srv)
   * - Controller time
     - at most 20,000 cycles
     - ``test_mix_decisions``, unit level, and ``test_partition_control``

Isolation
~~~~~~~~~

``test_isolation_target`` measures the isolation target with the set-up that
the interface specification gives under Targets, on every slice. The tenant
(PARTID 1) warms a reuse set of 16,384 lines, which is 2,048 lines per srv
slice (one in every set) and 4,096 per edge slice (four in every set). It
then reads the whole set once in a random order with two whole-line reads
outstanding per slice, which is the solo run. Next the aggressor (PARTID 2)
streams 16-byte reads to distinct lines on every slice, walking the sets in
turn. The tenant keeps reading at random until the aggressor has fetched, on
every slice, as many lines as the tenant left free. Only then are all sets
full, so only then must the aggressor's fills find victims. The tenant then
reads the set again in the same order as in the solo run, drawn from the same
seed, which is the mixed run. Memory answers 197 cycles after the AR
handshake throughout. The PARTIDs are set up as a hypervisor would program
them:

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Field
     - Tenant (PARTID 1)
     - Aggressor (PARTID 2)
   * - ``GUARANTEE``
     - 32768 lines (2 MiB)
     - 0
   * - ``MSHR``
     - ``RESERVE`` 4, ``CAP`` 64
     - ``RESERVE`` 0, ``CAP`` 60
   * - ``OUTSTANDING``
     - 32 reads, 16 writes
     - 64 reads, 16 writes
   * - ``FILL_BW``, ``WB_BW``
     - ``UNLIMITED``
     - ``UNLIMITED``, ``BURST`` 16

The interconnect limits of the testbench are on, so the aggressor never has
more than 64 reads in a slice. Its 24 masters per slice keep 96 reads ready,
so the interconnect always has one to hand over. The tenant reads whole lines
with two masters per slice. Four would take 0.79 R beats a cycle in edge,
which leaves less than the aggressor's share on the port's one R channel. The
aggressor's target rate is the miss budget of 0.32 lines a cycle (0.24 for
the edge port) less the 4 of 64 MSHRs held for the tenant, rounded down.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - Measured as
   * - Hit rate
     - Tenant reads of the run, less the tenant's line reads at the memory
       ports in the same cycles, over the tenant reads. The rate from the
       ``READ_HIT`` and ``READ_MISS`` counters is printed beside it
   * - Mean read latency
     - AR handshake to last R beat, over the tenant reads of the run
   * - Aggressor rate
     - The aggressor's line reads at each memory port over the cycles of the
       mixed run, per slice. The slowest slice is checked

The test fails on a scoreboard mismatch, on a tenant read that did not
complete, when the scoreboard did not compare exactly as many reads of
PARTID 1 as the tenant issued, or when it runs past its budget of 300,000
cycles in edge and 400,000 in srv. After these checks it checks three targets, each on its own:
the aggressor rate (at least 0.29 in srv and 0.22 in edge, else the set-up
was not met), the hit rate (within 2 points of solo) and the mean read
latency (within 15% of solo). It also prints how many guaranteed lines the
occupancy watch saw taken by another PARTID. A run simulates about 160,000
cycles in either variant, which is too long for CI (known issues, Tests run
only in make regress).

``test_isolation_stream`` and ``test_isolation_other_sets`` are short
regression checks with the same set-up on slice 0, and they run in CI. They
run 400 reads of the tenant on 128 lines (16 sets of 8 lines), solo and then
beside the aggressor in the tenant's 16 sets or in 16 other sets. The
guarantee of 32,768 lines protects all 128 lines, so their hit rate stays at
100% unless the guarantee rule breaks outright, and their figures are not a
measurement of the target. They check the same three targets on their short
window.

``test_isolation_stress_same_sets`` and ``test_isolation_stress_other_sets``
keep the older set-up as a stress case. The aggressor has no configuration,
the interconnect limits are off, and 24 masters keep 96 reads outstanding
beside four tenant masters. This breaks the interconnect rule of the
specification, so the latency target is not asserted. The tests check that
all 400 tenant reads complete with correct data, none taking more than
5 x 197 cycles, and print the latencies.

In the short tests a bound probe (``bll_tagpipe_probe_sva``) traces slice 0
while the test keeps a phase number in ``bll_probe.phase`` in the run folder,
and the test prints the tenant's mean and 95th-percentile cycles per step,
solo and with the aggressor. It fails if the probe traced fewer than 100 hits
in a phase. It also prints, from the port monitors, the aggressor's mean and
worst time from AR to the memory AR, in memory, and from its data (or the
older reads of its ID) to its last R beat.

Not covered
-----------

The regulator bounds are checked on one slice only, and the writeback lower
bound only in windows where no write went without a token. A forced reclaim
on several slices at once is checked only by its bounds, because how many
lines each slice gives up depends on ring timing. The scrubber tests use the
low sets, which the first pass reaches first, and wait for the log rather
than for a whole pass. With traffic beside a maintenance command, the tags are
read in the cycle after ``MAINT_DONE``, so a fill decided in the cycle of
``MAINT_DONE`` itself is not told apart from one decided before it.
The R turn tests measure a hit's wait only from a point where its data must
be in the slice, the end of a stall at least as long as the hit latency
target. A hit accepted while R streams with RREADY high is not bounded,
because the ports do not show when its data arrives (design review, B2).
In the same way, ``test_ecc_refetch_during_target_service`` sees the
fill's targets only at R. A target whose rows have left the line buffer but
wait for the ROB write port still counts as waiting there, so the test can
show that the refetch's memory AR came before every target had its data,
but not whether the fill-queue entry had retired by then. It also allows
one fetch for each read that found the bad word, because the specification
does not say whether an invalidation decided after the refetch installed the
line may drop that clean copy. In edge with seed 2, one round fetched the
line three times after three reads had found the word.

Running
-------

``make test VARIANT=srv TESTS=test_directed SEED=11`` runs one module and
``TESTS=test_hit_latency`` one test. The whole top-level suite is sized to run
in a few minutes per variant. ``BLL_LONG_RUNS=1`` makes the random tests ten
times longer. CI does not set it.
