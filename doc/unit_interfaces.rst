The slice is wired in ``rtl/core/bll_slice.v``. Every net between two units
carries the same name on both sides, so the port lists of the units are the
reference for widths. This section gives the meaning and the timing of each
group. Unless a group says otherwise, a ``valid`` without a ``ready`` is a
one-cycle pulse that the receiver must take in that cycle, and a ``ready``
never depends combinationally on the ``valid`` it qualifies. On a valid/ready
channel the sender keeps ``valid`` and every payload field unchanged from the
first cycle of ``valid`` until the cycle in which ``ready`` takes it.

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
               slots, so a refusal list is indexed by {write, slot}
seq            per-slot sequence number, counted in AR or AW order. A retry
               carries the sequence number of the original request
handle         ROB index of a read, write-buffer index of a write
mask           byte mask of a write, zero for a read
rows           rows of the line that a read's burst reads, bit r for row r
               (one bit per R beat of the line), zero for a write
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
NACK_MSHR       Park until the PARTID has MSHR credit (a read, see below),
                or until ``mshr_fq_ok`` is set (a whole-line write that
                found no fill-queue entry).
NACK_TGT        Park until ``mshr_line_event`` or a back-off of 32 cycles.
NACK_WBB        Park until ``mshr_wbb_ok`` is set.
NACK_LINE       Park until ``mshr_line_event`` or a back-off of 32 cycles.
NACK_ORDER      Park behind the older parked request of the same slot.
RETRY           Reissue as soon as possible. For a read it can follow an
                ACCEPT of the same handle (an uncorrectable error on a clean
                line). No beat of that read has been sent in that case. For a
                write it follows ACCEPT_LATE instead of ``dt_wdone``.
=============== ===========================================================

T4 keeps a refusal list per {write, slot}, the sequence numbers of the
slot's refused requests that still wait, oldest first (architecture
document, Per-ID order). While the list is not empty, a request of that
slot that reaches T4 with another sequence number than the head is answered
NACK_ORDER. The head is processed normally and leaves the list when it is
accepted (ACCEPT or ACCEPT_LATE). A NACK other than NACK_ORDER adds its
sequence number to an empty list. A ``RETRY`` of a write adds its sequence
number in sequence order, also in front of the head. A ``RETRY`` of a read
after ``ECC_INVAL`` adds nothing, because that path carries no sequence
number and reads of one ID may be served in any order. The ingress still
parks the read and retries it in sequence order within its slot, so such a
read can reach T4 older than the head of its list. Its NACK_ORDER makes it
the head in place of the younger read. A read list holds at most one entry
and a write list at most nine. The ingress must never send a write that is
older than the head of its list.

The ingress registers ``tp_rsp_*`` before its issue side uses the answer, in
the next cycle. Its write side takes ``ACCEPT`` for B straight from
``tp_rsp_*``. The ingress retries the parked requests of a slot in sequence
order and issues no new request of a slot that has parked requests. Requests
of the slot that were picked before the answer was registered still reach
T4, where the refusal list refuses them, and at most two of them reach
``ig_req`` after the refusal. A PARTID has MSHR credit while
``mshr_alloc_ok`` or ``mshr_wait_ok`` of that PARTID was set in the previous
cycle and the
ingress has fewer of its requests between their pick and their registered
answer than ``mshr_alloc_avail`` gave for it in the previous cycle. A read
parked on NACK_MSHR is retried only with credit. From the second cycle after
the answer that parked such a read, the ingress picks no new request of the
PARTID while the PARTID has no credit, so at most three new requests of the
PARTID reach ``ig_req`` after that answer. Wake-up is by level: a parked
request whose resource is available may be retried in any cycle once its
park is registered. A line event takes effect in the cycle after the one in
which it is seen.

Fill passes
~~~~~~~~~~~

``fq_req_*`` is a valid/ready channel from the fill queue. ``lb`` names the
line buffer of the entry, which is its handle in every later message.
``wbb`` is the writeback-buffer entry (with its write record) reserved for
this fill, so a fill pass is never refused for want of a credit. ``dirty``
says that writes were merged into the line buffer, ``full`` that they cover
the whole line, ``err`` that memory returned an error or poison. A fill with
``err`` and ``full`` is installed as a dirty line, and its read targets still
get SLVERR. The three flags are those of the line buffer in the first cycle
the request is offered, and they are held with the rest of the request until
it is taken. A MERGE_WRITE into the same entry can still pass T4 while the
request waits, or after it was taken and before the fill pass reaches T1, so
at T4 the tagpipe adds the effect of every merge it issued for that entry to
``dirty`` and ``full``.

Internal operations
~~~~~~~~~~~~~~~~~~~

``dt_iop_*`` (from the data unit) and ``mt_iop_*`` (from bll_maint) are
valid/ready channels into the tagpipe's internal source. ``ECC_INVAL`` asks
the tagpipe to invalidate ``way`` in the set of ``line`` if it still holds
that line and is clean, and then to answer ``RETRY`` for ``handle`` (a read,
``write`` = 0). ``SCRUB`` from the data unit does the same invalidation
after a scrub found an uncorrectable word, and answers nothing.

Maintenance operations
~~~~~~~~~~~~~~~~~~~~~~

bll_maint keeps at most one ``mt_iop`` operation of its slice in the tagpipe
and sends the next one after the answer on ``mt_rsp_*``. An operation names a
set (the low ``SET_W`` bits of ``mt_iop_line``, the rest zero) and a first way
``mt_iop_way``. At T4 the tagpipe acts on at most one line of the set, the
first way at or above ``mt_iop_way`` that needs action, and answers in the
same cycle.

=============== ===========================================================
``mt_iop_op``   line acted on at T4
=============== ===========================================================
CLEAN           A valid, dirty line in the command scope. EVICT into
                ``mshr_wbb_free`` with token exemption, and a tag write that
                clears dirty.
INVAL           A valid line in the command scope. Tag write that
                invalidates, count decrement, ``STASH_UNREAD`` if marked.
CLEAN_INVAL     A valid line in the command scope. EVICT if dirty, then as
                INVAL.
RECLAIM         A line owned by ``mt_iop_partid``, the highest RRPV among
                them (lowest way among equals), ``mt_iop_way`` ignored. As
                CLEAN_INVAL. Not taken while that PARTID has used its
                downward slack.
SCRUB           A valid line: a data ``SCRUB`` operation for it. The tag
                check of T2 has corrected or invalidated tag errors already.
=============== ===========================================================

The command scope is held on static signals from registers in bll_maint,
loaded at the register block's GO broadcast and stable while ``mt_cmd_busy``
is set: ``mt_cmd_op`` and ``mt_cmd_scope`` (the ``MAINT_CMD`` fields),
``mt_cmd_partid`` (5 bits in both variants), ``mt_cmd_way``,
``mt_cmd_lo_line`` and ``mt_cmd_hi_line``. In the cycle of bll_maint's
``mt_go`` input they carry that input's command, so ``mt_cmd_busy`` is set
from that cycle, and it falls with bll_maint's ``mt_busy`` input. ``mt_cmd_busy`` stays low for a command whose scope
is empty. RECLAIM carries its PARTID on
``mt_iop_partid``, which is zero for the other operations. While
``mt_cmd_busy`` is set, T4 bypasses every fill pass of a line in scope, for
any ``mt_cmd_op``. With ``SCOPE`` 3 the fill is in scope when its victim way
is ``mt_cmd_way``.

=================== =======================================================
answer              meaning
=================== =======================================================
``mt_rsp_valid``    one-cycle pulse at T4 for each operation
``mt_rsp_acted``    a line was acted on (EVICT, invalidation or scrub)
``mt_rsp_more``     a later way of the set may need action. Send the set
                    again from ``mt_rsp_next_way``
``mt_rsp_next_way`` first way to look at in the next operation on the set
``mt_rsp_retry``    a line needs action but a resource was missing (no
                    writeback-buffer entry, the set locked, or the downward
                    slack). Send the same operation again later
=================== =======================================================

A set is finished when an answer has neither ``more`` nor ``retry``. Every
EVICT record is exempt from tokens in the writeback buffer. bll_maint waits for
the B of the walk's EVICTs through the walk-end snapshot below, so an EVICT
carries no command tag.

Maintenance broadcast and snapshot
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register block drives ``mt_go`` (a pulse at GO), ``mt_busy`` (its
internal busy level, set with ``mt_go``), the latched command (``mt_op``,
``mt_scope``, ``mt_partid`` in 5 bits, ``mt_way``, ``mt_lo_line``,
``mt_hi_line``) and ``scrub_interval`` to every slice from registers. The
slice registers all but ``scrub_interval`` where they enter, so bll_maint
sees each of them one cycle later, which is the first cycle in which the
register-visible ``BUSY`` is set. Each slice answers with a one-cycle
``mt_done`` pulse and a ``mt_reclaim`` level.

=================== =======================================================
signal              meaning
=================== =======================================================
``mt_snap``         bll_maint to bll_mshr, one-cycle pulse one cycle after the
                    last answer of the walk. Loads the MSHR, fill-queue and
                    write-record vectors
``mt_snap_all``     with ``mt_snap``, every busy entry is in scope
``mt_snap_partid``  with ``mt_snap``, otherwise entries of this PARTID are
``mt_drained``      bll_mshr to bll_maint, all three vectors are empty. It
                    reflects the snapshot from the cycle after ``mt_snap``
``q_above_ceiling`` bll_occring to bll_maint, per PARTID, registered,
                    ``V(p)`` > ``C(p)``
=================== =======================================================

Stash
~~~~~

``bll_stash`` keeps the stash occupancy per PARTID. ``stash_inc_*`` and
``stash_dec_*`` come from T4, may come together and change the count at the
end of their cycle. ``ALLOC_LINE`` carries ``mop_stash`` for a stash
allocation, and the fill queue returns it on ``fq_req_stash`` with the fill
pass of that entry.

================== ==========================================================
port               meaning
================== ==========================================================
stash_inc_*        T4 took a stash count for ``partid`` (stash allocation)
stash_dec_*        T4 dropped one for ``partid`` (a mark went, or a stash
                   fill pass installed nothing)
act_stash_quota    active ``STASH_QUOTA``, 16 bits per PARTID
stash_room         5 bits per PARTID, registered. Bit ``k`` is set when
                   occupancy + ``k`` - 2 < quota, formed from the count and
                   quota of the previous cycle
stash_occ          occupancy per PARTID, 16 bits, registered, counter slot 15
================== ==========================================================

The tagpipe reads ``stash_room`` of the requester at T3 and uses bit ``n`` +
2 at T4, where ``n`` is its own stash increments less decrements for that
PARTID in the two decisions before.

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
lb_hit         an MSHR or fill-queue entry holds the line (``lb_idx``), or
               a waiting miss whose hand-over is staged
lb_closed      that entry is a fill-queue entry whose fill pass has been
               decided, or a staged waiting miss. It accepts no merge and
               no target
tgt_full       that entry's read-target list is full
wrec_hit       a write record of the line is valid
wrec_full      the youngest such record still holds full-line data in its
               writeback-buffer entry ``wrec_wbb``. That entry stays
               readable through the next cycle
============== ============================================================

A tag hit takes precedence over the CAM. A tag miss that finds a closed entry
is answered NACK_LINE.

A waiting miss that is not staged is not reported. The MSHR unit keeps its
own T2 compare of the line against the waiting misses and takes the result
to T4 itself, so that an ALLOC_READ or ALLOC_LINE of that line takes the
waiting miss along and a WRITE_THRU of it marks the waiting miss with its
record (see MSHR operations). From T2 to T4 that waiting miss takes no MSHR,
and no younger miss of its PARTID is handed or staged a free in its place.

MSHR levels
~~~~~~~~~~~

``mshr_alloc_ok[p]`` says that an ALLOC_READ for PARTID p would succeed in
this cycle. It is low while p has a waiting miss, so that p's new misses
queue behind it, unless p holds its own hand-overs after a refusal for a
write record (see below). ``mshr_wait_ok[p]`` says the same for
ALLOC_WAIT: ``used(p)`` <= ``CAP(p)`` with the cap in force during a
rebuild, and a free wait-queue entry, or three free entries if p already
has a waiting miss and another PARTID waits or holds after a refusal. The
copy that goes to the tagpipe (``mshr_wait_ok_t4``) is low for every PARTID
while the line at T4 has a waiting miss, because a line has at most one.
The ingress credit takes ``mshr_wait_ok`` itself. In a
cycle in which a waiting miss takes an MSHR, ``mshr_alloc_ok`` and
``mshr_fq_ok`` are low for every PARTID. ``mshr_fq_ok`` says the same for
ALLOC_LINE (two free fill-queue entries, one of which stays for an MSHR's
move, and a line buffer), ``mshr_wbb_ok`` for WRITE_THRU and EVICT (a
writeback-buffer entry and a write record beyond those reserved for fills).
``mshr_wbb_free`` is the entry that EVICT will use. All of them account for
every ``mop`` of earlier cycles, except that a wait-queue entry freed by a
hand-over counts as free one cycle later. ``mshr_line_event`` pulses when a
fill-queue entry retires, a target list shrinks, or (one cycle later) a
waiting miss gets its MSHR.

``mshr_fq_force`` is a registered flag, set while the fill queue holds 6 or
more of its 8 entries. While it is set, the tagpipe grants fill passes ahead
of the ingress, as the architecture document describes in Sharing the slice
between PARTIDs, T0 sources and fill passes.

``mshr_alloc_avail`` gives for every PARTID, in 3 bits, the number of
ALLOC_READs it could still take plus the wait-queue entries it could still
take, saturating at 7. The first is the least of its room below its cap, its
unused reservation plus the free MSHRs beyond all unused reservations, and
the free MSHRs. The second is the free entries, or those beyond two if the
PARTID already waits, and zero above its cap. It is registered from the
counts of the previous cycle, so it trails ``mshr_alloc_ok`` by one cycle.

``mshr_refuse_valid`` pulses at T4 for every read answered NACK_MSHR, with
the PARTID on ``mop_partid``. ``mshr_refuse_record`` is set with it when
``mshr_wait_ok_t4`` of the PARTID was set, so a write record of the line was
the only reason. The MSHR unit treats a refusal whose line has a waiting miss
in the same way when ``mshr_wait_ok`` of the PARTID was set. A refusal of a PARTID below its cap holds the hand-overs and
takes of every other PARTID above its reservation, and one for a record also
holds the PARTID's own. A hold ends when a read of the PARTID is accepted
with ALLOC_READ or ALLOC_WAIT, or at the end of the 64-cycle epoch after the
one in which it was last set. A hold of a PARTID that has a waiting miss or
is at its cap holds nothing.

MSHR operations
~~~~~~~~~~~~~~~

``mop_*`` is issued at T4, at most one a cycle, and is never refused.

============ ==============================================================
op           effect
============ ==============================================================
ALLOC_READ   New MSHR and line buffer for ``line`` and ``partid`` with read
             target ``handle`` and its ``rows``. A waiting miss of the line
             leaves the queue and becomes the second read target. With ``copy`` the line is
             copied from writeback-buffer entry ``copy_wbb`` and no memory
             read is sent.
             Otherwise the memory read is sent once no write record of the
             line is valid.
ALLOC_LINE   Full-line write miss. A line buffer takes ``wdata`` and goes
             straight to the fill queue, dirty and full. A waiting miss of
             the line leaves the queue and becomes its read target.
ADD_READ     Add read target ``handle`` with its ``rows`` to entry ``lb``.
MERGE_WRITE  Merge ``wdata`` under ``mask`` into entry ``lb``. Merged bytes
             take precedence over memory data arriving later.
WRITE_THRU   Partial write miss. A writeback-buffer entry and a write record
             take the line, ``wdata`` and ``mask`` for memory. A waiting
             miss of the line is marked with the record, which then goes
             to memory without a token. A marked miss is not staged, and
             the MSHR it gets sends its read after that record's B.
FILL_DONE    The fill pass of entry ``lb`` is decided and the entry closes.
             ``installed`` with ``way``. With ``victim_dirty`` the fill's
             credit ``wbb`` becomes the writeback of ``victim_line`` owned by
             ``victim_partid`` and the data unit fills it. Without it the
             credit returns. A bypassed fill with merged writes sends the
             whole line (memory data under the merged bytes) to memory on its
             credit. A failed fill sends only the merged bytes, with strobes.
EVICT        Maintenance eviction of dirty ``victim_line`` into ``wbb``.
ALLOC_WAIT   Read miss with no MSHR, fill-queue entry, waiting miss or
             write record of its line, whose PARTID may not allocate but
             may wait. The miss waits with ``handle`` and ``rows`` until
             it gets an MSHR and line buffer as at ALLOC_READ. The tagpipe
             answers ACCEPT.
============ ==============================================================

``mop_rows`` is the request's ``rows`` and is looked at only with
ALLOC_READ and ADD_READ. It is never zero there, because every burst that is
issued reads at least one row. A FIXED burst has one beat and reads the row
of its start address. The fill-queue entry serves its read targets from the
line buffer after FILL_DONE. A target is served when its last row has been
read from the line buffer. The entry retires when its targets are served,
``dt_fill_done`` has arrived if the line was installed, and its write-through
copy has been written into the writeback buffer if it has one. Until it
retires, a lookup of its line that misses the tags gets ``NACK_LINE``, also
when its fill installed the line.

Fill queue to ingress
~~~~~~~~~~~~~~~~~~~~~

``fq_rd_*`` is a valid/ready channel that carries the rows of the read
targets to the ROB, one row a cycle. The ingress takes a row into a skid
buffer and writes it in a cycle without a data-unit beat.

============== ============================================================
field          meaning
============== ============================================================
handle         ROB index of the target
beat           row of the line. Only rows set in the target's ``rows`` are
               sent, each once, in ascending order
data           the row, with merged bytes over memory data
err            the line buffer had a memory error or poison in any row
============== ============================================================

The rows of one target come one after another with no other target's rows
between them. With every row it writes, the ingress also marks the rows that
the entry does not read as present, so the entry is complete once its last
row is written.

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
``mr_take_partid``. An MSHR handed to a waiting miss in the cycle of its free
is pending from the next cycle.

A hand-over can instead be staged at the memory port, so that the waiting
miss's read goes out with the last R beat of the line before it.
``port_r_stage`` is set in a cycle whose R handshake at the port
(``m_axi_rvalid`` and ``m_axi_rready``) is the second-to-last beat of its
burst, counted per RID, and ``port_r_mshr`` is that beat's RID. The MSHR unit
answers in the same cycle with ``mr_stage``, ``mr_stage_line`` and
``mr_stage_partid`` when all of these hold:

* the oldest waiting miss of MSHR k's PARTID (k = ``port_r_mshr``) is eligible
  for a hand-over by the rules of the interface specification, MSHR
  reservations, as registered in the cycle before, and no take of this
  cycle picks it. When another MSHR of that PARTID is handed over in this
  cycle (not a staged one), the second oldest waiting miss takes its place,
  eligible by the same rules,
* no other stage is held, except one whose MSHR is handed over in this cycle,
* the fill queue has a free entry, which is reserved for k, or three free
  entries when another MSHR may move to the fill queue in this cycle,
* ``mr_stage_ok`` of the PARTID is set.

``mr_stage_ok[p]`` is set by the egress while its staging register is empty
and p's read bucket holds two tokens, so that a stage and a take of p in one
cycle can both be charged. The egress charges the stage to p's read bucket in
the stage cycle. It loads its AR register from the staging register (line,
ID k, PARTID) in the cycle of the last R handshake of RID k at the port, so
ARVALID rises in the next cycle. If the AR register is busy then, the staged
read is loaded in the first cycle in which it is free, and no take is made in
that cycle. Beats of other RIDs may come between the two beats of k.

The MSHR unit holds the stage until the last beat of k reaches it on
``mem_r``. In that cycle MSHR k moves into the reserved fill-queue entry,
ahead of an MSHR waiting for an entry, and is reloaded with the staged miss's
line, PARTID, snapshot bit, a line buffer and its read target, already issued.
No count changes. The staged miss is claimed from the stage on, so no take or
other hand-over picks it, and reset clears the stage and the reservation.
``mw_urgent[p]`` marks writes that a miss is waiting on, or a full writeback
buffer while ``mw_id_free`` is set, and these go to memory without tokens.

Writes are granted a cycle ahead of the take, so that neither unit has the
other's logic in front of its own registers. The egress grants PARTID p from
``mw_pending`` and ``mw_urgent`` in cycle N and registers the grant.
``mw_take`` and ``mw_take_partid`` come from that register in cycle N+1, when
the MSHR unit takes one of p's records as they stood in cycle N, an urgent one
first if p had any then. It keeps the ready and urgent vectors of cycle N in
registers for this. A record that a miss links to in cycle N, or that stops
being urgent because the buffer is no longer full, is therefore taken with the
class of cycle N, which is the class the egress granted. The
MSHR unit registers the record, so ``mw_wrec``, ``mw_wbb``, ``mw_line`` and
``mw_mask`` are valid in cycle N+2 and are not looked at otherwise. The taken
record still shows in ``mw_pending`` in cycle N+1, so the egress leaves p out
of the write arbitration in that cycle. A record that is pending stays
pending until it is taken, so p always has a record to hand over in cycle
N+1. The bucket of p is charged in cycle N, and a grant counts as urgent
(no token, no charge, ``ev_unregulated`` later) when any PARTID with a
pending record was urgent in cycle N, the one held out included. While only
the held-out PARTID is urgent, nothing is granted in that cycle, so a
regulated write never goes between two exempt writes of one PARTID.

The egress grants only while it has room for the record. The AW queue holds
four writes, and a grant in cycle N counts against it from cycle N, together
with the grant of cycle N-1 whose record has not arrived yet. Granted writes
therefore wait in the egress while AWREADY is low or no write ID is free, at
most four of them, each already charged to its bucket.

The buckets take ``RATE``, ``BURST`` and ``UNLIMITED`` from ``act_fill_bw``
and ``act_wb_bw`` of the configuration stop in every cycle. From the cycle
its record arrives, the egress reads a write's rows through ``wbb_rd`` (data
one cycle later) into a three-beat queue, sends AW with WSTRB from
``mw_mask``, and pulses ``wbb_release`` after the last W handshake. A W beat
goes no earlier than the cycle in which its write's AWVALID rises, so a
write that waited for a write ID sends its first beat with the AW. RREADY
and BREADY stay high. Every R beat goes to ``mem_r`` with its beat number
counted per RID.

The egress owns the 64 write IDs. A write is placed on AW (AWVALID rises
for it) when it is at the head of the AW order and a write ID is free, and
it takes the lowest free ID in that cycle. It keeps that ID under AWVALID
until the AW handshake, even if a lower ID frees meanwhile. The ID is free
again from the cycle after the write's B handshake, so an ID answered in
cycle b can carry the waiting write in cycle b + 1. AWID is picked from the
registered free vector. The egress writes the record index into its table
of IDs when the write is placed, and reads it for a B in the B handshake
cycle, before the ID can be placed again. ``mem_b`` then reports the B one
cycle later with ``mem_b_wrec``, the record that the ID carried.
``mw_id_free`` is a registered flag, set while at least one write ID is
free.

``ev_writeback`` counts each memory write for its PARTID, and
``ev_unregulated`` pulses with it for a write that went without a token.

Record indices pass between the units in ``BLL_WREC_IDX_W`` (7) bits. The
slice has 96 records in srv and 64 in edge (bll_top parameter
``NUM_WREC``).

Configuration stop
~~~~~~~~~~~~~~~~~~

The stop has no shadow. ``cfg_shadow`` is the register block's shadow of
PART_CFG, one row of 154 bits per PARTID (PARTID ``p`` at bits ``p`` x 154
upward), and ``cfg_shadow_bind`` its shadow of UMON_BIND, 6 bits a monitor. A
row packs, from bit 0 up: guarantee (19), ceiling (19), MSHR reserve (7), MSHR
cap (7), ``FILL_BW`` (32), ``WB_BW`` (32), stash quota (16), weight (8), read
cap (8) and write cap (6). ``cfg_apply`` copies both into the active copy in
the same cycle in every stop, and ``act_apply`` pulses when the new values are
out. Both buses are stable from the GO of a COMMIT until its apply.

``cfg_rd_valid`` asks slice ``cfg_rd_slice`` for the register at
``cfg_rd_addr``, which answers two cycles later with one ``cfg_rd_ack`` pulse
and data. ``ev_valid[k]`` adds one to counter k of ``ev_partid[k]``. The
requester kinds (READ_HIT, READ_MISS, WRITE_HIT, WRITE_MISS, FILL, BYPASS,
NACK and STASH_FALLBACK) that are valid in one cycle must carry one PARTID,
which the checker asserts. The tagpipe never drives the WRITEBACK and
UNREGULATED counters, which the egress owns. The OCCUPANCY and VIEW slots read
the ``occupancy`` and ``view`` levels of the ring stop.

Error entries from the tagpipe, the data unit and the MSHR unit are queued in
the stop and sent to the register block. An entry that finds the queue full
is dropped and ``err_lost`` pulses.

Occupancy ring stop
~~~~~~~~~~~~~~~~~~~

``bll_occring`` holds the slice's exact count per PARTID, its view and the
quota flags. ``occ_inc`` and ``occ_dec`` come from T4 and may come together.
The count changes at the end of the cycle in which they are asserted.

================== ==========================================================
port               meaning
================== ==========================================================
occ_inc_*          T4 decided an install for ``partid``
occ_dec_*          T4 decided an eviction or invalidation of a line of
                   ``partid``
cfg_apply          the apply pulse, in the cycle the active copies change
act_guarantee      active guarantees, 19 bits per PARTID
act_ceiling        active ceilings, 19 bits per PARTID
ring_in_*          message from the previous slice: ``valid``, ``origin``,
                   ``partid``, ``count`` (16 bits), ``base`` (16 bits)
ring_out_*         message to the next slice, straight from a register
q_at_ceiling       per PARTID, to the tagpipe (see below)
q_alloc_blocked    upward slack used
q_over_ceiling     over ceiling, over guarantee included
q_over_guarantee   over guarantee
q_evict_blocked    downward slack used
occupancy          exact count per PARTID, 16 bits, registered
view               view per PARTID, 19 bits, registered
================== ==========================================================

``bll_top`` connects the ``ring_out`` of slice ``s`` to the ``ring_in`` of
slice ``s`` + 1 and the last slice back to slice 0. Every stop leaves reset
with its own message (PARTID 0, count 0) in its output register, so the ring
always carries ``NUM_SLICES`` valid messages. A stop passes on every message
whose origin is another slice. When its own message is at ``ring_in`` in cycle
``k`` (sent in cycle ``k`` - ``NUM_SLICES``), it takes the count as
acknowledged and loads its next message, which is at the next stop's input in
cycle ``k`` + 1.

The cycle-level rules, with ``L(x)`` the count during cycle ``x`` (all
decisions before ``x``):

* The PARTID sent in cycle ``k`` is the one with the largest ``|L(k-3) -
  P|``, where ``P`` is the count last sent for that PARTID, saturated at 31,
  lowest PARTID on ties. The message carries ``L(k)``, and as its base the
  ``P`` of the sent PARTID as in cycle ``k`` - 1.
* The waiver holder of cycle ``k`` - 1 is sent instead when ``|L(k-1) - P|``
  of that PARTID, saturated as above and with ``P`` as in cycle ``k`` - 1, is
  more than 8.
* The holder in cycle ``x`` + 1 is formed from the flag registers of cycle
  ``x``. It moves when the holder's ``L - A_lo`` >= 2 test is clear, to the
  lowest other PARTID whose far below and ``L - A_lo`` >= 2 tests are both set.
  It is PARTID 0 out of reset.
* ``cfg_apply`` in cycle ``c`` selects the at ceiling threshold less 3 x
  ``MARGIN`` for the flags of cycles ``c`` + 3 to ``c`` + 2 x ``NUM_SLICES`` +
  10.
* A message received in cycle ``r`` adds its count less its base to
  ``view`` from cycle ``r`` + 2.
  ``view`` takes a T4 change in the next cycle, like ``occupancy``.
* The flags in cycle ``x`` + 1 are formed from ``view``, ``occupancy`` and the
  thresholds of cycle ``x``. The slack references ``A_lo`` and ``A_hi`` of a
  send or return in cycle ``k`` are in use from cycle ``k`` + 2.
* Thresholds follow the active values one cycle late. ``q_over_ceiling`` and
  ``q_over_guarantee`` are held low in the apply cycle and the two after it.

The tagpipe reads the flags at T3 and uses them at T4. It masks an owner's
lines out of the over ceiling and over guarantee classes when
``q_evict_blocked`` of the owner is set, and treats the requester as at
ceiling when ``q_alloc_blocked`` is set. The configuration stop serves
``occupancy`` and ``view`` as counter slots 0 and 13.
Utility monitors
~~~~~~~~~~~~~~~~

``bll_umon`` taps the tagpipe's counter events. A demand access accepted at
T4 raises one of the ``ev_valid`` bits ``READ_HIT``, ``READ_MISS``,
``WRITE_HIT`` and ``WRITE_MISS`` with its PARTID in ``ev_partid``, and the
tagpipe drives the line of the T4 request on ``ev_line``. At most one of the
four bits is set in a cycle. The other event bits are ignored.

The register block pulses ``cfg_epoch`` in the cycle after each epoch
boundary cycle, which is also the cycle of ``cfg_apply`` when a COMMIT applies
at that boundary. The stop registers it to ``act_epoch``, so the monitors see
the pulse in the same cycle as ``act_apply`` and the new ``act_umon_bind``.

Counting follows from the pipeline stages. For a T4 event in cycle ``c``:

- the access is matched against the bindings of cycle ``c`` + 1, and it is
  pushed into the queue or dropped (and ``DROP`` counted) in that cycle;
- with no earlier sample in the queue, its hit or miss counter is updated in
  cycle ``c`` + 4, and each sample queued ahead of it adds a cycle;
- an ``act_epoch`` pulse in cycle ``e`` copies every counter including its
  update in cycle ``e``.

Because ``act_epoch`` comes two cycles after the boundary cycle ``b``, an
access decided at T4 in cycle ``b`` - 2 or earlier, with an empty queue, is
in the snapshot of the ending epoch. One decided in ``b`` - 1 or later is
counted in the next epoch. When ``act_umon_bind`` of a monitor changes in
cycle ``e``, its samples still in the queue, U0 or U1 are discarded. With
an empty queue these are the accesses decided in cycles ``b`` - 1 and ``b``.
Accesses decided from ``b`` + 1 on are matched against the new binding.

Snapshots are read in two ways. The stop answers a slice-window read at
offset 0xC00 + 0x80m + 4k from ``bll_umon``, which returns entry ``k`` of
monitor ``m`` (address bits [9:7] and [6:2]) one cycle after ``cfg_rd_addr``.
The register block forwards these reads like the counter reads. The
partition controller uses the read-out bus below, which ``bll_top``
broadcasts to every slice.

======================= ======= =============================================
signal                  width   meaning
======================= ======= =============================================
``umon_rd_valid``       1       request, to every slice
``umon_rd_monitor``     3       monitor m
``umon_rd_entry``       5       0 to 15 hits at that position, 16 misses, 17
                                dropped samples. 18 to 31 read 0
``umon_rd_data``        32      per slice, the snapshot value
======================= ======= =============================================

A slice answers a request of cycle ``t`` on ``umon_rd_data`` in cycle
``t`` + 2, with no valid bit and no backpressure. A request can be made every
cycle. The data carries no meaning in cycles that answer no request. The
answer reflects an ``act_epoch`` pulse in cycle ``t`` or earlier, so a
request made two or more cycles after the boundary cycle reads the snapshot
of the epoch that has just ended.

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

Partition controller
~~~~~~~~~~~~~~~~~~~~

``bll_pctl`` is wired in ``rtl/core/bll_top.v`` (srv only). Its register
port, its update port and its inputs come from ``bll_regs``, and its read-out
bus goes to every slice's ``bll_umon``.

=================== ==== ===================== ============================================
port                dir  width                 meaning
=================== ==== ===================== ============================================
pctl_reg_valid      in   1                     APB access to 0x00200-0x003FC, one pulse
pctl_reg_write      in   1                     the access is a write
pctl_reg_addr       in   8                     word address, APB address bits [9:2]
pctl_reg_wdata      in   32                    write data
pctl_reg_strb       in   4                     write strobes
pctl_reg_rdata      out  32                    read data, registered, in the next cycle
pctl_reg_err        out  1                     with the data: address not in the map, or a
                                               write to an RO register (PSLVERR)
epoch_boundary      in   1                     the epoch counter's boundary pulse
inst_count          in   NUM_PARTIDS x 32      ``INST_COUNT`` of every PARTID
part_weight         in   NUM_PARTIDS x 8       active ``WEIGHT`` of every PARTID
umon_bind_active    in   8 x 6                 ``{ENABLE, PARTID}`` of each active binding
umon_rd_valid       out  1                     read-out request
umon_rd_monitor     out  3                     monitor to read
umon_rd_entry       out  5                     0-15 hits at a position, 16 misses, 17 dropped
umon_rd_data        in   NUM_SLICES x 32       every slice's answer, ``UMON_RD_LAT`` cycles
                                               after the request
upd_req             out  1                     the update engine wants the configuration bus
upd_grant           in   1                     level, the bus is the controller's from the
                                               next cycle until ``upd_req`` falls
upd_wr_valid        out  1                     shadow write of a full word
upd_wr_addr         out  ``BLL_APB_ADDR_W``    APB address of a ``GUARANTEE`` or ``CEILING``
upd_wr_data         out  32                    the word
upd_go              out  1                     GO of the update, ``upd_req`` falls with it
commit_pending      in   1                     ``COMMIT.PENDING``
commit_rejected     in   1                     ``COMMIT.REJECTED``
cfg_apply           in   1                     the apply pulse of an accepted COMMIT
pctl_enable         out  1                     ``PCTL_CTRL.ENABLE``
pctl_done           out  1                     pulse, sets ``IRQ_STATUS.PCTL_DONE``
=================== ==== ===================== ============================================

``bll_regs`` raises ``upd_grant`` only while ``commit_pending`` is clear and
no APB access is in progress, and keeps it high through the cycle of
``upd_go``. It falls in the next cycle. It forwards
``upd_wr_*`` and ``upd_go`` to the shadow as it would an APB write. The controller issues its words on
consecutive cycles after the grant. A controller GO is known to be applied at
the next ``cfg_apply`` and rejected when ``commit_pending`` falls without one.
``bll_regs`` uses ``pctl_enable`` and ``umon_bind_active`` to refuse software
writes to the owned ``GUARANTEE`` and ``CEILING`` words. Its ``epoch_pulse``
output drives ``epoch_boundary``. It is high in each boundary cycle, the cycle
in which ``INST_COUNT`` and a pending COMMIT take their new values, and low
when an ``EPOCH_LEN`` write restarts the epoch instead. In edge ``bll_top``
has no controller, and ``bll_regs`` refuses the whole controller range
without forwarding it. ``UMON_RD_LAT`` is
set by the monitors in ``bll_defs.vh``.

The unit testbench drives ``bll_pctl_harness`` (``dv/unit/pctl``), which
holds the controller and a model of the slices' read-out. The harness has
every port of ``bll_pctl`` except ``umon_rd_data``, which it produces itself
from a table of 8 slices by 8 monitors by 18 entries. Each slice answers a
request from its own part of the table ``UMON_RD_LAT`` cycles later, entries
18 to 31 read 0, and cycles that answer no request carry 0xA5A5A5A5. The test
loads the table one word a cycle and plays the register block's side of the
update port.

============== ==== ===== ==================================================
port           dir  width meaning
============== ==== ===== ==================================================
tbl_wr_valid   in   1     write one table word
tbl_wr_slice   in   3     slice
tbl_wr_monitor in   3     monitor
tbl_wr_entry   in   5     entry, 0 to 17
tbl_wr_data    in   32    the slice's snapshot value
div_start      in   1     start a division on a second, free-standing divider
div_dividend   in   64    dividend, taken with ``div_start``
div_divisor    in   32    divisor, taken with ``div_start``
div_busy       out  1     the divider is stepping
div_done       out  1     one pulse with the quotient
div_quotient   out  32    ``DIV(dividend, divisor)``, held until the next start
============== ==== ===== ==================================================

The divider pulses ``div_done`` one cycle after ``div_start`` when it
saturates (zero divisor or a quotient of 2^32 or more) and 33 cycles after
it otherwise. A start is taken only while the divider is not busy. The
register port answers every ``pctl_reg_valid`` in the next cycle, with
``pctl_reg_rdata`` 0 for a write, so ``PCTL_*`` reads need no other
handshake.
