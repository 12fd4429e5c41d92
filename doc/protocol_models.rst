Protocol models
===============

The ordering and replay rules of a slice are checked in two Murphi models
before the RTL of bll_tagpipe, bll_mshr and bll_ingress is written. The
message model (``model/bll_protocol.m``) treats T4 as one atomic decision and
looks at everything around it: the ingress with its per-ID order and retries,
the MSHRs and fill queue, the writeback buffer and write records, and a memory
whose read and write channels reorder freely. The pipeline model
(``model/bll_tagpipe.m``) runs the tagpipe cycle by cycle for one set, with
the two-entry ingress holder and the other sources in front of T0, the tag
array, the bank's tag-write queue, the tables that T3 and T4 read, and the
data bank's read and update queues. Both are built at the smallest size at
which requests collide. They also cover a maintenance command over one line
and stash writes, so that the rules of bll_maint and bll_stash are fixed
before their RTL.

``make model`` generates C with rumur, compiles it with ``cc -O2 -mcx16`` and
runs it. A model exits non-zero on a failed invariant or assertion, a read of
an undefined value, or a deadlock, and zero when clean. The pipeline model
runs twice, once as written with the earlier same-set interlock, in which
every request holds its set (``SHARED_READS`` 0), and once with the
shared-read interlock of the architecture document (``SHARED_READS`` 1),
which the RTL now has. The message model also runs twice, once as written
and once with one ID of three requests and both lines resident at the start
of every round (``NUM_IDS`` 1, ``NUM_SEQ`` 3, ``RESIDENT`` 1), which is the
smallest size at which two refusals of one ID wait at once. These copies are
made by the make target, which fails if a setting changes nothing in the
source.

The three-request setting then runs a third time with ``FIX_BLOCKED_ALL`` at
0, the blocked bit that keeps one sequence number. That run must stop with
the assertion that writes of one ID took effect out of AW order, and the
make target fails if it runs clean or stops on anything else. This keeps the
check from passing unnoticed if a later change to the model hides the case.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - item
     - message model
     - pipeline model
   * - AXI IDs, requests per ID
     - 3, 1, and 1, 3 for two refusals of one ID (2, 2 for the other per-ID
       order rules)
     - 3, 1 (2, 2 for the per-ID order rules and the stash mark)
   * - lines resident at the start of a round
     - none, or both clean in the run of 1, 3
     - none
   * - partial writes waiting for their check
     - 2, each locking its own line
     - 1, locking the set
   * - PARTIDs
     - one per ID, MSHR cap 1 each
     - one per ID, no cap
   * - lines, sets, ways
     - 2, 1, 2
     - 2, 1, 2
   * - MSHRs, targets per entry
     - 2, 2
     - 2, 2
   * - fill-queue entries
     - 1
     - 1
   * - writeback entries, write records
     - 2, 2
     - records only, 2
   * - tagpipe
     - up to two requests in flight between ingress and T4
     - two-entry ingress holder, fill holder of 1, T0 to T4, tag-write queue
       of 4, priority at 2
   * - same-set interlock
     - not modelled (T4 is atomic)
     - built and shared-read, one run each
   * - T0 source order
     - not modelled
     - internal operations, then ingress and fills with fill forcing (the
       fill-queue level flag a free input) and aging after 3 and 4 lost
       cycles
   * - data bank
     - not modelled (a hit's data is served at T4)
     - one bank, read and update queues of 2 each, stop at T0 by free room
   * - data
     - two words a line, each holding the serial number of the last write
     - one serial number a line
   * - replacement state
     - not modelled
     - one bit per way (near or far)
   * - maintenance
     - one command a round, started at any point: clean, invalidate or clean
       and invalidate of one line
     - the same
   * - stash
     - any whole-line write miss may go through to memory, as a stash write
       over its quota does
     - stash writes as a fourth kind of request, the stashed mark and a stash
       count per PARTID

Requests are made up as the check runs. Each is a read, a full-line write
or a partial write to either line, and in the pipeline model also a stash
write. In the message model a partial write writes word 0. IDs and lines,
and in the message model MSHRs and write records too, are scalarsets, so
states that differ only by their names are counted once. When every request has completed and every
table is empty, the model starts over, so a state with nothing left to do is
not taken for a deadlock. With ``RESIDENT`` 1 every round starts with both
lines resident clean.

.. list-table:: Results of ``make model``
   :header-rows: 1

   * - model
     - states
     - rules fired
     - time (8 threads)
   * - message model
     - 2,172,664
     - 7,980,643
     - 124 s
   * - message model, one ID of three requests (``NUM_IDS`` 1, ``NUM_SEQ``
       3, ``RESIDENT`` 1)
     - 3,705,961
     - 12,446,125
     - 171 s
   * - the same with the blocked bit of one sequence number
       (``FIX_BLOCKED_ALL`` 0), which must fail
     - 230,753 when the write order assertion fired
     - 556,303
     - 8 s
   * - pipeline model, built interlock (``SHARED_READS`` 0)
     - 1,524,449
     - 4,486,922
     - 111 s
   * - pipeline model, shared reads (``SHARED_READS`` 1)
     - 1,477,629
     - 4,358,882
     - 96 s

The times were taken with ``make model`` on an 8-thread machine shared with
other builds, at a load between 30 and 35. The whole target took 10 minutes
with the compiles. Expect the times to vary by a factor of five with the
load. In four runs the copy with ``FIX_BLOCKED_ALL`` 0 stopped at between
230,753 and 1,004,296 states (8 to 43 s), because a multi-threaded run that
stops reports the states its threads had explored by then.

When a waiting check still stopped T4 for both lines, the message model had
2,172,628 states. With a lock per line it has 2,172,664 with one lock or
two, because three requests of different IDs cannot leave two partial
writes waiting on resident clean lines. Before the holder, the T0 source
order and the bank queues were added, the pipeline model had 685,206 states
with shared reads.

Adding maintenance multiplied the state count many times over, because the
command may start at any point of a round. At two requests per ID neither
model finished within the five-minute limit with every feature on, so
``make model`` runs three IDs of one request each, which keeps every
collision of up to three requests. The larger runs below were made with the
constants changed as listed, with two or three threads on the same shared
machine (load between 35 and 65). A run that was stopped found no error up
to the state count given, which is not a proof. The runs of the earlier
pipeline model were made before the holder, the T0 source order and the
bank queues were added, and with shared reads.

.. list-table:: Other runs
   :header-rows: 1

   * - model
     - constants changed from the defaults
     - result
   * - message model
     - ``NUM_IDS`` 2, ``NUM_SEQ`` 2, ``MAINT`` 0, ``STASH`` 0 (the earlier
       default, with no command and no stash)
     - 3,661,479 states, clean, the same count as before maintenance and
       stash were added (876 s with two threads)
   * - message model
     - ``NUM_IDS`` 2, ``NUM_SEQ`` 2, ``ECC_ERRORS`` 0
     - stopped after 10 minutes at more than 6 million states, no error.
       This run still kept a ghost bit per write for its B, which the
       model now derives from the request table
   * - message model
     - ``NUM_IDS`` 2
     - 52,700 states, clean
   * - message model
     - ``NUM_IDS`` 1, ``NUM_SEQ`` 3, ``RESIDENT`` 1, ``NUM_LOCKS`` 1,
       ``FIX_BLOCKED_ALL`` 0
     - 3,579,239 states, clean (70 s with eight threads), so the old
       blocked bit fails only with two checks waiting at once
   * - pipeline model
     - ``NUM_IDS`` 2, ``NUM_SEQ`` 2, ``MAINT`` 0
     - 2,148,358 states, clean, 530 s with two threads
   * - pipeline model
     - ``NUM_IDS`` 2, ``NUM_SEQ`` 2, ``MAINT`` 0, ``SHARED_READS`` 1
     - 2,157,123 states, clean, 540 s with two threads
   * - earlier pipeline model
     - ``NUM_IDS`` 2, ``NUM_SEQ`` 2, ``MAINT`` 0
     - 886,032 states, clean, 118 s with two threads
   * - earlier pipeline model
     - ``NUM_IDS`` 2, ``NUM_SEQ`` 2, ``STASH`` 0
     - stopped after 18 minutes at 6.9 million states, no error
   * - earlier pipeline model
     - ``NUM_IDS`` 2, ``NUM_SEQ`` 2
     - stopped after 21 minutes at 7.3 million states, no error
   * - earlier pipeline model
     - ``NUM_IDS`` 4
     - stopped after 12 minutes at 4.1 million states, no error. With
       ``FIX_STASH_CLEAR_PASS`` at 0 the stash mark case comes back after
       682,797 states
   * - earlier pipeline model
     - ``NUM_IDS`` 2
     - 36,824 states, clean

Each rule of the pipeline model was switched off once more on the extended
model, at reduced sizes with two threads, and each run failed again. The
first failing check can differ from the one the earlier model reported,
because the holder and the bank change the shortest trace.

.. list-table:: Counterexamples replayed on the extended model
   :header-rows: 1

   * - constant at 0
     - other constants changed
     - first failure
   * - ``FIX_QUEUE_INTERLOCK``
     - ``MAINT`` 0, ``STASH`` 0
     - line lost while its partial write waits for the check, 11,661 states
   * - ``FIX_ECC_LOCK``
     - ``MAINT`` 0, ``STASH`` 0
     - line lost while its partial write waits for the check, 15,851 states
   * - ``FIX_FILL_CLOSE``
     - ``MAINT`` 0, ``STASH`` 0
     - read returned data older than its serialization, 26,780 states
   * - ``FIX_BLOCKED_BIT``
     - ``NUM_IDS`` 2, ``NUM_SEQ`` 2, ``MAINT`` 0, ``STASH`` 0
     - writes of one ID took effect out of AW order, 156,010 states
   * - ``FIX_RRPV_FORWARD``
     - ``SHARED_READS`` 1, ``MAINT`` 0, ``STASH`` 0
     - replacement row at T4 is out of date, 5,429 states
   * - ``FIX_STASH_CLEAR_PASS``
     - ``SHARED_READS`` 1, ``NUM_IDS`` 4, ``MAINT`` 0
     - stash count matches the marked lines (invariant), 82,624 states
   * - ``FIX_BANK_BEHIND_UPDATE``
     - ``NUM_IDS`` 2, ``MAINT`` 0, ``STASH`` 0
     - read hit a way that holds another line, 516 states
   * - ``FIX_BANK_READ_FIRST``
     - ``MAINT`` 0, ``STASH`` 0
     - hit read returned other data than its T4 pass, 2,493 states
   * - ``FIX_BANK_MARGIN``
     - ``MAINT`` 0, ``STASH`` 0
     - bank update queue overflow, 7,611 states
   * - ``FIX_OLDER_RESERVATION``
     - ``SHARED_READS`` 1, ``NUM_IDS`` 1, ``NUM_SEQ`` 2, ``MAINT`` 0,
       ``STASH`` 0
     - deadlock, 32 states (clean with the rule, 1,436 states)

``FIX_CLEAN_BYPASS`` was not replayed in the pipeline model. With two IDs of
one request, ``FIX_BANK_MARGIN`` at 0 runs clean (1,344 states), because
two requests cannot bring three operations.

The message model
-----------------

A request passes through these steps: the ingress issues it into the tagpipe,
T4 decides it, and the ingress returns its response in ID order. T4 does what
the architecture document lists in Request flow and Ordering and hazards: hit,
merge into an MSHR or an open fill-queue entry, MSHR allocation, full-line
allocation with a victim, write-through, bypass or NACK. The victim is any way
of the set, or a bypass when the requester owns no way of the set, so every
quota outcome is covered without modelling the quotas.

Behind T4, an MSHR either copies the youngest matching write record (while
its writeback entry still holds a full line, pinning it) or waits until no
record for the line is valid and then reads memory. Memory answers with data
or with an error. A fill takes a writeback credit, makes its pass through T4,
installs or bypasses, and retires after serving its read targets. A write
record goes to memory behind any older record of its line, and its writeback
entry frees when the W data is sent.

ECC is a free choice at the point where the data unit would find it: a read
hit may see an uncorrectable word, and so may the old word under a partial
write to a clean line. The first sends the read back to retry and queues an
invalidate pass, the second locks its line until its check ends. Two such
checks may wait at once, on the two lines, and every other request of a
locked line waits at T4.

T4 keeps a refusal list for each ID, as the architecture document describes
under Per-ID order, with one bit per sequence number and the oldest as the
head. A NACK for a resource adds its request only to an empty list,
``NACK_ORDER`` adds nothing, and a ``RETRY`` adds its request in sequence
order. Reads and writes of one ID share a slot here, so a read retried
after an uncorrectable word is added like a write's ``RETRY``. With
``FIX_BLOCKED_ALL`` at 0 the list keeps only its oldest number, which is
the blocked bit that the RTL had before.

The pipeline model
------------------

One rule is a clock edge. In each cycle T4 decides from the tag view its
request read at T1, T4's tag or replacement write goes into the tag-write
queue and its data operation into the bank, the bank's tag port is given to
the queue or to a source at T0, and the stages shift. A queued write takes
the port when the queue is half full, when no source is granted, or when a
source waiting at T0 needs it.

T0 chooses among the sources in the order of the architecture document, T0
sources and fill passes. A walk or stash-clear operation goes first. The
ingress holder and the fill holder follow, the ingress first unless the fill
has been eligible and lost four cycles in a row. While the fill-queue level
flag is set the fill goes first, unless the ingress has been eligible and
lost in three cycles. The model holds one fill-queue entry, so the flag, which
stands for the fills of other sets, is a free input of each clock. The
holder grants its older entry if it is eligible, and otherwise the younger
one when it is eligible and of another ID slot. Lock passes are not a T0
source here, because the bank's merge writes the dirty bit itself. Between
edges the ingress may load a free holder entry, memory may answer and the
bank may start an operation, in any order.

A source is eligible when the interlock lets it go and the bank has room.
With ``SHARED_READS`` 0 every source waits while T1 to T4 hold anything,
the tag-write queue holds anything or a partial write to a clean line waits
for its old-word check. With ``SHARED_READS`` 1 this applies to tag writers
only. A read then waits while T1 to T4 hold a tag writer or a request of its
own line, while the queue holds a tag write, during the check, or while a tag
writer waits at T0 (the fill, an internal operation or the older holder
entry). The MSHR, fill-queue and record tables are read at T4, which is safe
because both interlocks keep a second request of the same line out of T1 to
T4.

The data bank has a read queue and an update queue of two entries each.
A hit read goes into the read queue unless an update of its way is queued,
and everything else goes into the update queue. The bank may start the head
of either queue, except that an update waits while a read of its way is
queued. This covers the read-first order and its aging after four reads, as
well as any bank latency. A fill carries the read-out of its dirty victim in
the same operation, and a walk that cleans a line issues a read-out of its
own. The write record of a read-out becomes live when the read-out runs, so
no memory read of the line goes out before. A partial write to a clean line
is a merge in the update queue, and its old-word check is decided when the
merge runs. T0 stops while either queue has fewer free entries than the
requests in T1 to T4 plus the one to be granted.

Every row write carries the whole replacement row of the set, as the RTL
does. A hit sets its way near, an install sets its way far, and the other
ways keep the values the request saw. With shared reads, reads of different
lines may follow each other closely in a set, so a read carries the
replacement row it took at T1 with queued rows applied (the queue bypass),
and T4 copies the row it writes into every younger lookup in T1 to T3 (the
T4 forward). The forward into T1 is the T1 compare against T4's row in the
architecture's Same-set interlock table. Without it the second of two hits
of one set granted three cycles apart would lose the first one's promotion.
With the built interlock the queue holds nothing of the set at a grant and
T1 to T4 hold nothing else, so the row is read from the array and no
forward is needed. In both settings an assertion at T4 checks that the row
a request decides on is the current one.

Maintenance and stash
---------------------

Software may start one command in each round, at any point, for either line.
The command's walk is one operation that enters the tagpipe like an internal
operation and is decided at T4 on the line's set. If the way holding the line
is dirty and the command cleans, the walk takes a writeback entry and a write
record for the line (EVICT) and clears the dirty bit, or invalidates the way
under clean and invalidate. Invalidate alone drops a dirty line, as the
interface document specifies. If no
writeback entry is free, the walk changes nothing and retries once one is.
The walk ends at its T4 decision. ``MAINT_DONE`` is raised when every MSHR
and fill-queue entry of the line that existed at the end of the walk has
retired, and every write record that was valid then, that the walk made or
that one of those fills made has its memory B. While the command runs,
fills, whole-line write misses and stash writes of the line bypass.

At ``MAINT_DONE`` the models check that a line valid at GO is no longer
valid after an invalidating command, and the message model checks that
memory holds every write to the line whose B was returned before GO. A
write counts as acknowledged at GO when its request has already left the
ingress table. The pipeline model writes memory at T4, so there
``MAINT_DONE`` waits only for the MSHRs and fills. When an
invalidate drops a dirty line, the oldest data a later read may return is
reset to what memory will hold once the line's write records have their B.

The message model keeps no stashed mark, because the mark changes nothing at
T4. A stash write that allocates is an ordinary whole-line write there, and
the only new behaviour is that any whole-line write miss may go through to
memory. The pipeline model keeps the mark in the tag and a stash count per
PARTID. A stash write miss installs the line marked, or goes through to
memory when the stash quota is full (a free choice). With ``SHARED_READS``
1 a read hit on a marked line asks for a stash-clear operation on its way,
which enters T0 as a tag writer and clears the mark at T4 if the way still
holds that line marked. With ``SHARED_READS`` 0 the read hit clears the mark
in the tag row it writes, as the earlier RTL did, which is safe only because no
other request of the set can be in T1 to T4 beside it.

Every tag write in the pipeline model now carries the whole tag row of the
set, as the RAM does, built from the row the writer read at T1. Before the
stash was added this made no difference, since every tag writer holds its
set.

Checks
------

.. list-table::
   :header-rows: 1

   * - check
     - message model
     - pipeline model
   * - at most one valid copy of a line in the tags
     - invariant
     - invariant on the tags with queued writes applied
   * - at most one MSHR or open fill-queue entry per line, and none while the
       line is cached
     - invariant
     - invariant
   * - occupancy counters equal the valid lines each PARTID owns
     - not modelled
     - invariant
   * - a read returns data written to its bytes, no older than the data
       serialized before its T4 pass and no newer than the data serialized so far
     - assertion at every read response
     - assertion at every read response
   * - a hit reads or writes the line its tag names; a clean victim holds no
       data newer than memory
     - covered by the read check
     - assertions at T4 and when the bank starts the operation
   * - a hit read returns exactly the data serialized before its T4 pass
     - by construction (data served at T4)
     - assertion when the bank starts the read
   * - a victim read-out takes the last write of the line it evicts
     - not modelled
     - assertion when the bank starts the read-out
   * - a valid way's data, with queued updates applied, is of the line its
       tag names
     - not modelled
     - invariant
   * - no bank queue overflows, and a merge runs under its set lock
     - not modelled
     - assertions at T4 and at the merge
   * - the replacement row a request decides on at T4 is the current one
     - not modelled
     - assertion at T4
   * - writes of one ID to one line take effect in AW order
     - assertion when each write is serialized
     - assertion when each write is serialized
   * - no request reaches T4 older than the head of its ID's refusal list,
       which the list relies on
     - assertion at every T4 decision of a request
     - not modelled
   * - reads return in AR order and B in AW order per ID
     - by construction of the ingress
     - not modelled
   * - after an invalidating command's ``MAINT_DONE``, a line valid at GO
       is not valid
     - assertion at ``MAINT_DONE``
     - assertion at ``MAINT_DONE``, on the tags with queued writes applied
   * - after a cleaning command's ``MAINT_DONE``, memory holds every write
       whose B came before GO
     - assertion at ``MAINT_DONE``
     - not modelled
   * - no writeback is lost, duplicated or older than memory
     - assertion at every memory write (each must bring a newer word and no
       older one)
     - covered by the clean-victim assertion
   * - the stash count equals the marked lines each PARTID owns
     - not modelled
     - invariant
   * - every request completes (no state in which nothing can change while
       work is left)
     - deadlock check
     - deadlock check

The read check covers the rule that a read whose AR follows a B for the same
bytes returns that write's data or newer, because such a read passes T4 after
the write. Progress is checked with rumur's deadlock detection over the finite
request set: a state from which no rule leads anywhere else, including a
parked request that can never be woken, is an error. We tried a liveness
property as well, but rumur's liveness pass was far too slow on the message
model's state space.

What was decided
----------------

These rules were not settled by the architecture document and are fixed here.
Each one marked with a constant can be switched off in the model (set it to 0)
to replay its counterexample. The cases that need two requests of one ID
(``FIX_BLOCKED_BIT``, ``FIX_RETRY_BLOCKS``, ``FIX_COPY_DECOUPLED``) also need
``NUM_IDS`` 2 and ``NUM_SEQ`` 2, ``FIX_BLOCKED_ALL`` needs the three-request
setting of ``make model``, and the stash mark case needs four requests
(``NUM_IDS`` 4 in the pipeline model). ``FIX_RRPV_FORWARD``,
``FIX_STASH_CLEAR_PASS`` and ``FIX_OLDER_RESERVATION`` apply to
``SHARED_READS`` 1 only, and ``FIX_OLDER_RESERVATION`` needs a read and a
write of one ID (``NUM_IDS`` 1, ``NUM_SEQ`` 2 is enough).

.. list-table::
   :header-rows: 1

   * - rule
     - constant
   * - A copy from a pinned writeback entry finishes into the MSHR's line
       buffer and unpins the entry without waiting for a fill-queue entry. The
       last R beat of a memory read is always accepted. The MSHR frees when its
       line moves into the fill queue, which is at the last R beat unless the
       fill queue is full.
     - ``FIX_COPY_DECOUPLED``
   * - A retry after a failed old-word check is reported as NACK reason RETRY
       and sets the ID's blocked bit, like a NACK at T4. A read retried after an
       uncorrectable word on a clean line does the same.
     - ``FIX_RETRY_BLOCKS``
   * - The invalidate that follows a read's uncorrectable word on a clean line
       is its own tagpipe pass, and it invalidates only if the way still holds
       that line clean.
     - ``FIX_INVAL_CHECK``
   * - A closed fill-queue entry matches lookups of its line until it
       retires. A lookup that hits the tags is a hit, and one that misses
       them gets NACK reason LINE, whether or not the fill installed the
       line. The models NACK only for a closed entry that did not install
       (bypass, or a memory error without a whole line of merged writes).
       Their installed fill matches no lookup, which is the same as long as
       the line stays in the tags. The models were not changed for a line
       that is invalidated or evicted while its entry still serves targets,
       and whether they reach that case was not checked. The RTL follows the
       architecture document (Lines in flight).
     - ``FIX_FILL_CLOSE`` covers the bypass half
   * - Read targets of a fill-queue entry are served at retirement from the
       line buffer, which cannot change after the fill pass.
     -
   * - A parked request may retry whenever its resource is free, and a retry
       that loses the race parks again without using anything up. The oldest
       parked request of an ID retries first, younger ones may follow it into
       the pipe, and no new request of the ID is issued while one is parked.
     -
   * - While any maintenance command runs, allocations in its scope bypass,
       for a clean command too.
     - ``FIX_CLEAN_BYPASS``, message
   * - A walk that needs a writeback entry and finds none is refused at T4,
       changes nothing and retries when an entry is free.
     -
   * - A read hit does not clear a stash mark itself. A read hit on a marked
       line asks for a stash-clear operation (one pending per way), which is
       a tag writer and clears the mark, counts the stash hit and lowers the
       stash count only if the way still holds that line marked.
     - ``FIX_STASH_CLEAR_PASS``, pipeline
   * - With shared reads, a tag writer in the younger holder entry does not
       hold back a read in the older one. Only the older entry, the fill
       holder and internal operations reserve the set. In the model a read
       and a write of one ID share a slot, so the younger entry can never
       pass the older. In the RTL the slot compare includes the write bit,
       so the younger writer could pass, and either reading works there.
     - ``FIX_OLDER_RESERVATION``, pipeline
   * - T0 stops for a bank while either of its queues has fewer free entries
       than the requests in T1 to T4 and the one to be granted. The request
       being granted must be counted too.
     - ``FIX_BANK_MARGIN``, pipeline

The rules of the architecture document that the models confirm, each needed
because its counterexample comes back without it:

.. list-table::
   :header-rows: 1

   * - rule (architecture document)
     - constant, model
   * - T0 interlock against queued tag and replacement writes (Ordering and
       hazards)
     - ``FIX_QUEUE_INTERLOCK``, pipeline
   * - set locked at T0 while a partial write to a clean line waits for its
       check
     - ``FIX_ECC_LOCK``, pipeline
   * - queue bypass at T1 and T4 forward of the replacement row, once reads
       share a set (Same-set interlock)
     - ``FIX_RRPV_FORWARD``, pipeline
   * - an operation behind a queued update of its set and way goes into the
       update queue (Sharing the slice between PARTIDs, Data banks, rule 1)
     - ``FIX_BANK_BEHIND_UPDATE``, pipeline
   * - an update does not start while a read of its set and way is queued
       (Data banks, rule 2)
     - ``FIX_BANK_READ_FIRST``, pipeline
   * - per-ID blocked bit at T4 (Ordering and hazards)
     - ``FIX_BLOCKED_BIT``, both
   * - a refusal list per ID slot, in which T4 answers every request of the
       slot but the head ``NACK_ORDER`` (Per-ID order)
     - ``FIX_BLOCKED_ALL``, message
   * - fill-queue entry closed at its fill pass, NACK reason LINE after a
       bypass
     - ``FIX_FILL_CLOSE``, both
   * - youngest matching write record decides (Ordering and hazards)
     - ``FIX_YOUNGEST_RECORD``, message
   * - merged writes go to memory with strobes after a memory read error
       (Memory errors)
     - ``FIX_ERROR_WRITE_THROUGH``, message
   * - allocations in scope bypass while an invalidating command runs
       (interface document, Maintenance)
     - ``FIX_MAINT_BYPASS``, message
   * - ``MAINT_DONE`` waits for the MSHRs and fills in scope that existed at
       the end of the walk, and for the records they make (interface
       document, Maintenance)
     - ``FIX_MAINT_WAIT_FILLS``, message
   * - ``MAINT_DONE`` waits for the B of every write record valid at the end
       of the walk (interface document, Maintenance)
     - ``FIX_MAINT_WAIT_RECORDS``, message

What was found
--------------

Each counterexample below is the shortest the model found. The lines are A
and B in one set, and every test case is written out in the verification
test cases (protocol counterexamples).

*Copy waits for the fill queue* (``FIX_COPY_DECOUPLED``, with ``NUM_WBB``
set to 1). ID 0 and ID 1 read B and share an MSHR. ID 0 writes A whole, which
bypasses and holds the only writeback entry. ID 1 reads A, and its MSHR starts
copying from that entry, pinning it. B's data returns and takes the only
fill-queue entry, which waits for a writeback credit. The copy waits for the
fill-queue entry, so nothing moves. The fix is the first decided rule above.

*Retry does not re-block* (``FIX_RETRY_BLOCKS``). ID 0 issues a partial write
and then a full-line write to A. The partial write hits A clean and is
accepted, which clears the blocked bit. Its old word is uncorrectable, so the
way is invalidated and the write retried. The full-line write then passes T4
first, and the retried partial write lands on top of it.

*Blind invalidate* (``FIX_INVAL_CHECK``). B is clean in the cache. A read of B
by ID 1 finds an uncorrectable word and is retried. Before the invalidate pass
reaches T4, ID 0 writes B whole, which hits and makes it dirty. The
invalidate then drops the dirty line, and the retried read refetches the old
data from memory.

*Queued write ignored at T0* (``FIX_QUEUE_INTERLOCK``, pipeline). B is clean
in the cache. ID 1's partial write hits B and locks the set for its check, and
ID 0's full-line write to A waits at T0. The check passes and B's dirty-bit
write is queued. With only T1 to T4 interlocked, the write to A reads the old
tag the next cycle, evicts B as clean and loses the partial write. A second
trace loses a retried partial write to a way whose invalidation is still
queued.

*Lookup during the check* (``FIX_ECC_LOCK``, pipeline). A full-line write to A
reads the tags while a partial write to A waits for its check. The check
fails and invalidates the way, and the full-line write's dirty-bit write,
decided on the old view, makes the way valid again, so the tags and the
occupancy counter disagree.

*Promotion lost between two reads* (``FIX_RRPV_FORWARD``, pipeline). A
full-line write installs A and its row write drains. A read of A enters T1,
and one cycle later a read of B in the same set follows it, which the shared
reads allow. The read of A hits and queues a row with A's way near. The read
of B decides on the row it read from the bank at T1, which does not have that
promotion, and its own row write would undo it. In the model the assertion at
T4 fires. In the RTL nothing breaks, but A's line would be evicted as if it
had not been used.

*Same-ID writes reordered* (``FIX_BLOCKED_BIT``). ID 0 issues two full-line
writes to B back to back, and the first is NACKed while the second is already
behind it. The second is accepted, and the retry of the first overwrites it.
In the message model the first is NACKed for want of a writeback credit (both
writeback entries hold ID 1's write-throughs of B) and the second takes an
invalid way, which needs no credit. In the pipeline model the first is NACKed
with reason LINE behind a bypassed fill, and the second misses and is
accepted once the fill-queue entry has retired.

*Two late refusals in one slot* (``FIX_BLOCKED_ALL``). A and B are resident
clean. ID 0 issues a partial write W0 to A and a partial write W1 to B, and
both hit and wait for their old-word checks, so the ID's blocked bit is
clear. W0's check fails and W0 is retried. Nothing of the ID is parked at
that moment, so ID 0 issues a whole-line write W2 to B behind the retry.
W1's check then fails too. The bit already holds W0's sequence number,
which is older, so W1's refusal leaves no trace in it. W0's retry misses A,
goes through to memory and clears the bit, and W2 is accepted ahead of W1's
retry, which then lands on top of it. The write order assertion fires
after 0.2 to 1.0 million states, depending on the threads. With the refusal list of the architecture document,
W1's ``RETRY`` puts its sequence number behind W0's, and W2, which is not
the head once W0's retry is accepted, is answered ``NACK_ORDER``. With one lock the old bit runs clean at this
size (3,579,239 states), so the case needs two checks waiting at once, which
the RTL's eight locks allow. This is finding I6 of the design review, and
CE21 of the protocol counterexamples runs it against the tagpipe.

*Write merged after a bypass* (``FIX_FILL_CLOSE``). Two reads of B miss and
B's fill bypasses. A full-line write to B arrives just after the fill pass,
merges into the closed entry and gets B OKAY. Nothing writes it to memory, so
a later read of B returns the old data.

*Older record copied* (``FIX_YOUNGEST_RECORD``). A full-line write to B
bypasses and leaves a full-line record of B in the writeback buffer. A later
write to B goes through to memory too and leaves a second record waiting
behind the first. A read of B copies the older record and misses the newer
write. The shortest trace has a partial write as the second record, and with
both words allowed the model also found it with two full-line writes.

*Merged write dropped on a memory error* (``FIX_ERROR_WRITE_THROUGH``). A
partial write merges into B's MSHR and gets B OKAY, and memory answers the
read with SLVERR. Without the write-through, the merged bytes never reach
memory.

*Order lost with three requests of one ID* (found by the ingress unit
testbench, not by a model). The models let a parked request retry when no
older request of its ID is parked, and let a new request issue when none is
parked. With three requests in flight this loses write order: W1 is retried
after a bad ECC check, W2 comes back NACK_ORDER while W3 is still in the pipe,
and a new W4 issues because nothing is parked at that moment. W3 is refused at
T4, retried, and lands after W4 on the same line. The models reach at most
three requests of one ID and cannot show this trace. The ingress therefore
issues a slot strictly in sequence order after any refusal, waiting at a
request still in flight until its response has arrived, so every request of
one ID passes T4 in sequence order. The refusal list at T4
(``FIX_BLOCKED_ALL``) does not keep ``NACK_ORDER`` refusals, so it would not
stop W4 either, and the ingress rule is still needed with it.

*Clean after a merged write* (``FIX_CLEAN_BYPASS``). ID 1 reads B, which
misses, and ID 0's whole-line write to B merges into the MSHR and gets its
B. Software then starts a clean of B. The walk finds nothing, since B's
line is still in the fill queue. The fill installs B dirty, retires, and ``MAINT_DONE``
is raised with the write only in the cache. With the rule the fill bypasses
and sends the line to memory on its credit, and ``MAINT_DONE`` waits for
that B.

*Allocation during an invalidate* (``FIX_MAINT_BYPASS``). ID 1's whole-line
write installs B. Software starts an invalidate of B, the walk removes B,
and ID 0's whole-line write to B then installs it again before
``MAINT_DONE``.

*Miss not waited for* (``FIX_MAINT_WAIT_FILLS``). As in the first case, but
``MAINT_DONE`` is raised as soon as the walk has ended, while the MSHR
holding the merged write still waits for memory.

*Record not waited for* (``FIX_MAINT_WAIT_RECORDS``). ID 0's partial write
to A misses, goes through and gets its B. Software starts a clean of A, the
walk finds nothing, and ``MAINT_DONE`` is raised while the write record is
still on its way to memory.

*Stash mark set again* (``FIX_STASH_CLEAR_PASS``, pipeline). ID 1 stash
writes B and then A, and both are installed marked. ID 0 reads B and, two
cycles later, A, which shared reads allow. With the read clearing the mark
itself, each read writes the tag row it read at T1. The read of A's row
still has B marked, so B's mark comes back while B's stash count has already
been lowered, and the invariant fails. A later read of B would count a
second stash hit.

*Read ahead of its install* (``FIX_BANK_BEHIND_UPDATE``, pipeline). ID 1's
whole-line write of B misses and installs B in way 0, and the install waits
in the update queue. Once B's tag row has drained, ID 0's read of B is
granted, hits way 0 and goes into the read queue. The bank starts it first,
and it reads way 0 before B's data is there.

*Update ahead of a queued read* (``FIX_BANK_READ_FIRST``, pipeline). ID 1's
whole-line write installs B, and the install has run. ID 2's read of B
hits and waits in the read queue. ID 0's whole-line write of B hits next and
its update is started before the read, so the read returns ID 0's data,
although it passed T4 first.

*Bank queue overrun* (``FIX_BANK_MARGIN``, pipeline). ID 1's whole-line write
installs B, and the install waits in the update queue. ID 0 and ID 2 read B
one after the other, and each hit goes into the update queue behind the
install. The second read is granted with the queue at 2 of 2 and nothing in
T1 to T4, so a count of T1 to T4 alone lets it go, and its T4 finds no room.
The RTL counts the T0 register as well (five late operations), so it is not
affected.

*Read held by a younger writer* (``FIX_OLDER_RESERVATION``, pipeline,
``SHARED_READS`` 1). ID 0 issues a read of B and then a whole-line write of
B, which wait in the holder in that order. The read waits for the write as a
tag writer at T0, and the write may not pass the older entry of its own
slot, so nothing moves and the deadlock check fires.

The built configuration (``SHARED_READS`` 0) shows no error at the sizes of
``make model``, so these cases are all for rules that the RTL has or that
the shared-read interlock will need. The three bank cases are CE18 to CE20
of the protocol counterexamples and run in the data unit testbench
(``test_model_bank_cases``). The holder case has no test, because the RTL's
slots keep a read and a write of one ID apart and it cannot arise there.

What the models leave out
-------------------------

Both models were cut to stay under five minutes. By default each runs three
IDs of one request each, so no collision of four requests is reached with
maintenance on. The per-ID order is checked in the message model's run of
one ID with three requests, and in the runs with two requests per ID listed
under Other runs.

The three-request run has a single ID, so no request of another ID meets
the three, and every round starts with A and B resident clean in the two
ways. Rounds that start empty are covered by the default run. A lock holds
only its own line, where the RTL locks the set, so as far as the locks go
the two lines stand for two sets, while they still share the two ways. A
locked way is never chosen as a victim, which the set lock gives in the RTL.
A request of a locked line waits at the head of the model's pipe and holds
up the requests behind it, where the RTL's holder lets a request of another
slot pass. Three refusals waiting at once need four requests of one ID and
are not reached, so the model shows the rule for two, and the bound of the
refusal list rests on the architecture document. The list's rule for a read
that reaches T4 older than the head is not modelled either. Here a read's
``RETRY`` enters the list like a write's, so no request reaches T4 older
than the head, which the assertion at T4 confirms at the sizes run.

In the message model a partial write
writes word 0 only. With either word allowed (two IDs of two requests, no
maintenance) it had 11,936,206 states and ran clean in 61 s on an idle
machine, but took more than seven minutes under load, so two partial writes
that together cover a line are not reached (a merged full-line write still
covers the install-dirty path). The earlier pipeline model with three
requests per ID and no maintenance was stopped after ten minutes at 51.9
million states without an error.

Quotas, guarantees, ring slack, token buckets and the scrubber are not
modelled. Victim choice is free instead, which covers every outcome of the
quota rules, and the stash quota is a free choice in the same way.
Maintenance is one command over a range of one line, so its walk is a single
operation. Scopes by PARTID, way or all, a walk over many sets, forced
reclaim and a second command in one round are not modelled. A PARTID or way
scope differs only in which lines of the set the walk acts on, and the walk
of every set is the same single decision at T4. The stash counters
``STASH_HIT`` and ``STASH_UNREAD`` are not checked, only the stash count
behind the quota. Replacement state is one bit per way rather
than two, and replacement aging is left out, because the check is only that no row write
is built on a stale row.

An uncorrectable old word under a partial write to a dirty line, poison in
WUSER and RUSER, tag ECC errors and memory BRESP errors are not modelled. A
read of a dirty line may return SLVERR, and the data check skips it.

The pipeline model has one set, so the blocked bit is checked in every
alignment one set allows (the younger request waiting at T0 or in the
ingress). The alignment where the younger request of the ID is already in
T1 to T3 for another set is covered by the message model, where two requests
of one ID can be in flight behind each other. The pipeline model writes memory
at the T4 decision and keeps only the record addresses, since the record
hazards are the message model's job. It does not model per-PARTID MSHR caps.

The message model serves a hit's data at T4, which is exact because every
data bank keeps serialization order for each set and way, and a read's data
depends only on the updates of its own way. It frees a write
record and applies its data to memory in one step when memory returns B,
because no read of the line can reach memory while the record is valid.
Reads and writes of one ID share one ordering slot in both models.

The pipeline model has one set and one bank. The fills and bank operations
of other sets appear only as the free fill-queue level flag and as bank
latency, since the bank may start a queue head at any time. With the built
interlock both holder entries of one set are always eligible together, so
the holder's pass happens only between sets and is not reached. With shared
reads it is reached, for example by a younger read of A passing an older
read of B that waits for B's read in T1 to T4. The per-ID argument for the
pass rule therefore rests on the architecture document for the built
configuration. The read-first order of the bank with its aging after four
reads and the rule that a fill waits for its line-buffer data are replaced
by the free choice of queue head, within rule 2. The bank's register and
check stages, the direct read of a first row and the write stage between T4
and the tag-write queue are left out, and T4 writes into the queue
directly. Lock passes are not a T0 source, because the merge in the bank
writes the dirty bit. The fill queue holds one entry.

The deadlock check covers a finite set of requests, so the starvation that
the fill aging and the tag writer's reservation prevent cannot be shown.
An unbounded read source would be needed to see it.
