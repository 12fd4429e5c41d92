Banihal-LLC interface
=====================

Banihal-LLC is a shared last-level cache built from identical slices. Each
slice has its own AXI4 slave port from the interconnect and its own AXI4
master port to memory, and holds a fixed share of the capacity in 16 ways of
64-byte lines. The interconnect hashes line addresses to slices upstream of
the block, and a slice sees only the lines that hash to it. One APB4 port
reaches the registers of the whole block, a sideband from the core clusters
reports retired instructions per PARTID, and one level interrupt reports
errors and events.

This document specifies what is seen at the ports and registers. It is the
reference for the transaction-level model and the tests. The microarchitecture
behind it is described in the architecture document.


Variants and parameters
-----------------------

Both variants come from one RTL source. The Makefile selects the parameter set
of ``bll_top`` with ``VARIANT=srv`` or ``VARIANT=edge``.

.. list-table::
   :header-rows: 1
   :widths: 18 10 10 62

   * - Parameter
     - srv
     - edge
     - Meaning
   * - ``NUM_SLICES``
     - 8
     - 4
     - Slices, each with its own upstream and memory port
   * - ``SET_W``
     - 11
     - 10
     - Set index bits per slice (2048 or 1024 sets)
   * - ``DATA_W``
     - 256
     - 128
     - Data width of both AXI ports of a slice
   * - ``PARTID_W``
     - 5
     - 4
     - PARTID bits in use (32 or 16 PARTIDs)
   * - ``HAS_PCTL``
     - 1
     - 0
     - Partition controller present

Some values follow from these and are used throughout this document.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Derived value
     - srv
     - edge
     - Formula
   * - Capacity
     - 16 MiB
     - 4 MiB
     - slices x sets x 16 x 64 B
   * - Total lines
     - 262144
     - 65536
     - ``NUM_SLICES`` x 2^``SET_W`` x 16
   * - Beats per line (``BEATS``)
     - 2
     - 4
     - 512 / ``DATA_W``
   * - 64-bit words per beat (``WORDS_BEAT``)
     - 4
     - 2
     - ``DATA_W`` / 64
   * - PARTIDs (``NUM_PARTIDS``)
     - 32
     - 16
     - 2^``PARTID_W``
   * - Ring margin (``MARGIN``)
     - 56
     - 24
     - 8 x (``NUM_SLICES`` - 1)
   * - Waiver margin (``WAIVE_MARGIN``)
     - 344
     - 128
     - 3 x ``MARGIN`` + ``NUM_SLICES`` x (2 x ``NUM_SLICES`` + 6)

``bll_top`` also has a parameter ``WORDS_BEAT`` that defaults to ``DATA_W``/64
and must be left at that value. Addresses are 40 bits wide. Inside a slice the
set index is taken from the address bits just above the 6-bit line offset, and
the tag holds the remaining bits.


Ports
-----

Each AXI signal is a vector of ``NUM_SLICES`` slices laid side by side. Slice
``i`` uses bits ``[i*W +: W]`` of a signal whose per-slice width is ``W``. For
example, ``s_axi_araddr[i*40 +: 40]`` is the read address of slice ``i``, and
``s_axi_arvalid[i]`` its valid. All ports are synchronous to ``clk``.

.. list-table:: Clock, reset, registers, sideband and interrupt
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - The only clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_apb_psel``
     - in
     - 1
     - APB4 select
   * - ``s_apb_penable``
     - in
     - 1
     - APB4 enable
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB4 write
   * - ``s_apb_paddr``
     - in
     - 20
     - Byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - Write byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data
   * - ``s_apb_pready``
     - out
     - 1
     - Transfer complete
   * - ``s_apb_pslverr``
     - out
     - 1
     - Error response
   * - ``s_inst_valid``
     - in
     - 1
     - A retired-instruction record is present
   * - ``s_inst_partid``
     - in
     - 5
     - PARTID of the record
   * - ``s_inst_count``
     - in
     - 16
     - Instructions retired by that PARTID
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high

.. list-table:: Upstream port, AXI4 slave (per slice width)
   :header-rows: 1
   :widths: 28 8 22 42

   * - Port
     - Dir
     - Width per slice
     - Notes
   * - ``s_axi_awid``, ``s_axi_arid``
     - in
     - 8
     -
   * - ``s_axi_awaddr``, ``s_axi_araddr``
     - in
     - 40
     -
   * - ``s_axi_awlen``, ``s_axi_arlen``
     - in
     - 8
     -
   * - ``s_axi_awsize``, ``s_axi_arsize``
     - in
     - 3
     -
   * - ``s_axi_awburst``, ``s_axi_arburst``
     - in
     - 2
     -
   * - ``s_axi_awlock``, ``s_axi_arlock``
     - in
     - 1
     - Exclusive not supported
   * - ``s_axi_awcache``, ``s_axi_arcache``
     - in
     - 4
     - Ignored
   * - ``s_axi_awprot``, ``s_axi_arprot``
     - in
     - 3
     - Ignored
   * - ``s_axi_awqos``, ``s_axi_arqos``
     - in
     - 4
     - Ignored
   * - ``s_axi_awuser``, ``s_axi_aruser``
     - in
     - 8
     - PARTID and stash hint
   * - ``s_axi_awvalid``, ``s_axi_arvalid``
     - in
     - 1
     -
   * - ``s_axi_awready``, ``s_axi_arready``
     - out
     - 1
     -
   * - ``s_axi_wdata``
     - in
     - ``DATA_W``
     -
   * - ``s_axi_wstrb``
     - in
     - ``DATA_W``/8
     -
   * - ``s_axi_wlast``
     - in
     - 1
     -
   * - ``s_axi_wvalid``
     - in
     - 1
     -
   * - ``s_axi_wready``
     - out
     - 1
     -
   * - ``s_axi_bid``
     - out
     - 8
     -
   * - ``s_axi_bresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axi_bvalid``
     - out
     - 1
     -
   * - ``s_axi_bready``
     - in
     - 1
     -
   * - ``s_axi_rid``
     - out
     - 8
     -
   * - ``s_axi_rdata``
     - out
     - ``DATA_W``
     -
   * - ``s_axi_rresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``s_axi_rlast``
     - out
     - 1
     -
   * - ``s_axi_rvalid``
     - out
     - 1
     -
   * - ``s_axi_rready``
     - in
     - 1
     -

.. list-table:: Memory port, AXI4 master (per slice width)
   :header-rows: 1
   :widths: 28 8 22 42

   * - Port
     - Dir
     - Width per slice
     - Notes
   * - ``m_axi_awid``, ``m_axi_arid``
     - out
     - 6
     - Write ID, MSHR index
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - out
     - 40
     - Line aligned
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - out
     - 8
     - ``BEATS`` - 1
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - out
     - 3
     - 5 (srv), 4 (edge)
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - out
     - 2
     - INCR
   * - ``m_axi_awlock``, ``m_axi_arlock``
     - out
     - 1
     - 0
   * - ``m_axi_awcache``, ``m_axi_arcache``
     - out
     - 4
     - 4'b0011
   * - ``m_axi_awprot``, ``m_axi_arprot``
     - out
     - 3
     - 3'b000
   * - ``m_axi_awqos``, ``m_axi_arqos``
     - out
     - 4
     - 0
   * - ``m_axi_awuser``, ``m_axi_aruser``
     - out
     - 8
     - PARTID in [4:0], [7:5] zero
   * - ``m_axi_awvalid``, ``m_axi_arvalid``
     - out
     - 1
     -
   * - ``m_axi_awready``, ``m_axi_arready``
     - in
     - 1
     -
   * - ``m_axi_wdata``
     - out
     - ``DATA_W``
     -
   * - ``m_axi_wstrb``
     - out
     - ``DATA_W``/8
     -
   * - ``m_axi_wuser``
     - out
     - ``DATA_W``/64
     - Poison, one bit per 64-bit word
   * - ``m_axi_wlast``
     - out
     - 1
     -
   * - ``m_axi_wvalid``
     - out
     - 1
     -
   * - ``m_axi_wready``
     - in
     - 1
     -
   * - ``m_axi_bid``
     - in
     - 6
     -
   * - ``m_axi_bresp``
     - in
     - 2
     -
   * - ``m_axi_bvalid``
     - in
     - 1
     -
   * - ``m_axi_bready``
     - out
     - 1
     -
   * - ``m_axi_rid``
     - in
     - 6
     -
   * - ``m_axi_rdata``
     - in
     - ``DATA_W``
     -
   * - ``m_axi_rresp``
     - in
     - 2
     -
   * - ``m_axi_ruser``
     - in
     - ``DATA_W``/64
     - Poison, one bit per 64-bit word
   * - ``m_axi_rlast``
     - in
     - 1
     -
   * - ``m_axi_rvalid``
     - in
     - 1
     -
   * - ``m_axi_rready``
     - out
     - 1
     -

In srv the widest vectors are 2048 bits (``s_axi_wdata``) and 320 bits
(``s_axi_awaddr``). Poison bit ``k`` of ``m_axi_wuser`` and ``m_axi_ruser``
covers data bits ``[64k+63:64k]`` of the same beat. The PARTID fields at the
ports are 5 bits wide in both variants. In edge a value of 16 or more is
invalid, and its handling is given with the port concerned.


Upstream port
-------------

Each slice port is an AXI4 slave. A burst is one request to the cache and is
served as a whole.

Bursts and sizes
~~~~~~~~~~~~~~~~

A burst is served by the cache when every byte it addresses lies in one
64-byte line. This holds for:

* INCR bursts of any legal size, narrow transfers included, whose last byte is
  in the line of the start address. The start address need not be aligned to
  the size, and the first beat then carries only the bytes from the start
  address up to the next size boundary, as AXI defines.
* WRAP bursts with an aligned start, a length of 2, 4, 8 or 16 beats, and a
  wrap window of at most 64 bytes.
* Single-beat FIXED bursts.

Any other burst is an error burst. That covers INCR or WRAP bursts that leave
the line, FIXED bursts of more than one beat, the reserved burst type, illegal
WRAP bursts and sizes wider than ``DATA_W``. An error burst never touches the
cache or memory and is answered in order with the other bursts of its ID:

* A read gets ``len`` + 1 beats, each with RRESP SLVERR and RLAST on the
  last. Its data is unspecified.
* A write has all its W beats accepted and then gets one B with SLVERR.

For example, with ``DATA_W`` = 256 an INCR read of 4 beats of 16 bytes at
address 0x1030 is an error burst, because its last byte is at 0x106F. The same
read at 0x1000 is served.

Data and strobes
~~~~~~~~~~~~~~~~

A read beat carries the bytes it addresses in their AXI byte lanes. Other
lanes are unspecified. A write stores the bytes whose WSTRB bit is set and no
others. A master must set WSTRB only for the bytes that the beat addresses, as
AXI requires. A write burst with no strobe set gets OKAY and changes nothing. It is not
counted or sampled and sends nothing to memory.

The slice may hold WREADY low until the AW of the burst has been accepted. A
master must therefore not wait for WREADY before presenting AW. Read data of
different bursts is not interleaved on ``s_axi_r``. All beats of a read burst
carry the same RRESP.

Responses
~~~~~~~~~

RRESP and BRESP are OKAY or SLVERR. EXOKAY and DECERR are not used. SLVERR is
returned for error bursts and for the data errors listed in `Errors`_. Each
accepted burst gets one response (one R burst or one B), provided the master
takes R and B beats and memory answers all its requests.

User bits and attributes
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - AxUSER bits
     - Meaning
   * - [4:0]
     - PARTID of the request
   * - [5]
     - Stash hint (AWUSER only, ignored on AR)
   * - [7:6]
     - Ignored

A PARTID at or above ``NUM_PARTIDS`` (16 to 31 in edge) is served as PARTID 0.
Each such AR or AW handshake adds one to ``PARTID_ERR_COUNT`` and sets
``IRQ_STATUS.PARTID_ERR``. In srv all PARTIDs are valid.

AxCACHE, AxPROT and AxQOS are ignored. Exclusive access is not supported. An
access with AxLOCK set is served as a normal access and gets OKAY, never
EXOKAY, so the master sees its exclusive sequence fail, as AXI specifies for
slaves without exclusive support. Note that an exclusive write is performed
like any other write.

Limits and backpressure
~~~~~~~~~~~~~~~~~~~~~~~

A slice holds at most 128 reads and 32 writes at a time, and admits at most
32 distinct ARIDs and 32 distinct AWIDs at a time. A read is held from its AR
handshake to its last R handshake, and a write from its AW handshake to its B
handshake. Error bursts count like any other.

ARREADY and AWREADY depend only on the slice's registered state, never on
the ID, address or user bits presented in the same cycle. Each direction has
an address queue of two requests behind the handshake, and a request is
admitted from the head of its queue.

Each PARTID has its own limits per slice in ``PART_CFG.OUTSTANDING``: at most
``READ`` reads and ``WRITE`` writes admitted from the address queue and not yet
answered. A request whose PARTID is at a limit, or whose ID would need a 33rd
ID slot, waits at the head of the queue until the PARTID has dropped below the
limit or a slot is free, and the requests behind it wait too. Once the queue
is full, ARREADY or AWREADY is low. A PARTID can therefore hold up to two
requests more than its limit, counted from the handshake, and they sit in the
queue. Because a waiting head holds the port for all PARTIDs behind it, the
interconnect must keep each PARTID within its limits. The reset values (128
and 32) equal the slice totals and leave only the totals in force.

Requests that cannot proceed for want of an internal resource (MSHR, target
slot, writeback buffer, write record, a line being filled) wait inside the
slice and are retried whenever the resource is available. No request waits
while the resource it needs is free.


Memory port
-----------

Each slice has an AXI4 master to memory, and every transfer on it is one whole
line: INCR, full size, ``len`` = ``BEATS`` - 1, line-aligned address.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Transfer
     - ID
     - Content
   * - Line read (miss)
     - MSHR index, 0-63
     - AxUSER[4:0] is the requesting PARTID
   * - Writeback (dirty victim, flush)
     - Write ID, 0-63
     - WSTRB all ones, AxUSER[4:0] is the owner of the line
   * - Write-through (partial write miss, failed fill with merged writes)
     - Write ID, 0-63
     - WSTRB set for the written bytes only, AxUSER[4:0] is the writer's
       PARTID (for a failed fill, the PARTID that missed)
   * - Bypass (fill with merged writes, or whole-line write miss)
     - Write ID, 0-63
     - WSTRB all ones, AxUSER[4:0] is the PARTID that missed

A write takes the lowest free write ID when it is placed on AW, and the ID is
free again from the cycle after its B handshake. The write IDs are apart from
the slice's write records (96 in srv, 64 in edge), which track a line from the
decision to write it until its B.

``m_axi_wuser`` is zero except for words of a dirty victim that held an
uncorrectable error. The slice presents the first W beat of a write no earlier
than that write's AWVALID, and sends W beats in AW order. It accepts read data
of different IDs interleaved, and may hold RREADY or BREADY low.

The memory port obeys these rules, which a memory model may check:

* At most one read is outstanding per ARID and per line.
* At most one write is outstanding per AWID.
* At most one write is outstanding per line. Two writes of one line are
  issued in the order the cache decided them, the second after the B of the
  first.
* A read of a line is not issued while a write of that line is outstanding, nor
  a write of a line while a read of it is outstanding.

A write is outstanding from its AW handshake to its B handshake, and a read
from its AR handshake to its last R handshake.


Ordering and outcomes
---------------------

Each request is decided at one point in the slice, the serialization point.
Two requests to one line take effect in the order in which they are decided
there, and everything later in the slice keeps that order. A burst is decided
as a whole. A read or write burst is therefore atomic with respect to other
bursts of the same line.

The rules seen at the port are:

* R bursts of one ARID return in AR order. Reads of different IDs may return
  out of order, and a hit can overtake a miss.
* B responses of one AWID return in AW order, and the writes of one AWID take
  effect in AW order.
* A read and a write that are outstanding together may be served in either
  order.
* A read whose AR handshake follows the B handshake of a write returns that
  write's data, or newer data, for the bytes they share.
* Once a read has returned a write's data, any read whose AR handshake follows
  that read's last R handshake returns that write's data or newer.
* B is sent once the write has been decided. A write that only partly covers
  a 64-bit word of a line held in the cache gets its B after the ECC check of
  the old word, so that an uncorrectable error can still turn into SLVERR or
  an internal retry. A write is never given OKAY and then lost.

The table gives the outcome wherever requests meet on one line or one
resource.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two reads of one ARID
     - R bursts in AR order.
   * - Reads of one line from two IDs
     - Both are served. The order between them is free. If the line is
       missing, the second waits on the first one's memory read.
   * - Two writes of one AWID, overlapping bytes
     - Take effect in AW order. The later write's bytes remain. B in AW
       order.
   * - Two writes of different AWIDs, overlapping, both outstanding
     - Order free. One of the two writes supplies all the bytes they share.
   * - Write after another write's B, overlapping
     - The later write's bytes remain.
   * - Read and write of one line, outstanding together
     - Order free. For the bytes they share, the read returns either all old
       or all new values.
   * - Write merged into a pending miss
     - The write gets its B once merged. All read targets of that miss,
       including reads accepted before the write, return the merged bytes.
   * - Access to a line whose fill was decided but not installed (bypass or
       fill error)
     - The fill is closed to merging when its fill pass is decided. The
       access waits inside the slice until that fill has retired and is then
       looked up again, normally as a miss.
   * - Partial write miss followed by a read of the line
     - The write goes to memory as a write-through. The read's memory access
       waits until that write has its memory B. A read accepted after the
       write's B therefore returns the written bytes.
   * - Write to a line whose dirty copy is being written back
     - The write is decided after the eviction and misses. It is served as any
       write miss. If it goes to memory, memory receives it after the
       writeback.
   * - Memory read error or poison on a fill with merged writes
     - Read targets get SLVERR. Merged writes keep their OKAY and their bytes
       go to memory as a write-through with strobes. A line that the merged
       writes cover whole is installed dirty instead.
   * - COMMIT applied at an epoch boundary during traffic
     - Each decision uses either the whole old or the whole new
       configuration. Decisions already taken are not revisited (an MSHR
       allocated under an old cap stays until it frees).
   * - Flush or invalidate racing a fill into its scope
     - See `Maintenance`_.
   * - Reset during traffic
     - All outstanding transactions are dropped. See `Reset and
       initialization`_.
   * - A miss of a line for which another read waits for an MSHR
     - Decided as if no read were waiting, except that a read that may not
       take an MSHR is refused and retried. The waiting read joins the new
       MSHR or whole-line write. After a write-through it keeps waiting, and
       its memory read follows that write's memory B (see `MSHR
       reservations`_).
   * - A resource is full (MSHRs, target slots, writeback buffer, write
       records)
     - The request waits inside the slice and is retried when the resource is
       available. Only latency is visible.


Allocation and replacement
--------------------------

Reads and writes
~~~~~~~~~~~~~~~~

A read hit is served from the data array. A read miss fetches the line from
memory and installs it, subject to victim selection. Reads of a line that is
being fetched join that fetch.

A write hit updates the line and marks it dirty. A write miss that covers the
whole line (all 64 bytes strobed) installs the line directly with no memory
read. A partial write miss is not installed and goes to memory as a
write-through with strobes. A write to a line that is being fetched merges its
bytes into that fetch.

A valid line records its owner, the PARTID that installed it. Hits do not
change the owner. A write miss installed directly is owned by the writer, and
a fetched line by the PARTID of the read that started the fetch.

Replacement is 2-bit SRRIP. A new line is inserted with RRPV 2, and a hit
(read or write) sets its RRPV to 0.

Quota view
~~~~~~~~~~

Each PARTID has a whole-cache guarantee ``G`` and ceiling ``C`` in lines
(``PART_CFG``). A slice keeps the exact count ``L(p)`` of the valid lines that
PARTID ``p`` owns in it (``OCCUPANCY``) and makes its quota decisions with its
view ``V(p)`` of ``p``'s whole-cache occupancy (``VIEW``). The view is the
slice's own ``L(p)`` plus the last counts of ``p`` that the other slices have
sent it over the occupancy ring. A count changes when a fill, eviction or
invalidation is decided, a few cycles before the tag array is written.

**Ring.** The slices form a one-way ring with one registered hop a cycle.
Slice ``s`` sends to slice ``s`` + 1, and the last slice sends to slice 0. A
message carries its origin slice, a PARTID, the origin's count for it and
its base, the count the origin sent for that PARTID in its previous message
for it (0 if none since reset). Every slice has exactly one message of its own
on the ring at all times. The
message goes round the loop, every other slice takes its count in on the way,
and it is back at its origin ``NUM_SLICES`` cycles after it was sent. The
count it carried then becomes the slice's acknowledged count for that PARTID,
and in the same cycle the slice sends its next message. Each slice therefore
publishes one count every ``NUM_SLICES`` cycles.

The slice publishes the PARTID whose count differs most from its acknowledged
count, in either direction. Ties go to the lowest PARTID, and differences
above 31 count as 31. The choice is made from the counts as they stood three
cycles before the send, and the message carries the count of the cycle in
which it is sent. For example, in edge a slice whose count of PARTID 5 has
risen by 4 since its acknowledged count and whose count of PARTID 2 has fallen
by 6 sends PARTID 2 next, and PARTID 5 four cycles later if nothing else has
moved further. The one exception is the waiver holder (below). When its count
differs by more than 8 from the count last sent for it, judged one cycle
before the send, it is sent whatever the other differences are.

**Slack.** Another slice may be using either of two counts of ``p`` from
slice ``s``: the acknowledged count, or the count in the message of ``s``
while that message is on the ring and carries ``p``. Slice ``s`` keeps
``L(p)`` within ``RING_SLACK`` = 8 lines of both, in both directions. Let
``A_lo(p)`` and ``A_hi(p)`` be the lower and the higher of the two (both are
the acknowledged count when no message for ``p`` is on the ring). An
allocation that could take ``L(p)`` above ``A_lo(p)`` + 8 is handled as at
ceiling, so ``p`` recycles its own lines. A line whose eviction could take its
owner's count below ``A_hi(q)`` - 8 is not a candidate. The slack does not
hold back an invalidation after an uncorrectable error.

**Waived slack.** A burst of fills of one PARTID into one slice can outrun the
ring, which publishes a slice's count only every ``NUM_SLICES`` cycles. Each
slice therefore holds one waiver, for one PARTID at a time. While the holder
``p`` is far below its ceiling, its upward slack is ``RING_WAIVED_SLACK`` = 32
lines instead of 8. Every other PARTID of the slice, and ``p`` itself once it
is no longer far below its ceiling, keeps the slack of 8. The downward slack
is never waived.

The waiver passes from its holder to another PARTID ``q`` only while the
holder's count is below ``A_lo`` + 2, so the holder has no unpublished growth
beyond the ordinary slack when it lets go. It then goes to the lowest ``q``
that is far below its ceiling and whose count is at least ``A_lo(q)`` + 2.
After reset PARTID 0 holds it. A holder whose count has moved more than 8
lines from what the slice last sent for it is published next (see Ring), so
no growth beyond the ordinary slack stays unpublished for long. For example,
in srv with the reset configuration a slice filling lines of PARTID 3 at one
line every two cycles takes the waiver after two fills and is never held back
by the slack, where the slack of 8 would stop it about every 16 cycles.

For three cycles after an apply, flags formed from the old ceiling may still
grant the waiver. Every slice therefore keeps an extra 3 x ``MARGIN`` lines
in hand in its at ceiling test for fill decisions from the fourth cycle after
an apply through the (2 x ``NUM_SLICES`` + 11)th, by which time growth allowed
by the old flags has been published.

**Flags.** Every slice forms the flags below for every PARTID in every cycle.
They are registered and are formed from the counts and the view as they stood
two cycles before the fill decision that uses them. Up to two decisions of the
slice are missing from them, and each flag assumes the worst of those two.
This is why the table carries a margin of 2 lines on the view, and why the
slack tests stop 3 lines short (the two missing decisions and the one being
made).

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Flag
     - Condition
     - Effect at a fill
   * - At ceiling
     - ``V(p)`` + 2 >= ``C(p)``, or ``V(p)`` + 2 + 3 x ``MARGIN`` >=
       ``C(p)`` in the window after an apply
     - Requester ``p`` takes only its own lines
   * - Far below ceiling
     - ``V(p)`` + 2 + ``WAIVE_MARGIN`` <= ``C(p)``
     - The waiver holder ``p`` may use the waived slack
   * - Upward slack used
     - ``L(p)`` >= ``A_lo(p)`` + 30 if ``p`` holds the waiver and is far
       below its ceiling, else ``L(p)`` >= ``A_lo(p)`` + 6
     - As at ceiling
   * - Over guarantee
     - ``V(q)`` - 2 > ``G(q)`` + ``MARGIN``
     - Lines of ``q`` are candidates in the over guarantee class
   * - Over ceiling
     - over guarantee, and ``V(q)`` - 2 > ``C(q)``
     - Lines of ``q`` are candidates in the over ceiling class
   * - Downward slack used
     - ``L(q)`` <= ``A_hi(q)`` - 6
     - Lines of ``q`` are not candidates in either class

A flag that has not yet caught up with a decision therefore never counts a
PARTID as over, which can only protect a line. Over ceiling includes over
guarantee because a stale view can show a PARTID above its ceiling while its
true occupancy is still at its guarantee. The requester's own lines stay
candidates whatever its flags say, because recycling one leaves its count
unchanged.

**Bounds.** A view counts a line of another slice late for as long as that
slice has not published it, and counts an evicted line for as long as the
eviction is unpublished. The downward slack keeps the second within 8 lines
per slice, so a view is never more than ``MARGIN`` = 8 x (``NUM_SLICES`` - 1)
lines above the truth. Without the waiver the first is within 8 lines per
slice as well. A waiver holder can be up to 32 lines ahead of what the other
slices have, so a view can be up to 4 x ``MARGIN`` lines below the truth. The
same holds for ``VIEW`` against the sum of all slices' ``OCCUPANCY`` in the
same cycle. From this:

* Whole-cache occupancy of a PARTID never exceeds its ceiling by more than
  ``MARGIN`` lines, inside the target of 8 lines per slice. An allocation
  under the waived slack is decided with a view at most ``C`` -
  ``WAIVE_MARGIN`` and leaves the occupancy at most ``C`` - ``WAIVE_MARGIN``
  + 4 x ``MARGIN`` + ``NUM_SLICES``. Growth beyond the ordinary slack is in
  the flags of every slice within 2 x ``NUM_SLICES`` + 4 cycles, and the
  slices decide at most ``NUM_SLICES`` installs a cycle, so an ordinary
  allocation decided while such growth is still unseen leaves the occupancy
  at most ``C`` + ``MARGIN`` - ``NUM_SLICES`` + 1. Once it is seen the bound
  of the ordinary slack holds. The tests compare without wrap, so a ceiling
  below ``WAIVE_MARGIN`` + 2 is never far below, and one below 3 x
  ``MARGIN`` + 2 is at ceiling in the window after an apply. The
  architecture document, Occupancy counts and the ring, gives the steps.
* A fill takes a line of another PARTID ``q`` only while ``q``'s whole-cache
  occupancy is above ``G(q)``, counting the fills of the other slices in the
  same cycle as made first. A PARTID at or below its guarantee therefore never
  loses a line to another PARTID, however many slices evict it at once.
* Once no count has changed for (``NUM_PARTIDS`` + 2) x ``NUM_SLICES``
  cycles, every ``VIEW`` equals the sum of ``OCCUPANCY`` over the slices.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Figure
     - srv
     - edge
   * - Ring round trip, and cycles between two messages of one slice
     - 8
     - 4
   * - Largest view above the truth (``MARGIN``), lines
     - 56
     - 24
   * - Largest view below the truth (4 x ``MARGIN``), lines
     - 224
     - 96
   * - Largest ceiling overshoot, lines (target)
     - 56 (64)
     - 24 (32)
   * - Quiet cycles until every view is exact
     - 272
     - 72

Each invalidation after an uncorrectable error can widen these bounds by one
line for its PARTID, until the slice has published that PARTID again.

**Apply.** An apply does not touch the ring, the counts or the acknowledged
counts, and a message on the ring during an apply carries on as usual. The
flags follow the new guarantees and ceilings from the fourth cycle after the
apply. Fill decisions in the first three cycles after it still use flags
formed from the old values. In them no owner counts as over its ceiling or its
guarantee, so no line of another PARTID is taken except an invalid way, and
the requester's at ceiling test uses the old ceiling. The window of the
extra at ceiling margin (see Waived slack) follows. A PARTID
whose ceiling is lowered can so gain up to 3 lines per slice above the new
ceiling, which stays within ``MARGIN`` when its occupancy was at or below the
new ceiling at the apply. A ceiling lowered below the occupancy starts a
forced reclaim (see `Forced reclaim`_).

**Reset.** A reset clears every count, view and acknowledged count. Each slice
leaves reset with one message of its own on the ring, for PARTID 0 with count
0 and base 0.

Tests that expect a particular victim must space the fills of one set at
least three cycles apart, and in a single-slice test the other slices' counts
are 0, so ``V(p)`` = ``L(p)``.

Forced reclaim
~~~~~~~~~~~~~~

A slice whose view ``V(p)`` is above ``C(p)`` after an apply reclaims lines of
``p``. It walks its sets in order and, in each set that holds lines of ``p``,
evicts the one with the highest RRPV (the lowest-numbered way among equals),
until its view is at or under the ceiling. Each slice keeps its place in the
walk from one reclaim to the next, starting at set 0 after reset. Because the
flags it stops on lag two decisions, a reclaim may evict up to 3 lines more
than it needs. A dirty line is written to memory
without waiting for tokens and counts ``WRITEBACK`` and ``UNREGULATED`` for
``p``, and a stashed line counts ``STASH_UNREAD``. The downward slack holds
for these evictions as for any other. A reclaim runs beside traffic and beside
a maintenance command, ends when the view is at or under the ceiling, and
starts again at any later apply that leaves the view above the ceiling.
``MAINT_STATUS.RECLAIM`` is set while any slice reclaims, and bit 2 of the
slice's ``SLICE_STATUS`` while that slice does.

Meanwhile ``p`` is at ceiling in that slice, so its fills only replace its own
lines. While ``p``'s whole-cache occupancy is above its ceiling, it grows by no
more than ``MARGIN`` lines above its value at the apply, and once ``p`` and
the ring are quiet every reclaim ends with the occupancy at or under the
ceiling. With no traffic of ``p`` a reclaim of ``n`` lines ends within 16 x
``SETS`` + 16 x ``n`` cycles of the apply. The quota target is sampled against
the ceiling in force outside these reclaim windows.

Victim selection
~~~~~~~~~~~~~~~~

A fill of line X for requester ``p`` (a fetched line, or a whole-line write
miss) picks its victim in set S as follows.

1. If ``p`` is at ceiling or has used its upward slack, the candidates are
   ``p``'s own valid lines in S. If there are none, the fill bypasses.
2. Otherwise the candidates are the first non-empty class of: invalid ways,
   lines whose owner is over ceiling, lines whose owner is over guarantee
   (``p`` included). Lines of an owner that has used its downward slack are
   left out of both owner classes.
3. If all three classes are empty, the candidates are ``p``'s own lines in S,
   so that a tenant within its guarantee can recycle its own lines. If ``p``
   owns none, the fill bypasses.

Among invalid ways the lowest-numbered way is taken. Among valid candidates
SRRIP chooses. Let ``m`` be the highest RRPV among the candidates. All ways of
S (candidates or not) age by 3 - ``m``, saturating at 3, and the victim is the
lowest-numbered candidate whose RRPV was ``m``.

A bypassed fill installs nothing. Its read targets are served from the fetched
data, and if writes were merged into it, the whole line, merged bytes
included, goes to memory as a full-line write. A bypassed whole-line write
miss goes to memory as a full-line write in the same way. Either adds one to
the requester's ``BYPASS`` counter.

For example, with the reset configuration all guarantees are 0. An owner is
then over guarantee once its view exceeds ``MARGIN`` + 2, and fills replace
by SRRIP across all such owners. With PARTID 3 at a guarantee of 2048 lines
and all other PARTIDs at 0, lines of 3 are only taken while its view is above
2048 + ``MARGIN`` + 2 lines (2106 in srv).

MSHR reservations
~~~~~~~~~~~~~~~~~

A slice has 64 MSHRs, each tracking one line read from allocation to its last
R beat. PARTID ``p`` may take one when ``used(p)`` < ``CAP(p)`` and either
``used(p)`` < ``RESERVE(p)`` or the shared pool is not empty. The shared pool
is the number of free MSHRs less the sum over all PARTIDs ``q`` of max(0,
``RESERVE(q)`` - ``used(q)``). A PARTID with a reservation therefore always
gets an MSHR within one MSHR lifetime. A COMMIT whose reservations add up to 64
or more is rejected, so the shared pool holds at least one MSHR whenever every
MSHR is free.

An allocation counts against every decision from the next cycle on. A free
counts one cycle later, because ``used(p)`` and the free MSHRs include an MSHR
up to the cycle after the one in which it leaves.

A read miss that may not take an MSHR waits in the slice, in a queue of eight
misses kept in age order, when its PARTID is not above its cap (``used(p)`` <=
``CAP(p)``). A PARTID with no waiting miss may take any free place. One that
already has a waiting miss may take a further place while three or more are
free, or any free place while no other PARTID has a waiting miss or a read
refused as in the third rule below. A miss whose line has a write record
outstanding never waits there. Its refusal stops the hand-overs below of its
own PARTID for 64 to 128 cycles, so that the next free counts and the miss can
take that MSHR. A miss that finds no place is refused and retried as before.
Waiting misses are not counted in ``used(p)``, and a PARTID with a waiting miss
takes no MSHR for a newer miss, which waits behind it.

When an MSHR of PARTID ``p`` leaves in cycle N (at its last R beat, or later if
the fill queue was full), it passes in the same cycle to ``p``'s oldest waiting
miss, with no change to any count, if ``p`` could take an MSHR right after the
free and no other tenant has the stronger claim. That is, all of these hold:

* ``used(p)`` <= ``CAP(p)``.
* ``used(p)`` <= ``RESERVE(p)``, or the shared pool is not negative.
* ``used(p)`` <= ``RESERVE(p)``, or no waiting miss of another PARTID below its
  cap is older than ``p``'s oldest, and no read of another PARTID below its cap
  was refused for want of an MSHR in the last 64 to 128 cycles without being
  accepted since.

The miss's memory read can then go out in cycle N + 1, two cycles after the
last R handshake at the memory port. When the hand-over was decided at the
line's second-to-last R handshake, ARVALID for the miss's read rises in the
cycle after the last R handshake. Such a staged hand-over needs a free
fill-queue entry (three when another MSHR leaves in that cycle), no other
hand-over being prepared and two fill tokens of ``p``. When the conditions
above do not hold, the free counts as above, and the oldest waiting miss whose
PARTID may take an MSHR takes it as a new miss would, in a cycle in which no
new miss allocates. For example, when PARTID 1
is at a cap of 1 with a waiting miss and its MSHR leaves at the last R beat in
cycle N, the waiting miss has the MSHR in cycle N and its AR is valid in N + 1,
or in N if the hand-over was decided at the line's second-to-last beat.
Without a waiting miss, its next read miss can take an MSHR at T4 in cycle N +
2 at the earliest.

A waiting miss holds no MSHR, and its line is not being filled. A request of
that line, of any PARTID, is decided as if the miss were not waiting, and the
waiting miss joins the outcome in the same cycle:

* A read that may take an MSHR takes one under its own PARTID's budget, as
  any read miss. The waiting miss leaves the queue and becomes the second
  read target of that MSHR. The MSHR counts against the reader's PARTID
  only, its memory read needs that PARTID's fill token, and the fetched line
  is owned by that PARTID. The waiting miss is then served from that fill,
  as any read that joins a fetch.
* A whole-line write that installs takes a fill-queue entry as any such
  write. The waiting miss leaves the queue and becomes the read target of
  that entry, and is served from the written line.
* A write that goes to memory as a write-through (a partial write, or a
  stash write that finds no stash room) is accepted as any such write, and
  its memory write needs no token (see `Partition configuration`_). The
  waiting miss stays in the queue with its age and gets its MSHR as before,
  but it is no longer staged, and its memory read goes out only after the B
  of that write (of the last such write, when there are several).
* A read that may not take an MSHR is refused for want of an MSHR, because
  the line already has its waiting miss. Its refusal holds its own PARTID's
  hand-overs as the refusal of a miss with a write record does, so that the
  PARTID's next free counts and the retried read can take that MSHR.

So each line has at most one MSHR, fill-queue entry or waiting miss, and a
request of another PARTID never waits for the waiting PARTID's MSHRs, cap or
fill tokens. A waiting miss whose hand-over has been staged is being fetched:
its memory read goes out with the last beat of the line before. A tag miss of
its line is refused and retried (``NACK_LINE``) from the stage until that
beat, as for a fill that is decided but not installed.

While a request of its line is between T2 and T4 of the tag pipeline (three
cycles), a waiting miss takes no MSHR. It still counts as its PARTID's oldest
waiting miss, so a free of that PARTID in those cycles is neither handed over
nor staged to a younger miss. The free counts as described above.

A waiting miss in the walk-end snapshot of a maintenance command (see
`Maintenance`_), one that joins an MSHR or fill-queue entry in the snapshot
cycle included, counts for ``MAINT_DONE`` until it is served. One that joined
before the walk ended counts as part of the MSHR or entry it joined, in the
scope of that entry's PARTID.

A lowered cap governs every allocation decided after the apply cycle. The
MSHR unit then rebuilds its total of unused reservations one PARTID a cycle,
and until it is done it decides with the previous reservations and with the
smaller of the previous and the new cap. A raised cap or a changed
reservation therefore governs from the (``NUM_PARTIDS`` + 1)th cycle after the
apply. MSHRs allocated before the apply stay until they free. After a cap is
lowered, ``used(p)`` can so stay above the new cap until those MSHRs free, and
``p`` takes no new MSHR until ``used(p)`` is below it.


Errors
------

Tags carry SECDED per way entry and data carries SECDED per 64-bit word. A
read hit checks all eight words of the line, whichever bytes it returns. A
partial-word write checks the old value of each word it only partly covers. A
bad word that no access checks stays unnoticed.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Event
     - Outcome
     - Log type
   * - Correctable tag error
     - Corrected in flight, the entry is written back corrected.
     - TAG_CORR
   * - Uncorrectable tag error
     - The way is invalidated and the lookup treats it as invalid. A dirty
       line in that way is lost. This is a fatal error.
     - TAG_FATAL
   * - Correctable data error
     - Corrected in flight, the word is written back corrected.
     - DATA_CORR
   * - Read, uncorrectable word, clean line
     - The line is invalidated and the read is fetched again from memory. It
       gets OKAY and correct data.
     - DATA_CLEAN
   * - Read, uncorrectable word, dirty line
     - All beats get SLVERR. The line stays.
     - DATA_DIRTY
   * - Write covering an uncorrectable word whole
     - The word is replaced. OKAY.
     - none
   * - Partial write onto an uncorrectable word, clean line
     - The line is invalidated and the write is served as a partial write miss
       (write-through). OKAY.
     - DATA_CLEAN
   * - Partial write onto an uncorrectable word, dirty line
     - B is SLVERR. That word is left as it was. The write's bytes in other
       words are written.
     - DATA_DIRTY
   * - Dirty victim with an uncorrectable word
     - The line goes to memory with ``m_axi_wuser`` set for each bad word, and
       the data of those words is unspecified.
     - VICTIM
   * - Dirty victim with a correctable word
     - Corrected data goes to memory.
     - DATA_CORR
   * - Fill with any RUSER poison bit set
     - Read targets get SLVERR, the line is not installed, merged writes are
       handled as in `Ordering and outcomes`_.
     - MEM_POISON
   * - Fill with RRESP SLVERR or DECERR on any beat
     - As for poison. MEM_READ is logged when both apply.
     - MEM_READ
   * - Memory B with BRESP SLVERR or DECERR
     - Logged only.
     - MEM_WRITE

Memory is expected to keep poison per 64-bit word and clear it when the word
is fully written. A read of a line that went to memory poisoned then gets
SLVERR until the poisoned words are rewritten. A whole-line write miss
installs without reading memory and so clears the error in the cache.

After a TAG_FATAL error the owner of the lost line is not known. Its
``OCCUPANCY`` counter stays one higher than the lines it owns until the next
reset.

Each log entry sets ``IRQ_STATUS.ERRLOG``. The fields of an entry are:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Content
   * - TYPE
     - Log type from the table above
   * - SLICE
     - Slice that found the error
   * - ADDR
     - Line address, bits [5:0] zero. For tag errors it is the address of the
       lookup that found the error.
   * - PARTID
     - Data and victim errors: owner of the line. Tag errors: PARTID of the
       lookup. Memory errors: PARTID in the memory AxUSER.
   * - WAY
     - Way of the line or tag entry, zero for memory errors
   * - SYNDROME
     - ECC syndrome of the lowest failing word or of the tag entry, zero for
       memory errors

One event makes one entry, however many words of the line failed.

A clean line found with an uncorrectable word is invalidated only if it is
still clean when the invalidation is decided. If a write has made it dirty in
between, the line stays and the read is looked up again. It then returns the
data, or SLVERR if the bad word is still there.


Reset and initialization
------------------------

The block has one clock domain (``clk``) and one synchronous active-low reset
(``rst_n``). A reset resets the whole block, and ``rst_n`` low for one cycle
is a full reset.

While ``rst_n`` is low no port accepts a transfer. All READY and VALID outputs
are low, as are ``s_apb_pready``, ``s_apb_pslverr`` and ``irq``.

A reset drops all outstanding transactions. No R or B is sent for a request
accepted before it, and no memory request issued before it is completed. The
cache contents become invalid and nothing is written back. Writes that had
their B but were still held in the cache are lost, and memory holds whatever
writes had reached it. The upstream masters and the memory model must be reset
with the block. A memory response that arrives after reset for a request
issued before it is a protocol violation.

Reset returns all registers to their reset values, shadow and active
configuration included. Counters, the error log and the instruction counts are
cleared, and the epoch counter restarts.

After reset each slice runs an init walk that clears one set in each of its
four tag banks a cycle (512 cycles in srv, 256 in edge). The walk starts in the
first cycle after
``rst_n`` rises and ends at most 8 cycles after its last set. The monitors'
256 shadow rows are cleared alongside, one a cycle, within the same time.
Until a slice's
walk ends its AWREADY, WREADY and ARREADY stay low. ``STATUS.INIT_DONE`` is
set once all slices have finished.

APB is served from the first cycle after reset. Accesses to global registers
do not wait for the walk. Reads of slice-local registers (counters, slice
status, monitor snapshots) wait with PREADY low until that slice's walk has
ended.

An access in the first cycle after the walk, with no register written, must
complete with the reset configuration. The reset values are chosen for that.


Epochs and COMMIT
-----------------

Configuration that must change in all slices at once has a shadow copy and an
active copy. Software writes the shadow copies of ``PART_CFG`` and
``UMON_BIND`` and then writes ``COMMIT.GO``. The active copy governs the cache
and is read-only.

The epoch counter counts cycles. An epoch boundary occurs every ``EPOCH_LEN``
cycles (a value of 0 acts as 1). The first boundary is the ``EPOCH_LEN``-th
cycle, counting the first cycle after reset, or the PREADY cycle of the
``EPOCH_LEN`` write, as the first. For example, with ``EPOCH_LEN`` 100
written in cycle P, the boundaries fall in cycles P + 99, P + 199 and so on.
Writing ``EPOCH_LEN`` restarts the epoch without a boundary. ``EPOCH_COUNT`` counts
boundaries.

A GO write clears ``REJECTED``, ``APPLIED`` and the reason fields of
``COMMIT``, sets ``PENDING`` and starts a check of the whole shadow
configuration, one PARTID a cycle. The COMMIT is rejected when any of the
following holds:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Reason bit
     - Condition
   * - ``ERR_RES_SUM``
     - The MSHR reservations of all PARTIDs add up to 64 or more
   * - ``ERR_RES_CAP``
     - A PARTID's MSHR reservation exceeds its MSHR cap
   * - ``ERR_CAP_RANGE``
     - A PARTID's MSHR cap is 0 or more than 64
   * - ``ERR_GUAR_CEIL``
     - A PARTID's guarantee exceeds its ceiling
   * - ``ERR_GUAR_SUM``
     - The guarantees add up to more than the total lines
   * - ``ERR_CEIL_RANGE``
     - A PARTID's ceiling exceeds the total lines
   * - ``ERR_OUTSTANDING``
     - A PARTID's ``OUTSTANDING.READ`` is 0 or more than 128, or its
       ``OUTSTANDING.WRITE`` is 0 or more than 32
   * - ``ERR_BW_RANGE``
     - A PARTID's ``FILL_BW`` or ``WB_BW`` has ``UNLIMITED`` clear and
       ``RATE`` or ``BURST`` 0

A rejected COMMIT clears ``PENDING`` and sets ``REJECTED``, all reason bits
that apply anywhere in the shadow, and ``ERR_PARTID``. The checks run over
PARTIDs 0 upward, with the sums accumulated in that order, and ``ERR_PARTID``
is the first PARTID at which any check fails. ``IRQ_STATUS.COMMIT_REJ`` is set
and nothing is applied. While the check runs, the reason fields and
``ERR_PARTID`` may already show the failures found so far. For example, reservations of 40 on PARTID 2 and 30 on
PARTID 5 reject with ``ERR_RES_SUM`` and ``ERR_PARTID`` = 5.

An accepted COMMIT keeps ``PENDING`` set (also seen as
``STATUS.COMMIT_PENDING``). The register block holds the only shadow copy. At
the first epoch boundary after the check has ended, all slices copy the whole
shadow to active in the same cycle. ``PENDING`` then
clears and ``APPLIED`` is set. Software therefore polls ``PENDING`` and then
reads ``REJECTED`` or ``APPLIED``. The new configuration governs all decisions
from that cycle on, and ``PART_ACTIVE`` reads it back.

While ``PENDING`` is set, writes to the shadow registers (``PART_CFG`` and
``UMON_BIND``) get PSLVERR and are dropped, and a further GO is ignored. A
write to ``EPOCH_LEN`` is allowed and restarts the epoch, which delays the
apply.

The sideband accumulators follow the same epochs. See `Core-cluster
sideband`_.


Utility monitors
----------------

Each slice has eight utility monitors. Software binds a monitor to a PARTID
with ``UMON_BIND`` and COMMIT, and the monitor then keeps an LRU stack of the
lines that this PARTID touched in 32 sampled sets of the slice. Every access
of the PARTID to one of those sets is looked up in the stack, and the stack
position of the hit is counted. At each epoch boundary the counters are copied
to a snapshot, which software (and in srv the partition controller) reads.
Summed over the slices, the snapshots give the PARTID's miss curve in steps of
one sixteenth of the cache.

Sampled sets and partial tags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A set with index ``s`` (``SET_W`` bits) is sampled when its five low bits
equal its five high bits and any bit between them is 0. The sampled sets are
therefore ``65j`` in srv and ``33j`` in edge, for j = 0 to 31, and j (the
five low bits of ``s``) is the sampled-set number. Every monitor samples the
same 32 sets.

The stack holds 10-bit partial tags, not whole tags. The tag of a line is its
line address above the set index (address bits [39:17] in srv, [39:16] in
edge). The partial tag is the XOR of tag bits [9:0], tag bits [19:10] and the
remaining high tag bits, padded with zeros at the top. For example, the srv
address 0xB3_8F0A_1040 lies in set 65 (sampled set 1) and has the tag
0x59C785, so its partial tag is 0x385 XOR 0x271 XOR 0x5 = 0x1F1. Two lines
whose partial tags are equal are one line to the monitor.

Sampled accesses
~~~~~~~~~~~~~~~~

A monitor samples exactly the accesses that the slice counts as
``READ_HIT``, ``READ_MISS``, ``WRITE_HIT`` or ``WRITE_MISS`` (see `Slice
windows`_), provided the monitor is enabled, the access's PARTID equals the
monitor's ``PARTID`` field and the line lies in a sampled set. Each such
access is sampled once, when it is accepted at the serialization point. A
refused access is sampled when it is finally accepted, and an access served
again after an uncorrectable error on a clean line is sampled again, as the
counters count it. Fills, bypasses, writebacks, ECC invalidations,
maintenance and scrub operations and error bursts are never sampled. When two
monitors watch one PARTID, each of them samples the access.

Shadow stacks
~~~~~~~~~~~~~

For each sampled set a monitor keeps 16 entries in recency order, position 0
being the most recent. An entry is a valid bit and a partial tag. Valid
entries always form an unbroken run from position 0, and no two valid entries
hold the same partial tag. A sample with partial tag ``t`` is handled as
follows:

- If a valid entry at position ``d`` holds ``t``, the sample is a hit at
  position ``d``. That entry moves to position 0, and the entries at
  positions 0 to ``d`` - 1 move down by one. Entries deeper than ``d`` stay
  where they are.
- Otherwise the sample is a miss. ``t`` is inserted at position 0 as a valid
  entry, every entry moves down by one, and the entry at position 15 is lost.

A hit at position ``d`` is one that an LRU cache of ``d`` + 1 ways would also
have caught. The stacks reflect only what the monitor sampled, and they do not
depend on whether the access hit in the cache. For example, partial tags A,
B, C, B, A in one set give a miss, a miss, a miss, a hit at position 1 and a
hit at position 2, and leave the stack A, B, C.

Counters and epochs
~~~~~~~~~~~~~~~~~~~

Each monitor counts hits at each position (``HIT[d]``, d = 0 to 15), misses
(``MISS``) and dropped samples (``DROP``, see below). The counters are 32
bits wide and saturate at 0xFFFFFFFF. Software cannot read them directly.

At each epoch boundary every monitor copies its counters to its snapshot and
clears them. The shadow stacks are kept. The snapshot is what the slice
window shows at 0xC00 + 0x80m, and it holds the counts of the last complete
epoch. An access decided in the boundary cycle or in the cycle before it is
counted in the next epoch, and an access decided two or more cycles before
the boundary is counted in the ending one. An access that waited in the
queue behind other samples may also move to the next epoch. The
architecture document gives the cycle rule (Unit interfaces, Utility
monitors).

With ``k`` sixteenths of the cache, the sampled accesses that would miss are
``MISS`` plus the sum of ``HIT[d]`` for ``d`` from ``k`` to 15. For k = 16
this is ``MISS`` alone, and for k = 0 it is every counted sample. Software
sums the snapshots of one monitor over all slices before it builds the curve.

Bindings and COMMIT
~~~~~~~~~~~~~~~~~~~

A monitor's binding is the pair (``PARTID``, ``ENABLE``) in
``UMON_BIND_ACTIVE``. An apply that leaves a monitor's binding unchanged does
not affect it. An apply that changes it (either field) makes the monitor
start afresh in that cycle: every shadow entry becomes invalid, and samples
of the old binding still waiting in the queue or the update pipeline are
discarded, neither counted nor dropped. The apply falls on an epoch boundary,
so the snapshot taken there holds the last epoch of the old binding, and the
next snapshot the first epoch of the new one. A disabled monitor samples
nothing, so its snapshot reads 0 from the second boundary after it was
disabled.

Update queue and dropped samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Samples reach the shadow stacks through a queue of four entries. An entry
holds one sampled access together with the monitors that sample it, and the
update pipeline takes one (access, monitor) pair a cycle from the oldest
entry, monitors in ascending order. The entry leaves when its last monitor is
taken. A sampled access that finds all four entries occupied is dropped, and
``DROP`` of every monitor that would have sampled it is incremented. An entry
that leaves in that cycle still counts as occupied.

While each PARTID is watched by at most one monitor, the queue never fills
and nothing is dropped, because at most one access is decided a cycle. Drops
occur only when several monitors watch one PARTID. Each of its sampled
accesses then takes one cycle per monitor, and the queue fills when they come
faster than that.

After reset the monitors' arrays are cleared with the init walk (see `Reset
and initialization`_), and every counter and snapshot is 0.


Registers
---------

Access rules
~~~~~~~~~~~~

Registers are 32 bits wide at word addresses. The access types are:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Meaning
   * - RW
     - Read and write. PSTRB is honoured. A byte lane with its strobe clear
       keeps its value.
   * - RO
     - Read only. A write gets PSLVERR and has no effect.
   * - W1C
     - Reads the bit, writing 1 clears it. PSTRB is honoured. An event in the
       cycle of the clear leaves the bit set.
   * - WO
     - Write only, the write acts on the bits written as 1 (in strobed lanes).
       Reads return 0.

Reserved bits read 0 and ignore writes, and so do registers marked reserved.
An address with bits [1:0] not zero gets PSLVERR. An access to an address that
is not in the map gets PSLVERR, reads return 0, and writes have no effect. In
edge the controller registers, PARTIDs 16 to 31 and slices 4 to 7 are not in
the map. ``s_apb_pprot`` is ignored.

A write holds its new value from the cycle in which its PREADY is high.
Once the init walks are over, any access completes within 64 cycles of PSEL.

Map
~~~

.. list-table::
   :header-rows: 1
   :widths: 18 26 10 46

   * - Offset
     - Register
     - Type
     - Content
   * - 0x00000
     - ``ID``
     - RO
     - 0x424C4C01
   * - 0x00004
     - ``CONFIG``
     - RO
     - Variant parameters
   * - 0x00008
     - ``STATUS``
     - RO
     - Init, commit and maintenance status
   * - 0x00010
     - ``EPOCH_LEN``
     - RW
     - Cycles per epoch
   * - 0x00014
     - ``EPOCH_COUNT``
     - RO
     - Epoch boundaries since reset
   * - 0x00018
     - ``COMMIT``
     - WO/RO
     - GO, commit status
   * - 0x00020
     - ``MAINT_CMD``
     - RW
     - Maintenance command
   * - 0x00024
     - ``MAINT_ADDR_LO``
     - RW
     - Range start [31:0]
   * - 0x00028
     - ``MAINT_ADDR_HI``
     - RW
     - Range start [39:32]
   * - 0x0002C
     - ``MAINT_END_LO``
     - RW
     - Range end [31:0]
   * - 0x00030
     - ``MAINT_END_HI``
     - RW
     - Range end [39:32]
   * - 0x00034
     - ``MAINT_STATUS``
     - RO
     - Busy and done
   * - 0x00040
     - ``IRQ_STATUS``
     - W1C
     - Interrupt causes
   * - 0x00044
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables
   * - 0x00050
     - ``ERRLOG_STATUS``
     - RO
     - Entry count, overflow
   * - 0x00054
     - ``ERRLOG_INFO``
     - RO
     - Head entry fields
   * - 0x00058
     - ``ERRLOG_ADDR_LO``
     - RO
     - Head entry address [31:0]
   * - 0x0005C
     - ``ERRLOG_ADDR_HI``
     - RO
     - Head entry address [39:32]
   * - 0x00060
     - ``ERRLOG_POP``
     - WO
     - Pop head, clear overflow
   * - 0x00064
     - ``PARTID_ERR_COUNT``
     - RO
     - Requests with an invalid PARTID
   * - 0x00070
     - ``SCRUB_INTERVAL``
     - RW
     - Scrubber step interval
   * - 0x00100 + 4m
     - ``UMON_BIND[m]``, m = 0-7
     - RW
     - Monitor binding, shadow
   * - 0x00180 + 4m
     - ``UMON_BIND_ACTIVE[m]``
     - RO
     - Monitor binding, active
   * - 0x00200-0x003FC
     - ``PCTL_*``
     - see below
     - Partition controller (srv)
   * - 0x00400 + 4p
     - ``INST_COUNT[p]``
     - RO
     - Retired instructions in the last epoch
   * - 0x01000 + 0x20p
     - ``PART_CFG[p]``
     - RW
     - Partition configuration, shadow
   * - 0x02000 + 0x20p
     - ``PART_ACTIVE[p]``
     - RO
     - Partition configuration, active
   * - 0x10000 + 0x1000s
     - Slice window of slice s
     - RO
     - Counters, slice status, monitor snapshots

Global registers
~~~~~~~~~~~~~~~~

.. list-table:: ``CONFIG`` (0x00004, RO)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Value
   * - [7:0]
     - ``SLICES``
     - ``NUM_SLICES``
   * - [15:8]
     - ``PARTIDS``
     - ``NUM_PARTIDS``
   * - [23:16]
     - ``SET_BITS``
     - ``SET_W``
   * - [27:24]
     - ``WORDS``
     - 64-bit words per beat (4 srv, 2 edge)
   * - [28]
     - ``PCTL``
     - ``HAS_PCTL``

The whole value is 0x140B2008 in srv and 0x020A1004 in edge.

.. list-table:: ``STATUS`` (0x00008, RO)
   :header-rows: 1
   :widths: 15 25 60

   * - Bits
     - Field
     - Meaning
   * - [0]
     - ``INIT_DONE``
     - All slices have finished their init walks
   * - [1]
     - ``COMMIT_PENDING``
     - Same as ``COMMIT.PENDING``
   * - [2]
     - ``MAINT_BUSY``
     - Same as ``MAINT_STATUS.BUSY``

``EPOCH_LEN`` (0x00010, RW) holds cycles per epoch in all 32 bits and resets
to 0x00100000 (2^20). ``EPOCH_COUNT`` (0x00014, RO) counts epoch boundaries
since reset and wraps at 32 bits.

.. list-table:: ``COMMIT`` (0x00018)
   :header-rows: 1
   :widths: 12 22 10 56

   * - Bits
     - Field
     - Type
     - Meaning
   * - [0]
     - ``GO`` / ``PENDING``
     - WO/RO
     - Write 1 to check and commit the shadow. Reads 1 while a COMMIT waits
       for its epoch boundary.
   * - [1]
     - ``REJECTED``
     - RO
     - The last GO was rejected
   * - [2]
     - ``APPLIED``
     - RO
     - The last accepted COMMIT has been applied
   * - [4]
     - ``ERR_RES_SUM``
     - RO
     - Reason bits, see `Epochs and COMMIT`_
   * - [5]
     - ``ERR_RES_CAP``
     - RO
     -
   * - [6]
     - ``ERR_CAP_RANGE``
     - RO
     -
   * - [7]
     - ``ERR_GUAR_CEIL``
     - RO
     -
   * - [8]
     - ``ERR_GUAR_SUM``
     - RO
     -
   * - [9]
     - ``ERR_CEIL_RANGE``
     - RO
     -
   * - [10]
     - ``ERR_OUTSTANDING``
     - RO
     -
   * - [11]
     - ``ERR_BW_RANGE``
     - RO
     -
   * - [20:16]
     - ``ERR_PARTID``
     - RO
     - First PARTID that failed a check

A write to ``COMMIT`` is not an error even though most of it is read-only.
Bits other than ``GO`` are ignored, and a write with ``GO`` at 0 does nothing.
All fields reset to 0.

Maintenance
~~~~~~~~~~~

.. list-table:: ``MAINT_CMD`` (0x00020, RW)
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - [1:0]
     - ``OP``
     - 1 clean, 2 invalidate, 3 clean and invalidate, 0 none
   * - [3:2]
     - ``SCOPE``
     - 0 all, 1 address range, 2 PARTID, 3 way
   * - [12:8]
     - ``PARTID``
     - PARTID for scope 2
   * - [19:16]
     - ``WAY``
     - Way for scope 3
   * - [31]
     - ``GO``
     - Write 1 to start the command. Reads 0.

``MAINT_ADDR_LO`` and ``MAINT_END_LO`` hold address bits [31:6] in bits [31:6]
(bits [5:0] read 0), and ``MAINT_ADDR_HI`` and ``MAINT_END_HI`` hold bits
[39:32] in bits [7:0]. A range command covers the lines whose addresses lie
between start and end, both included. All maintenance registers reset to
0. ``MAINT_STATUS`` (0x00034, RO) has ``BUSY`` in bit 0 (a command runs),
``DONE`` in bit 1 (the last command has finished, cleared by the next GO) and
``RECLAIM`` in bit 2.
FLUSH_PARTID is ``OP`` 3 with ``SCOPE`` 2.

One command runs at a time over all slices, concurrent with traffic. A write
of ``MAINT_CMD`` with ``GO`` set latches the command and the four address
registers, sets ``BUSY`` and clears ``DONE``. ``BUSY`` is set from the second
cycle after the GO write, which is before any later APB access can read it.
Later writes to these registers take effect at the next GO. A ``MAINT_CMD``
write with ``GO`` set while ``BUSY`` is set, or with ``OP`` 0, gets PSLVERR
and changes nothing. A write
with ``GO`` clear only stores the fields.

.. list-table:: Scopes
   :header-rows: 1
   :widths: 14 86

   * - ``SCOPE``
     - Lines in scope
   * - 0 all
     - Every line of the cache
   * - 1 range
     - Lines whose address bits [39:6] lie between those of ``MAINT_ADDR``
       and ``MAINT_END``, both included. An end below the start covers no
       line, and the command walks no set.
   * - 2 PARTID
     - Lines owned by ``PARTID``. In edge a PARTID of 16 or more covers no
       line.
   * - 3 way
     - The lines in way ``WAY`` of every set of every slice

.. list-table:: Operations on a valid line in scope
   :header-rows: 1
   :widths: 22 78

   * - ``OP``
     - Effect
   * - 1 clean
     - A dirty line is written to memory and stays valid and clean. A clean
       line is left as it is.
   * - 2 invalidate
     - The line is invalidated. Dirty data is discarded, so memory keeps what
       it held before.
   * - 3 clean and invalidate
     - A dirty line is written to memory, and the line is invalidated.

A command changes neither the owner, the RRPV nor the stash mark of a line
it leaves valid. A dirty line with an uncorrectable word goes to memory as a
dirty victim does, with poison and a VICTIM log entry.
An invalidated line leaves its owner's ``OCCUPANCY``, and a line marked
stashed counts ``STASH_UNREAD`` for its owner. The line writes of a command
go to memory without waiting for tokens and count ``WRITEBACK`` and
``UNREGULATED`` for the line's owner.

While a command is ``BUSY``, a fill or whole-line write allocation of a line
in scope bypasses from the third cycle after the GO write: read targets are
served, write data goes to memory as with any bypass, nothing is installed,
and ``BYPASS`` counts it. This holds for a clean too, so that a write merged
into a fetch before the GO reaches memory before ``MAINT_DONE``. With ``SCOPE`` 3 an allocation is in scope when the way
it would install into is ``WAY``. Writes that hit a line in scope during such a
command leave the line dirty until the walk reaches it. With ``OP`` 2 a write
accepted in scope while the command is ``BUSY`` may therefore be lost, and
software that needs that data must not write in scope during an invalidate.

The command's completion, ``MAINT_DONE``, sets ``MAINT_STATUS.DONE`` and
``IRQ_STATUS.MAINT_DONE`` and clears ``BUSY`` once all of the following hold:

* All slices have finished their walks.
* Each writeback the walk caused has its memory B.
* All MSHRs, waiting misses and fills in scope that were allocated or
  accepted before the walk ended have retired.
* Each write record that was valid at the end of the walk, or that a fill
  counted above allocated, has its memory B. These writes go to memory without
  waiting for tokens.

After ``MAINT_DONE`` of a clean or a clean and invalidate, every write in scope
whose B came before the GO is in memory. After ``MAINT_DONE`` of an
invalidating command, no line in scope that was valid at the GO is still valid,
and no line in scope has been installed since the GO. A miss racing the
command (allocated before the walk ended) is served, and its fill does not
install a line in scope while the command runs. Reads always
return the last value written, except for data that an invalidate discarded.

A walk visits every set of its slice once and takes one tag-pipeline slot per
set, plus one per line that it writes back or invalidates, beside traffic.
The slices walk at the same time. Without other traffic ``MAINT_DONE`` follows
the GO within 16 x ``SETS`` cycles plus 16 cycles per line written back or
invalidated, counted in the slice that acts on most lines, where ``SETS`` is the number of sets in a
slice (2048 in srv, 1024 in edge).

``MAINT_STATUS`` bit 2 ``RECLAIM`` is set while any slice runs a forced
reclaim (see `Forced reclaim`_). It is not part of ``BUSY`` and raises no
interrupt.

``SCRUB_INTERVAL`` (0x00070, RW, reset 0) bits [23:0] set the number of cycles
between two scrubber steps in every slice, with 0 turning the scrubber off. A
write takes effect at once, not through COMMIT, and bits [31:24] read 0. A
step checks one set, the tags of all 16 ways and every word of each valid
line, and each slice steps through its sets in order, wrapping at the end.
The first step after reset checks set 0, and turning the scrubber off and on
again resumes with the set after the last one checked. A step starts ``SCRUB_INTERVAL`` cycles after the previous one
started, or when the previous one ends if that is later. Without other
traffic a step ends within 128 cycles, so a pass over all sets takes at most
``SETS`` x max(``SCRUB_INTERVAL``, 128) cycles. An error present at the start
of a pass is found within that pass. The scrubber handles what it finds as a
demand read would (see `Errors`_) with these differences:

.. list-table:: Scrubber outcomes
   :header-rows: 1
   :widths: 34 50 16

   * - Error
     - Outcome
     - Log type
   * - Correctable tag error
     - The entry is written back corrected. ``ADDR`` and ``PARTID`` come from
       the corrected entry.
     - TAG_CORR
   * - Uncorrectable tag error
     - The way is invalidated. ``ADDR`` holds the set in the low line-address
       bits and zero above them, and ``PARTID`` is 0.
     - TAG_FATAL
   * - Correctable data error
     - The words are written back corrected. One entry per line.
     - DATA_CORR
   * - Uncorrectable word, clean line
     - The line is invalidated and leaves its owner's ``OCCUPANCY``. The next
       read fetches it from memory.
     - DATA_CLEAN
   * - Uncorrectable word, dirty line
     - The line stays. A later read gets SLVERR and an eviction sends it with
       poison, as for any dirty line with a bad word. Every pass that finds
       it logs it again.
     - DATA_DIRTY

Interrupts
~~~~~~~~~~

``irq`` is the registered OR of ``IRQ_STATUS`` & ``IRQ_ENABLE`` and follows a
change of either register one cycle later. Both registers reset to 0.

.. list-table:: ``IRQ_STATUS`` (0x00040, W1C) and ``IRQ_ENABLE`` (0x00044, RW)
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Set when
   * - 0
     - ``ERRLOG``
     - An entry is pushed to the error log
   * - 1
     - ``MAINT_DONE``
     - A maintenance command completes
   * - 2
     - ``COMMIT_REJ``
     - A COMMIT is rejected
   * - 3
     - ``PCTL_DONE``
     - The controller finishes a decision (srv, reserved in edge)
   * - 4
     - ``PARTID_ERR``
     - A request arrives with an invalid PARTID
   * - 5
     - ``LOG_OVF``
     - An entry is dropped because the error log is full

Error log
~~~~~~~~~

The error log is a 16-entry FIFO for the whole block. It takes at most one
entry a cycle, from the slices in round-robin order. An entry that finds the
log full, or that is lost on its way from a slice, is dropped, and
``OVERFLOW`` and ``IRQ_STATUS.LOG_OVF`` are set. ``ERRLOG_INFO``,
``ERRLOG_ADDR_LO`` and ``ERRLOG_ADDR_HI`` show the oldest entry and read 0
when the log is empty.

.. list-table:: Error log registers
   :header-rows: 1
   :widths: 28 12 18 42

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``ERRLOG_STATUS`` (0x00050, RO)
     - [4:0]
     - ``COUNT``
     - Entries held, 0 to 16
   * -
     - [8]
     - ``OVERFLOW``
     - An entry was dropped
   * - ``ERRLOG_INFO`` (0x00054, RO)
     - [3:0]
     - ``TYPE``
     - 1 TAG_CORR, 2 TAG_FATAL, 3 DATA_CORR, 4 DATA_CLEAN, 5 DATA_DIRTY,
       6 VICTIM, 7 MEM_READ, 8 MEM_WRITE, 9 MEM_POISON
   * -
     - [6:4]
     - ``SLICE``
     -
   * -
     - [12:8]
     - ``PARTID``
     -
   * -
     - [19:16]
     - ``WAY``
     -
   * -
     - [31:24]
     - ``SYNDROME``
     - 8 bits for data, 7 bits for tags
   * - ``ERRLOG_ADDR_LO`` (0x00058, RO)
     - [31:0]
     - ``ADDR``
     - Address bits [31:0]
   * - ``ERRLOG_ADDR_HI`` (0x0005C, RO)
     - [7:0]
     - ``ADDR``
     - Address bits [39:32]
   * - ``ERRLOG_POP`` (0x00060, WO)
     - [0]
     - ``POP_HEAD``
     - Remove the oldest entry (no effect when empty)
   * -
     - [1]
     - ``CLEAR_OVF``
     - Clear ``OVERFLOW``

``PARTID_ERR_COUNT`` (0x00064, RO) counts AR and AW handshakes with an invalid
PARTID over all slices, counting each one even when several fall in one cycle.
It wraps at 32 bits and resets to 0.

Monitor bindings
~~~~~~~~~~~~~~~~

.. list-table:: ``UMON_BIND[m]`` and ``UMON_BIND_ACTIVE[m]``
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - [4:0]
     - ``PARTID``
     - PARTID watched by monitor m. In edge a value of 16 or more matches no
       request.
   * - [31]
     - ``ENABLE``
     - The monitor counts

Both reset to 0. A binding takes effect through COMMIT. Two monitors may watch
one PARTID.

Partition controller
~~~~~~~~~~~~~~~~~~~~

These registers exist in srv only. Fixed-point values are unsigned unless
marked signed, written as integer bits and fraction bits (8.8 has 8 of each).
How the controller uses them is described in `Partition controller
decisions`_.

.. list-table::
   :header-rows: 1
   :widths: 26 10 14 8 12 30

   * - Register
     - Bits
     - Field
     - Type
     - Reset
     - Meaning
   * - ``PCTL_CTRL`` (0x00200)
     - [0]
     - ``ENABLE``
     - RW
     - 0
     - Run a decision every ``EPOCHS`` epochs and apply its schedule
   * -
     - [15:8]
     - ``EPOCHS``
     - RW
     - 16
     - Epochs between decisions, 0 acts as 1
   * - ``PCTL_MARGIN`` (0x00204)
     - [15:0]
     - ``MARGIN``
     - RW
     - 0x0CCD
     - Thrashing test margin, 0.16 fraction of baseline throughput (0.05)
   * - ``PCTL_BASE_CPI`` (0x00208)
     - [15:0]
     - ``CPI``
     - RW
     - 0x0100
     - Cycles per instruction without misses, 8.8 (1.0)
   * - ``PCTL_MISS_PENALTY`` (0x0020C)
     - [15:0]
     - ``CYCLES``
     - RW
     - 200
     - Cycles charged per miss, integer
   * - ``PCTL_STATUS`` (0x00210)
     - [0]
     - ``BUSY``
     - RO
     - 0
     - A decision is running
   * -
     - [1]
     - ``VALID``
     - RO
     - 0
     - A decision has completed since reset
   * -
     - [2]
     - ``SHORT``
     - RO
     - 0
     - The last decision found fewer than four tenants and made no schedule
   * -
     - [3]
     - ``ABORTED``
     - RO
     - 0
     - The last decision was abandoned because an epoch boundary came
       during its read-out
   * -
     - [4]
     - ``REJECTED``
     - RO
     - 0
     - A COMMIT of the controller was rejected and its schedule stopped
   * -
     - [11:8]
     - ``TENANTS``
     - RO
     - 0
     - Tenants in the last decision
   * -
     - [31:16]
     - ``DECISIONS``
     - RO
     - 0
     - Decisions completed, wrapping
   * - ``PCTL_FAIR_SPEEDUP`` (0x00214)
     - [31:0]
     - ``FS``
     - RO
     - 0
     - Estimated fair speedup of the schedule, 16.16
   * - ``PCTL_QOS`` (0x00218)
     - [31:0]
     - ``QOS``
     - RO
     - 0
     - Estimated QoS, signed 16.16
   * - ``PCTL_SCHEDULE`` (0x0021C)
     - [3:0]
     - ``M``
     - RO
     - 0
     - Partitioned epochs per round
   * -
     - [7:4]
     - ``N``
     - RO
     - 0
     - Epochs per round
   * -
     - [11:8]
     - ``POSITION``
     - RO
     - 0
     - Position of the current epoch within the round
   * -
     - [23:16]
     - ``EXPANDED``
     - RO
     - 0
     - Expanded tenants, one bit per monitor
   * -
     - [31:24]
     - ``THRASHING``
     - RO
     - 0
     - Tenants that passed the thrashing test, one bit per monitor
   * - ``PCTL_CYCLES`` (0x00220)
     - [31:0]
     - ``CYCLES``
     - RO
     - 0
     - Cycles taken by the last completed decision
   * - ``PCTL_QOS_LIMIT`` (0x00224)
     - [15:0]
     - ``LIMIT``
     - RW
     - 0x0CCC
     - Largest slowdown a chosen round may show, 0.16 (0.05)
   * - ``PCTL_TENANT[m]`` (0x00240 + 4m)
     - [4:0]
     - ``GUARANTEE``
     - RO
     - 0
     - Guarantee capacity of the tenant of monitor ``m``, sixteenths
   * -
     - [12:8]
     - ``EXPAND``
     - RO
     - 0
     - Expand capacity, sixteenths
   * -
     - [20:16]
     - ``SHRINK``
     - RO
     - 0
     - Shrink capacity, sixteenths
   * -
     - [24]
     - ``TENANT``
     - RO
     - 0
     - Monitor ``m`` was a tenant in the last decision
   * -
     - [25]
     - ``SUPPLIER``
     - RO
     - 0
     - The tenant is a supplier
   * - ``PCTL_ALLOC[q][m]`` (0x00300 + 0x20q + 4m)
     - [4:0]
     - ``SIXTEENTHS``
     - RO
     - 0
     - Capacity of the tenant of monitor ``m`` at round position ``q``
   * -
     - [8]
     - ``SHARING``
     - RO
     - 0
     - Position ``q`` is an unconstrained sharing epoch, and ``SIXTEENTHS``
       holds the sharing estimate

Every RO field above is written when a decision completes, all in the same
cycle, except ``BUSY``, ``ABORTED``, ``REJECTED`` and ``POSITION``, which
follow events as described in `Partition controller decisions`_. Fields of
monitors that are not tenants and of positions at or beyond ``N`` read 0. A
decision with ``SHORT`` set clears ``PCTL_TENANT``, ``PCTL_ALLOC``,
``PCTL_SCHEDULE``, ``PCTL_FAIR_SPEEDUP`` and ``PCTL_QOS``.

The controller registers reset to the values in the table. ``q`` runs from 0
to 7 and ``m`` from 0 to 7.

Retired instructions
~~~~~~~~~~~~~~~~~~~~

``INST_COUNT[p]`` (0x00400 + 4p, RO, reset 0) holds the instructions that the
sideband reported for PARTID ``p`` during the last complete epoch. It wraps at
32 bits, which with the reset epoch of 2^20 cycles takes an average above 4096
instructions a cycle.

Partition configuration
~~~~~~~~~~~~~~~~~~~~~~~

``PART_CFG[p]`` is the shadow copy (RW) and ``PART_ACTIVE[p]`` the active copy
(RO) of PARTID ``p``'s configuration. Both have the layout below and the same
reset values. Offsets are from the PARTID's base.

.. list-table::
   :header-rows: 1
   :widths: 20 10 14 14 42

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``GUARANTEE`` (+0x00)
     - [18:0]
     - ``LINES``
     - 0
     - Whole-cache guarantee in lines
   * - ``CEILING`` (+0x04)
     - [18:0]
     - ``LINES``
     - total lines
     - Whole-cache ceiling in lines (262144 srv, 65536 edge)
   * - ``MSHR`` (+0x08)
     - [6:0]
     - ``RESERVE``
     - 0
     - MSHRs reserved per slice
   * -
     - [14:8]
     - ``CAP``
     - 64
     - Most MSHRs held per slice
   * - ``FILL_BW`` (+0x0C)
     - [15:0]
     - ``RATE``
     - 0
     - Line reads per cycle per slice, 0.16
   * -
     - [23:16]
     - ``BURST``
     - 16
     - Bucket depth in lines
   * -
     - [31]
     - ``UNLIMITED``
     - 1
     - No regulation
   * - ``WB_BW`` (+0x10)
     - [15:0], [23:16], [31]
     - as ``FILL_BW``
     - as ``FILL_BW``
     - Line writes per cycle per slice
   * - ``STASH_QUOTA`` (+0x14)
     - [15:0]
     - ``LINES``
     - 0
     - Stashed lines per slice
   * - ``WEIGHT`` (+0x18)
     - [7:0]
     - ``WEIGHT``
     - 1
     - Controller priority weight
   * - ``OUTSTANDING`` (+0x1C)
     - [7:0]
     - ``READ``
     - 128
     - Most reads (ROB entries) held per slice
   * -
     - [21:16]
     - ``WRITE``
     - 32
     - Most writes (write-buffer entries) held per slice

As whole words the reset values are 0x00004000 for ``MSHR``, 0x80100000 for
``FILL_BW`` and ``WB_BW``, 0x00000001 for ``WEIGHT`` and 0x00200080 for
``OUTSTANDING``.

Every slice regulates its own memory port with two token buckets per PARTID,
one for line reads (``FILL_BW``) and one for line writes (``WB_BW``). A
bucket's level is a count of lines in 8.16 fixed point, so one token is
0x10000. A line can be issued with a token when its PARTID's level is at least
one whole token at the start of the cycle. The level is then updated once
every cycle: it loses one token if a line was issued with a token in that
cycle, gains ``RATE``, and is clipped at ``BURST`` tokens. A level therefore
never goes below zero. For example, ``RATE`` 0x0CCD with ``BURST`` 4 allows
one line every 20 cycles on average and bursts of up to 4 lines.

After reset every bucket is full, at 16 tokens. While ``UNLIMITED`` is set
the PARTID is served as if it always had a token, its lines take no token,
and the level is held at ``BURST``. The reset value of every ``FILL_BW`` and
``WB_BW`` has ``UNLIMITED`` set, so a cache that is never programmed runs at
full memory bandwidth.

The active ``RATE``, ``BURST`` and ``UNLIMITED`` govern the bucket from the
cycle of the apply on. In that cycle a level above the new ``BURST`` drops to
it, and a lower level is kept and grows at the new ``RATE``. A PARTID whose
``UNLIMITED`` is cleared by an apply starts from the full bucket it held,
clipped to the new ``BURST``. From the reset configuration it thus starts
with the smaller of 16 and the new ``BURST`` tokens. A PARTID whose
``UNLIMITED`` is set by an apply is unregulated from that cycle and loses its
level, and when it is regulated again it starts full as above.

Each line is charged to the PARTID in its AxUSER (see `Memory port`_):

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Line
     - Bucket
     - PARTID charged
   * - Line read
     - ``FILL_BW``
     - The PARTID of the MSHR, which is the PARTID that missed
   * - Writeback
     - ``WB_BW``
     - The owner of the victim line
   * - Write-through
     - ``WB_BW``
     - The writer (for a failed fill, the PARTID that missed)
   * - Bypass write
     - ``WB_BW``
     - The PARTID that missed

The AR arbiter takes at most one read a cycle, from the PARTIDs that have a
read waiting for memory and either hold a token or have ``UNLIMITED`` set. It
goes round-robin: the search starts at the PARTID after the one granted last
(at PARTID 0 after reset) and wraps around. The AW arbiter does the same for
writes, with its own position.

A write goes to memory without a token, and takes none, in three cases:

* the writeback buffer is full,
* a miss of the same line waits for it (a read miss waiting for an MSHR
  included),
* a maintenance command waits for its B.

While any PARTID has such a write ready, the AW arbiter goes round-robin over
those PARTIDs only and ignores tokens. Each of these writes adds one to
``UNREGULATED`` of its PARTID (counter 14 in `Slice windows`_), whether its
``UNLIMITED`` is set or not. We need the exemption because a full writeback
buffer waiting for a PARTID with no tokens would hold every fill without a
writeback credit, and the slice would stop. The same holds for a miss that
waits on a write, which may belong to another tenant. The lowest regulated
rate is ``RATE`` 1, and the exemption keeps such a PARTID's writes moving
once they fill the writeback buffer.

The arbiter decides in one cycle which PARTID goes, which of its writes goes
(an exempt one first) and whether that write takes a token, all from the state
of that cycle. A write keeps that class even if its case starts or ends
before its AW handshake. For example, a regulated write that is picked in the
cycle in which a miss of its line arrives still takes its token and does not
count ``UNREGULATED``, and a write picked in the last cycle in which the
writeback buffer is full still goes without a token and counts it.

The bandwidth that a regulated PARTID ``p`` receives on one slice's memory
port is bounded as follows. Let ``r`` be its ``RATE`` / 65536 in lines a
cycle and ``b`` its ``BURST``, both unchanged over a window of ``W``
consecutive cycles, and count lines at their AR or AW handshake.

* At most ``r`` x ``W`` + ``b`` + 1 reads and ``r`` x ``W`` + ``b`` + 4
  writes of ``p`` are issued with a token in the window. This holds in every
  case. Writes have the larger bound because the egress takes the token when
  it grants a write and can hold up to four granted writes while AWREADY is
  low.
* At least ``r`` x ``W`` - 2 lines of ``p`` are issued in the window when
  all of the following hold in every cycle of it: ``p`` has a line waiting,
  ARREADY (for writes AWREADY and WREADY) is high, no write goes without a
  token (for writes), ``b`` is at least 2, and ``n`` x ``c`` x ``r`` is at most
  1. Here ``n`` is the number of PARTIDs that have lines waiting in the
  window, and ``c`` is 1 for reads and ``BEATS`` for writes, the cycles that
  the port needs per line.

The second bound holds because the round-robin lets each other PARTID issue
at most once between two lines of ``p``. For example, in srv, take three PARTIDs that
saturate the read side with ``RATE`` 0x0CCD, 0x199A and 0x3333 (about 0.05,
0.1 and 0.2 lines a cycle) and ``BURST`` 4. Over any 10,000 cycles the third
gets at least 1998 and at most 2004 reads.

A write with the stash hint is a stash write. A whole-line stash write (a
burst that covers all 64 bytes of one line) that misses the tags and matches
no pending fetch is installed dirty and marked stashed if the writer's stash
occupancy in that slice, the marked lines it owns there, is below its
``STASH_QUOTA``. It takes its victim as any whole-line write miss does, and if
it bypasses for want of a victim it counts ``BYPASS`` and not
``STASH_FALLBACK``. A whole-line stash write that misses with the stash
occupancy at the quota, and a partial stash write that misses, go to memory as
a write-through and count ``STASH_FALLBACK``. A stash write that hits updates
the line as any write hit does and leaves its mark as it was. A stash write
that matches a pending fetch merges into it as any write does, and the line
is installed unmarked.

A read hit on a marked line counts ``STASH_HIT`` for the line's owner and
clears the mark. A write hit leaves the mark. A marked line that leaves the
cache unread, by a fill's eviction, a maintenance invalidation, a forced
reclaim or an error invalidation, counts ``STASH_UNREAD`` for its owner.
Stash occupancy drops whenever a mark goes. Stashed lines obey the ceilings,
guarantees and ring slack like any other line. The stash quota is per slice
and takes effect through COMMIT. Lowering it below the stash occupancy only
stops new stashed lines.

Slice windows
~~~~~~~~~~~~~

Slice ``s`` has a read-only window at 0x10000 + 0x1000s. Reads in it wait for
the slice's init walk.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Offset in window
     - Content
   * - 0x40p + 4c
     - Counter ``c`` (0 to 15) of PARTID ``p``
   * - 0x800
     - ``SLICE_STATUS``: bit 0 ``INIT_DONE``, bit 1 ``IDLE``, bit 2 ``RECLAIM``
   * - 0xC00 + 0x80m
     - Snapshot of monitor ``m``

``IDLE`` is set once no transaction has been outstanding or requested on
the slice's upstream port or its memory port for 64 cycles in a row, and in
that time the slice has not been reclaiming (``RECLAIM``) and no maintenance
command has been in progress (``MAINT_STATUS.BUSY``). A line that waits for a
token counts as requested on the memory port. Every internal operation that
follows a transaction ends within that time, so the slice then holds no
request, MSHR, fill, write record, writeback or queued tag write. A forced
reclaim and an INVAL or CLEAN_INVAL walk over clean lines use neither port,
which is why they hold ``IDLE`` low by themselves. A command whose PARTID
scope is beyond the variant's PARTIDs walks nothing and does not hold
``IDLE`` low. Any offset not listed is not in the map.

Counters are 32 bits wide, count in this slice for one PARTID, wrap and reset
to 0. A read of an event counter returns every event of the slice decided
before the cycle in which the read's PSEL rose, and no event decided after the
cycle in which its PREADY rose. Events in between may or may not be in it.
Requests are counted once, when they are accepted at the serialization
point. A refused request is not counted again when it is retried. A request
served again after an uncorrectable error on a clean line (refetch or
write-through) is counted a second time, normally as a miss. Error bursts are
not counted.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - c
     - Counter
     - Counts
   * - 0
     - ``OCCUPANCY``
     - Valid lines that the PARTID owns in this slice (a level, not an event)
   * - 1
     - ``READ_HIT``
     - Read bursts that hit
   * - 2
     - ``READ_MISS``
     - Read bursts that missed, including those that joined a pending fetch
   * - 3
     - ``WRITE_HIT``
     - Write bursts that hit
   * - 4
     - ``WRITE_MISS``
     - Write bursts that missed, including merges into a pending fetch
   * - 5
     - ``FILL``
     - Lines installed for the PARTID
   * - 6
     - ``BYPASS``
     - Fills of the PARTID that installed nothing for want of a victim
   * - 7
     - ``WRITEBACK``
     - Line writes to memory charged to the PARTID (writebacks,
       write-throughs and bypass writes, by AWUSER)
   * - 8
     - ``NACK``
     - Refusals of the PARTID's requests at the serialization point, each
       refusal counted
   * - 9
     - ``EVICTED``
     - Lines owned by the PARTID replaced by a fill
   * - 10
     - ``STASH_HIT``
     - Read hits on a stashed line owned by the PARTID
   * - 11
     - ``STASH_UNREAD``
     - Stashed lines of the PARTID that left the cache unread
   * - 12
     - ``STASH_FALLBACK``
     - Stash writes of the PARTID sent to memory as a write-through
   * - 13
     - ``VIEW``
     - This slice's view ``V(p)`` of the PARTID's whole-cache occupancy, from
       which its quota flags are formed (a level, not an event). See `Quota
       view`_
   * - 14
     - ``UNREGULATED``
     - Line writes charged to the PARTID that went to memory without a token
       (writeback buffer full, a miss waiting on the write, or a maintenance
       command waiting for it)
   * - 15
     - ``STASH_OCC``
     - Lines owned by the PARTID and marked stashed in this slice (a level)

``OCCUPANCY`` changes when a fill or invalidation is decided, which can be a
few cycles before the tag array is written. When ``SLICE_STATUS.IDLE`` is set
it equals the valid lines the PARTID owns in that slice, apart from the
TAG_FATAL case in `Errors`_. ``OCCUPANCY``, ``VIEW`` and ``STASH_OCC`` are
levels rather than counts of events and read in bits [18:0], the rest reading
0. ``VIEW``
equals the sum of ``OCCUPANCY`` over all slices once counts have been still
for the time given in `Quota view`_.

A monitor snapshot holds the monitor's counters from the last complete epoch:
hits at stack position ``d`` at +4d (d = 0 to 15), misses at +0x40 and samples
dropped at +0x44, each 32 bits and saturating. A hit at position ``d`` is one
that a cache of ``d`` + 1 ways would also have caught. See `Utility
monitors`_.


Core-cluster sideband
---------------------

In each cycle with ``s_inst_valid`` high, ``s_inst_count`` is added to the
accumulator of PARTID ``s_inst_partid``. At each epoch boundary each
``INST_COUNT[p]`` takes its accumulator's value, including a record in the
boundary cycle, and the accumulators restart from 0. A write to ``EPOCH_LEN``
restarts the epoch but touches neither the accumulators nor ``INST_COUNT``. In
edge a record with a PARTID of 16 or more is dropped. The sideband is ignored
during reset.


Partition controller decisions
------------------------------

In srv the partition controller turns the monitors' miss curves into a
schedule of way partitions and applies it through the same shadow registers
and COMMIT that software uses. We follow the cooperative scheme of the paper
"Cooperative Cache Partitioning for Chip Multiprocessors" (its thrashing test,
guaranteed partitions, time-sharing of several unfair partitions, and M-of-N
weighting against LRU-style sharing). Capacity is handled in sixteenths of the
cache. With 16 ways in every slice, k sixteenths are k ways in every slice, or
16,384 lines. A decision runs in seven steps, and every value it computes is
an integer or a fixed-point number defined below, so the transaction-level
model reproduces it bit for bit. All divisions truncate.

When a decision runs
~~~~~~~~~~~~~~~~~~~~

The controller counts epoch boundaries while ``PCTL_CTRL.ENABLE`` is set. A
write that sets ``ENABLE`` from 0 clears the count. At the boundary where the
count reaches ``EPOCHS`` (0 acts as 1), the count restarts from 0 and a
decision starts in the next cycle. ``BUSY`` is set from that cycle until the
decision completes. A decision boundary that arrives while a decision is still
running is ignored. With the reset values, a decision starts at every 16th
boundary after ``ENABLE`` is set.

A decision reads the monitor snapshots and ``INST_COUNT`` of the epoch that
just ended. It samples ``INST_COUNT``, ``PCTL_MARGIN``, ``PCTL_BASE_CPI``,
``PCTL_MISS_PENALTY``, ``PCTL_QOS_LIMIT``, ``UMON_BIND_ACTIVE`` and the
``WEIGHT`` fields of ``PART_ACTIVE`` in its first cycle, and later writes to
them do not affect it. The monitors' shadow tags model a private 16-way cache
of the sampled sets, so the curves do not depend on the partition in force
while they were taken.

The read-out (step 1) ends within 200 cycles. If another epoch boundary occurs
before it ends, the snapshots have changed under it, so the decision is
abandoned. ``BUSY`` clears, ``ABORTED`` is set and nothing else changes. A
decision that completes clears ``ABORTED``. Decisions therefore need
``EPOCH_LEN`` of at least 256.

Clearing ``ENABLE`` abandons a running decision without any register change
other than ``BUSY``. An update already under way (see `Configuration
updates`_) still issues its GO, and no later update is started.

Tenants
~~~~~~~

Every monitor whose ``UMON_BIND_ACTIVE`` has ``ENABLE`` set contributes a
tenant, the PARTID it watches. When several enabled monitors watch one PARTID,
only the lowest-numbered of them is a tenant and the others are ignored by the
controller. Tenants are numbered t = 0 to T - 1 in ascending monitor order,
and that order is used for every tie-break and for the circular order below.

With T of 4 to 8 the decision runs as described. With fewer than four tenants
the decision completes at once without a schedule. ``SHORT`` is set,
``TENANTS`` reads T, the result registers read 0, ``IRQ_STATUS.PCTL_DONE`` is
set, any schedule in force is stopped and the active configuration stays as it
is. More than eight tenants cannot occur.

Step 1: inputs
~~~~~~~~~~~~~~

For each tenant the controller reads entries 0 to 16 of its monitor over the
monitor read-out bus and adds up the answers of all eight slices without loss
(35 bits). ``H[d]`` is the sum of the hit counters at stack position d (entry
d, d = 0 to 15) and ``Hm`` the sum of the miss counters (entry 16). The dropped
count (entry 17) is not used. A hit at position d would also have been a hit
with d + 1 ways, so with k sixteenths of the cache the tenant would have missed

``misses(k) = Hm + H[k] + H[k+1] + ... + H[15]``, k = 0 to 16

which is exact in 40 bits, with ``misses(16) = Hm``. The monitors sample 32 of
the 2048 sets of a slice, so the controller multiplies sampled misses by 64.
``I`` is ``INST_COUNT`` of the tenant's PARTID (32 bits), and ``W`` its
``WEIGHT``, with 0 taken as 1.

Step 2: throughput at each capacity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We use one division function throughout. ``DIV(a, b)`` takes a dividend below
2^64 and a divisor below 2^32 and returns ``floor(a / b)`` in 32 bits. It
returns 0xFFFFFFFF when b is 0 or when ``a >> 32`` is at least b (the quotient
would not fit). For each tenant and each k from 0 to 16:

* ``Ms(k) = min(misses(k), 2^32 - 1)``
* ``C(k) = min(2^56 - 1, I * CPI + Ms(k) * PENALTY * 2^14)``, the estimated
  cycles in 48.8. The factor 2^14 is the sampling factor 64 times 2^8 for the
  fraction. ``CPI`` is ``PCTL_BASE_CPI`` (8.8), ``PENALTY`` is
  ``PCTL_MISS_PENALTY``.
* ``sh = max(0, bitlen(C(0)) - 32)``, where ``bitlen(0)`` is 0. C(0) is the
  largest of the C(k), so the shift brings every divisor into 32 bits.
* ``thr(k) = min(0xFFFFFF, DIV((I * 2^24) >> sh, C(k) >> sh))``, the
  throughput in instructions per cycle, 8.16.

Because misses(k) never grows with k, ``thr`` does not fall as k grows.
Where ``C(k) >> sh`` is 0 the division returns 0xFFFFFFFF and ``thr(k)`` is
0xFFFFFF. A tenant with no instructions therefore has ``thr(k)`` = 0 wherever
it misses.

Step 3: baseline and capacities
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The equal share is ``E = floor(16 / T)`` (4, 3, 2, 2, 2 for T = 4 to 8), and
``B = thr(E)`` is the tenant's baseline throughput. Each tenant gets three
capacities in sixteenths:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Capacity
     - Definition
   * - Guarantee ``g``
     - Least k in 0..16 with ``thr(k) >= B``. It is at most E.
   * - Expand ``e``
     - Least k in 0..16 with ``thr(k) = thr(16)``, the least capacity with the
       best throughput. It is at least g.
   * - Shrink ``s``
     - Least k in 0..E with ``thr(e) + thr(k) >= 2 * B``, the least capacity
       that, alternated one to one with e, averages at least the baseline. It
       is at most g.

A tenant with ``e = g`` is a supplier. A supplier keeps its guarantee in
every partition, since more capacity does not help it.

Step 4: thrashing test
~~~~~~~~~~~~~~~~~~~~~~

The candidate set X starts as all tenants that are not suppliers, and the
fixed set F holds the suppliers. The test runs in passes. A pass tests every
member of X against X and F as they stood at the start of the pass, so the
order of the tests does not matter. For tenant i in X, with ``P = |X|``:

* ``avail = 16 - (sum of g over F) - (sum of s over X without i)``, the
  capacity i would have in its own partition. It is at least E.
* ``x = min(e, avail)``
* ``gain = thr(x) - B`` and ``loss = (P - 1) * (B - thr(s))``, signed.
* ``slack = (MARGIN * B) >> 16``, with ``MARGIN`` from ``PCTL_MARGIN``.
* i passes when ``gain > loss + slack``.

The speedup that i gains in its own partition must outweigh what it loses in
the P - 1 partitions of the others, plus the margin. At the end of the pass
every tenant that failed leaves X and joins F, with its guarantee. Passes
repeat until a pass has no failure or X is empty. There are at most eight
passes. The tenants left in X are the thrashing tenants, reported in
``PCTL_SCHEDULE.THRASHING``. Any non-supplier can be in X, one with s = 0
included, and step 4 has no other rule.

Step 5: partitions
~~~~~~~~~~~~~~~~~~

One partition is built for each thrashing tenant u, in ascending tenant order,
so there are ``P = |X|`` partitions. A partition gives every tenant in F its
g and every tenant in X its s. The spare capacity ``16 - sum`` is then handed
out in circular tenant order starting at u (u, u + 1, ..., T - 1, 0, ..., u -
1). Each tenant j in turn takes ``min(spare, max(0, e_j - a_j))``, enough to
reach its expand capacity if the spare allows, and the spare shrinks by that
amount. Whatever is left after the round goes to u. Every partition therefore
sums to 16, and u receives x from step 4.

A tenant is expanded when it is thrashing, or when it is not a supplier and
reaches its e in at least one partition. ``PCTL_SCHEDULE.EXPANDED`` shows the
expanded tenants.

Step 5 also builds the wide partitions, the same way but with X replaced by
``Xw``, the set of every tenant that is not a supplier, and F by the
suppliers. There is one wide partition per member of ``Xw``, in ascending
tenant order, so there are ``Pw = |Xw|`` of them. When the thrashing test
dropped no tenant, ``Xw`` equals X and the wide partitions are the partitions
above. The wide partitions give step 7 rounds in which every tenant that
capacity helps can get its own partition, whatever the test found and
whatever the weights. A sensitive tenant whose shrink capacity is 0 fails the
test easily, because its loss counts every other partition at ``thr(0)``.
Once it joins F with its guarantee it takes that capacity from every
partition, and the tenants that are really thrashing can fail in the next
pass for lack of room, so X can even end up empty. The wide partitions keep
such a tenant at its shrink capacity, out of the way, in every partition but
its own. The expanded tenants are found from the partitions of X only.

Step 6: schedule
~~~~~~~~~~~~~~~~

The schedule is a round of N epochs, repeated. The first M positions hold
partitions and the rest are unconstrained sharing epochs. Step 6 builds the
primary round. Step 7 may replace it by the same partitions with another number
of sharing epochs, by one partition alone, by the wide partitions, or by
sharing alone. With ``Mw`` the sum of W over the
expanded tenants and ``Nw`` the sum of W over all tenants:

* With P = 0, or when the rounding below gives M = 0, the round is one
  sharing epoch (M = 0, N = 1).
* Otherwise N = T and ``M = DIV(2 * T * Mw + Nw, 2 * Nw)``, which is
  ``T * Mw / Nw`` rounded half up. With equal weights M is the number of
  expanded tenants.

The M partitioned positions are assigned to partitions one at a time, in
position order, by the highest-quotient rule. Position q takes the partition p
with the largest ``W_u(p) / (r_p + 1)``, where ``r_p`` counts the positions p
already holds and ``W_u(p)`` is the weight of its thrashing tenant. Partition a
beats partition b when ``W_u(a) * (r_b + 1) > W_u(b) * (r_a + 1)``, so no
division is needed, and a tie goes to the lower partition. With equal weights
the partitions take turns in tenant order. A partition can get no position when
M is smaller than P.

In a sharing epoch every tenant keeps its guarantee g and the ceilings are
open. For the estimates the controller needs the capacity each tenant would
then hold, and we model LRU-style sharing from the curves. The sharing
estimate ``σ`` starts at g for every tenant, and the spare ``16 - sum of g``
is handed out in grants. For a grant, every tenant j with ``σ_j < 16`` and
every step n from 1 to ``min(16 - σ_j, spare)`` is a candidate with gain
``G = misses(σ_j) - misses(σ_j + n)``, the hits those n sixteenths would add.
The candidate with the largest ``G / n`` wins (compare ``G_a * n_b`` with
``G_b * n_a``). Ties go to the lower tenant and then to the smaller step. The
winner's ``σ_j`` grows by n and the spare shrinks by n, until the spare is 0.
The estimate depends only on the curves, never on steps 4 to 6.

Step 7: fair speedup and QoS
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A schedule is a sequence of L epochs, each with an allocation ``a`` in
sixteenths per tenant. A sharing epoch has ``a = σ``. For each tenant:

* ``S = sum over the L epochs of thr(a)`` (below 2^28)
* ``u = 0x10000`` when B is 0, otherwise
  ``u = min(0xFFFFFF, DIV(S * 2^16, L * B))``, the speedup over the equal
  share in 8.16
* ``r = DIV(2^32, u)``, the reciprocal in 16.16

and then, over the tenants:

* ``R = min(2^32 - 1, sum of r)``
* ``FS = DIV(T * 2^32, R)``, the harmonic mean of the speedups in 16.16
* ``QoS = sum of min(0, u - 0x10000)``, the summed slowdown in signed 16.16,
  never below -8.0

An equal-share static partition gives FS = 0x00010000 and QoS = 0.

The controller scores these candidate rounds, in this order:

1. the primary round of step 6,
2. one sharing epoch alone (M = 0, N = 1),
3. when the primary round has M > 0, its M partitioned positions with no
   sharing epoch (N = M),
4. when the primary round has 0 < M < 8, its M partitioned positions followed
   by ``min(M, 8 - M)`` sharing epochs,
5. for each wide partition p in ascending order, p for one epoch followed by
   three sharing epochs (M = 1, N = 4),
6. when ``Pw > 0``, the ``Pw`` wide partitions for one epoch each in
   ascending order (M = N = ``Pw``), and then, when ``Pw < 8``, the same
   positions followed by ``min(Pw, 8 - Pw)`` sharing epochs.

There are at most 13 candidates. Candidates 3 and 4 are the primary round's
partitions held against more or less sharing. Candidate 5 keeps only the
partition that pays, which helps when one tenant's partition costs the
others more than it gains, and which keeps the slowdown of the tenants at
their shrink capacity small. Candidate 6 rotates every tenant that capacity
helps. For example, take six tenants of equal weight where tenants 2 and 5
are thrashing, tenant 0 failed the test and the other three are suppliers.
Then X = {2, 5}, ``Xw`` = {0, 2, 5}, M = 2, and the candidates are the
primary round (N = 6), sharing alone, the two partitions of X alone (N = 2),
the same with two sharing epochs (N = 4), each of the three wide partitions
with three sharing epochs (N = 4), the three wide partitions alone (N = 3)
and the same with three sharing epochs (N = 6). When ``Xw`` equals X,
candidate 6 is the same round as candidate 3 if step 6 gave each partition
exactly one position, as equal weights do when only the thrashing tenants
are expanded, and another round when step 6 gave some partition more
positions than another or none.

The controller keeps the first candidate with the largest FS among those with
``QoS >= -LIMIT`` (``PCTL_QOS_LIMIT``). Sharing alone always qualifies,
because ``σ >= g`` gives every tenant ``thr(σ) >= B`` and so u >= 1.0 and a
QoS of 0, so a round is chosen for every ``LIMIT``, 0 included. The chosen
round is the schedule. Its M and N go to
``PCTL_SCHEDULE``, its positions to ``PCTL_ALLOC``, its FS to
``PCTL_FAIR_SPEEDUP`` and its QoS to ``PCTL_QOS`` as a two's complement
word. The default limit of 0x0CCC is the -0.05 of the quality target.

When the decision completes, the controller writes all its result registers
in one cycle, increments ``DECISIONS``, sets ``VALID``, clears ``BUSY`` and
sets ``IRQ_STATUS.PCTL_DONE``. ``PCTL_CYCLES`` holds the number of cycles from
the boundary that started the decision to the cycle in which
``IRQ_STATUS.PCTL_DONE`` is set.

Configuration updates
~~~~~~~~~~~~~~~~~~~~~

The controller applies the round epoch by epoch. For each position it writes
two words per tenant to the shadow ``PART_CFG`` of the tenant's PARTID, in
ascending tenant order, ``GUARANTEE`` before ``CEILING``, and then writes
``COMMIT.GO``. This sequence is an update. An update touches no other field
and no other PARTID. The shadow of non-tenant PARTIDs stays as software left
it, so software must leave their guarantees at 0 for the controller's
COMMITs to pass the guarantee-sum check.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Position
     - ``GUARANTEE.LINES``
     - ``CEILING.LINES``
   * - Partition epoch
     - ``a * 16384``
     - ``a * 16384``
   * - Sharing epoch
     - ``g * 16384``
     - 262144

The first update of a new schedule is for position 0 and starts once the
decision has completed. It is always issued, even when its words equal
those of the last update, because ``POSITION`` counts from its apply, and it
waits until it can start instead of being dropped. ``POSITION`` reads 0 from
the completion of the decision until then. It is applied, under the usual COMMIT rules, at the
first epoch boundary after its check, and from that boundary ``POSITION``
reads 0. ``POSITION`` then advances by one at every boundary and wraps at N.
In the cycle after each boundary the controller starts the update for the next
position, unless that position's words equal those of the last update it
issued, in which case nothing is written. An update that cannot start before
the following boundary is dropped in favour of the next one. With epochs of at
least 256 cycles and no software COMMIT pending, the allocation of position q
is in force during every epoch in which ``POSITION`` reads q. A new decision
does not disturb the running schedule until it completes, and then its
position-0 update replaces the next update of the old schedule.

An update starts only when ``COMMIT.PENDING`` is clear and no APB access is in
progress. Its words and its GO reach the configuration bus in consecutive
cycles (at most 17 cycles), and an APB access that arrives meanwhile waits
with PREADY low until the GO has been issued. No APB access is therefore ever
interleaved with an update. The controller's GO clears and sets the
``COMMIT`` status fields as a software GO does.

If a controller COMMIT is rejected, ``REJECTED`` in ``PCTL_STATUS`` is set,
``IRQ_STATUS.COMMIT_REJ`` is set as for any rejection, the schedule stops and
no further update is issued until the next decision completes. The next
completed decision clears ``REJECTED``.

Software access while enabled
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``ENABLE`` is set, the controller owns the ``GUARANTEE`` and ``CEILING``
words of every PARTID that an enabled monitor in ``UMON_BIND_ACTIVE``
watches. A software write to one of them gets PSLVERR and is dropped, even
when its strobes cover no bits of the field. Software can write every other
word of ``PART_CFG`` and every word of the other PARTIDs, and can write GO.
A software GO commits the whole shadow, including the controller's last
words, and while it is pending the controller waits. A software GO that comes
while a controller COMMIT is pending is ignored, as any second GO is.

Ownership follows the active bindings at the time of the write. A schedule
keeps writing the PARTIDs of its own decision even when the bindings have
changed since, until the next decision completes.

Reference for the quality target
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The controller quality target compares the controller's round with the best
schedule of a search that the model runs on the same curves, instruction
counts, weights and registers. Both are scored by the step 7 formulas with
the same ``thr``, B and ``σ``, so sharing epochs are estimated by the
curve-based sharing estimate in both. The search space contains:

* Every allocation ``a`` of the 16 sixteenths among the T tenants (each
  ``a_t`` from 0 to 16, summing to 16), held for M epochs of a round of N
  followed by N - M sharing epochs, for every 1 <= N <= 8 and 0 <= M <= N.
  M = N gives every static partition, and M = 0 gives pure sharing. With
  T = 8 there are 245,157 allocations.
* Every candidate round of step 7, built by steps 5 to 7 when step 4's result
  X is replaced by any subset of the non-suppliers (the other non-suppliers
  joining F with their guarantee). The controller's chosen round is one of
  them.

Rounds that rotate several partitions outside this family are not searched,
because their number grows as a power of the allocation count. A schedule meets
the QoS figure when ``20 * QoS >= -65536`` (QoS as a signed value, no worse
than -0.05). The best fair speedup ``FS_best`` is the largest ``FS`` among the
schedules of the space that meet the QoS figure, because the controller is held
to that figure too. Pure sharing always meets it, since every tenant keeps at
least its guarantee. A mix meets the fair-speedup figure when ``100 *
PCTL_FAIR_SPEEDUP >= 95 * FS_best``, and the QoS figure when ``PCTL_QOS`` meets
it. The model also reports the largest FS of the space without the QoS
condition, for information only.

Worked example
~~~~~~~~~~~~~~

Four tenants run with the reset registers (CPI 1.0, penalty 200, margin 0.05)
and weight 1, so E = 4. Their summed snapshots and instruction counts are:

.. list-table::
   :header-rows: 1
   :widths: 10 20 46 24

   * - t
     - I
     - Hits
     - Hm
   * - 0
     - 4,000,000
     - 4000 at d = 0, 2000 at d = 1
     - 500
   * - 1
     - 3,000,000
     - 600 at each d = 0 to 7
     - 800
   * - 2
     - 2,000,000
     - 1000 at d = 0, 2500 at each d = 8 to 11
     - 400
   * - 3
     - 2,500,000
     - 2000 at each d = 6 to 9
     - 600

For tenant 2, C(0) = 2,000,000 * 256 + 11,400 * 200 * 2^14 = 37,867,520,000,
which has 36 bits, so sh = 4. Its throughput is 0x376 at k = 0, 0x3CA from
k = 1 to 8 (the hits at d = 0 are caught), then 0x4F7, 0x732 and 0xD16, and
0x47E8 from k = 12 on. So B = 0x3CA, g = 1, e = 12 and s = 0. The step 3
results are:

.. list-table::
   :header-rows: 1
   :widths: 10 18 18 18 18 18

   * - t
     - B
     - g
     - e
     - s
     - Supplier
   * - 0
     - 0x6276
     - 2
     - 2
     - 2
     - yes
   * - 1
     - 0x1178
     - 4
     - 8
     - 0
     - no
   * - 2
     - 0x3CA
     - 1
     - 12
     - 0
     - no
   * - 3
     - 0x5AF
     - 0
     - 10
     - 0
     - no

In the first pass X = {1, 2, 3} and P = 3. Each avail is 16 - 2 - 0 - 0 = 14.
Tenant 1 has x = 8, gain 10,377, loss 2 * (0x1178 - 0xA48) = 3,680 and slack
223, and passes. Tenant 2 (x = 12, gain 17,438, loss 168, slack 48) and
tenant 3 (x = 10, gain 14,639, loss 0, slack 72) pass too, so the set is
stable after one pass. The partitions start from (2, 0, 0, 0) with a spare of
14:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Partition of
     - Hand-out order
     - Allocation (t0, t1, t2, t3)
   * - Tenant 1
     - t1 takes 8, t2 takes 6, t3 and t0 nothing left
     - (2, 8, 6, 0)
   * - Tenant 2
     - t2 takes 12, t3 takes 2
     - (2, 0, 12, 2)
   * - Tenant 3
     - t3 takes 10, t0 nothing, t1 takes 4
     - (2, 4, 0, 10)

Tenants 1, 2 and 3 are expanded, so M = DIV(2 * 4 * 3 + 4, 8) = 3 and N = 4.
The sharing estimate starts from g = (2, 4, 1, 0) with a spare of 9. The best
gain per sixteenth is tenant 3 taking 9 (6000 hits, 666 a sixteenth), ahead of
tenant 1 taking 4 (2400 hits, 600 a sixteenth) and tenant 2 taking 9 (5000
hits, 555 a sixteenth), so ``σ`` = (2, 4, 1, 9). The primary round is (2, 8, 6,
0), (2, 0, 12, 2), (2, 4, 0, 10) and ``σ``. Its speedups are 0x10000, 0x17A2C,
0x57901 and 0x40D53, which gives FS = 0x1E621 (about 1.90) and QoS = 0. Sharing
alone scores 0x134A4. The three partitions without a sharing epoch (S = 0)
score 0x20407 (about 2.02) with speedups 0x10000, 0x1A2E6, 0x6F6AC and 0x45A8D,
and with three sharing epochs after them (N = 6) they score 0x1C1D6. Tenant 0
is the only supplier, so the wide partitions are the three partitions. Each
of them alone with three sharing epochs scores 0x15387, 0x17E20 (QoS -6742,
which misses the limit) and 0x13E49 (QoS -1419), and the wide rotation
scores as candidates 3 and 4 did. So the
schedule is M = 3, N = 3,
``PCTL_FAIR_SPEEDUP`` reads 0x00020407 and ``PCTL_QOS`` reads 0. In the epoch
at position 0 the PARTID of tenant 1 has ``GUARANTEE`` = ``CEILING`` = 131072
lines. Had the round kept its sharing epoch, that epoch would give the PARTID
of tenant 2 a guarantee of 16384 lines and a ceiling of 262144 lines.


Targets
-------

These are the block's targets. They are fixed, and the tests measure them.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Target
     - Figure
     - Measured as
   * - Hit latency
     - at most 14 cycles
     - Unloaded read hit, from the AR handshake cycle to the cycle in which
       the first R beat is valid
   * - R channel use on hits
     - at least 90% per srv slice
     - All-hit full-line reads over 16 IDs with RREADY high, cycles with an R
       handshake over all cycles of the measured window
   * - Miss bandwidth
     - 0.32 lines a cycle per srv slice
     - Read misses to distinct lines, with a 200-cycle loaded memory latency,
       lines filled per cycle. An edge slice's 128-bit memory port carries at
       most 0.25 lines a cycle, so edge has no target here. The edge tests
       check instead that the memory port is kept busy, at least 0.24 lines
       a cycle
   * - Writeback bandwidth
     - 0.32 lines a cycle per srv slice
     - Read misses that each evict a dirty line, lines written to memory per
       cycle, under the same memory latency. Edge is checked against 0.24
       lines a cycle, as above
   * - Isolation
     - hit rate within 2 percentage points, mean read latency within 15%
     - A PARTID with a 2 MiB guarantee running a reuse-heavy stream next to a
       streaming aggressor at full miss bandwidth, against its solo run. The
       tenant (``GUARANTEE`` 32768 lines, MSHR ``RESERVE`` 4,
       ``OUTSTANDING.READ`` 32) warms and then reads, in random order, a
       reuse set of 16,384 lines spread over every slice, with two reads
       outstanding per slice. The aggressor (MSHR ``CAP`` 60, 64 reads per
       slice held open by the interconnect, no regulation) streams read
       misses to distinct lines at no less than 0.29 line reads a cycle per
       srv slice and 0.22 per edge slice. Memory answers 197 cycles after the
       AR handshake
   * - Quotas
     - ceiling exceeded by at most 8 lines per slice
     - Whole-cache occupancy of each PARTID (sum of ``OCCUPANCY``) at each
       sample, against the ceiling in force
   * - Controller quality
     - 95% of the exhaustive fair speedup, QoS no worse than -5% on 95% of
       mixes
     - 40 generated mixes of 4 to 8 tenants at unit level
   * - Controller time
     - 20,000 cycles per decision
     - Cycles from the start of a decision to ``PCTL_DONE``

We take the memory latency of the miss-bandwidth target as the round trip that
an MSHR sees, from allocation to the last R beat. It includes up to 3 cycles
spent in the slice. The memory model therefore answers 197 cycles after the AR
handshake.
