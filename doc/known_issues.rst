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
   * - ``make coverage``, ``make formal`` and ``make mutants``.
     - They join once all units run at the top level.
   * - ``make synth`` and ``make pnr``.
     - They belong to a release, not to this landing.

Tests not yet written
---------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - The tests named in the design review document for R1 to R11 and C1
       to C6.
     - They are specified there and wait for the units they exercise. C4
       cannot run until maintenance and regulators exist.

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
