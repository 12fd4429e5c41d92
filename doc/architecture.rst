Banihal-LLC architecture
========================

Banihal-LLC is a last-level cache made of identical slices that work
independently. A slice owns a share of the capacity, an AXI4 slave port from
the interconnect and an AXI4 master port to memory, and it takes one lookup a
cycle through a five-stage tag pipeline. Three paths cross the slices: the
configuration bus from the register block, the occupancy ring that enforces
whole-cache quotas, and the monitor read-out that feeds the partition
controller. Everything runs on one clock near 384 MHz (2.604 ns) with one
synchronous active-low reset.

The ports, registers, ordering rules and the figures that tests check are
given in the interface document. Here we explain how the slice gets there.


Top level
---------

``bll_top`` instantiates ``NUM_SLICES`` copies of ``bll_slice``, one
``bll_regs`` and, in srv only, one ``bll_pctl``. The variant is chosen by
parameters, and srv and edge are the same RTL.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Unit
     - One per
     - Job
   * - ``bll_ingress``
     - slice
     - AR and AW/W skid buffers, ID slots, write buffer that gathers a burst
       into a line request with a byte mask, read reorder buffer (ROB),
       per-ID ordering of R and B, parked requests and their wake-up,
       per-PARTID outstanding limits
   * - ``bll_tagpipe``
     - slice
     - Tag and replacement banks with SECDED, the T0 to T4 pipeline, hit
       detection, MSHR and write-record CAM checks, victim selection, the
       serialization point
   * - ``bll_mshr``
     - slice
     - 64 MSHRs, the line-buffer pool and target lists, the 8-entry fill
       queue, reservations and caps, the 32-entry writeback buffer and the 64
       write records
   * - ``bll_data``
     - slice
     - Four data banks with SECDED per 64-bit word, read-modify-write,
       correction write-back, fills and victim read-out
   * - ``bll_egress``
     - slice
     - Memory AR and AW/W arbitration, token buckets, memory R and B
       handling
   * - ``bll_occring``
     - slice
     - Local occupancy counters, ring stop, quota view and flags
   * - ``bll_umon``
     - slice
     - Eight utility monitors with sampled shadow tags
   * - ``bll_stash``
     - slice
     - Stash quota check and stash counters
   * - ``bll_maint``
     - slice
     - Maintenance walks, forced reclaim, scrubber
   * - ``bll_regs``
     - top, with a config stop per slice
     - APB4 decode, shadow and active configuration, COMMIT and epochs,
       counters read-out, error log, interrupts, instruction accumulators
   * - ``bll_pctl``
     - top (srv)
     - Partition controller

Library modules are shared by all units: ``bll_ram_sp`` and ``bll_ram_1r1w``
(RAM wrappers with a behavioural model for simulation and, through
``bll_ram_tiles``, a macro mapping for synthesis), a FIFO, a skid buffer, a round-robin arbiter and the SECDED
encoder and decoder. Any array over 4,096 bits sits behind a RAM wrapper.


The slice
---------

::

         s_axi AR AW W                                      s_axi R B
               |                                                ^
               v                                                |
    +----------------------------------------------------------------------+
    | bll_ingress                                                          |
    | skid buffers, ID slots, write buffer, ROB, parked requests           |
    +----------------------------------------------------------------------+
          | requests          ^ T4 responses                  ^ read beats
          v                   |                               |
    +-------------------------------------+  data ops  +--------------------+
    | bll_tagpipe     T0 T1 T2 T3 T4      |----------->| bll_data           |
    | tag and RRPV banks, CAM checks      |            | 4 banks, SECDED,   |
    +-------------------------------------+            | RMW, victim read   |
       | MSHR ops    ^ fill passes    ^ quota flags     +--------------------+
       v             |                |                  ^ fill data  | victim
    +----------------------------+  +-------------+      |            v data
    | bll_mshr                   |  | bll_occring |      |            |
    | MSHRs, fill queue, line    |  +-------------+      |            |
    | buffers, writeback buffer, |    ^         v        |            |
    | write records              |    ring in   ring out |            |
    |                            |-----------------------+            |
    |                            |<-----------------------------------+
    +----------------------------+
       | line reads, writes   ^ R, B
       v                      |
    +----------------------------+
    | bll_egress  token buckets  |
    +----------------------------+
       |                      ^
       v                      |
     m_axi AR AW W          m_axi R B

Not drawn are ``bll_umon``, which watches demand accesses decided at T4,
``bll_stash``, which answers at T4, ``bll_maint``, which feeds the tagpipe as
a request source, and the config stop that holds the slice's active
configuration and event counters.

What passes between the units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Path
     - Content
   * - ingress to tagpipe
     - One request a cycle: read or write, line address, PARTID, ID slot and
       per-ID sequence number, a handle that names the ROB or write-buffer
       entry, byte mask and stash hint for writes, the rows that a read's
       burst reads
   * - tagpipe to ingress
     - The T4 answer for the handle: ``ACCEPT``, ``ACCEPT_LATE`` (partial-word
       write whose B waits for the ECC check), a NACK with its reason
       (``NACK_MSHR``, ``NACK_TGT``, ``NACK_WBB``, ``NACK_LINE``,
       ``NACK_ORDER``) or ``RETRY``
   * - tagpipe to data
     - ``READ``, ``WRITE``, ``FILL``, ``EVICT`` or ``SCRUB`` with bank, set,
       way, word mask and the handle or buffer it reads from or writes to
   * - tagpipe to mshr
     - ``ALLOC_READ``, ``ALLOC_LINE``, ``ADD_READ``, ``MERGE_WRITE``,
       ``WRITE_THRU``, ``FILL_DONE``, ``EVICT``
   * - mshr to tagpipe
     - CAM results for T3, fill-pass requests from the fill queue, the
       per-PARTID "MSHR available" flags and the writeback-buffer level
   * - data to ingress
     - Corrected read beats with their handle, and the ECC result of a
       partial-word write
   * - mshr to ingress
     - The rows of a line buffer that each read target reads, with the
       target's handle and the buffer's error flag
   * - data and mshr
     - Line-buffer data for fills and merged writes, victim data into the
       writeback buffer
   * - mshr and egress
     - Line reads and writes with PARTID and token exemption, returning R
       beats and B responses
   * - occring and tagpipe
     - Registered per-PARTID flags to the tagpipe (at ceiling, over ceiling,
       over guarantee, upward and downward slack used), and the count changes
       decided at T4 back to the ring stop
   * - occring to occring
     - One ring message a cycle from each slice to the next
   * - regs and slices
     - A pipelined broadcast bus for configuration writes and slice-local
       reads, the apply pulse, the epoch pulse and error log entries

The exact signals and their timing are given under Unit interfaces below.


Request flow
------------

A read enters the AR skid buffer and takes an ID slot and a ROB entry. The
ingress issues it to the tagpipe. On a hit, T4 queues a data read whose
corrected beats go to the ROB entry, or straight to R when the ID is at its
head. On a miss that matches no MSHR or fill-queue entry, T4 allocates an MSHR
with a line buffer and a target list from a shared pool, and the MSHR sends a
line read to memory through the egress. A miss that matches one joins it as a
target.

An MSHR only tracks the memory read. At the last R beat it frees, and its line
buffer and targets move to the fill queue. The fill-queue entry asks the
tagpipe for a fill pass, which re-reads the set, picks the victim, writes the
new tag, has the data unit read out a dirty victim into the writeback buffer
and write the new line, and then sends each read target the rows of the line
buffer that its burst reads. Freeing the MSHR at the last R beat is what lets
64 of them cover the miss bandwidth.

A write gathers its W beats in a write-buffer entry and is issued once the
burst is complete. A hit writes the data bank and sets the dirty bit, with a
read-modify-write for 64-bit words that it covers only in part. A whole-line
write miss takes a fill pass with data from the write buffer and no memory
read. A partial write miss goes to memory as a write-through. A write that
matches an MSHR merges its bytes into the line buffer.

When the fill queue has no free entry, a whole-line write miss is refused
with NACK_MSHR and retried once an entry frees, as a whole-line stash write
is. We do not send it to memory instead, because the interface document
(Reads and writes) promises that a whole-line write miss is installed, and a
later read of the line would then have to fetch it back from memory.

The tagpipe takes one request a cycle from four sources: partial-write lock
passes, internal operations (ECC invalidations and maintenance), the
ingress and fill passes. How they and the tenants behind them share the
pipeline is described in Sharing the slice between PARTIDs below.


The tag pipeline
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - T0
     - Arbitration result registered, together with the address and enables
       of the tag and replacement banks. Same-set interlock against T1 to T4
       and against queued tag and replacement writes of the set.
   * - T1
     - Tag and replacement bank read from the registered address
   * - T2
     - Bank output, SECDED check and correction of all 16 ways
   * - T3
     - Tag compare, MSHR and fill-queue CAM, write-record CAM
   * - T4
     - Decision: hit, merge, MSHR allocation, NACK, victim, bypass. Counts
       and flags updated, tag write queued, data and MSHR operations issued,
       monitor tap.

Tag and replacement arrays are split into four banks by the low set bits, like
the data array. The macros have one port, and a tag write takes a bank cycle
that no lookup uses. The bank controls are registered at T0 from the grant
and the queue's choice, so a bank never sees the arbitration logic in front
of it. Each bank has a write queue of four entries. Queued
writes take the bank when the queue is half full, and a queued write to a set
that a waiting lookup needs goes first. On random sets the pipeline sustains
one lookup a cycle.

Hit latency is planned as follows. The measured column is the protected
tenant's solo mean in the edge isolation test (Where the cycles went, below).
The unloaded hit-latency test measures 14 cycles in edge
(``make test VARIANT=edge TESTS=test_hit_latency``) and 12 in srv
(``make test VARIANT=srv TESTS=test_hit_latency``).

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Part
     - Planned cycles
     - Measured, edge
   * - AR skid buffer and ingress issue
     - 2
     - 2.0
   * - T0 to T4, including the holder in front of T0
     - 5
     - 5.1
   * - Data bank arbitration, SRAM read, SECDED (T4 to first beat)
     - 3
     - 6.1
   * - ROB or head bypass to R
     - 2
     - 1.0
   * - Total from the AR handshake to the first beat
     - 12
     - 14.2

The plan leaves 2 cycles against the target of 14. Edge has none left,
because all four 128-bit rows of a line are checked before the first beat
returns (listed in the known issues). The changes described in Sharing the
slice between PARTIDs add no cycle to an unloaded hit, since a read with no
competition takes the direct path from the AR skid head to the request
register.

Sharing the slice between PARTIDs
---------------------------------

One slice serves every tenant with one lookup a cycle, one R channel and four
data banks. A tenant that streams misses uses two lookups a miss (the lookup
and the fill pass), so at the full miss bandwidth of 0.32 lines a cycle it
takes 0.64 lookups a cycle, and a reuse-heavy tenant beside it needs about
0.3 more. At that load any first-come queue in front of a shared point adds
several cycles to every hit of the quiet tenant. The isolation target allows
15% on a mean hit latency of about 13 cycles in srv, which is 2 cycles.

We therefore make the ingress issue, T0 and the R channel serve PARTIDs
round-robin, so that a request of one tenant waits for at most one operation
of each other tenant with work at that point. In the data banks, where order
matters, hit reads go ahead of fills and writes of other ways. We also remove
the two places where one request blocked unrelated ones: the same-set
interlock on read hits and the head-of-line wait in front of T0.

The RTL has the PARTID round-robin at the ingress issue and on R, the MSHR
count at issue, the two-entry holder, the T0 source order with fill forcing
and aging, the bank read and update queues, and the shared-read interlock
with the tag writer's reservation and the replacement-row forward.

Where the cycles went
~~~~~~~~~~~~~~~~~~~~~

The isolation tests trace slice 0 with a bound probe and print the protected
tenant's cycles per step for its hits, solo and beside the aggressor (seed 1,
400 reads each way, all hits). Each cell is mean / 95th percentile in cycles,
and the solo run is the same in both tests. All tables but the last were
taken with the earlier set-up, in which the aggressor had no configuration
and 24 masters kept 96 of its reads in the slice beside four tenant masters.
That set-up now runs as ``test_isolation_stress_same_sets`` and
``test_isolation_stress_other_sets``. The first table was taken with none of
the sharing change built, from ``make test VARIANT=edge
TESTS=test_isolation_stream`` and ``make test VARIANT=edge
TESTS=test_isolation_other_sets``.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Step (edge, before the change)
     - Solo
     - Aggressor in the same sets
     - Aggressor in other sets
   * - AR handshake to issue
     - 2.0 / 2
     - 4.7 / 10
     - 4.8 / 10
   * - Issue to T0 grant
     - 1.1 / 1
     - 1.7 / 5
     - 1.4 / 5
   * - of which interlock waits at T0
     - 0.1 / 0
     - 0.4 / 3
     - 0.2 / 1
   * - of which lost T0 arbitration or bank credit
     - 0.0 / 0
     - 0.0 / 0
     - 0.0 / 0
   * - T1 to T4
     - 4.0 / 4
     - 4.0 / 4
     - 4.0 / 4
   * - T4 to first data beat (data bank)
     - 6.1 / 6
     - 7.7 / 13
     - 7.8 / 13
   * - ROB wait
     - 0.0 / 0
     - 0.2 / 2
     - 0.2 / 2
   * - R-channel wait
     - 1.0 / 1
     - 1.1 / 2
     - 1.2 / 2
   * - AR handshake to last R beat
     - 17.2 / 18
     - 22.4 / 31
     - 22.5 / 30

The steps add up to the total with the three beats of an edge burst after the
first. Issue to T0 grant includes the cycle in the holder in front of T0 and
the time a request spends behind another one there. The interlock figure
counts only cycles in which the tenant's read was at the head.

Two thirds of the added time was in the ingress issue (2.7 cycles) and the
data banks (1.6 cycles), whichever sets the aggressor used. In the issue
arbiter the aggressor's parked retries went ahead of the tenant's new reads,
and with any request in the entry table the tenant's reads lost the direct
path from the AR skid. In the data banks the tenant's hit reads waited behind
the aggressor's fills in serialization order. The interlock added 0.4 cycles
with the aggressor in the same sets, and head-of-line waits in the holder
about 0.2. The limit is 15% of 17.2, so 2.6 cycles, against 5.2 measured.

With the parts listed above built, the same two make targets give the
figures below.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Step (edge, this release)
     - Solo
     - Aggressor in the same sets
     - Aggressor in other sets
   * - AR handshake to issue
     - 2.0 / 2
     - 2.2 / 4
     - 2.2 / 3
   * - Issue to T0 grant
     - 1.1 / 1
     - 1.3 / 4
     - 1.1 / 1
   * - of which interlock waits at T0
     - 0.1 / 0
     - 0.3 / 3
     - 0.0 / 0
   * - of which lost T0 arbitration or bank credit
     - 0.0 / 0
     - 0.1 / 0
     - 0.0 / 0
   * - T1 to T4
     - 4.0 / 4
     - 4.0 / 4
     - 4.0 / 4
   * - T4 to first data beat (data bank)
     - 6.1 / 6
     - 6.7 / 9
     - 6.4 / 8
   * - ROB wait
     - 0.0 / 0
     - 0.1 / 0
     - 0.0 / 0
   * - R-channel wait
     - 1.0 / 1
     - 1.0 / 1
     - 1.1 / 2
   * - AR handshake to last R beat
     - 17.2 / 18
     - 18.3 / 21
     - 17.7 / 20

Both runs are now within the limit of 19.8 cycles, at 6% and 3% over the solo
mean. Of the 1.1 cycles left with the aggressor in the same sets, the data
banks take 0.6 and the ingress issue 0.2. A hit read still waits for an update
that is already running in its bank, and for one update after four reads in
a row, so part of the bank figure remains by design. The interlock cost 0.3
cycles in the same sets, the wait that the shared-read interlock, built
since, is aimed at. The unloaded hit latency is unchanged at 14 cycles
(``make test VARIANT=edge TESTS=test_hit_latency``).

In srv, the first attempt (the ingress round-robin alone) measured 13.3 to
22.8 cycles with the aggressor in the same sets and 13.2 to 20.1 in other
sets (``make test VARIANT=srv TESTS=test_isolation_stream`` and
``TESTS=test_isolation_other_sets``), against a limit of 15.3. Before any of
the change, srv spent almost all of its added time between the AR handshake
and the issue (34.9 / 95 against 2.0 / 2 solo), while T0 added 1.9 cycles and
the data banks 0.6. The MSHR count at issue (the design review, S4) is aimed
at that wait, since an srv aggressor needs all 64 MSHRs and its refused
retries took tagpipe slots from the tenant.

The second attempt, as built, gives the srv figures below
(``make test VARIANT=srv TESTS=test_isolation_stream`` and
``TESTS=test_isolation_other_sets``, seed 1, same probe). The limit is 15.2
cycles, so srv still misses it.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Step
     - Solo
     - Aggressor in the same sets
     - Aggressor in other sets
   * - AR handshake to issue
     - 2.0 / 2
     - 5.9 / 15
     - 5.0 / 14
   * - Issue to T0 grant
     - 1.2 / 3
     - 2.6 / 7
     - 1.7 / 4
   * - of which interlock waits at T0
     - 0.2 / 2
     - 0.9 / 5
     - 0.1 / 0
   * - of which lost T0 arbitration
     - 0.0 / 0
     - 0.6 / 3
     - 0.6 / 3
   * - T1 to T4
     - 4.0 / 4
     - 4.0 / 4
     - 4.0 / 4
   * - T4 to first data beat (data bank)
     - 4.0 / 4
     - 4.3 / 6
     - 4.4 / 6
   * - ROB wait
     - 0.0 / 0
     - 0.2 / 2
     - 0.4 / 2
   * - R-channel wait
     - 1.0 / 1
     - 1.2 / 2
     - 1.3 / 2
   * - AR handshake to last R beat
     - 13.2 / 15
     - 19.2 / 30
     - 17.8 / 28

The wait before the issue is still the largest share, about 4 of the 6 added
cycles, and it barely depends on where the aggressor's sets are. The test
prints no finer split of it, so which of the issue arbiter's rules holds the
tenant's reads there is not yet known.

With the hypervisor set-up
~~~~~~~~~~~~~~~~~~~~~~~~~~

The isolation tests now program both tenants as a hypervisor would. The
protected tenant has its 2 MiB guarantee and 4 reserved MSHRs. The aggressor
has an MSHR cap of 60, limits of 64 reads and 16 writes, and no bandwidth
regulation, and the testbench interconnect holds its requests at those
limits, as the interface document requires of the interconnect. The tenant
reads with two masters, because four take 0.79 R beats a cycle in edge and
leave less than the aggressor's share of the R channel. The test plan gives
the whole set-up under Measured targets.

The edge table gives the figures of ``make test VARIANT=edge
TESTS=test_isolation_stream,test_isolation_other_sets,test_isolation_stress_same_sets,test_isolation_stress_other_sets``
(seed 1), taken with the fill-row rule and the PARTID turns on R described
under R channel, before the shared-read interlock was built. The srv table
gives the same target with ``VARIANT=srv``, taken with the shared-read
interlock and before those two changes. The stress columns are the earlier
set-up with four tenant masters, whose own solo runs measured 17.1 / 18 and
17.2 / 18 in edge and 13.0 / 13 in srv.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Step (edge)
     - Solo
     - Same sets
     - Other sets
     - Stress, same sets / other sets
   * - AR handshake to issue
     - 2.0 / 2
     - 2.1 / 2
     - 2.0 / 2
     - 2.6 / 5, 2.4 / 4
   * - Issue to T0 grant
     - 1.0 / 1
     - 1.4 / 4
     - 1.1 / 2
     - 1.7 / 5, 1.1 / 2
   * - T1 to T4
     - 4.0 / 4
     - 4.0 / 4
     - 4.0 / 4
     - 4.0 / 4, 4.0 / 4
   * - T4 to first data beat (data bank)
     - 6.0 / 6
     - 7.3 / 12
     - 7.4 / 14
     - 7.5 / 12, 7.8 / 14
   * - ROB wait
     - 0.0 / 0
     - 0.1 / 2
     - 0.1 / 0
     - 0.2 / 2, 0.2 / 2
   * - R-channel wait
     - 1.0 / 1
     - 1.1 / 2
     - 1.1 / 2
     - 1.1 / 2, 1.1 / 2
   * - AR handshake to last R beat
     - 17.0 / 17
     - 19.0 / 25
     - 18.6 / 25
     - 20.1 / 26, 19.6 / 26
   * - Aggressor line reads a cycle
     -
     - 0.177
     - 0.175
     - 0.106, 0.104

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Step (srv)
     - Solo
     - Same sets
     - Other sets
     - Stress, same sets / other sets
   * - AR handshake to issue
     - 2.0 / 2
     - 2.4 / 5
     - 2.0 / 2
     - 5.8 / 15, 4.2 / 10
   * - Issue to T0 grant
     - 1.0 / 1
     - 2.0 / 7
     - 1.1 / 2
     - 2.5 / 10, 1.8 / 4
   * - of which interlock waits at T0
     - 0.0 / 0
     - 0.7 / 6
     - 0.0 / 0
     - 0.9 / 7, 0.0 / 0
   * - T1 to T4
     - 4.0 / 4
     - 4.0 / 4
     - 4.0 / 4
     - 4.0 / 4, 4.0 / 4
   * - T4 to first data beat (data bank)
     - 4.0 / 4
     - 5.0 / 9
     - 4.9 / 8
     - 5.3 / 10, 5.4 / 9
   * - ROB wait
     - 0.0 / 0
     - 0.1 / 2
     - 0.0 / 0
     - 0.4 / 2, 0.4 / 2
   * - R-channel wait
     - 1.0 / 1
     - 1.1 / 2
     - 1.0 / 1
     - 1.3 / 2, 1.3 / 2
   * - AR handshake to last R beat
     - 13.0 / 13
     - 15.5 / 21
     - 14.0 / 17
     - 20.3 / 33, 18.1 / 26
   * - Aggressor line reads a cycle
     -
     - 0.278
     - 0.283
     - 0.290, 0.293

With the interconnect keeping the aggressor at 64 reads, most of the wait
before the issue is gone in srv (2.4 cycles against 5.8 in the stress run).
With the aggressor in other sets the tenant is within 8% of its solo mean.
In its own sets the tenant still takes 15.5 cycles against the limit of
14.95, and the added 2.5 cycles are spread over the data banks (1.0), the
T0 interlock (0.7), the issue (0.4) and T0 arbitration (0.3). With the
interlock that held reads behind every request of their set, the same run
measured 15.6 cycles with 0.9 at the interlock. By the interlock's rules
the wait that is left is for tag writers of the tenant's sets, which in this
test are the aggressor's fill passes, in T1 to the write stage or reserving
the set at T0, and for older reads of the same line. The probe does not
split the figure further. The aggressor
runs at 0.278 and 0.283 line reads a cycle, below the 0.29 of full miss
bandwidth. Its reads go to memory about 10 cycles after the AR handshake
and return 7 cycles after their data on average, so with 60 MSHRs it is
held by the MSHR lifetime of about 212 cycles (design review, R10), which
allows 60 / 212 = 0.283 lines a cycle.

In edge the aggressor first reached only 0.151 and 0.149 line reads a cycle.
The probe showed the ROB write port busy in 94% of the cycles of the mixed
phase: data-unit beats of the tenant's hits in 38% of them and fill-queue
beats in 62%, which is four 128-bit rows for each of the aggressor's 16-byte
reads. Fill beats yield to data-unit beats, so each aggressor read waited a
mean of 50 cycles (2800 at worst) after its data, and with 57 of its reads in
the slice only 30 were at memory. Taking the rows that a burst does not read
beside data-unit beats (R channel, below) raises the aggressor to 0.177 and
0.175, and the tenant, which now shares the data banks with more fills,
stays within 12% of its solo mean.

The edge aggressor was then still short of 0.22, and the limit was the fill
queue's target service. It read every 128-bit row of a line through one
line-buffer port, so a 16-byte read cost four port cycles, and the row that
the burst reads waited for a ROB write cycle behind the tenant's hit beats.
With the port saturated at about 0.17 lines a cycle, the fill queue stayed
full and a finished MSHR waited a median of 78 cycles for an entry, most of
the 94 cycles from an aggressor line's last memory R beat to its first fill
beat at the ingress. The fill pass took about 7 cycles of it without waiting
at T0, and the bank fill write runs beside the target service. The known
issues document gives the full split. We now serve the closed entries
round-robin, because the lowest-entry pick we had left some entries unserved
for thousands of cycles.

The service now reads only the rows that each target's burst reads (Target
service, below), so the aggressor's 16-byte reads take one port cycle each
instead of four. The isolation figures above were taken before that change.
With it, the edge aggressor reaches 0.250 line reads a cycle in both tests,
which is close to what its 64 outstanding reads allow at this memory
latency, but the tenant's mean read latency goes from 17.0 cycles solo to
21.8 (+28.4%) with the aggressor in its sets and to 21.1 (+23.8%) with it in
other sets (``make test VARIANT=edge
TESTS=test_isolation_stream,test_isolation_other_sets``). Almost all of the
added time is between T4 and the first data beat, 10.2 cycles against 6.0
solo, where the tenant's hits now wait in the data banks behind the fill
writes of an aggressor that runs 47% faster. The srv figures were not
taken again with this change.

Arbitration points
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 36 46

   * - Point
     - Before
     - Now
   * - Ingress issue
     - Parked requests that may retry before new ones, round-robin over
       entries, with one new request after four retries in a row
     - Round-robin over PARTIDs that have waiting entries, registered, then
       over the named PARTID's entries at their pointers, retries before new
       requests with the same four-retry rule. A fresh read of a PARTID with
       nothing waiting may go ahead of the picked request once.
   * - Ingress holder at T0
     - Two-entry skid, served in order
     - Two entries. The younger is granted ahead of an older one that cannot
       go this cycle if it is of another ID slot.
   * - T0 sources
     - Lock passes, fills, internal operations, ingress in fixed priority,
       ingress first after three lost cycles
     - Lock passes, internal operations (stash clears first), ingress, fills.
       Fills go ahead of the
       ingress while the fill queue holds 6 or more of its 8 entries, and the
       ingress then still goes first after three lost cycles. Below 6, a fill
       goes first after four lost cycles.
   * - Same-set interlock
     - Every request waits for everything of its set in T1 to T4, the write
       stage and the tag-write queue
     - Reads wait only for tag writers of the set and for requests of their
       own line (see Same-set interlock)
   * - Data banks
     - One queue per bank in serialization order
     - A read queue and an update queue per bank. Reads go first, and
       operations of one set and way keep serialization order.
   * - R channel
     - Round-robin over ROB heads whose first row is present
     - Round-robin over PARTIDs that have such a head, then over that
       PARTID's heads

Ingress issue
~~~~~~~~~~~~~

Every ROB and write-buffer entry (160 in all) has an issue state: idle,
waiting for its W data, ready, in flight, parked with the reason of its
refusal, or done. Every ID slot (32 for reads and 32 for writes) has a
pointer to its oldest entry that has still to be issued, and only the entry
at a pointer can be issued, so the requests of one ID leave in sequence
order. The issue side decides only from registered state. It is a short
pipeline of four registers, with a fifth that holds the MSHR credit:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - What is decided in front of it
   * - Answer register
     - Nothing. ``tp_rsp_*`` is registered as it arrives, and in the next
       cycle the answer updates the entry's state and reason, the slot's
       pointer, the PARTID counts and the in-flight count.
   * - MSHR credit
     - Each PARTID's in-flight count as it will be in the next cycle is
       compared with ``mshr_alloc_avail``, and the result is taken with
       ``mshr_alloc_ok``.
   * - Named PARTID
     - A round-robin over the PARTIDs that have waiting entries and may
       issue names one of them.
   * - Pick register
     - A round-robin over the named PARTID's entries that sit at their
       pointers and may go, retries first with the four-retry rule, picks one
       entry. That entry is in flight from the next cycle on.
   * - Request register (``ig_req_*``)
     - Takes the pick register, or a fresh read straight from the AR skid
       head. The line RAM of the read side or the line and data of the write
       side are read with the pick register's index in the same cycle.

The PARTID level works from six registered counts per PARTID, one for each
way an entry can wait: ready (new requests), reads parked on ``NACK_MSHR``,
whole-line writes parked on ``NACK_MSHR``, entries parked on ``NACK_WBB``,
entries parked on ``NACK_TGT`` or ``NACK_LINE``, and entries parked on
``NACK_ORDER`` or ``RETRY``. The counts change only on four events, each at
most once a cycle: a read allocated as ready, a write whose burst is
complete, an answer that parks an entry, and a pick. A pick is taken off its
count one cycle late, from the pick register, because the class of the
picked entry is known only at the end of the entry round-robin and the count
adders did not fit behind it. A count is therefore never below the entries
it stands for, and for one cycle after a pick it can name a PARTID that has
nothing left, which costs one empty naming. A PARTID may be named
when one of its counts is non-zero and the level that count waits for is
present: ready entries and the PARTID is not held, parked reads and MSHR
credit, parked whole-line writes and ``mshr_fq_ok``, ``NACK_WBB`` entries and
``mshr_wbb_ok``. The last two counts need no level. An entry parked on
``NACK_TGT`` or ``NACK_LINE`` may go once a line event has been registered
for it or its back-off has run out, so ``mshr_line_event`` lets it go from the
next cycle and does not reach the entry round-robin directly. The round-robin moves
past the named PARTID in every cycle in which the entry level was free to
pick, whether or not it picked.

Of the ports of ``bll_mshr`` only ``mshr_fq_ok`` and ``mshr_wbb_ok`` reach
the entry round-robin, in the cycle they arrive. Taking them registered cut
that path, but entries then went on levels a cycle old, and three saturating
PARTIDs under their read regulators lost enough issue cycles that a read
bucket filled (``test_regulator_three_rates``), so the levels are used as
they arrive.

The counts also hold entries that wait behind an older entry of their slot
and parked entries whose back-off has not run out, so the named PARTID can
have nothing that may go. The entry level then picks nothing, the cycle is
free for a fresh read, and the PARTID is marked dormant. A dormant PARTID is
not named again until something that can let one of its entries go has
happened: one of its entries reaches its pointer, one of its entries at its
pointer becomes ready or is parked, its MSHR credit rises, or a level that
one of its counts waits for rises (``mshr_fq_ok``, ``mshr_wbb_ok``, a line
event or a back-off tick, the end of the read throttle). Such an event ends
the dormant spell from the next cycle, and when it comes in the cycle of an
empty naming of the same PARTID it wins over the new mark, so no change is
ever missed. Each such change costs at most one naming that finds nothing. For example, eight MSHR-bound
PARTIDs that each have a read parked without credit at the head of an ID and
a younger read parked on ``NACK_ORDER`` behind it are named once each and
then stay dormant until their credit returns, so a ninth PARTID's table
requests take every other cycle after the first round.

The entry level compares each entry's PARTID with the named one. The MSHR
credit and the hold of the named PARTID reach it as two single bits, so no
entry looks up a per-PARTID vector. An entry sits at its pointer when its
own at-pointer flag is set. The flags are set and cleared by the same moves
that change the pointers, each of which names the entry it leaves and the
one it reaches, so no entry is compared with the 64 pointers and no slot is
searched for.

A pointer moves in these cases, at most one forward step per slot in a
cycle:

#. A pick steps the pointer to the next entry of the slot one cycle after
   the pick, from the pick register, if the pointer is still at the picked
   entry. A slot therefore issues from the table at most every other cycle.
#. A done entry at a pointer (accepted while the pointer was held back, or
   never to be issued) is found by a search that is registered, and the
   pointer steps over it in the next cycle if it is still at the pointer and
   still done.
#. The release of the entry at a pointer steps it.
#. The registered answer of a refusal (a NACK, or a ``RETRY``) for an entry
   at or older than the pointer, as the forward moves of that cycle leave
   it, pulls the pointer back to the refused entry. This overrides a forward
   step of the same slot in that cycle. A slot without a pointer keeps the
   sequence number of its next request, which is younger than every entry of
   the slot, so a refusal in such a slot always sets the pointer.
#. An allocation sets the pointer of a slot that has none after the moves
   above, except for a read that takes the direct path.

A fresh read at the AR skid head goes straight into the request register
when its slot has nothing waiting and is not the slot of the request in the
pick register, its PARTID is not held, the read side is not throttled, and
the answer register does not hold a refusal of its slot. It goes when the
pick register is empty. When the pick register holds a request, the fresh
read goes first only if its PARTID is quiet (all six counts are zero) and
the previous fresh read did not already go ahead of the pick register.
While that once flag is set and the pick register is full, a read of a
quiet PARTID stays at the skid head for the cycle, and goes ahead in the
next one. Any other read
that cannot go is allocated as ready and issued from the table. An unloaded
read thus still takes 2 cycles from the AR handshake to the tagpipe, and a
quiet tenant's fresh reads take every other issue cycle beside a busy table,
each waiting at most one cycle when they come no faster than that.

For example, PARTIDs 2 and 9 have parked retries that may go and PARTID 5,
which has nothing waiting, has a fresh read at the skid head. The pick
register holds a retry of 2. The read of 5 goes into the request register
first, the retry of 2 follows in the next cycle, and the PARTID level names
9 and 2 in turn meanwhile. A second read of 5 at the skid head in that next
cycle waits there and goes in the cycle after.

A request from the table reaches the tagpipe later than before. The cycles
are counted from the answer in cycle c, from the allocation in cycle a, or,
for a read parked on ``NACK_MSHR`` that waits for credit, from the cycle m in
which ``mshr_alloc_avail`` first gives an MSHR that its PARTID has not
already used:

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Step
     - Retry
     - Ready entry
     - Retry on credit
   * - Answer registered, entry parked at the end of the cycle
     - c + 1
     -
     -
   * - Credit register set, dormant spell ended
     -
     -
     - m + 1
   * - Counts show the entry, PARTID may be named
     - c + 2
     - a + 1
     - m + 1
   * - Entry picked
     - c + 3
     - a + 2
     - m + 2
   * - ``ig_req_valid``, at the earliest
     - c + 5
     - a + 4
     - m + 4

The answer register opens a window of one cycle, and the pick register
holds one request more, so some requests are picked on state that does not
yet show an answer. The rules below keep that safe.

* The answered entry stays in flight until its answer is processed in c + 1,
  and an entry in flight is never picked. It cannot go twice.
* A younger request of a refused slot can be picked in c or c + 1, or already
  sit in the pick register. It reaches T4 after the refused one and is
  refused there with ``NACK_ORDER``, because every NACK, and a ``RETRY`` of a
  write, puts the refused request in its slot's refusal list at T4 (see
  Per-ID order). From c + 2 the slot's pointer is at the refused entry, and
  it waits at each younger entry still in flight until that entry's answer
  has arrived. At most two requests of a slot that are younger than a
  refused one reach ``ig_req`` after the refusal and before the retry. The
  list keeps every refusal of the slot that still waits, so this also holds
  when several late ``RETRY`` answers of one slot overlap. A read retried
  after ``ECC_INVAL`` blocks nothing at T4, so such younger reads may be
  accepted first, which the ROB allows.
* A PARTID whose read is parked on ``NACK_MSHR`` without credit is held from
  c + 2, when the count shows the read. Its new requests picked in c and
  c + 1 still go to the tagpipe, so at most three new requests of the PARTID
  reach ``ig_req`` after the answer that parked the read.
* The in-flight count of a PARTID covers its requests from the pick (or the
  direct path) until their answer is processed. A request is counted one
  cycle longer than before, which can only hold back a retry.
* The write side takes ``ACCEPT`` from ``tp_rsp_*`` in cycle c for its B.
  It registers the answer and then the B response, so the B handshake comes
  at c + 2 at the earliest, after the issue side has marked the entry done
  at the end of c + 1. No entry is released while the issue side still has
  it in flight.
* A line event counts for a request parked on ``NACK_TGT`` or ``NACK_LINE``
  when it falls in the cycle before the answer, in the answer's cycle or in
  the cycle the answer is processed.

A PARTID that uses all the MSHRs it may take (an srv aggressor at 0.32 lines
a cycle needs all 64) would still waste slots. Its MSHR-available flag is set
one cycle after an MSHR frees and clears only when a retry allocates at T4,
six or more cycles later, and the retries issued in between are refused
again. To avoid this, ``bll_mshr`` gives a registered count per PARTID of the
MSHRs it may still take (saturating at 7), and the issue side counts per
PARTID its requests in flight as above. A retry after ``NACK_MSHR``, or a new
request of a held PARTID, is picked only while that count is below the
available count. With this, a miss costs two tagpipe slots also when the
tenant is MSHR-bound.

The credit is held in a register, because ``mshr_alloc_avail`` comes late in
the cycle and its compare in front of the PARTID round-robin did not fit in
one cycle. In each cycle the register takes, for every PARTID, ``mshr_alloc_ok``
and the compare of ``mshr_alloc_avail`` with the in-flight count that the
picks, the direct path and the answers of the cycle leave. The in-flight side
of the credit is therefore exact and the MSHR side is one cycle old. The
answer of an allocation at T4 in cycle c leaves the in-flight count in
c + 2, and ``mshr_alloc_avail`` shows the MSHR as taken from c + 2 as well,
so the register overstates the credit by one in c + 2. The same happens for
one cycle after another PARTID takes a shared MSHR. A request let through in
such a cycle is refused with ``NACK_MSHR`` at T4 unless an MSHR has freed by
then, and it is parked and retried as usual. A credit that returns one cycle
late costs one cycle. The dormant spell ends on the register's input, so the
spell and the missing credit end in the same cycle, and a PARTID that waited
only for credit is named in the next one (the last column of the table
above). An empty naming in the cycle before the rise loses to the wake-up
like any other, so a return of credit is never missed.

Ingress holder at T0
~~~~~~~~~~~~~~~~~~~~

The skid in front of T0 becomes a two-entry holder whose entries can leave
in either order. Its ready to the ingress is registered and is high while at
most one entry will be held after this cycle, as the skid's was. T0 evaluates
the interlock for both entries. The older is granted if it is eligible. If it
is not, the younger is granted when it is eligible and holds another ID slot
than the older. The compare includes the write bit, so a read and a write
never count as one slot. Requests
of one ID therefore still reach T4 in sequence order, and the refusal lists
and the issue pointers see no change. The older entry keeps its place and
is evaluated first again in the next cycle.

For example, an aggressor read to set 804 waits at T0 because a fill of set
804 is in T3. The victim read behind it, to set 811, is granted in the same
cycle and reaches T4 four cycles later, while the aggressor read goes once
the fill's row write has left the queue.

T0 sources and fill passes
~~~~~~~~~~~~~~~~~~~~~~~~~~

Lock passes come first because they own their set and end a wait that holds
a write's B. Internal operations are rare and come next. The ingress goes
ahead of fill passes while the fill queue has room, because a fill pass that
waits a few cycles costs nothing as long as the fill queue does not fill up:
the MSHR is already free at the last R beat. ``bll_mshr`` gives the tagpipe a
registered flag that is set while the fill queue holds 6 or more entries.
While it is set, fill passes go ahead of the ingress, and the ingress is
granted anyway after three cycles in which it was eligible and lost.

While the flag is clear, the head of the fill holder still goes ahead of the
ingress once it has been eligible and lost four cycles in a row. Without this
an all-hit stream of other tenants at one request a cycle would hold a fill
without bound, and the read targets of its line with it, because the fill
queue would never reach 6. The aging costs the ingress at most one cycle in
five, and only while a fill waits. With
fill passes granted up to once a cycle and 2 entries of slack, we expect the
queue to drop below 6 before it is full, so that the last R beat of a memory
read is not held and the miss bandwidth of 0.32 lines a cycle is kept. The
miss and writeback bandwidth tests check this.

We did not choose the victim at the miss lookup. The victim would be chosen
about 200 cycles before the fill on flags and replacement state that change
meanwhile, and the way would have to stay reserved for that time, which takes
capacity from every tenant of the set and adds a reservation check to every
lookup. A miss keeps its two tagpipe slots.

Data banks
~~~~~~~~~~

Each bank keeps two operation queues: reads (hit reads and scrubs) and
updates (writes, fills and victim read-outs). The rules are:

#. A new operation goes into the update queue, whatever its kind, when an
   update of its set and way is queued or in progress in the bank, and so
   stays behind it in serialization order. Otherwise reads go into the read
   queue and updates into the update queue.
#. An update does not start while the read queue holds an operation of its
   set and way.
#. The bank starts the head of the read queue first. After four reads have
   started in a row while an update waited, the head of the update queue goes
   next, subject to rule 2.
#. A fill whose line-buffer data has not arrived is not started, and reads go
   on meanwhile.
#. A fill that has been started but whose port request has not yet been
   granted gives way to a read (a hit read or a scrub). In a cycle in which
   the head of the read queue could start, the read starts instead and the
   fill goes back to waiting at the head of the update queue. The fill stays
   started and keeps its update-queue entry, so a victim read-out it has done
   is not repeated, and rule 1 still sends every new operation of its set and
   way to the update queue. The fill does not ask for the port in a cycle in
   which it gives way. From the grant until its last row is written it holds
   the bank.
#. A fill gives way to at most four reads, counted from when it first
   started. After that it holds the bank until the port grants it. Rule 3 is
   unchanged, and its count restarts when the update leaves the queue.

A hit read queued before a fill that evicts its way is either in the update
queue ahead of the fill or in the read queue, where rule 2 makes the fill
wait, so it still reads the old data. A read that matches only an earlier
read of its way stays in the read queue, which keeps their order by itself,
so repeated reads of one line do not wait behind fills of other ways.

Rules 5 and 6 keep hits from waiting for the other banks' use of the port.
Take edge, where a line is four port cycles. A fill reaches the head of
bank 1 while bank 0 writes a line from the port and bank 2 also waits for it,
and a hit read arrives at bank 1 in the next cycle. The read starts at once,
with the first row it read from the bank inputs, and the fill asks for the
port again once the read has left the sequencer. Without rule 5 the read
would wait for the rest of bank 0's line, all of bank 2's and the fill's own
four rows, up to 12 cycles. A hit now waits only for a fill that is writing
its rows (from the grant to its last row write, 5 cycles in edge and 3 in
srv) or for one that has used up its four reads.

The port is idle in a cycle in which a fill gives way only when no other
bank's fill asks in that cycle. A fill that gives way can also lose its
round-robin turn at the port, up to once for each of its four reads, so a
fill's wait at the bank grows from about 26 cycles to about 74 in edge, and
from 18 to 42 in srv, when hits arrive on each of its port turns. The port
loss did not show in measurement: the edge miss rate stays at 0.250 lines a
cycle (``make test VARIANT=edge TESTS=test_miss_bandwidth``), and the edge
aggressor of the isolation tests at 0.249 and 0.250. Giving way only while
the port serves another bank's line would remove both costs, but it was not
measured against the tenant's latency, which has little margin in edge.

A fill asks for the port only while the bank is quiet, that is with no
corrected row pending and no read that may correct a row in the register or
check stage. A read that the fill gave way to therefore has its corrected
rows written before the fill's first row write is decided, and the two never
meet at the bank.

Each queue has the depth of the old single queue. The almost-full flag that
stops T0 for the bank is set when either queue has fewer free entries than
the operations T0 to T4 can still bring, where T0 is the request granted in
the cycle the flag stops. Counting T1 to T4 alone lets one operation too
many through. Each queue thus takes the whole
in-flight margin on its own, which it needs, because every operation in T1 to
T4 can be bound for the same queue.

The bank sequencer decides one row access a cycle, and a register stage puts
it on the macros in the next cycle. We register it because the enable, write
enable and address reach every macro of the bank (64 in srv, 32 in edge), and
no logic can sit in front of such a net. The row is checked in the cycle it
leaves the macros. To keep the hit latency, a hit read or scrub that reaches
an empty read queue in a cycle without a decided access reads its first row
straight from the bank inputs. If the sequencer starts that read in the next
cycle, it takes the row and goes on with the second one, and otherwise the row
is dropped. A read or merge of a line whose rows are still in the register or
check stage waits until they are checked, so a corrected row is written back
before its line is read again. A fill asks for its line buffer one cycle after
it reaches the head, from a wait state, which keeps the queue choice off the
line-buffer read port.

For the same reason the waiting fill decides to give way from a register. It
is set when, in the cycle before, a read was at the head of the read queue or
arriving there and the bank had room to start a hit read (no fix pending, room
for a log entry and an invalidation, and a free return slot). The port request
thus sees only flops. When the read cannot start after all, for instance
because its line is still in the check stage, the head goes back to the fill
for the next cycle, in which it asks for the port. Such a cycle does not count
towards the four reads of rule 6. The fill keeps a started bit and a count of
the reads that started after it, both cleared when it writes its last row.
The count needs no check of its own in the idle state, because the rule 3
count has also reached four by then and the fill goes next.

The way and op of a fill come from the T4 victim choice late in the cycle,
and each bank's queue choice compares the way with every queued key. The
data unit therefore gives each bank its own copy of ``dop_way`` and
``dop_op``, ANDed with the bank's select from ``dop_set``, so the decision's
output drives four gates instead of every bank's loads. In the srv slice
synthesis that one net had cost about 500 ps.

R channel
~~~~~~~~~

The next burst is picked among ROB heads whose first row has arrived and
waits in the next-burst register. Each PARTID has a registered bit that is
set when it had such a head in the previous cycle, or when the first row of
one of its heads arrived in that cycle. A round-robin over those
bits names the PARTID whose turn it is, and the entry round-robin picks among
that PARTID's heads. Because the bits are a cycle old, the named PARTID can
have no head left, and the pick then goes to the entry round-robin over all
heads, so that no cycle is lost. One entry pointer is shared by both picks. A
beat that arrives for the head of an idle R channel still goes straight to
the R queue, which keeps the hit latency.

A picked burst is not committed. It is taken on only when it leaves the
next-burst register for the beat path, under the room rule below, and until
then the pick is made again in every cycle. A head whose PARTID gets the turn
in the meantime therefore replaces it. The PARTID turn moves past the named
PARTID, and the entry pointer past the picked entry, only when a burst is
taken on. The entry is marked started in the next cycle and is held out of
the pick until then.

When the first row of a head arrives for a PARTID that had no head waiting,
the burst in the next-burst register is not taken on in the following cycle.
That burst was picked before the new head could be seen, and the pick in the
held cycle already has the new PARTID bit, so it replaces the burst if the
new PARTID has the turn. The hold costs one R cycle for each such arrival
while another PARTID streams. A PARTID that reads alone loses no cycle to
it, because a burst waiting in the register already sets its PARTID's bit.

RREADY arrives too late in the cycle to steer the pick, so the pick guesses
the take from registered state. It assumes a take when the burst in progress
has ended and the beat stage and R queue hold fewer than two beats, or two
beats with RREADY high in the previous cycle. For an assumed take the pick
leaves out the waiting entry and searches from the pointers that the take
will set. A wrong guess never sends a wrong burst. If RREADY refuses an
assumed take, the register keeps its burst for that cycle. If a take was not
assumed, the register is empty for a cycle, because its pick may have named
the entry just taken. That gap costs R cycles only between bursts of a
single beat. The hold above is registered, so the guess takes it into
account.

With two PARTIDs that both have heads waiting, the bursts therefore
alternate between them, whatever the number of heads each one has. A
streaming tenant with 60 reads in the ROB and a quiet one with two get one
burst each in turn, and the quiet tenant's read waits for at most one burst
of the other.

Beats leave through a beat stage and a four-beat R queue. A burst is taken on,
from the next-burst register or by an incoming beat, only while the beat
stage and the R queue hold at most one beat besides the one that RREADY takes
in that cycle. With RREADY high the queue never holds more than one beat, so
the rule costs nothing there. While the master holds RREADY low, the queue
fills with the bursts already taken on, and the waiting burst stays in its
register, where a later pick can still replace it.

The bound is counted on R. From the cycle in which a head's first row
arrives, at most one burst of another PARTID may be presented on R for the
first time before the head's own burst. A burst whose first beat is already
on R in that cycle is not counted. A row arrives in the cycle in which it is
written into the ROB, which for a data-unit row is its ``dt_rd`` cycle and
for a fill row the cycle in which it leaves the skid buffer. A burst taken
on from the next-burst register in cycle c reaches R in c+2.

Take the case where PARTID 3 streams two-beat bursts in srv with RREADY
high, so that one is taken on every second cycle. The first row of a PARTID
1 head arrives in cycle c, and a PARTID 3 burst was taken on in c-1, which
reaches R in c+1 and counts. The next PARTID 3 burst, picked in c, would be
taken on in c+1. The hold keeps it back, the pick in c+1 sees the PARTID 1
bit and replaces it, and the head's burst is taken on in c+2, after one
further burst. When the PARTID 3 bursts are taken on in c and c+2 instead,
the hold has no effect, because the second beat of the burst taken in c
fills c+1. The pick in c+1 again replaces the burst waiting for c+2.

Now let RREADY fall while R shows the last beat of burst A, with burst B
behind it and burst C picked in the cycle before. The queue then holds three
beats, so C is not taken on and stays in the register. A hit of PARTID 1 that
arrives during the stall reaches the register two cycles after its row and
replaces C. When RREADY rises, A and B leave and the hit goes next, after
one further burst (B).

The guess does not steer the pick logic itself. We make the whole pick
twice in every cycle, once with the current pointers and every ready head and
once as for an assumed take, and the guess only selects which result is
loaded into the next-burst register. Both picks need only the registered
pointers and the entry state, so the guess and its fanout to every mask and
request bit stay off the path through the two round-robins. For the same
reason the picked entry's fields are looked up for all four grants (the
PARTID's heads and all heads, for each outcome), and the turn and the guess
then select among those few bits rather than among 128 grant bits. This
doubles the picks and makes four field lookups out of one. In the srv
synthesis of ``bll_ingress`` the R channel grows from 47,782 to 56,473 cells,
and its worst path goes from -550 ps to +36 ps.

The ROB RAM has one write port, shared by the data unit and the fill queue,
and the data unit goes first. A row here is one R beat wide (256 bits in srv,
128 in edge), so a line is two rows in srv and four in edge. The rows a burst
reads are worked out when its ROB entry is allocated, from the start offset,
length, size and burst type, and are kept with the entry. The data unit sends
every row of a hit line, and each takes a write cycle. The fill queue sends
only the rows that the burst reads (Target service, below), and each of them
takes a write cycle. When such a fill row is written, the rows that the burst
does not read are marked present in the same cycle. They thus cost neither a
ROB write cycle nor a line-buffer port cycle.

We mark those rows on a fill beat and not at allocation, because a ROB entry
is released only once every row is present. An entry served by a hit still
receives its unread rows from the data unit, and marking them early would let
such a row land in a reused entry. An entry has exactly one source, the data
unit or the fill queue, as the target service describes. For example, a
16-byte edge read at offset 0x20 reads row 2. Its one fill beat writes row 2
and marks rows 0, 1 and 3 present. Before this rule a streaming tenant's
16-byte reads in edge spent four write cycles per line, and at 0.15 lines a
cycle the write port was busy in every cycle.

A fill row waits in a one-entry skid buffer in front of the write port
until a cycle without a data-unit beat. Hits alone can keep the port busy,
for example two edge tenants that each hit at 0.25 reads a cycle write four
rows per read. The ingress therefore counts the cycles in which the fill row
at the skid head waits. After 15 such cycles it throttles the read side
until the row is written. While throttled, the issue side picks no new read,
neither a fresh read at the AR skid head nor a ready read from the entry
table. Parked reads may still retry and writes are issued as usual. The
data-unit beats then stop once the reads already sent to the tagpipe and the
retried ones have returned their rows. Every ROB entry receives its rows
from the data unit at most once, so a fill row is written at most
16 + 128 x 4 = 528 cycles (edge) or 16 + 128 x 2 = 272 cycles (srv) after it
reached the skid head. With few reads in flight, as under the hit streams
above, the wait is a few tens of cycles.

Target service
~~~~~~~~~~~~~~

A closed fill-queue entry sends each of its read targets the rows that the
target's burst reads, and nothing more. The rows travel with the read. The
ingress keeps them beside the ROB entry's line address and sends them as
``rows`` with every issue of the read, the tagpipe carries them to T4, and
ALLOC_READ or ADD_READ hands them to ``bll_mshr_lb``, which stores them next
to the target's handle. They belong to the read and not to the line, so every
target keeps its own rows, whenever it joined. We did not look them up in the
ROB at service time, because that would put a 128-way mux in the ingress in
front of the line-buffer read address, and a lookup at T4 would lengthen the
T4 paths into the MSHR unit, which already fail timing.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - State
     - Unit
     - Content
   * - Row field of the line RAM
     - ``bll_ingress_read``
     - The ROB entry's rows beside its line address (128 x 2 bits in srv,
       128 x 4 in edge), read with it for every issue
   * - ``rows`` in the request holder and T1 to T4
     - ``bll_tagpipe``
     - The issuing read's rows, zero for every other request
   * - ``target_rows``
     - ``bll_mshr_lb``
     - Rows of each target slot, written with its handle (72 x 8 x 2 flops in
       srv, 72 x 8 x 4 in edge). It is kept apart from the handles, because
       the two together would pass the 4,096 bits above which an array goes
       behind a RAM wrapper.
   * - Service register
     - ``bll_mshr_lb``
     - Valid bit, line buffer, handle and the target's rows not yet read

The service holds one target at a time. A target is loaded in a cycle in
which the service register is empty or its target reads its last row. The
round-robin over closed entries with a non-empty target list picks an entry,
the top target of its list (slot ``count`` - 1) is loaded with its handle and
rows, and ``count`` drops by one in the same cycle. In every later cycle in
which no write-through copy holds the port and the read FIFO has room (FIFO
entries plus the read stage below 4, as before), the port reads the lowest
row still set in the register and clears it. The read of the last set row
empties the register. The row's data leaves the RAM a cycle later and is
picked byte by byte from the merge and fill copies by the buffer's mask, and
it goes into the FIFO with the handle, the row number and the buffer's error
flag. ``lb_tgt_empty`` is set for a buffer only when its count is zero and
the service register holds none of its targets, so an entry cannot retire
while its last rows are still being read.

A closed entry retires in the first cycle in which three things hold: its
targets are served (``lb_tgt_empty``), ``dt_fill_done`` has arrived if its
fill installed the line, and its write-through copy has ended if it has one.
Its line buffer is then free for the next allocation. An entry has a copy
when its fill did not install the line and its buffer holds merged bytes (a
bypassed whole-line write, a bypassed fill with merged writes, or the merged
bytes of a failed fill). The copy engine takes one entry at a time, the
lowest closed entry with a copy still to start, at the earliest in the cycle
after FILL_DONE. From the next cycle it reads every row of the buffer on the
service port, one a cycle, and the service waits while it does, also in the
middle of a target. The copy ends when the assembled line has been written
into the entry's writeback-buffer entry. Without the copy condition a
bypassed whole-line write, which has no target and shows ``lb_tgt_empty``
at once, could retire before its copy read the buffer, and an ALLOC_LINE
that took the buffer would send part of its own line to memory as the
first one's.

The load takes a cycle of its own, so that the 576-way target mux ends in a
register, as the handle mux did before, and stays off the RAM read address.
It costs one cycle when the service starts from idle and none between
targets, because the next target is loaded in the cycle of the last row.

For example, an edge entry holds target A (row 1) in slot 0 and target B
(rows 2 and 3) in slot 1, and its FILL_DONE is at T4 in cycle c. In c+1 the
entry is closed and picked, and B is loaded (count 1). The port reads row 2
for B in c+2, and row 3 in c+3, when A is loaded (count 0). It reads row 1
for A in c+4. From c+5 the register is empty and the buffer shows
``lb_tgt_empty``, and the entry retires once its bank fill write has also
ended. The old service took eight port cycles for the two targets, and this
one takes three. In general an entry costs as many port cycles as its targets
have rows together, and a row that two targets read is read once for each.

Rows are read in ascending order, not in burst order. The R channel checks
the row of every beat, so a burst whose first beat is in a later row starts
when that row arrives and reads the earlier ones from the ROB. These are the
cases that the rule has to keep right:

* *WRAP from mid-line.* The rows are those of the wrap container. A 32-byte
  WRAP of 16-byte beats at 0x30 in edge covers 0x20 to 0x3F, so rows 2 and 3
  are sent, in that order, and the burst starts from row 3 one cycle after
  row 2 arrived. A 64-byte WRAP reads every row.
* *FIXED and narrow bursts.* A FIXED burst has one beat, because a longer
  one is an error burst (interface document, Bursts and sizes), and it
  reads the row of its start address. A narrow INCR
  burst reads the rows from its aligned start to its last byte, so eight
  4-byte beats from 0x1C read rows 1 to 3 in edge and rows 0 and 1 in srv.
  A burst with a decode error is never issued and becomes no target.
* *Late targets.* A target cannot join after the service of its entry began.
  The service starts only on a closed entry, the entry closes when its fill
  pass passes T4, and from then on a lookup of the line either hits the
  installed line or gets ``NACK_LINE``. A target that joined while the MSHR
  waited for memory, or while the entry waited for its fill pass, brought its
  own rows with ADD_READ. An ADD_READ to the buffer of a closed entry is an
  assertion failure. If the installed line leaves the tags while the entry
  still serves its targets, because ``ECC_INVAL`` removed it after an
  uncorrectable word or a later fill evicted it, a lookup of the line misses
  the tags, matches the closed entry and gets ``NACK_LINE`` (Lines in
  flight). It is retried after the entry has retired, misses again and
  allocates a new MSHR, so the line never has two entries.
* *Memory errors and poison.* The error flag sent with each row is the line
  buffer's (read error or poison anywhere in the line), not the row's. Every
  target has at least one row, so it still gets SLVERR on every beat when the
  bad word is in a row it does not read. The bank fill write reads every row
  through the data unit's port, and a write-through copy reads every row on
  the service port, so neither sees a skipped row.
* *ECC refetch.* A hit on a clean line with an uncorrectable word returns no
  beat, and the retried read misses and becomes a target with its entry's
  rows, once any closed entry of the line has retired. A hit on a dirty
  line sends every row with the error. Neither case gives one ROB entry
  beats from both sources. A line installed by a fill whose targets skipped
  rows holds every row in the bank, so a later uncorrectable word there is
  the bank's own and is handled as for any hit.
* *Several targets of one line.* They are served one after another, the
  latest first, each with its own handle and rows, and their beats are not
  interleaved. Each ROB entry marks only its own unread rows.
* *Writes.* A write never becomes a target. MERGE_WRITE puts its bytes into
  the line buffer and ALLOC_LINE starts with an empty list, so a whole-line
  write miss with no read joined takes no service cycle at all. A read target
  that reads a row with merged bytes gets them through the byte pick above.

On the ingress side every fill beat names a row that its entry reads, which
is asserted. A fill beat therefore always takes a ROB write cycle and waits
for a cycle without a data-unit beat, under the fill-stall throttle that the
R channel section describes.

Cases for review
~~~~~~~~~~~~~~~~

These cases are given with the cycle of each step. A lookup granted at T0 in
cycle c is in T1 at c+1 and decides at T4 in c+4. Its row write is in the
write stage at c+5 and in the bank's tag-write queue from c+6.

*Same-set hit and fill back to back.* A victim read of line A in set S is
granted in cycle c and hits way 3. A fill of line B into S is at T0 in c+1.
The fill is a tag writer, so it waits for the read in T1 to T4 and for the
read's replacement row in the queue. The read's row write drains at the
latest when the fill asks for it (a queued write that a waiting lookup needs
takes the bank first), so the fill is granted at c+7 or later and decides on
a row that has way 3 near. If the order is reversed, the fill granted at c
makes the victim read wait until c+7 at the earliest, and the read then
sees B installed.

*Two reads of one set.* A victim read of line A in set S is granted in c. An
aggressor read of line B in S is granted in c+1. Both hit. The aggressor read
took the replacement row of S at T1 (c+2) from the bank, which does not have
A's promotion. At c+4 T4 writes A's row, and T4 copies it into the aggressor
read, which is then in T3. At c+5 the aggressor read builds its row from that
one, so both promotions are kept. Had the aggressor read been granted at c+3,
it would be in T1 when T4 writes A's row at c+4. It then takes T4's row at T1,
ahead of the queue and the write stage, whose rows are older.

*A NACKed retry meeting a fill.* An aggressor read of line B in S is NACKed
at T4 for want of an MSHR and parked. When an MSHR frees, it becomes a retry
candidate of its PARTID and is issued when the PARTID arbiter names the
aggressor. A fill of line C in S is at T0 at the same time. With the fill
queue below 6, the retry is granted first (both are eligible), and the fill
waits for it in T1 to T4 as for any lookup of S. If the fill is granted
first, the retry is a read and waits for the fill as a tag writer, then sees
C installed. Neither order lets the retry see a stale tag.

*Forced fill passes at a full fill queue.* Eight memory reads complete within
a few cycles and the fill queue reaches 6. The flag is set, and fill passes
take T0 whenever they are eligible, with one ingress grant in every four
eligible cycles. The fill holder is in order, so a fill that waits on its
set also holds the fills behind it, and the ingress uses those cycles. The
queue falls below 6 and the ingress is ahead again. An MSHR whose last R beat
arrives while 8 entries are held waits for the fill queue as before.


Ordering and hazards
--------------------

T4 is the serialization point. Two requests to one line take effect in the
order in which they pass T4, and everything behind T4 (data banks, line
buffers, writeback buffer, write records) keeps that order for a line. The
port-level outcomes that follow are tabulated in the interface document,
Ordering and outcomes. The protocol models document describes the Murphi
models that check these rules and what their writers had to settle.

Per-ID order
~~~~~~~~~~~~

The ROB returns reads of one ID in AR order, and the ingress returns B in AW
order. Each request carries a per-ID sequence number, and T4 keeps a refusal
list for every ID slot ({write, slot}, 64 in all). The list holds the
sequence numbers of the slot's refused requests that still wait for their
retry to be accepted, oldest first. Its first entry is the head. No request
of a slot may be accepted while an older refused request of the same slot
waits. T4 keeps this rule by answering ``NACK_ORDER`` to every request of
the slot whose sequence number is not the head, as long as the list is not
empty. The ingress never sends a write that is older than the head, so a
write that is not the head is a younger one. A read can be older, when it
is retried after ``ECC_INVAL`` while a younger read of its ID waits, and its
``NACK_ORDER`` then puts it in front of the head as below.

Each answer at T4 changes the list of its own slot, and a request at T4 in
the next cycle sees the change.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Answer for sequence number s
     - Refusal list
   * - ``ACCEPT`` or ``ACCEPT_LATE``
     - s is removed if it is the head, and the next entry becomes the head.
   * - ``NACK_MSHR``, ``NACK_TGT``, ``NACK_WBB`` or ``NACK_LINE``
     - s is added if the list is empty. Otherwise s is the head already.
   * - ``NACK_ORDER`` for a read older than the head
     - s becomes the head. A read list keeps one number, so the younger
       read leaves the list and waits in the ingress alone.
   * - Any other ``NACK_ORDER``
     - No change. s is younger than the head, and the ingress retries it
       after the head.
   * - ``RETRY`` of a write (a lock pass after a bad check)
     - s is added in sequence order, in front of the head if it is older.
   * - ``RETRY`` of a read after ``ECC_INVAL``
     - No change. The ROB restores the order of reads, and reads change no
       data.

In the hardware every refusal of a number older than the head puts it in
front, but only the two cases in the table occur. For reads the rule is
therefore looser than for writes: a read that lost its place to an older
one can be passed by younger reads of its ID, which the ROB allows.

A read slot holds at most one entry by construction. A write slot holds at
most nine, one more than the slice has partial-write locks. To see why, take
one write slot and count the entries that a NACK added (N), the entries that a
``RETRY`` added (K) and the slot's writes that hold a lock (L). A NACK adds
only to an empty list, where K is 0 and L is at most 8, so N + K + L is at
most 9 after it. A write takes a lock only together with ``ACCEPT_LATE``.
T4 gives that either with an empty list, where the sum is at most 8 with the
new lock, or to the head, which leaves the list as it takes the lock, so the
sum does not change. A ``RETRY`` releases a lock and adds an entry, which
keeps the sum, and every other answer can only lower it. The list therefore
never holds more than nine entries.

The head of every slot is a valid bit and a sequence number in flops, as the
single blocked entry was before. The 32 write slots have eight more
sequence numbers each, kept in sequence order behind the head, and a count.
That is 9 x 64 + (8 x 8 + 4) x 32 = 2,752 flops per slice. T4 compares only
the head, with the same equality compare as before, so the decision does not
get deeper. The insert position, the shifted list and the next head are
formed from the registers and ``t4_seq`` beside the decision, and the answer
only chooses among them at the end of the cycle. Sequence numbers are 8 bits
and are ordered modulo 256. All entries of a write list belong to writes in
the 32-entry write buffer, whose entries leave with their B in AW order, so
they span fewer than 32 numbers.

Here are three cases with writes of AWID 6 (slot 6).

* W32 and W33 are partial writes to two clean lines. Both get
  ``ACCEPT_LATE`` and hold a lock. W32's check finds a bad word and its lock
  pass answers ``RETRY``, so the list is {32}. W34 is picked while W33's
  check is still running. W33's lock pass answers ``RETRY`` too, and the
  list is {32, 33}. W32's retry is accepted, and the list is {33}. W34
  reaches T4 after that and gets ``NACK_ORDER``. W33's retry is accepted,
  the list is empty, and W34's retry is accepted. With one sequence number
  per slot, W34 was accepted ahead of W33 here, and for writes of one line
  the older data won.
* W40 to W47 are partial writes to eight clean lines and hold all eight
  locks. W48 is a whole-line write miss that finds the fill queue full and
  gets ``NACK_MSHR``, so the list is {48}, and W49 gets ``NACK_ORDER``
  behind it. The eight checks all fail, and their ``RETRY`` answers come in
  the order 45, 41, 47, 40, 46, 42, 44, 43. The list grows to {41, 45, 48},
  and then to {40, 41, ..., 48}, nine entries. The writes are accepted in
  sequence order on their retries, W48 once the fill queue has room.
* The list is {48} and W48's retry is in T2 when W43's lock pass answers
  ``RETRY``. The list becomes {43, 48}, and W48's retry gets ``NACK_ORDER``
  at T4 without changing it. The ingress has pulled the slot's pointer back
  to W43, so W43 goes next and W48 after it.

Parking and wake-up
~~~~~~~~~~~~~~~~~~~

A refused request is parked in the ingress with the reason. Wake-up is by
level, not by event. A parked request may retry whenever the resource it
lacked is available, from the cycle in which its park is registered on. It
needs no event after the refusal.
For MSHRs the level is the per-PARTID "MSHR available" flag from ``bll_mshr``,
and for the writeback buffer its free count. ``NACK_LINE`` and ``NACK_TGT``
requests retry on a fill-queue retirement or after a short back-off. If a
woken request no longer needs the resource (its line was installed meanwhile),
the next parked request still sees the level and goes.

While a PARTID has a request parked for want of an MSHR and its flag is clear,
the ingress issues no new request of that PARTID. A tenant that has used up
its MSHRs therefore spends no tagpipe slots on retries.

Rules settled by the protocol models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Murphi models settled these rules, which the plan left open. Each row
names the case that goes wrong without the rule.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Rule
     - Case without it
     - Unit
   * - A copy from a pinned writeback entry finishes into the MSHR's own line
       buffer and unpins the entry at once. Only then does the MSHR wait for
       a fill-queue entry.
     - A full fill queue waiting for writeback credits and a copy waiting for
       the fill queue hold each other.
     - ``bll_mshr``
   * - A partial write retried after a bad ECC check is put in its ID's
       refusal list again.
     - A younger write of the ID overtakes the retried one.
     - ``bll_tagpipe``
   * - The ECC invalidation after a read hit on a bad clean line is its own
       pass and invalidates only if the way still holds that line clean.
     - A write that hit the line meanwhile is dropped.
     - ``bll_tagpipe``
   * - A closed fill-queue entry matches lookups of its line until it
       retires. The tags answer first, so only a lookup that misses them gets
       ``NACK_LINE``.
     - Lookups are refused for a line that is in the cache, if the entry
       answers first. If the entry of an installed line answers nothing, a
       read retried after an ``ECC_INVAL`` of the line allocates a second
       entry for it.
     - ``bll_mshr``
   * - While any maintenance command runs, allocations within its scope
       bypass, for a clean command as for an invalidating one. A bypassed
       fill with merged writes sends its line to memory on its credit, and
       ``MAINT_DONE`` waits for that B.
     - A write merged into a pending miss before GO is installed dirty after
       the walk of a clean command, and is not in memory at ``MAINT_DONE``.
     - ``bll_tagpipe``
   * - A walk operation that finds a dirty line to clean needs a
       writeback-buffer entry and a write record. Without one it is refused at
       T4, changes nothing and retries when an entry is free.
     - The walk would have to wait at T4 and stall the pipeline, or drop the
       line's data.
     - ``bll_tagpipe``, ``bll_maint``
   * - A read hit does not clear a stash mark itself. A read hit on a
       stashed line asks for a stash-clear internal operation, a tag writer
       that clears the mark only if the way still holds that line marked,
       and which alone counts ``STASH_HIT`` and lowers the stash count.
     - Two reads of different lines of a set, granted two cycles apart, each
       write the whole tag row they read at T1. The second sets the first
       one's mark again, and the stash counters drift.
     - ``bll_tagpipe``, ``bll_stash``
   * - Under the shared-read interlock only the older holder entry, the
       fill holder, internal operations and lock passes reserve a set
       against reads. A tag writer in the younger holder entry does not.
     - A read and a younger tag writer of one ID slot in the holder wait
       for each other. With the write bit in the slot compare this cannot
       happen, so the rule matters only if the slots are merged.
     - ``bll_tagpipe``

Same-set interlock
~~~~~~~~~~~~~~~~~~

Requests are of two kinds at T0. Tag writers are fill passes, writes,
internal operations (stash clears included) and lock passes, and they may
change the tags of their set. Reads change only the replacement state, except
when they correct a tag ECC error. The kind is known at T0 from the source and
the write bit, and it travels with the request through T4, the write stage and
the tag-write queue, where each row write carries a tag bit that is set when
the write comes from a tag writer or changes tags.

A tag writer waits at T0 while any older request of its set is in T1 to T4 or
the write stage, or while any write to the set is still queued. A read waits
at T0 while an older tag writer of its set, or an older request of its own
line, is in T1 to T4 or the write stage, while a row write of the set with
the tag bit is queued, or while a tag writer of its set waits at T0 (in the
older entry of the ingress holder, at the head of the fill holder, as an
internal operation or as a lock pass). For the stash clears only the head of
their holder counts. There is no tag bypass path.

A waiting tag writer therefore reserves its set. Without the reservation,
reads of two lines of one set granted every three cycles would keep some read
of the set between T1 and the write stage in every cycle, and a fill of that
set, with every fill behind it in the fill holder, would wait without bound.
With it the set drains within six cycles plus its queued rows, and the tag
writer is granted. A read already granted is not affected. Without the queue
condition a fill could read a stale tag and evict a line whose dirty bit is
still in the queue. A read that corrects a tag ECC error queues a row with
the tag bit, which holds later reads of the set. A read already in T1 to T3
behind it corrects the same entry itself. The partial-write lock still holds
every request of its set.

The line condition keeps a second request of a line out of T1 to T4, so the
MSHR, fill-queue and write-record CAM results at T3 stay exact without any
forwarding between requests of a line. Two reads of different lines of one
set can now be in the pipeline together, and each writes the whole
replacement row of the set at T4. To keep one read from undoing the other's
promotion, the replacement row is forwarded:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Replacement row of the read
   * - T1
     - The set is compared with the row T4 writes in this cycle, the bank's
       four queue slots and the write stage. T4's row is taken first, else
       the row of the youngest match. It is registered with a select bit
       (32 bits in srv, 16 ways of 2 bits).
   * - T2
     - The row is the registered queue row if there was a match, else the
       bank's output, unless T4 writes a row of the same set in this cycle,
       in which case it is T4's new row.
   * - T3, T4
     - The row moves with the request, and is replaced by T4's new row
       whenever T4 writes a row of the same set as the request advances.
   * - T4
     - The new row is built from the carried row (the hit way near, or the
       insertion and aging of a fill), so it includes every older decision
       of the set.

The forward is 32 bits wide and needs one set compare per stage against T4,
which the interlock already makes, so its cost is small. Tags are not
forwarded, which is why tag writers still hold their set.

Because every row carries all older decisions of its set, a row write of a
set that is already queued replaces the queued row, and its tag bit is the OR
of the two. The bank's queue thus holds at most one row per set, and its
slots may still drain in any order. The one exception is a queued row whose
bank write was decided in the same cycle. It keeps its old row for the bank,
and the new one takes a free slot.

For example, hits of lines A and B of set 804, granted one cycle apart, both
read the replacement row from the bank at T1. When A decides at T4, B is in
T3 and takes A's new row, so B's own row at T4 has both ways near. The two
rows reach the queue one cycle apart, and B's replaces A's if A's is still
queued.

A partial-word write hit on a clean line keeps its set locked at T0 until the
ECC check of the old words. The dirty bit is set only after a clean check. If
the check finds an uncorrectable word, the way is invalidated and the write is
retried, misses and goes to memory as a write-through. Because the set is
locked, no other write can reach the line in between. On a dirty line the set
is not locked, since the line stays whatever the check finds.

Lines in flight
~~~~~~~~~~~~~~~

There is at most one MSHR or fill-queue entry per line. A lookup that misses
the tags but matches one joins it, and read targets are served from the line
buffer, which by then holds all writes merged before the fill.

A fill-queue entry is closed to merging when its fill pass passes T4. It
still matches lookups of its line until it retires, whether or not its fill
installed the line. A lookup that hits the tags is a hit as usual. One that
misses them (bypass, memory error, or an installed line that was invalidated
or evicted while its targets were served) gets ``NACK_LINE`` until the entry
has retired, and is then retried. Without this rule a write could merge into
a bypassed entry after its data had already gone, get OKAY and be lost, and a
read that missed an installed line lost after its fill would allocate a
second entry for the line beside the closed one.

Write records and the writeback buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A writeback-buffer entry holds line data until its last W beat is sent and
then frees. A write record (96 in srv, 64 in edge) holds the line address
from allocation until memory's B. A miss that matches
records is decided by the youngest. If that one still holds full-line data,
the data is copied from it, the entry is pinned until the copy ends and no
memory read is sent. Otherwise the memory read is issued only when no record
for the line is valid, checked at the moment of issue rather than remembered
from a B event. Two records for one line go to memory in allocation order, the
second after the first's B.

A record or writeback entry that a miss is waiting on goes to memory without
tokens. One tenant's regulator then cannot hold up another tenant's miss. A
fill enters the tagpipe only with a writeback-buffer credit in hand, which it
returns if the victim is clean, and a fill is therefore never refused.

The buffer and the records each keep their two lowest free indices in
registers. A WRITE_THRU or EVICT takes the first, and a fill credit takes the
first or, when an operation takes that one in the same cycle, the second. The
T4 operation arrives late in the cycle, so the next pair is picked from the
state at the start of the cycle for no, one and two allocations, and the
operation only selects one of the three. A credit returned at FILL_DONE is
merged in by comparing its index with the selected pair. This relies on EVICT
using ``mshr_wbb_free``, which the unit's checker asserts. A new record marks
the youngest record of its line superseded, so at most one live record of a
line is not superseded, and the new record finds the one it waits for by
matching the line alone, with no priority pick.

The memory write IDs belong to the egress. A write takes the lowest free ID
when it is placed on AW, and the egress keeps the record of each ID and
reports each B by record, read in the cycle of the B handshake. A record is
held for about 217 cycles at the target latency (fill pass, egress, memory),
but an ID only from AW to B, about 197 cycles, and it can carry the next
write in the cycle after its B. The egress reads a write's rows while it
waits for an ID, so the first W beat is ready when AWVALID rises. Srv needs
about 70 records at 0.32 lines a cycle and has 96, and edge about 55 at its
0.25 and keeps 64. A full writeback buffer makes writes urgent only while a
write ID is free, because a buffer that fills while writes wait for IDs drains
no faster without tokens.

The records are compared with three lines side by side: the operation's own
line, the victim line and the line of the fill queue entry that a FILL_DONE
closes. An EVICT and a conversion of kind ConvVictim both write back the
victim line, so the fill queue gives its own line for every kind and the
writeback buffer takes the victim line itself. Each of the three match
vectors is reduced to its own valid bit and record index before EVICT and the
conversion's kind pick one of them. Both settle late in T4, after the victim
choice, so they only reach the last select in front of the record flops and
never the 96-way OR trees. A read link uses the match with the operation's
own line alone, because an ALLOC_READ is never an EVICT or a FILL_DONE. The
victim choice therefore does not reach the blocked MSHRs.

Data banks
~~~~~~~~~~

Each data bank keeps serialization order for every set and way, as
described in Sharing the slice between PARTIDs, Data banks. Operations of
different ways may pass each other. A hit read queued before a fill that
evicts its way reads the old data.


Partitioning
------------

A tag entry holds valid, dirty, stashed, the owner PARTID and the tag, 31 bits
in both variants (the tag is 23 bits in srv and 24 in edge, the owner 5 or 4).
Hits do not change the owner.

Occupancy counts and the ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each slice keeps an exact count of valid lines per PARTID in its ring stop
(``bll_occring``). A count changes at T4, when an install, eviction or
invalidation is decided, not when the tag is written. The quota flags are
registered per PARTID, and victim selection needs only a 32-to-1 flag lookup
per way.

The stops form one unidirectional loop with one registered hop a cycle. A
message carries the origin slice, a PARTID, that slice's count and its base,
the count the origin sent for that PARTID in its previous message for it.
Each stop keeps a view register per PARTID that holds its own count plus the
last counts of the others. The origin's previous message for a PARTID has
been round the whole loop before its next one is sent, so every other stop
last took in exactly the base, and a receiving stop adds the count less the
base to its view. The stops therefore keep no table of the others' counts (in
srv that was 7 x 32 counts of 16 bits in every stop). The origin takes the
base from the count it last sent, which the publish search keeps anyway. The
acknowledged count would be wrong in the cycle where the previous message for
the same PARTID comes back, because it is written only at the end of that
cycle. Because every stop always has
exactly one message of its own on the loop, the ring is always full and needs
no arbitration. A stop forwards every message it receives, and when its own
message comes back it takes it off and puts the next one in the same slot. The
returned count becomes the acknowledged count. The next PARTID is the one
whose count differs most from what the stop last sent for it, found by a
three-stage maximum search (differences, a tree of 32 to 4, then 4 to 1) that
runs all the time. A full argmax over 32 counters does not fit one cycle.

Other stops may be using either the acknowledged count or the one on the
loop, so the slack is kept against both. The stop keeps, per PARTID, the lower
and upper of these two references, updated one cycle after each send. We
delay them on purpose. A message takes two cycles to reach a receiving stop's
view and two more to reach its flags, and the origin must respect the old
acknowledged count until the last stop on the loop has stopped using it. With
the one-cycle delay the origin drops the old reference one cycle after the
last user, and starts respecting a new one before the first user.

The flags are formed in one stage from the view, the count, registered
thresholds and the references, and they reach T4 two cycles after the counts
they were formed from. The stop does not know the two decisions in between,
so it assumes the worst: the requester's tests keep 2 lines in hand against
its ceiling and 3 against its slack, and an owner counts as over only when it
is 2 lines beyond the threshold. The tagpipe then needs no history of its own
decisions. The view registers add the count change of the current T4
decision and the ring update in one step, with the three possible results
computed in parallel and the late T4 signals picking one. A ring update names
one PARTID a cycle, so its three sums are formed once, from that PARTID's
view, and every other PARTID only steps by one or holds.

An apply changes the thresholds one cycle after the new active values appear,
so three T3 samples can still see flags formed from the old values. For those
three cycles the stop masks the over flags, which can only protect lines. The
interface document, Quota view, gives the rules and the bounds that follow.

The view tests and the slack tests are made for every PARTID in every cycle,
and are deliberately not swept. Each flag may miss at most two decisions of
its own slice, which is where the margins of 2 and 3 lines come from. A sweep
that forms one PARTID's flags a cycle would let a flag miss up to
``NUM_PARTIDS`` + 2 decisions. The upward and downward slack tests would then
need 34 lines in hand against a slack of 8, so the slack (and with it
``MARGIN`` and the ceiling bound) could not be kept. The view tests could
take a margin of 34 lines per slice instead of 2, but a PARTID filling its
ceiling would then stop 34 lines per slice short of it, and a PARTID would be
protected up to 32 lines per slice above its guarantee plus ``MARGIN``. The
thresholds stay per PARTID as well. Forming them once per PARTID at an apply
would either spread the apply over ``NUM_PARTIDS`` cycles, which the next
section rules out, or need both at ceiling thresholds stored, which costs
more flops than the adders save.

Waived slack
^^^^^^^^^^^^

The slack of 8 lines costs nothing near a ceiling, but far from it a single
PARTID filling one srv slice at the memory's rate runs into it. Its reference
``A_lo`` is the count of two sends back, so the slice may only grow 5 or 6
lines in about 16 cycles, and at 0.3 to 0.5 lines a cycle it starts recycling
its own lines in an almost empty cache. We waive the upward slack for one
PARTID per slice, the waiver holder, while its view is at least
``WAIVE_MARGIN`` below its ceiling. Its upward flag then trips at ``A_lo`` +
30 instead of ``A_lo`` + 6.

The stop adds a holder register, one more threshold per PARTID (the ceiling
less ``WAIVE_MARGIN`` + 2) and a publish override. The far below and at
ceiling thresholds saturate: a ceiling below ``WAIVE_MARGIN`` + 2 is never
far below, and a ceiling below the at ceiling room is always at ceiling,
so no threshold wraps for a small ceiling. The flag stage forms
three upward tests from ``L - A_lo`` (at least 2, 6 and 30) and the far below
test from the view. The holder moves when its own 2-line test is clear, to
the lowest PARTID whose far below and 2-line tests are both set, through a
32-way priority encoder on registered flags. A separate register holds
"holder differs by more than 8 from what we last sent", and when it is set
the stop sends the holder instead of the search result. The override judges
the counts of the cycle before the send and is registered once, so a waived
install decided in cycle ``t`` can go out in a send at ``t`` + 2.

Why one holder and the override. Growth that the other slices have not seen
is what lets the occupancy overshoot. With the slack of 8 the unseen growth of
a slice is at most 8 lines, so a view is at most ``MARGIN`` low. If every
PARTID could waive, unseen growth could stay unpublished for as long as the
search prefers other PARTIDs, and another slice could then fill up to its own
view of the ceiling with all of it still hidden, 24 lines per slice over the
bound. With one holder and the override, a slice's growth beyond 8 lines is
always recent. A waived install decided in cycle ``t`` is in the count from
``t`` + 1, in the override register from ``t`` + 2, and in the first send from
then on, at the latest ``t`` + ``NUM_SLICES`` + 1. The last stop on the loop
has it in the flags it uses at T4 ``NUM_SLICES`` + 3 cycles after the send,
so from ``t`` + 2 x ``NUM_SLICES`` + 4 on every stop sees the slice within 8
lines again. A holder lets go only with its count below ``A_lo`` + 2, so it
never leaves unseen growth behind.

The ceiling bound then follows in two cases, with ``N`` = ``NUM_SLICES`` and
``M`` = ``MARGIN``. Take an ordinary install decided in slice ``s``.

1. Every other slice is within 8 lines of what ``s`` sees. This is the
   ordinary slack argument, and the occupancy stays at most ``C`` + ``M``.
2. Some slice ``r`` is more than 8 lines ahead. Then ``r`` decided a waived
   install at some ``t_r`` at most 2N + 4 cycles earlier. Its flag was formed
   from a view at most ``C`` - ``WAIVE_MARGIN`` - 2, two decisions stale, so
   ``r``'s view at ``t_r`` was at most ``C`` - ``WAIVE_MARGIN``. Each of the
   other N - 1 slices was at most 32 lines ahead of ``r``, so the occupancy
   was at most ``C`` - ``WAIVE_MARGIN`` + 4M + 1 after ``r``'s install. Up to
   and including ``s``'s install, the N slices decide at most N (2N + 5) more
   installs, in the cycle of ``t_r`` and the 2N + 4 after it. The occupancy
   is then at most ``C`` - ``WAIVE_MARGIN`` + 4M + N (2N + 5) + 1.

``WAIVE_MARGIN`` = 3M + N (2N + 6) makes the second case at most ``C`` + M -
N + 1, under the first. A waived install itself leaves at most ``C`` -
``WAIVE_MARGIN`` + 4M + N, which is below ``C``. In srv ``WAIVE_MARGIN`` is
344 lines (the two cases need 337), and in edge 128 (they need 125).

An apply can lower the ceiling under a holder that was allowed to grow by the
old one, and the second case then has no bound against the new ceiling. So
``cfg_apply`` loads a counter of 2N + 8 cycles, and while it runs the at
ceiling threshold is the ceiling less 2 + 3M. With 32 lines of unseen growth
from every other slice an ordinary install then stays within ``C`` + M, and
by the time the counter ends the growth that the old flags allowed, decided
at most 3 cycles after the apply, is in every stop's flags. Outside that
window the extra margin never applies, so a PARTID filling slowly still
reaches ``C`` - 2.

Hard cases. Two hot PARTIDs in one slice share one waiver, and the one
without it recycles its own lines as before. The override sends the holder at
most every other round, because one round adds at most ``NUM_SLICES`` - 1
installs. In srv a holder filling at about 0.7 lines a cycle or more also wins
the search in the other rounds (its difference covers 13 cycles of growth,
and every other PARTID is bounded at 8), so the other PARTIDs of that slice
are published only when it slows. Their slack is unchanged, so the bounds
hold, but a PARTID may be blocked by its downward slack for longer and lose
candidates. In edge this does not happen. Once counts are quiet the override sends the holder at most
once, so the quiet time of the interface document is unchanged.

Victim selection
~~~~~~~~~~~~~~~~

T4 builds four way masks from the owner field and the flags: invalid ways,
owners over ceiling, owners over guarantee and the requester's own lines. A
priority pick over the masks gives the candidate set, and SRRIP picks the way.
Aging is done in the same replacement write that records the insertion, and a
fill costs one replacement write. The steps and tie-breaks are in the
interface document, Victim selection.

The requester's own lines come last on purpose. Without that class a tenant
that is within its guarantee, in a set full of protected lines, would bypass
forever and its contents would freeze. Replacing its own line leaves its count
unchanged, and no guarantee is reduced.

Stash
~~~~~

``bll_stash`` keeps the stash occupancy of every PARTID in the slice, the
lines it owns there with the stashed bit set. It is an array of 16-bit
counters that T4 moves up and down, and a set of registered room flags that
the tagpipe reads at T3, like the quota flags. The counters also serve
``STASH_OCC`` (counter slot 15). ``STASH_HIT``, ``STASH_UNREAD`` and
``STASH_FALLBACK`` are ordinary event counters in the configuration stop,
driven by T4.

The stash hint comes from the ingress with the write and is looked at only
when a write misses the tags and matches no pending fetch. A whole-line
stash write with room takes ``ALLOC_LINE`` with ``mop_stash`` set, and its
stash count is taken at that T4, not at the fill pass. This way two stash
writes in flight can never both squeeze under the quota. The fill queue hands
the bit back as ``fq_req_stash``, and the fill pass installs the line with the
stashed bit set. A stash write without room, and a partial stash write,
become ``WRITE_THRU`` and count ``STASH_FALLBACK``. Stash writes that hit or
merge are plain writes.

The count taken at allocation is given back if the fill pass installs
nothing (no victim, or an invalidating maintenance command in scope). Every
other decrement is a mark that goes at T4:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Decision at T4
     - Stash count
     - Event
   * - Stash write miss with room
     - +1 for the writer
     -
   * - Stash fill pass that installs nothing
     - -1 for the writer
     - ``BYPASS`` only
   * - Stash clear that finds its line marked
     - -1 for the owner
     - ``STASH_HIT``
   * - Fill that evicts a marked line
     - -1 for the victim owner
     - ``STASH_UNREAD``
   * - Invalidation of a marked line (maintenance, reclaim, ECC, RMW)
     - -1 for the owner
     - ``STASH_UNREAD``

A decision makes at most one increment and one decrement, so the counter
update is one add per PARTID. A TAG_FATAL invalidation does not know the
owner and leaves the count one high, as it does for ``OCCUPANCY``.

The room check has the same timing problem as the quota flags. The flags
reach T4 two cycles after the counts they were formed from, and up to two
decisions of the slice are missing from them. Rather than keep a margin,
which would make a quota of 1 or 2 useless, ``bll_stash`` forms five flags per
PARTID, ``room[k]`` = ``occ`` + ``k`` - 2 < ``quota`` for ``k`` = 0 to 4.
T4 keeps the stash increments and decrements of its own last two decisions,
counts ``n`` = increments - decrements for the requester among them, and uses
``room[n + 2]``. The check is then exact. For example, with a quota of 2 and
an occupancy of 1 two cycles ago, a stash allocation of the same PARTID in
the previous cycle gives ``n`` = 1, and ``room[3]`` (1 + 1 < 2) is false, so
the write falls back. The flags use ``act_stash_quota``, so decisions from the third
cycle after an apply check against the new quota.

A read hit leaves the mark in place, because another read of the set can be
in T1 to T4 beside it and would write the mark back with its own tag row. A
read hit on a marked line instead pushes its line and way into the
stash-clear holder of the tagpipe, eight entries in order. The head of the
holder is an internal operation and a tag writer. At T4 it clears the mark
and counts ``STASH_HIT`` and the stash decrement for the way's owner, but only
if the way still holds that line marked, so a second clear of one line does
nothing. A read is granted at T0 only while the entries held plus the reads
in T1 to T4 are fewer than eight, so the holder always has room for the push.
The head of the holder is first among the internal operations and reserves
its set against reads. Any other tag writer but a lock pass waits at T0 while
the holder has a clear of its set, wherever that clear is in the holder. A
fill that evicts the line after its read therefore finds the mark cleared
and counts no ``STASH_UNREAD``.

Lines of waiting misses
~~~~~~~~~~~~~~~~~~~~~~~

A waiting miss has no MSHR, so its line is open to every other request
(interface specification, MSHR reservations). The MSHR CAM reports a waiting
miss only while its hand-over is staged, as a closed entry. Otherwise
``bll_mshr_wait`` compares the T2 line with its eight entries itself and
carries the one-hot result through T3 to T4 in two registers. The requests of
one line never share T1 to T4, so the entry found at T2 is still the miss of
that line at T4.

While its bit is set in any of the three stages the entry is locked. It is
left out of the take, and of the hand-over and stage candidates, but it still
counts as the oldest entry of its PARTID, so no younger entry takes its
place. A free in such a cycle is counted, and the entry takes it once the
lock ends, unless the T4 request has taken the entry along. The lock comes
from the compare and from registers, never from the late free or port
inputs. Every candidate bit registered a cycle earlier is checked again
against the entry's valid bit, claim, lock and mark of its own cycle, so an
entry that left or was marked at T4 is never staged a cycle later.

The T4 operation needs no new decision in the tagpipe. An ALLOC_READ of the
line takes the locked entry as its line buffer's second target, an ALLOC_LINE
as its first, and the entry leaves the queue in that cycle. The tagpipe's
copy of ``mshr_wait_ok`` is low while the T4 line has an entry, so a read
that may not allocate is refused rather than queued a second time, and the
MSHR unit counts that refusal as one for a write record.

A WRITE_THRU marks the entry with the record it allocates (the writeback
unit's registered next record), and that record is exempt from tokens. The
records of one line go to memory one after the other, so a later
write-through replaces the mark and the B of the youngest is the last. A
marked entry is never staged, because a staged read leaves with the last
beat of another line and cannot wait. It takes or is handed an MSHR as any
entry, and the MSHR keeps the record index and leaves ``MshrWait`` for memory
only after that record's B. Each MSHR has its own record register for this,
compared with every B.

A staged entry stays reported through the CAM as closed, because its read
leaves with the last beat of the line before and cannot be withdrawn at the
egress. The walk-end bit of an entry that joins an ALLOC_READ goes to the
new MSHR, and that of an entry that joins an ALLOC_LINE is kept per line
buffer until the buffer's fill-queue entry retires.

MSHR reservations
~~~~~~~~~~~~~~~~~

``bll_mshr`` keeps per-PARTID counts of MSHRs in use and the total of unused
reservations, updated incrementally on each allocation and free rather than
summed each cycle. From these it derives the "MSHR available" flag of each
PARTID.

The allocation comes from the T4 decision and the free from the move of an
MSHR to the fill queue, which can follow the last R beat in the same cycle.
Both arrive late, and a count that took both in one cycle did not fit the
clock. ``bll_mshr_alloc`` therefore holds the free in a register for one
cycle and applies it together with the next cycle's allocation. Everything
that depends on the held free (the counts after it, the cap and reservation
compares one up and as they are, whether the allocating PARTID would take a
reserved entry, and the pool margins) is formed from registers at the start
of the cycle. The late allocation then only picks among these results with
its PARTID, and its path into the flags and counts is a decode, a 32-way pick
and two muxes.

The free's own return of a reserved entry depends on the reservations from
the configuration port, which arrive at half the cycle. The margins and the
``mshr_alloc_avail`` pool are therefore formed both with and without that
return and the return picks between them.

As a result a free reaches ``mshr_alloc_ok`` a cycle later than an
allocation (interface specification, MSHR reservations). ``mshr_alloc_avail``
is formed from the counts after the held free and before the allocation of
the same cycle, so it still trails ``mshr_alloc_ok`` by one allocation and
no free.

Staged hand-overs
~~~~~~~~~~~~~~~~~

At the target set-up a memory ID carries one line every 199 cycles only if
the next read of an MSHR leaves the egress in the cycle after the MSHR's last
R handshake at the port. The free reaches ``bll_mshr`` a cycle after that
handshake, through the egress R register, so the hand-over is prepared one
beat earlier. When the second-to-last beat of a line crosses the port, the
egress raises ``port_r_stage`` with the RID, and ``bll_mshr`` decides the
stage in that cycle. The MSHR's PARTID is a 64-way read by the RID. Everything
else comes from registers: each waiting entry keeps a bit that says it is the
oldest unclaimed miss of its PARTID and passes the hand-over rules, formed in
the cycle before, and the egress gives a registered flag per PARTID. The
decision is therefore the PARTID read, eight compares and an AND, which keeps
the raw port inputs off the deeper wait-queue logic.

A stage claims its waiting entry and reserves the highest free fill-queue
entry, which every count of free entries then treats as taken. A whole-line
write is let into the fill queue only while two entries are free, so one free
entry is enough for the reservation or for an MSHR's move, and a free is
handed over whenever the queue has room for it. In a cycle in which another
MSHR may move (its last beat reaches ``bll_mshr``, or it waits for an entry)
the stage needs three free entries, one each for the write, the move and the
reservation.

When lines follow back to back at the port, the stage beat of a line meets
the free of the line before. If that free is handed over to the oldest
waiting miss of the same PARTID, the stage goes to the second oldest. Each
entry therefore also keeps a registered bit that says it is the second
unclaimed miss of its PARTID and passes the same rules, and the cycle's
hand-over picks between the two bits. The hand-over comes from registers
and the MSHR at ``mem_r``, never from the port, so the port inputs still see
only the PARTID read and the compares. Without this, one free that is not
staged would block the stage of every line in a run of back-to-back lines.

The egress keeps the staged line, ID and PARTID in a staging register and
loads the AR register from it when the RID's last beat crosses the port. That
compare is six bits of raw input, and the load only steers the AR register's
existing enable, so the read take path into the AR register keeps the single
mux it had. The bucket is charged at the stage. A normal take of the same
PARTID can be charged in the same cycle, so a stage asks for two tokens and
the bucket can take two charges at once.

When the last beat reaches ``bll_mshr`` the MSHR moves into its reserved
entry ahead of any MSHR waiting for one, which then moves a cycle later, and
is reloaded already issued. A stage is never withdrawn, because its read has
already gone to memory. The rules it was decided on may have changed by then
(a hold set by a refused read, for example), and the hand-over still follows
them as they stood one cycle before the stage.

Outstanding limits
~~~~~~~~~~~~~~~~~~

ROB and write-buffer entries are taken before lookup. Without a limit, a
throttled tenant could fill the ROB with parked reads and block all other
tenants at the port. The ingress therefore counts reads and writes per PARTID
from the moment they leave the AR or AW skid buffer, and a skid head whose
PARTID is at its ``OUTSTANDING`` limit, or whose ID finds no free ID slot,
stays at the head. The interconnect keeps each PARTID within its limits, and
in a correctly configured system the port is not held for another tenant.

The checks sit at the skid head rather than at the port because ARREADY and
AWREADY must not depend on the ID or user bits of the same cycle. The port
sees READY from the skid's own registered state and the total held count, so
the 32-entry PARTID lookup and the 32-slot ID compare are off the input to
output path. The cost is that a PARTID at its limit can put two more requests
into the skid, where they wait.

Regulators
~~~~~~~~~~

Memory reads are charged to the MSHR's PARTID and writes to the PARTID in
AWUSER. The egress keeps one token bucket per PARTID per direction
(``bll_egress_bucket``, 64 of them per slice) and arbitrates round-robin over
PARTIDs that have work and a token. When the writeback buffer is full,
writebacks go out without tokens. A fill can then always get a credit and the
cache cannot deadlock.

A bucket is a 24-bit level and a token bit, both registered. Each cycle we
compute the level plus ``RATE`` and the level plus ``RATE`` less one token,
clip both at ``BURST`` and let the grant pick one. The add and compare
therefore run beside the arbitration, from flops, and the arbiter only sees
the token bit. ``RATE`` and ``BURST`` come straight from the active copy in
the configuration stop, so an apply clips the level in the cycle it lands and
no separate clamp is needed. While ``UNLIMITED`` is set the level is forced
to ``BURST``.

The MSHR unit marks a PARTID urgent when one of its sendable write records
has a miss linked to it or the writeback buffer is full. While any PARTID is
urgent, the AW arbiter serves only urgent PARTIDs, ignores tokens and charges
nothing. The MSHR unit picks an urgent record of the granted PARTID first, so
the write that goes out is the one that needed the exemption. Its AW carries a
flag to the writeback event, which also counts ``UNREGULATED``.

For example, with ``RATE`` 0x0CCD and ``BURST`` 4 a saturating reader takes
four lines in four cycles after an idle spell, and then one line every 20
cycles on average. The unit tests (``make test TESTS=test_regulators``)
compare every take of the egress with a bucket model, cycle by cycle.


Maintenance, forced reclaim and the scrubber
--------------------------------------------

Each slice has one ``bll_maint``. It holds three walkers (the command walk,
forced reclaim and the scrubber) that share a single operation into the
tagpipe's internal source. The engine never has more than one ``mt_iop``
operation of its slice in the pipeline, and it sends the next one in the cycle
after the answer on ``mt_rsp_*`` at the earliest. A round-robin pick between
the walkers that have an operation ready is made whenever no operation is
outstanding, so a walker waits at most two operations for its turn. The
tagpipe does all the work on the line at T4 (scope check, tag write, count
change, EVICT into the writeback buffer, data SCRUB) and the engine only
chooses sets and ways and decides when it is done.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Walker
     - Started by
     - Operations
   * - Command
     - ``MAINT_CMD.GO``
     - CLEAN, INVAL or CLEAN_INVAL on every set of the slice, from set 0 up
   * - Reclaim
     - An apply that leaves a view above its ceiling
     - RECLAIM for one PARTID, sets in order, wrapping
   * - Scrubber
     - The step timer
     - SCRUB on one set per step, sets in order, wrapping

A walker sends an operation for a set with a first way (0 for a new set). The
answer says whether a line was acted on, whether a later way of the set may
still need action (``more``, with the way to start from) and whether the
operation must be sent again (``retry``). On ``more`` the walker sends the same
set again from ``mt_rsp_next_way``. On ``retry`` it sends the same operation
again after 16 cycles, or after 2 once ``mshr_wbb_ok`` shows a free
writeback entry, because a full writeback buffer is the usual reason and the
other ones (a locked set, the downward slack) are not gone by the next cycle
either. A set is finished when an answer has neither.

Command walk
~~~~~~~~~~~~

The register block keeps ``MAINT_CMD`` and the range registers and, at a
GO, broadcasts a one-cycle ``mt_go`` pulse with the latched command on static
nets. The broadcast and its answer are plain nets from ``bll_regs`` through
``bll_top`` to every slice and back, not part of the configuration bus.

The broadcast arrives at half the cycle under the shared-port budget, and the
scope reaches the T4 decision, so every slice registers ``mt_go``, ``mt_busy``
and the command fields where they enter the slice. ``bll_maint`` sees the
registered copies and loads its own command registers from them. In the
first cycle of the registered pulse it passes the registered fields through to
the ``mt_cmd_*`` scope signals of the tagpipe, and after that it drives them
from its own registers, so they are stable for the whole command. The register
block shows ``BUSY`` from the cycle after ``mt_go``, which is the cycle in
which the slices take the command. This one rule keeps review case I8 true. A
fill pass that reaches T4 after the first cycle of ``BUSY`` was compared at T3
with the command and never installs a line in scope. A fill pass at T4 in the
first cycle of ``BUSY`` passed T3 before the slices had the command and
installs as usual, and the walk finds its line like any line valid at the GO.
No APB read can tell the later rise, because the earliest access after the
GO write reads ``BUSY`` two cycles after ``mt_go``.

In the example below, W is the first access cycle of the GO write, in which
the register block decodes it. Fills A to D are fill passes of lines in scope
at T4 in the cycles shown.

.. list-table::
   :header-rows: 1
   :widths: 10 30 30 30

   * - Cycle
     - Register block
     - Slice
     - Fill pass at T4
   * - W
     - GO decoded, command latched at the end of the cycle
     -
     - A installs (T3 in W - 1)
   * - W + 1
     - ``mt_go``, PREADY of the GO write
     - Registers the broadcast
     - B installs (T3 in W)
   * - W + 2
     - ``BUSY`` set
     - Registered ``mt_go``. ``mt_cmd_*`` carry the command, T3 compares
     - C installs (T3 in W + 1)
   * - W + 3
     - Earliest APB read access, sees ``BUSY``
     - ``bll_maint`` drives ``mt_cmd_*`` from its registers
     - D bypasses (T3 in W + 2)

The slices' command busy is formed from the registered ``mt_busy``, so it
falls one cycle after ``BUSY``. A fill pass at T4 in the cycle after
``MAINT_DONE`` may therefore still bypass, which costs a line but loses
nothing. A command started right after ``MAINT_DONE`` never shows the scope
of the one before. Its GO write is decoded at the earliest in the cycle in
which ``BUSY`` has fallen, and the slices take it two cycles later, one
cycle after their copy of ``BUSY`` has fallen.
We hold ``mt_cmd_busy`` low for a command whose scope is empty (a PARTID at or
above ``NUM_PARTIDS``, or a range whose end is below its start), because a
PARTID of 16 would alias to PARTID 0 in the 4-bit owner field of edge. Such a
command visits no set.

``OP`` 1, 2 and 3 become CLEAN, INVAL and CLEAN_INVAL. The walk visits sets 0
to ``SETS`` - 1, and each set takes one operation plus one per line acted on.
After the last answer of the last set the walk ends. One cycle later, when the
EVICTs and allocations of that last T4 are visible in the MSHR unit, the
engine pulses ``mt_snap`` to ``bll_mshr``, and the MSHR unit takes the
walk-end snapshot described below. The slice is finished when the snapshot
has drained. It then pulses ``mt_done`` once, and the register block raises
``MAINT_DONE`` when it has seen that pulse from every slice since the GO.

Walk-end snapshot
~~~~~~~~~~~~~~~~~

``MAINT_DONE`` waits for three things in each slice after its walk. The MSHR
unit tracks them in three vectors, loaded at ``mt_snap`` and cleared bit by
bit:

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Vector
     - Loaded at the snapshot with
     - Bit cleared when
   * - MSHRs (64)
     - Busy MSHRs in scope
     - The MSHR moves to the fill queue. Its fill-queue entry inherits the
       bit in the same cycle.
   * - Fill-queue entries (8)
     - Busy entries in scope
     - The entry retires
   * - Waiting misses (8)
     - Waiting misses in scope, and an ALLOC_WAIT in scope of the same cycle
     - The miss gets its MSHR. The MSHR's bit is replaced by the miss's bit,
       and the MSHR's old bit goes with its line into the fill queue. A miss
       that joins an ALLOC_READ sets the new MSHR's bit, and one that joins
       an ALLOC_LINE a bit of its line buffer, cleared when the buffer
       retires
   * - Write records (96 in srv, 64 in edge)
     - Live records (allocated and not yet answered by B)
     - Memory's B for the record

A tracked fill-queue entry whose FILL_DONE turns its credit into a write (a
dirty victim, a bypassed line with merged writes, or the merged bytes of a
failed fill) sets the bit of that write record in the same cycle, so the write
a fill in scope causes is waited for too. Every EVICT of the walk was decided
before the snapshot, so its record is either live in the snapshot or already
answered. Nothing is tagged at the EVICT itself.

For a PARTID command an MSHR or fill-queue entry is in scope when its PARTID
is the command's PARTID, which is the owner its fill would give the line. For
the other scopes every busy entry counts. A range command thus also waits for
fills outside the range, which costs at most one memory round trip and saves
72 range comparators. A way command cannot know the way a fill will take, and
a command on all lines has every entry in scope anyway.

Every record in the snapshot goes to memory without tokens until its B, and
so does every maintenance EVICT. ``bll_mshr_wbb`` keeps an exempt bit per
record, set for EVICTs, and adds the snapshot vector to it. An exempt record
that can be sent marks its PARTID urgent, and the egress serves it as any
urgent write, without tokens, counting ``WRITEBACK`` and ``UNREGULATED``. This
is the fix of review case C4. A dirty line of a throttled PARTID that waits in
the writeback buffer at the walk's end is in the snapshot, goes out at once
and holds ``MAINT_DONE`` until its B.

Forced reclaim
~~~~~~~~~~~~~~

``bll_occring`` has one more registered flag per PARTID, ``q_above_ceiling``,
set while ``V(p)`` > ``C(p)``. It is formed from the view and the threshold
register of the ceiling, so it follows an apply from its third cycle. Four
cycles after ``act_apply`` the engine loads its pending set with these flags,
replacing the set of any earlier apply. The reclaim walk carries on from the
set where the last one stopped (set 0 after reset) and serves the lowest
pending PARTID. Before each RECLAIM operation it looks
at that PARTID's flag, and a PARTID whose flag is clear leaves the set. The
walk ends when the set is empty. Because the flag reaches the engine two
cycles after the count changed at T4, the engine waits three cycles after an
answer that acted before it looks again, so it never evicts a line after the
view has reached the ceiling. The tagpipe evicts one line per RECLAIM and
never answers ``more`` to it, so the walk moves to the next set after each
answer and takes the next line of a set on its next pass. The interface
document allows up to 3 lines more than needed, and the wait keeps the
engine's own share of that at zero.
``SLICE_STATUS.RECLAIM`` is the pending set being non-empty, and
``MAINT_STATUS.RECLAIM`` is the OR over the slices. The same signal holds the
slice's 64-cycle quiet count for ``IDLE`` at zero. A reclaim of clean lines
touches neither port, and without this a check at ``IDLE`` could read
``OCCUPANCY`` while the walk was still taking lines away.

Scrubber
~~~~~~~~

``SCRUB_INTERVAL`` is broadcast as a static 24-bit value. The step timer
counts cycles from the start of the last step and saturates. A step starts
when the timer has reached the interval and the previous step has ended, and
the timer restarts from 0 in that cycle. While the interval is 0 the timer is
held at 0 and no step starts, so the first step after the scrubber is turned
on comes one interval later. The set pointer keeps its place while the
scrubber is off. A step sends SCRUB for its set from way 0 and follows
``more`` until the set is finished.

Cycle figures
~~~~~~~~~~~~~

The operation is registered in ``bll_maint``, passes the tagpipe's hold
register and T0 to T4, and the answer at T4 lets the next one out a cycle
later. An operation therefore takes 7 cycles when the pipeline is otherwise
idle.

.. list-table::
   :header-rows: 1
   :widths: 46 22 32

   * - Figure
     - Cycles
     - Limit in the interface document
   * - Command walk, no line acted on
     - 7 x ``SETS``
     - 16 x ``SETS``
   * - Each line written back or invalidated
     - 7 more
     - 16 per line, in the slice acting on most
   * - Reclaim, each line evicted
     - 10 (7 and the wait of 3)
     - 16 per line
   * - Scrub step, 16 valid lines
     - 7 x 16 = 112
     - 128
   * - ``mt_snap`` after the last answer
     - 1
     -
   * - ``MAINT_DONE`` after the last slice's drain
     - 3 (slice pulse, register block, status)
     -

These are counts from the pipeline, not measurements. The walk's writebacks
add their memory round trip to the last one only, because they overlap.


Utility monitors
----------------

``bll_umon`` watches the tagpipe's T4 events. The interface document gives
what the monitors compute (sampled sets, partial tags, stack order, counters
and epochs). Here we describe how a slice keeps up with one sample a cycle.

Shadow array
~~~~~~~~~~~~

The eight monitors' stacks live in one 1R1W RAM of 256 rows, one row per
(monitor, sampled set) at row address ``{monitor, j}``. A row is 16 entries of
a valid bit and a 10-bit partial tag, 176 bits, with position ``i`` at bits
[11i+10:11i] (valid in the top bit). The array is 45,056 bits, so it sits
behind ``bll_ram_1r1w``. Next to it we keep one row-valid flag per row in
flops. A row whose flag is clear is read as empty whatever the RAM holds, and
every row write sets the flag. A rebinding clears the 32 flags of its monitor
in one cycle, which is why a COMMIT never has to walk the RAM.

Update pipeline
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - tap
     - The T4 events of the previous cycle, registered with their line, are
       matched against the eight bindings as they stand in this cycle. A
       sampled access is pushed into the queue, or dropped if the queue is
       full.
   * - U0
     - The oldest queue entry gives its lowest remaining monitor. The row
       is read.
   * - U1
     - The row is taken from U2 if U2 updates the same row in this cycle,
       else from the last-written register if it holds the row, else from
       the RAM (masked by the row flag). All 16 entries are compared with
       the partial tag at once, and the hit position is encoded.
   * - U2
     - The new row is built by moving the hit entry, or inserting the new
       tag, to position 0 and written back. The counter of the hit position
       or the miss counter is incremented.

Back-to-back updates of one row are forwarded, not stalled, so the pipeline
takes a new pair every cycle. U1 takes the row from U2 when U2 holds the same
row, because that update is not yet in the RAM. It takes it from the
last-written register when the row was written in the cycle of its own U0
read, because the RAM then returns the old data. A row written earlier than
that is read correctly from the RAM.

The counters are flops. One shared saturating incrementer serves the 136 hit
and miss counters of U2, and each monitor has its own for ``DROP``, because
one dropped access can count for several monitors in the cycle in which U2
updates another counter. A drop is delayed by three cycles so that it is
counted in the U2 cycle of its access, which keeps a dropped access and a
queued one on the same side of an epoch pulse. The epoch pulse copies each counter's next value,
this cycle's increment included, into the snapshot and clears the counter.

Rebinding
~~~~~~~~~

``bll_umon`` keeps a copy of the bindings from the previous cycle. In a cycle
in which a monitor's active binding differs from that copy, the monitor's row
flags and counters are cleared and its samples are removed from the queue
entries, U0 and U1. The tap already matches against the new binding in that
cycle. U2 still writes its row and counts in that cycle, because its update
belongs to the ending epoch, and the cleared flag hides the row afterwards.
A discarded pair at the head of the queue still takes its U0 cycle.

Init walk
~~~~~~~~~

After reset the monitor writes every row of the shadow array empty, one row a
cycle for 256 cycles, while the tagpipe clears its banks. The slice reports
its walk done once both walks have ended. No sample is taken before that.


Maintenance at T4
-----------------

``bll_maint`` walks the sets of its slice through the tagpipe's internal
source, one ``mt_iop`` operation at a time. The operation names a set, a
first way and, for a reclaim, a PARTID. T4 acts on at most one line of the
set and answers on ``mt_rsp_*`` in the same cycle, so one slot acts on one
line. The engine sends the set again from ``mt_rsp_next_way`` while
``mt_rsp_more`` is set. The operation is a tag writer at T0 and holds its set
like a fill.

T3 builds two masks for the set. The action mask has a bit for every way
that the operation would act on, and the scope mask has a bit for every valid
way in the command scope (``mt_cmd_*``). A range scope takes two 34-bit
compares per way, which is why they sit in T3 and not in T4. T4 then picks
the lowest action way at or above ``mt_iop_way``.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Operation
     - Action mask
     - At T4, for the picked way
   * - CLEAN
     - valid, dirty, in scope
     - ``EVICT`` to ``mshr_wbb_free`` and a data ``EVICT``, then a tag write
       that clears dirty. Needs ``mshr_wbb_ok``.
   * - INVAL
     - valid, in scope
     - Tag write that clears the entry, count decrement for the owner
   * - CLEAN_INVAL
     - valid, in scope
     - ``EVICT`` if dirty (needs ``mshr_wbb_ok``), then as INVAL
   * - RECLAIM
     - valid, owned by ``mt_iop_partid``
     - As CLEAN_INVAL. The way with the highest RRPV is picked, the lowest
       among equals, and ``mt_iop_way`` is ignored.
   * - SCRUB
     - valid
     - Data ``SCRUB`` with the owner and the dirty bit of the entry

An invalidation is refused while the owner has used its downward slack
(``q_evict_blocked``), like any eviction, and an eviction is refused without
a writeback-buffer entry. A refusal answers ``mt_rsp_retry`` and changes
nothing, and the engine sends the same operation later. Otherwise
``mt_rsp_acted`` is set when a line was acted on, and ``mt_rsp_more`` when an
action way above the picked one remains, with ``mt_rsp_next_way`` one above
the picked way. A RECLAIM acts on one line per visit and never sets
``mt_rsp_more``. A line left valid keeps its owner, its RRPV and its mark,
and an invalidated marked line counts ``STASH_UNREAD``.

Tag errors are handled at T2 as for any lookup, so the masks are formed from
corrected entries and an uncorrectable way reads as invalid. For an internal
operation the log entry of a correctable tag error takes its address and
PARTID from the corrected entry. An uncorrectable one logs the set with zero
above it and PARTID 0, because the operation carries no other address.

**Scrub in the data unit.** A data ``SCRUB`` reads and checks every row of
the line like a hit read and returns no beat. Correctable words are written
back and log one DATA_CORR for the line. An uncorrectable word on a dirty
line logs DATA_DIRTY and the line stays. On a clean line it logs DATA_CLEAN
and sends the internal operation ``SCRUB`` on ``dt_iop``, which invalidates the
way at T4 if it still holds the line and is still clean, like ``ECC_INVAL``,
but answers nothing because no request waits for it.

**Bypass in scope.** While ``mt_cmd_busy`` is set, a fill pass whose line is
in the command scope installs nothing and counts ``BYPASS``, whatever the
command's operation. This covers fetched lines and whole-line write misses
alike, because both are installed by a fill pass. For a clean it is what
sends a write merged into a fetch before the GO to memory, since the walk may
pass the set before the fill arrives. For a PARTID scope the line
counts as owned by the requester. For a way scope the fill picks its victim
as usual and bypasses if that is the command's way, since no other way of the
line is known before. A fill pass holds no reservation to give back, except
the stash count of a stash fill.


Errors
------

The tag ECC check is in T2, and a correctable tag error is fixed before the
compare and the corrected entry rides along with the tag write queue. An
uncorrectable entry is treated as invalid at T3 and invalidated at T4.

Data ECC is checked in ``bll_data`` on reads, read-modify-writes and victim
read-outs. A correctable word is corrected on the way out and written back by
the data unit. An uncorrectable word on a clean read hit sends an internal
invalidation through the tagpipe, which acts only if the line is still clean,
and the read is retried and normally misses. On a dirty line the read is
completed with SLVERR and the line is left alone, because memory has no good
copy. Poison goes to memory in WUSER for the bad words of a dirty victim and
comes back in RUSER, and the slice handles a poisoned fill like a memory read
error.


Configuration stop and counters
-------------------------------

The register block holds the one shadow copy of ``PART_CFG`` and
``UMON_BIND``, and broadcasts all of it to every slice as plain nets (154
bits per PARTID and 48 for the bindings, 4,976 in srv). Each slice's config
stop (``bll_cfgstop``) holds only the active copy, and in the apply cycle it
loads the whole broadcast at once, as the old per-slice shadow did. Every
slice therefore takes the new configuration at the same epoch boundary and
in the same cycle, and no unit sees a change in the timing of an apply.

We did consider streaming the shadow one PARTID a cycle over a narrow bus.
It spreads the apply over ``NUM_PARTIDS`` cycles, so a short epoch can end
with some PARTIDs new and others old, and the MSHR reservation rebuild and
the ring stop's apply window have to follow the stream. The broadcast costs
wires instead of flops. The shadow cannot change from the GO of a COMMIT
until its apply, because writes are refused while the check runs and while
the COMMIT is pending, so the nets are stable for at least ``NUM_PARTIDS``
cycles before the cycle that samples them. At the top they can therefore be
routed with a multicycle path, and in block synthesis their ports get the
usual half cycle.

The event counters of a slice count per kind and PARTID (the slice windows of
the interface document list the kinds). Eight kinds are decided at T4 for the
requester and always carry the requester's PARTID in a cycle: ``READ_HIT``,
``READ_MISS``, ``WRITE_HIT``, ``WRITE_MISS``, ``FILL``, ``BYPASS``, ``NACK``
and ``STASH_FALLBACK``. They share one row per PARTID of 8 x 32 bits, so one
read-modify-write a cycle serves every event of a T4 decision. The other five
kinds (``EVICTED``, ``STASH_HIT``, ``STASH_UNREAD``, ``WRITEBACK`` and
``UNREGULATED``) can name different PARTIDs in one cycle. Each keeps an array
of 32-bit counters in flops with one incrementer, because a RAM with one
write port could not take their events of one cycle, and at 1,024 bits each
they are below the size at which the RAM wrapper uses a macro. Their events
are registered before the increment, so T4's late signals only reach a flop.

The requester rows are updated in three stages. The event is registered, its
row is read in the next cycle, and in the cycle after that the incremented
row is written. A second event of the same PARTID in the next cycle reads the
row in the same cycle as the first one's write, and the RAM returns the old
data, so the written row is kept for one cycle in a forward register and used
in place of the RAM data when the row numbers match. A register read cannot
share the RAM read port, which an event may need in any cycle, so in srv the
stop keeps a second copy of the RAM that is written with every update and
read only by the register read, with the same forward register. The answer
comes in the same two cycles as before, without wait states.

Neither the RAM nor the flops behind it are reset. A written bit per row,
cleared by reset, marks the rows that have been written since. A row whose
bit is clear reads as 0 and its first update starts from 0, and the forward
register has a valid bit that reset clears. Reset therefore clears every
counter at once, without a walk.

In srv the requester rows are 32 x 256 bits (8,192 bits), which the wrapper
maps to six fakeregfile macros per copy. In edge they are 16 x 256 bits
(4,096 bits), which would stay in flops, so edge keeps one flop array that
both the update and the register read index directly, and no second copy.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 22 30 30 18

   * - Array
     - srv slice
     - edge slice
     - Kind
   * - Data
     - 4 banks of 16,384 rows of 256 + 32 bits, a line in 2 rows
     - 4 banks of 8,192 rows of 256 + 32 bits, a line in 2 rows
     - single-port
   * - Tags
     - 4 banks of 512 rows, 16 ways of 31 + 7 bits
     - 4 banks of 256 rows, 16 ways of 31 + 7 bits
     - single-port
   * - Replacement
     - 4 banks of 512 rows of 32 bits
     - 4 banks of 256 rows of 32 bits
     - single-port, no ECC
   * - Line buffers (MSHRs and fill queue)
     - 72 lines
     - 72 lines
     - RAM
   * - Writeback buffer
     - 32 lines
     - 32 lines
     - RAM
   * - Write records
     - 96 line addresses
     - 64 line addresses
     - flops
   * - Write buffer
     - 32 lines with 64-bit byte masks
     - 32 lines with 64-bit byte masks
     - RAM and flops
   * - ROB
     - 128 lines
     - 128 lines
     - 1R1W
   * - Monitor shadow tags
     - 256 rows of 16 x (1 + 10) bits
     - 256 rows of 16 x (1 + 10) bits
     - 1R1W
   * - Requester event counters
     - 2 copies of 32 rows of 8 x 32 bits
     - 16 rows of 8 x 32 bits
     - 1R1W in srv, flops in edge

Edge keeps the 256-bit data row, so a line is two rows in both variants and a
128-bit beat is half a row. A read hit reads and checks the whole line in
either variant.


Partition controller
--------------------

``bll_pctl`` sits at the top of srv next to ``bll_regs``. It is a sequencer
around one datapath: a summing tree for the slices' monitor answers, a
two-stage 32 by 16 multiplier, a 64-bit adder split into two stages of at most
25 bits, a 64 by 32 restoring divider and a handful of comparators. Every step
of a decision reuses them in turn, one operation a cycle. The arithmetic itself
(formats, rounding, saturation and tie-breaks) is defined in the interface
document, Partition controller decisions, and the model follows that text, not
this section.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Job
   * - ``bll_pctl``
     - Decision start and abort, tenant capture
   * - ``bll_pctl_regs``
     - The ``PCTL_*`` registers, status and results, and the round in force
   * - ``bll_pctl_curve``
     - Steps 1 and 2, the curve RAM and the throughput RAM
   * - ``bll_pctl_plan``
     - Steps 3 to 5
   * - ``bll_pctl_round``
     - Step 6 and the sharing estimate
   * - ``bll_pctl_score``
     - Step 7, the candidate rounds and the choice
   * - ``bll_pctl_update``
     - Updates of the round, epoch by epoch
   * - ``bll_pctl_mul``, ``bll_pctl_div``
     - The shared multiplier and divider

Read-out
~~~~~~~~

The controller drives the monitor read-out bus that ``bll_top`` broadcasts to
every slice (``umon_rd_valid``, ``umon_rd_monitor``, ``umon_rd_entry``). Each
slice answers on its own ``umon_rd_data`` a fixed ``UMON_RD_LAT`` cycles later
without back-pressure, so the controller issues one request a cycle and
expects the answers in the same order. The answers reach the controller late
in the cycle, so they are registered first, and a three-stage adder tree then
sums the eight of them into 35 bits. We read each tenant's entries
from 16 (misses) down to 0, which lets a running sum produce ``misses(16)``,
``misses(15)``, down to ``misses(0)`` as the answers arrive. ``misses(k)`` (40
bits) goes into the curve RAM, a ``bll_ram_1r1w`` of 136 words at address
``17 * t + k``. Entry 17 (dropped samples) is never requested.

The decision starts in the cycle after the boundary and samples
``UMON_BIND_ACTIVE`` and its own settings in that cycle. The tenants are formed
from the sampled bindings in the second cycle, and each tenant's
``INST_COUNT`` and ``WEIGHT`` are taken in the third, by its PARTID. Both
change only at a boundary, which aborts the decision in these cycles, so they
are the values of the first cycle. The first request goes out four cycles
after the boundary cycle, when the slices already show the new snapshots. ``bll_regs`` gives the controller its
boundary pulse (``epoch_pulse``), which leaves out the restart caused by an
``EPOCH_LEN`` write. A boundary from the decision's first cycle until the
read-out pipeline has drained (at most 150 cycles) aborts the decision,
because the snapshots the remaining requests would see belong to the next
epoch.

Throughput table
~~~~~~~~~~~~~~~~

Once all curves are in the RAM we go tenant by tenant. The multiplier forms
``I * CPI`` once, then for each capacity ``Ms(k) * PENALTY``, and the adder
adds the two in a 24-bit and a 25-bit stage and clips the sum to 56 bits. C(0)
comes first, because it sets the shift ``sh`` and the numerator ``I << (24 -
sh)``. Each C(k) is then formed again, shifted and divided, and ``thr(k)``
(24 bits) goes into the throughput RAM, also a ``bll_ram_1r1w`` of 136 words.
The estimate of the next capacity is not overlapped with the running
division, which costs 7 cycles per capacity and keeps the sequencer simple.

The divider keeps a 32-bit partial remainder, the dividend bits still to come
and a 32-bit quotient. It loads in one cycle and checks for a zero divisor or
an overflowing quotient (``dividend[63:32] >= divisor``), which return
0xFFFFFFFF in the next cycle. Otherwise it produces one quotient bit a cycle
for 32 cycles with a 33-bit trial subtraction, and the quotient is out 33
cycles after the start, 34 cycles in all with the load. The trial subtraction
is the widest carry path of the divider.

The throughput and the speedup are clipped at 0xFFFFFF, so for them the
divider runs a short division. When ``dividend[63:24] >= divisor`` (or the
divisor is 0) the clipped result is 0xFFFFFF anyway, and the divider returns
0xFFFFFFFF in the next cycle. Otherwise the quotient has at most 24 bits, and
the divider loads ``dividend[63:24]`` as the partial remainder and produces
the 24 low quotient bits, 26 cycles in all. After the clip both modes give
the same value, which is what the interface document defines.

Decision steps
~~~~~~~~~~~~~~

Steps 3 to 6 are scans over the throughput and curve RAMs, one word a cycle.
For each tenant we read ``thr(E)`` and ``thr(16)``, then scan k = 0 to 16
once for both g and e, read ``thr(e)``, scan k = 0 to E for s and read
``thr(s)``. The multiplier forms the slack ``(MARGIN * B) >> 16`` at the same
time, and ``B - thr(s)`` is kept, so a thrashing test of one tenant is one
read, a shift-and-add loss of at most 7 times 24 bits, one add and one
compare. The partitions, the expanded flags and the slot assignment work on
registers of a few bits per tenant. M comes from one division. The sharing
estimate is the costliest scan. For every grant it reads, per tenant,
``misses(σ)`` and then up to 16 further words, and compares ``G * n``
products of 40 by 5 bits, one candidate a cycle.

The partitions (up to 8 of 8 allocations of 5 bits), the slot of each
position, the guarantees and the sharing estimate are kept in flops, and so
are the ``PCTL_*`` registers. We keep one array of partitions only. Scoring
runs in three groups, and before each group it reads, per tenant, the
throughput at every partitioned position of the group's round and at ``σ``,
and keeps their sums. The first group is the primary round with its
positions from step 6 (candidates 1 to 4). The second is each wide partition
alone (candidate 5), with one read per tenant before each, and the third is
the wide rotation (candidate 6), whose position q is partition q. When the
thrashing test dropped a tenant, the plan builds the wide partitions over the
array before the second group, and builds the partitions of X again at the
end if the chosen round is from the first group and has M > 0, so the array
holds the partitions of the chosen round when the results are written. A
rebuild is step 5 alone, at most 9 cycles a partition, and it leaves the
expanded flags and step 6's slots alone. A candidate round takes two divisions per tenant (speedup and
reciprocal) and one more for the fair speedup. The chosen round is kept as M,
N and a kind (primary, single partition p, or wide), from which the position
map for ``PCTL_ALLOC`` and the update engine is formed.

Updates
~~~~~~~

After a decision the update engine steps through the round. It keeps its own
copy of the round, so a later decision changes nothing under it until that
decision completes. For each update it asks ``bll_regs`` for the
configuration bus, and ``bll_regs`` grants it when ``COMMIT.PENDING`` is
clear and no APB access is in progress. The engine then sends its shadow
writes on consecutive cycles, two per tenant, followed by the GO, and drops
the request. ``bll_regs`` holds PREADY low on any APB access that arrives
during the grant. The writes go through the same path as APB shadow writes
into the register block's shadow, and the COMMIT check and apply are
unchanged. To decide
whether an update can be skipped the engine keeps the words of the last
update it issued.

A decision that completes while an update is on the bus loads its round once
that update's GO is out. The engine learns the fate of its GO from
``commit_pending`` and ``cfg_apply``. The apply of the first update starts
``POSITION``, and a rejection stops the round.

Budget
~~~~~~

The counts below are taken from the sequencer states, for eight tenants,
eight passes of the thrashing test, sixteen sharing grants and thirteen
candidate rounds, with ``UMON_RD_LAT`` of 2. A full division counts 34
cycles and a short one 26.

.. list-table::
   :header-rows: 1
   :widths: 40 16 44

   * - Step
     - Cycles
     - Count
   * - Capture and tenant check
     - 4
     -
   * - Read-out and curves
     - 144
     - 136 requests, latency, answer register, adder tree, running sum
   * - Throughput
     - 4,416
     - per tenant 8 cycles for ``I * CPI`` and C(0), then 17 x (6-cycle
       estimate + short division)
   * - Capacities g, e, s and slack
     - 248
     - 31 cycles per tenant
   * - Thrashing test
     - 208
     - 8 passes x (8 tenants x 3 cycles + 2)
   * - Partitions and expanded flags
     - 80
     - 8 partitions x 9 cycles + 8
   * - M and slot assignment
     - 111
     - start of ``bll_pctl_round``, weights, 1 multiply, 1 division, 64
       compares
   * - Sharing estimate
     - 2,241
     - 16 grants x (8 tenants x 17 reads + 4)
   * - Scoring up to thirteen candidate rounds
     - 7,716
     - 72 reads for the primary round, 8 x 10 cycles of reads for the
       single partitions, 72 reads for the wide rotation, two rebuilds of
       step 5 (80 cycles each), then 13 x (8 x (short division + division +
       6) + 1 division + 2)
   * - Result registers
     - 1
     -
   * - Total
     - 15,169
     - 358 divisions, 240 of them short

That leaves more than 4,800 cycles of the 20,000-cycle target free. The
decision time does not depend on the data except through T, the number of
passes, the sharing grants, M, the number of wide partitions, the rebuilds
and the early exits of the divider. The directed tests measure 5,227 cycles
for the worked example and 12,146 for eight thrashing tenants (``make test
VARIANT=srv TESTS=test_pctl_directed``).


Fixed-point formats
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Quantity
     - Format
     - Notes
   * - Token rate (``RATE``)
     - 0.16
     - Lines per cycle, at most 65535/65536
   * - Token bucket level
     - 8.16
     - Clipped at ``BURST``, one whole token per line
   * - Thrashing margin (``PCTL_MARGIN``)
     - 0.16
     - Fraction of baseline throughput
   * - Base CPI (``PCTL_BASE_CPI``)
     - 8.8
     -
   * - Miss penalty
     - 16.0
     - Cycles per miss
   * - Summed monitor counter
     - 35.0
     - Exact sum over eight slices
   * - Misses at capacity k
     - 40.0
     - Exact, clipped to 32 bits before the multiply
   * - Estimated cycles at capacity k
     - 48.8
     - Instructions x base CPI + 64 x misses(k) x miss penalty, clipped at
       2^56 - 1
   * - Throughput at capacity k
     - 8.16
     - Instructions over estimated cycles after a common shift, truncated,
       clipped at 0xFFFFFF
   * - Thrashing gain, loss, slack
     - signed 8.16
     - Held in 32 bits, the loss is at most 7 x 0xFFFFFF
   * - Sharing gain
     - 40.0
     - Hits added by a grant, compared as gain x step
   * - Speedup against baseline
     - 8.16
     - Truncated, clipped at 0xFFFFFF, 1.0 when the baseline is 0
   * - Reciprocal speedup
     - 16.16
     - Truncated, 0xFFFFFFFF for a speedup of 0 or 1/65536
   * - Fair speedup, QoS
     - 16.16, signed 16.16
     - As reported in ``PCTL_FAIR_SPEEDUP`` and ``PCTL_QOS``

All divisions in the controller go through one sequential restoring divider
(64-bit dividend, 32-bit divisor, one quotient bit a cycle, truncating). A zero
divisor or a quotient of 2^32 or more gives 0xFFFFFFFF. The Python model uses
the same formats and truncation, and its results match bit for bit.


Reset and init walk
-------------------

Reset clears all control registers in the block. After reset each slice writes
each set of its tag and replacement banks with invalid entries and good check
bits, one set in each of the four banks a cycle (512 cycles in srv, 256 in
edge), and clears its monitor arrays alongside. The plan walked one set a
cycle, and walking the banks in parallel only shortens the time the ports stay
closed. The data array
is not cleared. A line is always written whole by a fill or a whole-line write
before any read or read-modify-write can reach it. Stale data and check bits
in the array are therefore not seen. The ingress holds its READY outputs low
until the walk is done, while ``bll_regs`` serves APB from the first cycle and
stalls only reads that need the slice.

A reset in mid-traffic simply drops everything. MSHRs, records, buffers and
the ROB are invalidated by their valid bits, and the block does not wait for
memory to drain. The outcome seen at the ports is given in the interface
document, Reset and initialization.


Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Budget
     - Figure
     - How it is met
   * - Hit latency
     - 12 cycles planned
     - Stage table above, against a target of 14
   * - R busy on all-hit reads
     - one line every 2 cycles in srv
     - One lookup a cycle, four data banks, ROB head bypass
   * - Miss bandwidth
     - 64 / 199 = 0.3216 lines a cycle
     - Hand-over to a waiting miss staged at the second-to-last R beat, its
       ARVALID in the cycle after the last R handshake
   * - Writeback bandwidth
     - 0.32 lines a cycle
     - 32 data entries freed at the last W beat, 96 records held until B, 64
       write IDs held from AW to B
   * - Tagpipe slots per miss
     - 2
     - Lookup and fill pass. Level wake-up and the MSHR-available flag keep
       retries off the pipeline.
   * - Quota overshoot
     - 8 lines per slice
     - Ring slack of 8 lines per slice per PARTID
   * - Controller decision
     - 14,893 cycles by count
     - 307 divisions of 34 cycles, scans one word a cycle, against a
       target of 20,000 (see Partition controller)
   * - Clock
     - 2.604 ns
     - One SRAM access or one 32-bit add per stage


Changes after review
--------------------

The architecture as first reviewed changed in the points below. Each comes
from a case in the design review document, which also names the test that
covers it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Change
     - Reason
   * - A fill-queue entry closes to merging at its fill pass, and lookups of
       a line whose fill was not installed wait for the entry to retire
     - A write merged after a bypass decision got OKAY and was lost (C1)
   * - The requester replaces one of its own lines before a fill bypasses
     - Tenants within their guarantees could not replace anything and the
       contents froze (C2)
   * - Parked requests wake by level instead of one per release
     - A wake-up used by a request that no longer needed the resource left
       another parked forever (C3)
   * - ``MAINT_DONE`` also waits for the B of each write record valid at the
       end of the walk, and those writes skip the regulator
     - A throttled eviction made before the flush could still be on its way
       to memory (C4)
   * - Per-PARTID ``OUTSTANDING`` limits on ROB and write-buffer entries
     - One throttled tenant could fill the ROB and block all others (C5)
   * - B of a partial-word write hit waits for the ECC check, and a clean
       line's set stays locked until then
     - An uncorrectable word found after B made an acknowledged write
       impossible to keep (C6)
   * - An exclusive access gets OKAY and is served as a normal access
     - The cache has no exclusive monitor, and OKAY is what AXI requires
       from such a slave
   * - COMMIT checks caps, guarantee sums, ceilings, outstanding limits and
       regulator settings as well as reservation sums
     - Each of these values, if accepted, can hang a tenant or break an
       invariant
   * - ARREADY and AWREADY come from registered state. The ``OUTSTANDING``
       limit and the ID-slot check are applied at the skid head, which holds
       the requests behind it.
     - The PARTID and ID compares made a path from AxUSER and AxID to READY,
       which AXI does not allow and which cannot meet timing with port delays
   * - Round-robin over PARTIDs at ingress issue and on R, a two-entry
       ingress holder at T0 whose younger entry may pass, and the ingress
       ahead of fill passes until the fill queue holds 6 entries
     - A streaming tenant's requests queued ahead of a quiet tenant's at
       every shared point, and its mean read latency grew from 13.3 to 45.7
       cycles (isolation target, 15%)
   * - Reads of different lines share a set at T0, with the replacement row
       forwarded from the queue at T1 and from T4 in T2 to T4
     - The interlock serialized every hit behind the aggressor's lookups of
       the same sets
   * - Step 7 of the controller scores each wide partition alone with three
       sharing epochs, not each partition of the thrashing set with two
     - A sensitive tenant at its shrink capacity made the wide rotation miss
       the QoS limit, and mixes whose thrashing set shrank had no candidate
       left for the dropped tenants (Q1)
   * - One shadow in the register block, broadcast to the slices' active
       copies at the apply, requester event counters in RAM, ring messages
       with a base and no table of the others' counts
     - Every slice held a shadow, 256 counters in flops and a table of 224
       counts, which kept the slice far above what one layout run takes
   * - The T4 answer is registered at the ingress. The issue names a PARTID
       from registered per-PARTID counts and then picks an entry into a
       pick register, using at-pointer flags kept per entry
     - The answer fed a compare with all 160 entries, both round-robins and
       the 64 slot pointers in one cycle, and the slice missed 384 MHz by
       4,876 ps (``make synth VARIANT=srv``)


Verification
------------

The ordering protocol is model-checked in Murphi before the RTL of
``bll_tagpipe``, ``bll_mshr`` and ``bll_ingress`` is written. One model covers
the messages between ingress, tagpipe, MSHRs, fill queue, write records and
memory, and a second follows the tag pipeline cycle by cycle with the
ingress holder and the T0 sources in front of it, its interlock, its write
queue and the data bank's read and update queues. It runs once with the
earlier interlock, in which every request holds its set, and once with the
shared-read interlock that the RTL has.
Both models run under ``make model``, outside CI. The
protocol models document describes them and what they leave out. Every
counterexample they produce becomes a directed test.

A transaction-level Python model, written from the interface document, holds
the memory image, line owners and occupancy, and the controller arithmetic bit
for bit. It checks the three invariants on each transaction: a read returns
the last value written, the occupancy counters equal the valid lines each
PARTID owns, and no allocation takes a line from a PARTID at or below its
guarantee.

``bll_tagpipe``, ``bll_mshr`` and ``bll_pctl`` have unit testbenches, because
most of the hazards live in them and the controller's quality target is
measured at unit level. Top-level tests use cocotb with pyuvm, cocotbext-axi
(AxiMaster upstream, AxiRam with latency and backpressure downstream),
cocotbext-apb and cocotb-coverage, on Verilator with the bound assertion
checkers enabled. They run directed and random on fixed seeds, with
backpressure, errors and reset under traffic, and measure the targets.

SymbiYosys proves one MSHR per line, exactly one retirement per fill and
bounded progress for PARTIDs with reservations on parts of ``bll_mshr`` at
small sizes, as the test plan describes under Formal proofs. The mutant table
plants one-line faults in copies of the RTL. Coverage comes later. The known
issues document says what does not run or pass yet.


Unit interfaces
---------------

.. include:: unit_interfaces.rst
