# Protocol counterexamples as top-level tests

Each case below is a counterexample from the protocol models, turned into a
top-level test on slice 0. The design must give the expected outcome; a design
without the named rule fails it.

## Common setup

Addresses are 40-bit byte addresses. Lines A and B sit in set 0 in both
variants:

| name | address |
|---|---|
| A | 0x00_0000_0000 |
| B | 0x00_0002_0000 |
| S*k* (filler lines of set 0) | 0x00_0002_0000 × *k*, *k* = 2 to 17 |

"Word *n*" is bytes 8*n* to 8*n*+7 of a line. A full-line write writes every
byte of the line with the value given. A partial write writes word 0 (or the
word named) with strobes on those 8 bytes only. Memory starts with every line
holding a pattern unique to its address (D(A), D(B)), and the Python model's
memory image gives every expected value. Unless a case says otherwise,
PART_CFG is left at its reset values, and the PARTID of a request is given in
AxUSER.

"Resident clean" means the line was read once by the named PARTID, its R beats
returned and nothing has written it since.

"Bypass set-up": PARTID 1 gets a guarantee and a ceiling of 16 lines, and
reads S2 to S17, so the 16 ways of set 0 hold PARTID 1 lines at its
guarantee. Any miss in set 0 by PARTID 2 (which owns no line of the set) then
has no legal victim and bypasses.

"Uncorrectable word" is injected through the data array's error-injection
backdoor as two flipped bits in the named word of the resident line, after
the line is resident and before the stimulus.

"Sweep *g*" means the case is run once for every gap *g* in the range, in
cycles between the two named handshakes, because the failure needs one
pipeline alignment.

## CE1: dirty-bit write still queued when a full-line write picks its victim

Stimulus:
1. PARTID 1 ceiling set to 1 line. B resident clean, owned by PARTID 1 (its only line, so PARTID 1 is at its ceiling).
2. AWID 1, PARTID 1: partial write of 0x11 bytes to word 0 of B.
3. AWID 2, PARTID 1: full-line write of 0x22 to A. Sweep 0 to 8 cycles from the last W beat of step 2 to the AW of step 3.

The write to A must evict PARTID 1's own line, which is B.

Expected: both B responses are OKAY. A later read of A returns 0x22 in every byte. A later read of B returns D(B) with word 0 = 0x11 bytes (from the cache or from memory after the writeback). PARTID 1 occupancy is 1.

## CE2: retried partial write meets a queued invalidate

Stimulus:
1. B resident clean (PARTID 0). Uncorrectable word 0 in B.
2. AWID 3: partial write of 0x33 bytes to word 0 of B.

Expected: B is OKAY. The line is invalidated (PARTID 0 occupancy drops by one) and the write goes to memory as a write-through: memory's copy of B is D(B) with word 0 = 0x33 bytes. A later read of B returns the same. No error-log entry of type dirty-line data error is made.

## CE3: same-ID writes, first one NACKed

Variant a (NACK for writeback credit):
1. Hold memory AWREADY low.
2. Fill the writeback buffer: 32 partial writes (AWID 7) to word 0 of lines 0x10_0000_0000 + 64 × *k*, *k* = 0 to 31. They all miss and go through to memory.
3. AWID 5: partial write of 0x11 bytes to word 0 of A, then full-line write of 0x22 to A, back to back (sweep 0 to 6 cycles between the two AW handshakes).
4. Release AWREADY 200 cycles later.

Expected: the two B responses of AWID 5 return in AW order, both OKAY. A read of A after the second B returns 0x22 in every byte.

Variant b (NACK with reason LINE):
1. Bypass set-up. Memory read latency for B set to 100 cycles.
2. ARID 1 and ARID 2, PARTID 2: read B.
3. AWID 5, PARTID 2: full-line write of 0x33 to B, then full-line write of 0x44 to B. Sweep the first AW from 0 to 20 cycles after the last R beat of B from memory, and the second 0 to 6 cycles after the first.

Expected: both reads return D(B). Both B responses are OKAY, in AW order. A read of B after the second B returns 0x44.

## CE4: write merged into a fill that bypassed

Stimulus:
1. Bypass set-up. Memory read latency for B set to 100 cycles.
2. ARID 1 and ARID 2, PARTID 2: read B.
3. AWID 3, PARTID 2: full-line write of 0x55 to B. Sweep its AW from 5 cycles before to 20 cycles after the last R beat of B from memory.
4. After the B response of step 3: ARID 1, PARTID 2, reads B.

Expected: the reads of step 2 return D(B) or 0x55 (both allowed, the write overlaps them). The read of step 4 returns 0x55 in every byte, and memory's copy of B ends as 0x55.

## CE5: two write records for one line, the younger must decide

Stimulus:
1. Bypass set-up. Hold memory AWREADY low from here to step 4.
2. AWID 1, PARTID 2: full-line write of 0x66 to B. It has no legal victim and goes through to memory, leaving a full-line record of B.
3. AWID 2, PARTID 2: full-line write of 0x77 to B, after the B response of step 2. A second full-line record of B waits behind the first.
4. ARID 3, PARTID 2: read B, after the B response of step 3.
5. Release AWREADY 100 cycles after step 4.

Expected: the read of step 4 returns 0x77 in every byte. Memory receives the two writes of B in step 2 then step 3 order, and ends as 0x77.

Variant: step 2 is instead a read of B (ARID 1) with a partial write of 0x65 bytes to word 0 of B (AWID 1) merged while it is outstanding, so the bypassed fill leaves the first record. The expected outcome is the same.

## CE6: memory read error with a merged partial write

Stimulus:
1. Memory read latency for B set to 100 cycles, with RRESP SLVERR on that read.
2. ARID 1: read B.
3. AWID 2: partial write of 0x88 bytes to word 0 of B, 10 cycles after the AR.

Expected: the read returns SLVERR on every beat. The write's B is OKAY. Memory's copy of B becomes D(B) with word 0 = 0x88 bytes (only the strobed bytes are written). A later read of B returns that, and the error log holds one memory read error for B.

Variant: step 3 is a full-line write of 0x89. Expected: read SLVERR, B OKAY, B is installed dirty and a later read of B hits and returns 0x89.

## CE7: copies from pinned writeback entries while the fill queue is full

Stimulus (reset configuration, stash quota 0, so stash writes go through to memory):
1. Hold memory AWREADY low.
2. 32 full-line writes with the stash hint (AWUSER bit 5), AWID 1, to L*k* = 0x20_0000_0000 + 64 × *k*, *k* = 0 to 31, value 0xE0 + *k* mod 16. All 32 writeback entries now hold full lines.
3. ARID 2: reads of 8 other lines M*j* = 0x30_0000_0000 + 64 × *j*, *j* = 0 to 7, memory latency 20 cycles. Their fills wait in the fill queue for writeback credits.
4. ARID 3: reads of L0 to L31.
5. Release AWREADY 500 cycles after step 4.

Expected: every read completes within 20,000 cycles of step 5. The reads of L*k* return the step 2 values, and the reads of M*j* return D(M*j*). No memory read is issued for any L*k* before its write has its B.

## CE8: a failed old-word check must block younger writes of the ID

Stimulus:
1. A resident clean. Uncorrectable word 0 in A.
2. AWID 4: partial write of 0x99 bytes to word 0 of A, then full-line write of 0xAA to A (sweep 0 to 6 cycles between the AW handshakes).

Expected: both B responses OKAY, in AW order. A later read of A returns 0xAA in every byte.

## CE9: invalidate after a read error must spare a line that became dirty

Stimulus:
1. B resident clean. Uncorrectable word 1 in B.
2. ARID 1: read B.
3. AWID 2: full-line write of 0xBB to B, its AW 0 to 6 cycles after the AR of step 2 (sweep).

Expected: the read returns D(B) or 0xBB with OKAY (the two overlap). After the write's B, a read of B returns 0xBB in every byte, and memory's copy of B is 0xBB once B is evicted or cleaned.

## CE10: lookup of a line whose partial write waits for its check

Stimulus:
1. A resident clean, owned by PARTID 1. Uncorrectable word 0 in A.
2. AWID 1, PARTID 1: partial write of 0xCC bytes to word 0 of A.
3. AWID 2, PARTID 1: full-line write of 0xDD to A, its AW 0 to 6 cycles after the last W beat of step 2 (sweep).

Expected: both B responses OKAY. A later read of A returns either 0xDD in every byte, or 0xDD with word 0 = 0xCC bytes (the writes overlap, so either order is allowed), and the same value on every later read. PARTID 1 occupancy equals the number of valid lines it owns in the Python model.

## Data bank cases of the pipeline model

These three cases come from the data bank queues of the pipeline model. They
need exact control of the bank's operation order, so they run at unit level
in `test_model_bank_cases` of the data unit testbench, whose reference model
applies operations in the order they are issued.

In all three the testbench holds each operation 4 cycles between T0 and the
bank, as T1 to T4 do, so several operations arrive after the almost-full flag
rises.

### CE18: read behind a queued fill of its way

Stimulus: line L resident in way *w*. A read of another way of the set, a
fill of *w* with new data and a read of *w* are issued back to back, so the
bank is busy when the fill and the read of *w* arrive.

Expected: the read of *w* returns the fill's data. A design that puts that
read into the read queue starts it before the fill and returns L.

### CE19: whole-line write behind a queued read of its way

Stimulus, first form: twelve reads of other ways of the set, each way with
a correctable word, then a read of way *w*, then a whole-line write of way
*w*, issued back to back. Second form: `dt_iop_ready` held low, four reads of
other ways with an uncorrectable word on clean lines (each raises
`ECC_INVAL` and the internal-operation path fills up), then a read of *w* and
a whole-line write of *w*. `dt_iop_ready` is raised 200 cycles later.

Expected: the read of *w* returns the old data in both forms. In the second
form hit reads cannot start while the path is full, so a design that lets the
write start regardless of the read of its way writes first and the read
returns the new data.

### CE20: reads of one way filling the update queue

Stimulus: `dt_iop_ready` held low and four reads of other ways with an
uncorrectable word, as in CE19, then a read of *w*, a fill of *w* and 12 reads
of *w*. `dt_iop_ready` is raised 200 cycles later.

Expected: the first read of *w* returns the old data, the 12 reads return the
fill's data, and the queue bound assertions hold. The fill cannot start ahead
of the held read, and the 12 reads go into the update queue behind it, so the
update queue fills while nothing leaves it. The flag must rise while the
operations already past T0 still fit.

## Tag pipeline case of the message model

This case needs two late refusals of one write slot at once, with a younger
write of the slot presented between them, and only the tagpipe's own ports
can set that up exactly. It runs at unit level in
`test_two_late_refusals_one_slot` of the tagpipe unit testbench, whose
ingress model presents the slot's requests in the order of the trace.

### CE21: two late refusals in one write slot

Stimulus:
1. Line A resident clean in set *a* and line B resident clean in set *a* + 1, both owned by PARTID 1.
2. Write slot *s*: W0, a partial write of bytes 0 to 3 of A, then W1, a partial write of bytes 8 to 11 of B. Both are answered ACCEPT_LATE and lock their sets.
3. The old-word checks of both fail (`dt_rmw_bad`), W1's *g* cycles after W0's. Sweep *g* from 1 to 10, on a new pair of sets and a new slot each time.
4. W0 is presented again as soon as its RETRY is registered, and W2, a full-line write of B in slot *s*, is presented right behind it, before W1's retry.

Expected: W0 and W1 are answered RETRY and their ways are invalidated. W0's retry misses A and writes through. Whenever W2 reaches T4 after W1's RETRY and before W1 has been accepted on retry, W2 is answered NACK_ORDER. In every step W1 takes effect before W2, so B ends with W2's data. The sweep must reach at least one step in which W1's RETRY comes before W0's retry is accepted, so that two refusals of the slot wait at once. A design that keeps only the oldest refused sequence number of a slot accepts W2 there as soon as W0's retry is accepted, and W1's retry then lands on top of W2.
