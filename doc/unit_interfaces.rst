The slice is wired in ``rtl/core/bll_slice.v``. Every net between two units
carries the same name on both sides, so the port lists of the units are the
reference for widths. This section gives the meaning and the timing of each
group. Unless a group says otherwise, a ``valid`` without a ``ready`` is a
one-cycle pulse that the receiver must take in that cycle, and a ``ready``
never depends combinationally on the ``valid`` it qualifies.

Two shared rules hold across units. A line address (``*_line``) is address
bits [39:6]. The set of a line is its low ``SET_W`` bits, and the data and tag
bank of a set is ``set[1:0]``. A 64-bit word is *partly written* when its
eight byte-mask bits are neither all zero nor all one.

Ingress to tagpipe
~~~~~~~~~~~~~~~~~~

``ig_req_*`` is a valid/ready channel. The tagpipe's ``ig_req_ready`` depends
only on its own state.

============== ============================================================
field          meaning
============== ============================================================
write          0 read, 1 write
line           line address
partid         PARTID after range checking (out of range becomes 0)
stash          stash hint of a write
slot           active-ID slot. Reads and writes have separate tables of 32
               slots, so a blocked bit is indexed by {write, slot}
seq            per-slot sequence number, counted in AR or AW order. A retry
               carries the sequence number of the original request
handle         ROB index of a read, write-buffer index of a write
mask           byte mask of a write, zero for a read
wdata          write data, line aligned
============== ============================================================

Tagpipe responses
~~~~~~~~~~~~~~~~~

``tp_rsp_*`` gives one response per request that reaches T4, plus the late
``RETRY`` cases below. ``tp_rsp_write`` and ``tp_rsp_handle`` identify the
request.

=============== ===========================================================
code            ingress action
=============== ===========================================================
ACCEPT          Read: all beats will arrive on ``dt_rd`` or ``fq_rd`` with
                this handle. Write: the B response may be sent and the
                write-buffer entry freed.
ACCEPT_LATE     Write only. Its data has been taken, but B waits for
                ``dt_wdone`` (which carries the response) or for a later
                ``RETRY``. Keep the write-buffer entry until then.
NACK_MSHR       Park until ``mshr_alloc_ok[partid]`` is set (a read), or
                until ``mshr_fq_ok`` is set (a whole-line write that found
                no fill-queue entry).
NACK_TGT        Park until ``mshr_line_event`` or a back-off of 32 cycles.
NACK_WBB        Park until ``mshr_wbb_ok`` is set.
NACK_LINE       Park until ``mshr_line_event`` or a back-off of 32 cycles.
NACK_ORDER      Park behind the older parked request of the same slot.
RETRY           Reissue as soon as possible. For a read it can follow an
                ACCEPT of the same handle (an uncorrectable error on a clean
                line). No beat of that read has been sent in that case. For a
                write it follows ACCEPT_LATE instead of ``dt_wdone``.
=============== ===========================================================

Every NACK sets the blocked bit of the request's {write, slot} with its
sequence number. While the bit is set, a request of that slot that reaches T4
with another sequence number is answered NACK_ORDER. The request with the
recorded sequence number is processed normally, and the bit clears when it is
accepted. A ``RETRY`` of a write sets the blocked bit too. A ``RETRY`` of a
read after ``ECC_INVAL`` does not, because that path carries no sequence
number and reads of one ID may be served in any order. The ingress still
parks the read and retries it in sequence order within its slot.

The ingress retries the parked requests of a slot in sequence order and
issues no new request of a slot that has parked requests. It also issues no
new request of a PARTID that has a request parked on NACK_MSHR while
``mshr_alloc_ok`` of that PARTID is clear. Wake-up is by level: a parked
request whose resource is available may be retried at any time, including the
cycle in which it is parked.

Fill passes
~~~~~~~~~~~

``fq_req_*`` is a valid/ready channel from the fill queue. ``lb`` names the
line buffer of the entry, which is its handle in every later message.
``wbb`` is the writeback-buffer entry (with its write record) reserved for
this fill, so a fill pass is never refused for want of a credit. ``dirty``
says that writes were merged into the line buffer, ``full`` that they cover
the whole line, ``err`` that memory returned an error or poison. A fill with
``err`` and ``full`` is installed as a dirty line, and its read targets still
get SLVERR. A MERGE_WRITE into the
same entry can still pass T4 after the fill request was taken and before the
fill pass reaches T1, so at T4 the tagpipe adds the effect of the merges it
issued for that entry in the meantime to ``dirty`` and ``full``.

Internal operations
~~~~~~~~~~~~~~~~~~~

``dt_iop_*`` (from the data unit) and ``mt_iop_*`` (from maintenance, tied
off in this release) are valid/ready channels into the tagpipe's internal
source. ``ECC_INVAL`` asks the tagpipe to invalidate ``way`` in the set of
``line`` if it still holds that line and is clean, and then to answer
``RETRY`` for ``handle`` (a read, ``write`` = 0).

Read-modify-write results
~~~~~~~~~~~~~~~~~~~~~~~~~

For every WRITE data operation with ``dop_clean`` set and a partly written
word, the data unit sends one ``dt_rmw`` result. The tagpipe keeps the set
locked at T0 from that write's T4 until the result arrives. With
``dt_rmw_bad`` clear, the data unit has written the merged row and sends
``dt_wdone`` (OKAY), and the tagpipe queues the tag write that sets dirty.
With ``dt_rmw_bad`` set (an uncorrectable old word under a partly written
word), the data unit has written nothing and sends no ``dt_wdone``. The
tagpipe invalidates the way and answers ``RETRY`` for the write.

MSHR CAM
~~~~~~~~

The tagpipe drives ``cam_valid`` and ``cam_line`` from its T2 register. The
MSHR unit answers from registers in the next cycle (T3), reflecting every
``mop`` of earlier cycles.

============== ============================================================
result         meaning
============== ============================================================
lb_hit         an MSHR or fill-queue entry holds the line, ``lb_idx``
lb_closed      that entry is a fill-queue entry whose fill pass has been
               decided. It accepts no merge and no target
tgt_full       that entry's read-target list is full
wrec_hit       a write record of the line is valid
wrec_full      the youngest such record still holds full-line data in its
               writeback-buffer entry ``wrec_wbb``. That entry stays
               readable through the next cycle
============== ============================================================

A tag hit takes precedence over the CAM. A tag miss that finds a closed entry
is answered NACK_LINE.

MSHR levels
~~~~~~~~~~~

``mshr_alloc_ok[p]`` says that an ALLOC_READ for PARTID p would succeed in
this cycle. ``mshr_fq_ok`` says the same for ALLOC_LINE (a fill-queue entry
and a line buffer), ``mshr_wbb_ok`` for WRITE_THRU and EVICT (a
writeback-buffer entry and a write record beyond those reserved for fills).
``mshr_wbb_free`` is the entry that EVICT will use. All of them account for
every ``mop`` of earlier cycles. ``mshr_line_event`` pulses when a fill-queue
entry retires or a target list shrinks.

``mshr_fq_force`` is a registered flag, set while the fill queue holds 6 or
more of its 8 entries. While it is set, the tagpipe grants fill passes ahead
of the ingress. It is added with the arbitration described in the
architecture document, Sharing the slice between PARTIDs, and is not yet in
the RTL.

MSHR operations
~~~~~~~~~~~~~~~

``mop_*`` is issued at T4, at most one a cycle, and is never refused.

============ ==============================================================
op           effect
============ ==============================================================
ALLOC_READ   New MSHR and line buffer for ``line`` and ``partid`` with read
             target ``handle``. With ``copy`` the line is copied from
             writeback-buffer entry ``copy_wbb`` and no memory read is sent.
             Otherwise the memory read is sent once no write record of the
             line is valid.
ALLOC_LINE   Full-line write miss. A line buffer takes ``wdata`` and goes
             straight to the fill queue, dirty and full.
ADD_READ     Add read target ``handle`` to entry ``lb``.
MERGE_WRITE  Merge ``wdata`` under ``mask`` into entry ``lb``. Merged bytes
             take precedence over memory data arriving later.
WRITE_THRU   Partial write miss. A writeback-buffer entry and a write record
             take the line, ``wdata`` and ``mask`` for memory.
FILL_DONE    The fill pass of entry ``lb`` is decided and the entry closes.
             ``installed`` with ``way``. With ``victim_dirty`` the fill's
             credit ``wbb`` becomes the writeback of ``victim_line`` owned by
             ``victim_partid`` and the data unit fills it. Without it the
             credit returns. A bypassed fill with merged writes sends the
             whole line (memory data under the merged bytes) to memory on its
             credit. A failed fill sends only the merged bytes, with strobes.
EVICT        Maintenance eviction of dirty ``victim_line`` into ``wbb``.
============ ==============================================================

The fill-queue entry serves its read targets from the line buffer after
FILL_DONE and retires when the targets are served and, if the line was
installed, ``dt_fill_done`` has arrived.

Data operations
~~~~~~~~~~~~~~~

``dop_*`` is issued at T4 and is never refused. The tagpipe lets no
operation for bank b pass T0 while ``dt_bank_afull[b]`` is set, so a bank
queue must hold every operation still in T1 to T4 when it raises the flag.
Each bank keeps arrival order for the operations of one set and way.
Operations of different ways may run out of order (reads ahead of updates),
as the architecture document describes in Sharing the slice between PARTIDs,
Data banks.

====== ===================================================================
op     effect
====== ===================================================================
READ   Read every row of the line, check and correct, then return all
       beats on ``dt_rd`` in beat order. Correctable errors are corrected
       in flight, the row is written back and DATA_CORR is logged. An
       uncorrectable word on a clean line returns no beat, logs DATA_CLEAN
       and sends ``ECC_INVAL``. On a dirty line every beat carries
       ``dt_rd_err`` and DATA_DIRTY is logged.
WRITE  Write ``wdata`` under ``mask``. Words written whole replace the old
       word. Partly written words are merged after checking the old word.
       ``dop_clean`` gives the dirty bit before this write. On a dirty line
       a bad old word under a partly written word is left as it is and
       ``dt_wdone`` carries an error.
FILL   With ``victim_dirty``, read the victim rows into writeback entry
       ``wbb`` first (bad words poisoned, VICTIM logged). Then write the
       line from line buffer ``lb`` and send ``dt_fill_done``.
EVICT  Read the rows of (set, way) into writeback entry ``wbb``.
====== ===================================================================

``lb_rd`` reads one row of a line buffer, with data one cycle later and no
back-pressure. ``wbb_wr`` writes one row of a writeback entry and is always
taken. ``wbb_wr_last`` marks the final row, after which the entry may go to
memory.

Egress
~~~~~~

The egress arbitrates memory reads and writes round-robin over PARTIDs.
``mr_pending[p]`` says that PARTID p has an MSHR whose read may go to memory
now. ``mr_take`` (with ``mr_take_partid``) takes one of them, and
``mr_mshr`` and ``mr_line`` are valid in that same cycle as a function of
``mr_take_partid``. Writes work the same way with ``mw_*``. ``mw_urgent[p]``
marks writes that a miss is waiting on, or a full writeback buffer, and these
go to memory without tokens. After taking a write, the egress reads its rows
through ``wbb_rd`` (data one cycle later), sends AW with AWID = ``mw_wrec``
and WSTRB from ``mw_mask``, and pulses ``wbb_release`` after the last W
handshake. RREADY and BREADY stay high. Every R beat goes to ``mem_r`` with
its beat number counted per RID, and every B to ``mem_b``.
``ev_writeback`` counts each memory write for its PARTID.

Configuration stop
~~~~~~~~~~~~~~~~~~

``cfg_wr_*`` carries full APB addresses and merged data. A stop updates its
shadow copies of PART_CFG and UMON_BIND. ``cfg_apply`` copies every shadow to
active in the same cycle in every stop, and ``act_apply`` pulses when the new
values are out. ``cfg_rd_valid`` asks slice ``cfg_rd_slice`` for the register
at ``cfg_rd_addr``, which answers with one ``cfg_rd_ack`` pulse and data.
``ev_valid[k]`` adds one to counter k of ``ev_partid[k]``. The tagpipe never
drives the WRITEBACK counter, which the egress owns. ``occ_inc`` and
``occ_dec`` move the OCCUPANCY counter and may come together.
``occupancy`` is registered, and the quota flags built from it trail the
tagpipe's T4 decisions by up to two cycles. The flags are therefore built with
a margin of two lines per slice, which covers the two decisions they may not
yet show. ``q_at_ceiling`` is raised two lines early, and ``q_over_ceiling``
and ``q_over_guarantee`` are raised only when the count is over by two more
lines than the rule asks. The tagpipe uses the flags as they are and needs no
history of its own decisions.

Error entries from the tagpipe, the data unit and the MSHR unit are queued in
the stop and sent to the register block. An entry that finds the queue full
is dropped and ``err_lost`` pulses.

Array layout for error injection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench flips bits in the simulation models of the RAMs. A tag way is
the 38-bit codeword {check[6:0], entry[30:0]}, and the entry is {valid,
dirty, stashed, owner, tag} from bit 30 down, so the tag takes the low
``34 - SET_W`` bits and the owner the ``PARTID_W`` bits above it. A data word
is the 72-bit codeword {check[7:0], data[63:0]}.

.. list-table::
   :header-rows: 1

   * - Array
     - Instance (slice i, bank b)
     - Row and bits
   * - data
     - ``g_slice[i].u_slice.u_data.g_bank[b].u_ram.g_flops.mem``
     - row {set[SET_W-1:2], way, beat}, word w at [w*72 +: 72]
   * - tag
     - ``g_slice[i].u_slice.u_tagpipe.g_bank[b].u_tag_ram.g_flops.mem``
     - row set[SET_W-1:2], way w at [w*38 +: 38]
