-- Banihal-LLC tagpipe, one set, cycle by cycle

const
  -- Three IDs of one request each keep the run short with maintenance on.
  -- The per-ID order rules need two requests per ID, and the stash-clear
  -- case four requests (four IDs of one, or two of two).
  NUM_IDS: 3;
  NUM_SEQ: 1;
  NUM_LINES: 2;
  NUM_WAYS: 2;
  NUM_MSHRS: 2;
  NUM_TARGETS: 2;
  NUM_RECORDS: 2;
  QUEUE_DEPTH: 4;
  QUEUE_PRIORITY: 2;
  BANK_DEPTH: 2;
  INGRESS_AGE: 3;
  FILL_AGE: 4;
  MAX_VERSION: 4;

  -- Each rule the model needs can be switched off (0) to replay its
  -- counterexample.
  FIX_QUEUE_INTERLOCK: 1;
  FIX_BLOCKED_BIT: 1;
  FIX_FILL_CLOSE: 1;
  FIX_ECC_LOCK: 1;
  FIX_RRPV_FORWARD: 1;
  FIX_STASH_CLEAR_PASS: 1;
  FIX_CLEAN_BYPASS: 1;
  FIX_BANK_BEHIND_UPDATE: 1;
  FIX_BANK_READ_FIRST: 1;
  FIX_BANK_MARGIN: 1;
  FIX_OLDER_RESERVATION: 1;

  -- commands per round (0 or 1), stash writes issued (1) or not (0)
  MAINT: 1;
  STASH: 1;

  -- 0 is the interlock that is built: every request waits for everything
  -- of its set, and a read hit clears a stash mark itself. 1 is the
  -- shared-read interlock with the tag writer's reservation, the
  -- replacement-row forward and the stash-clear operation. make model runs
  -- both.
  SHARED_READS: 0;

type
  IdT: scalarset(NUM_IDS);
  SeqT: 0..NUM_SEQ-1;
  CountT: 0..NUM_SEQ;
  LineT: scalarset(NUM_LINES);
  WayT: 0..NUM_WAYS-1;
  WayChoiceT: 0..NUM_WAYS;
  VerT: 0..MAX_VERSION;
  MshrT: 0..NUM_MSHRS-1;
  MshrChoiceT: 0..NUM_MSHRS;
  RecT: 0..NUM_RECORDS-1;
  QueueT: 0..QUEUE_DEPTH-1;
  QueueCountT: 0..QUEUE_DEPTH;
  BankT: 0..BANK_DEPTH-1;
  BankCountT: 0..BANK_DEPTH;
  HolderT: 0..1;
  StageT: 1..4;
  SmallCountT: 0..8;
  RrpvT: 0..1;
  IngressAgeT: 0..INGRESS_AGE;
  FillAgeT: 0..FILL_AGE;

  TargetSet: array [IdT] of array [SeqT] of boolean;

  OpT: enum { OP_READ, OP_WRITE_FULL, OP_WRITE_PART, OP_STASH };
  ReqStateT: enum { REQ_IDLE, REQ_HELD, REQ_PIPE, REQ_PARKED, REQ_WAIT, REQ_DONE };
  NackT: enum { NACK_MSHR, NACK_TGT, NACK_WBB, NACK_LINE, NACK_ORDER, NACK_RETRY };

  Request: record
    state: ReqStateT;
    op: OpT;
    line: LineT;
    reason: NackT;
    version: VerT;
    floor: VerT;
  end;

  Tag: record
    valid: boolean;
    dirty: boolean;
    stashed: boolean;
    owner: IdT;
    line: LineT;
  end;

  TagView: array [WayT] of Tag;
  RrpvRow: array [WayT] of RrpvT;

  -- ingress holder in front of T0, entry 0 the older
  HolderEntry: record
    valid: boolean;
    id: IdT;
    seq: SeqT;
  end;

  SourceT: enum { SRC_NONE, SRC_WALK, SRC_CLEAR, SRC_OLDER, SRC_YOUNGER, SRC_FILL };

  StageKindT: enum { STAGE_EMPTY, STAGE_REQUEST, STAGE_FILL, STAGE_WALK, STAGE_CLEAR };

  Stage: record
    kind: StageKindT;
    id: IdT;
    seq: SeqT;
    op: OpT;
    line: LineT;
    way: WayT;
    view: TagView;
    rrpv: RrpvRow;
  end;

  QueueKindT: enum { QUEUE_TAG, QUEUE_REPL };

  -- A tag write carries the whole tag row of the set, as the RAM does.
  QueueEntry: record
    kind: QueueKindT;
    tags: TagView;
    row: RrpvRow;
  end;

  Cell: record
    line: LineT;
    version: VerT;
  end;

  -- Data bank operations. A fill reads out its dirty victim first, in the
  -- same operation.
  BankOpKindT: enum { BANK_READ, BANK_WRITE, BANK_MERGE, BANK_FILL, BANK_READOUT };

  BankOp: record
    kind: BankOpKindT;
    way: WayT;
    line: LineT;
    version: VerT;
    id: IdT;
    seq: SeqT;
    victim: boolean;
    victim_line: LineT;
    victim_version: VerT;
    rec: RecT;
  end;

  MshrStateT: enum { MSHR_FREE, MSHR_WAIT, MSHR_READ };

  Mshr: record
    state: MshrStateT;
    line: LineT;
    owner: IdT;
    merged: boolean;
    version: VerT;
    targets: TargetSet;
    counted: boolean;
  end;

  FillStateT: enum { FILL_FREE, FILL_CREDIT, FILL_READY, FILL_PIPE, FILL_INSTALLED, FILL_BYPASSED };

  Fill: record
    state: FillStateT;
    line: LineT;
    owner: IdT;
    merged: boolean;
    version: VerT;
    targets: TargetSet;
    credit: RecT;
    counted: boolean;
  end;

  -- A record of a dirty victim waits for its read-out before its W data
  -- can go.
  RecStateT: enum { REC_FREE, REC_RESERVED, REC_READOUT, REC_LIVE };

  WriteRecord: record
    state: RecStateT;
    line: LineT;
  end;

  EccLock: record
    active: boolean;
    id: IdT;
    seq: SeqT;
    way: WayT;
  end;

  -- stash mark cleared by its own pass after a read hit
  StashClear: record
    pending: boolean;
    in_pipe: boolean;
    line: LineT;
  end;

  MaintOpT: enum { MAINT_CLEAN, MAINT_INVAL, MAINT_FLUSH };
  MaintStateT: enum { MAINT_IDLE, MAINT_WAIT, MAINT_PIPE, MAINT_DRAIN, MAINT_OVER };

  Maint: record
    state: MaintStateT;
    op: MaintOpT;
    line: LineT;
    credit_wait: boolean;
    valid_at_go: boolean;
  end;

var
  req: array [IdT] of array [SeqT] of Request;
  issued: array [IdT] of CountT;
  blocked: array [IdT] of boolean;
  blocked_seq: array [IdT] of SeqT;

  holder: array [HolderT] of HolderEntry;
  ingress_lost: IngressAgeT;
  fill_lost: FillAgeT;

  stage: array [StageT] of Stage;
  tags: array [WayT] of Tag;
  rrpv: RrpvRow;
  queue: array [QueueT] of QueueEntry;
  queue_count: QueueCountT;
  lock: EccLock;
  stash_clear: array [WayT] of StashClear;
  maint: Maint;

  read_queue: array [BankT] of BankOp;
  read_count: BankCountT;
  update_queue: array [BankT] of BankOp;
  update_count: BankCountT;

  mshr: array [MshrT] of Mshr;
  fill: Fill;
  records: array [RecT] of WriteRecord;

  -- data by way, memory, and ghosts
  cells: array [WayT] of Cell;
  memory: array [LineT] of VerT;
  latest: array [LineT] of VerT;
  last_version: VerT;
  occupancy: array [IdT] of SmallCountT;
  stashed_count: array [IdT] of SmallCountT;

-- Architectural tags: the array with queued writes applied in order

function ArchTag(w: WayT): Tag;
var result: Tag;
begin
  result := tags[w];
  for q: QueueT do
    if q < queue_count & queue[q].kind = QUEUE_TAG then
      result := queue[q].tags[w];
    endif;
  endfor;
  return result;
end;

function ArchRow(): TagView;
var result: TagView;
begin
  for w: WayT do
    result[w] := ArchTag(w);
  endfor;
  return result;
end;

-- Replacement row with queued writes applied, which is what the T1 queue
-- bypass returns

function ArchRrpv(): RrpvRow;
var result: RrpvRow;
begin
  result := rrpv;
  for q: QueueT do
    if q < queue_count then
      result := queue[q].row;
    endif;
  endfor;
  return result;
end;

-- Data of a way once the queued updates have run

function ArchCell(w: WayT): Cell;
var result: Cell;
begin
  result := cells[w];
  for q: BankT do
    if q < update_count & update_queue[q].way = w then
      if update_queue[q].kind = BANK_WRITE then
        result.version := update_queue[q].version;
      elsif update_queue[q].kind = BANK_FILL then
        result.line := update_queue[q].line;
        result.version := update_queue[q].version;
      endif;
    endif;
  endfor;
  return result;
end;

function ArchCellLine(w: WayT): LineT;
var cell: Cell;
begin
  cell := ArchCell(w);
  return cell.line;
end;

function SameRow(a: RrpvRow; b: RrpvRow): boolean;
begin
  return forall w: WayT do a[w] = b[w] endforall;
end;

function QueuedTagWrite(): boolean;
begin
  return exists q: QueueT do q < queue_count & queue[q].kind = QUEUE_TAG endexists;
end;

function StashClearPass(): boolean;
begin
  return SHARED_READS = 1 & FIX_STASH_CLEAR_PASS = 1;
end;

function StagesBusy(): SmallCountT;
var count: SmallCountT;
begin
  count := 0;
  for s: StageT do
    if stage[s].kind != STAGE_EMPTY then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function MaintRunning(): boolean;
begin
  return maint.state = MAINT_WAIT | maint.state = MAINT_PIPE | maint.state = MAINT_DRAIN;
end;

-- While a command runs, allocations in its scope bypass.
function BypassInScope(line: LineT): boolean;
begin
  return MaintRunning() & maint.line = line
       & (maint.op != MAINT_CLEAN | FIX_CLEAN_BYPASS = 1);
end;

function ArchValid(w: WayT): boolean;
var tag: Tag;
begin
  tag := ArchTag(w);
  return tag.valid;
end;

function ArchLine(w: WayT): LineT;
var tag: Tag;
begin
  tag := ArchTag(w);
  return tag.line;
end;

function ArchOwnedBy(w: WayT; owner: IdT): boolean;
var tag: Tag;
begin
  tag := ArchTag(w);
  return tag.valid & tag.owner = owner;
end;

function ArchStashedBy(w: WayT; owner: IdT): boolean;
var tag: Tag;
begin
  tag := ArchTag(w);
  return tag.valid & tag.owner = owner & tag.stashed;
end;

function ViewHit(view: TagView; line: LineT): WayChoiceT;
var result: WayChoiceT;
begin
  result := NUM_WAYS;
  for w: WayT do
    if view[w].valid & view[w].line = line then
      result := w;
    endif;
  endfor;
  return result;
end;

function MshrFor(line: LineT): MshrChoiceT;
var result: MshrChoiceT;
begin
  result := NUM_MSHRS;
  for m: MshrT do
    if mshr[m].state != MSHR_FREE & mshr[m].line = line then
      result := m;
    endif;
  endfor;
  return result;
end;

function FillOpen(line: LineT): boolean;
begin
  if fill.state = FILL_FREE | fill.state = FILL_INSTALLED then
    return false;
  endif;
  if fill.state = FILL_BYPASSED & FIX_FILL_CLOSE = 1 then
    return false;
  endif;
  return fill.line = line;
end;

function FillBypassed(line: LineT): boolean;
begin
  return fill.state = FILL_BYPASSED & fill.line = line;
end;

function TargetCount(targets: TargetSet): SmallCountT;
var count: SmallCountT;
begin
  count := 0;
  for i: IdT do
    for s: SeqT do
      if targets[i][s] then
        count := count + 1;
      endif;
    endfor;
  endfor;
  return count;
end;

function FreeRecordExists(): boolean;
begin
  return exists r: RecT do records[r].state = REC_FREE endexists;
end;

function FreeRecord(): RecT;
begin
  for r: RecT do
    if records[r].state = REC_FREE then
      return r;
    endif;
  endfor;
  error "no free write record";
end;

function LineHasRecord(line: LineT): boolean;
begin
  return exists r: RecT do
    (records[r].state = REC_LIVE | records[r].state = REC_READOUT) & records[r].line = line
  endexists;
end;

function HasParked(id: IdT): boolean;
begin
  return exists s: SeqT do req[id][s].state = REQ_PARKED endexists;
end;

function OlderParked(id: IdT; seq: SeqT): boolean;
begin
  return exists s: SeqT do s < seq & req[id][s].state = REQ_PARKED endexists;
end;

function TargetsFull(line: LineT): boolean;
var m: MshrChoiceT;
begin
  m := MshrFor(line);
  if m != NUM_MSHRS then
    return TargetCount(mshr[m].targets) = NUM_TARGETS;
  endif;
  if FillOpen(line) then
    return TargetCount(fill.targets) = NUM_TARGETS;
  endif;
  return false;
end;

function WakeLevel(id: IdT; seq: SeqT): boolean;
begin
  switch req[id][seq].reason
  case NACK_MSHR:
    return exists m: MshrT do mshr[m].state = MSHR_FREE endexists;
  case NACK_TGT:
    return !TargetsFull(req[id][seq].line);
  case NACK_WBB:
    return FreeRecordExists();
  case NACK_LINE:
    return !FillBypassed(req[id][seq].line);
  else
    return true;
  endswitch;
end;

-- T0 sources and the interlock

function HolderOp(h: HolderT): OpT;
begin
  return req[holder[h].id][holder[h].seq].op;
end;

function HolderLine(h: HolderT): LineT;
begin
  return req[holder[h].id][holder[h].seq].line;
end;

function WalkWaiting(): boolean;
begin
  return maint.state = MAINT_WAIT & (!maint.credit_wait | FreeRecordExists());
end;

function ClearWaiting(): boolean;
begin
  return exists w: WayT do stash_clear[w].pending & !stash_clear[w].in_pipe endexists;
end;

function ClearWay(): WayT;
begin
  for w: WayT do
    if stash_clear[w].pending & !stash_clear[w].in_pipe then
      return w;
    endif;
  endfor;
  error "no stash clear waiting";
end;

-- A tag writer waiting at T0 reserves its set against reads. In the holder
-- only the older entry counts, because a younger entry of the same ID slot
-- could never pass the read it holds back.
function TagWriterWaiting(h: HolderT): boolean;
begin
  return fill.state = FILL_READY | WalkWaiting() | ClearWaiting()
       | (h = 1 & holder[0].valid & HolderOp(0) != OP_READ)
       | (FIX_OLDER_RESERVATION = 0 & h = 0 & holder[1].valid & HolderOp(1) != OP_READ);
end;

-- Each bank queue must take an operation from every lookup in T1 to T4 and
-- from the one granted now.
function BankStop(): boolean;
var margin: SmallCountT;
begin
  margin := StagesBusy() + FIX_BANK_MARGIN;
  return read_count + margin > BANK_DEPTH | update_count + margin > BANK_DEPTH;
end;

function WriterBlocked(): boolean;
begin
  return StagesBusy() > 0
       | (FIX_QUEUE_INTERLOCK = 1 & queue_count > 0)
       | (FIX_ECC_LOCK = 1 & lock.active);
end;

-- A shared read waits for tag writers of the set and for any request of
-- its own line in T1 to T4.
function ReadBlocked(line: LineT; h: HolderT): boolean;
begin
  return (exists s: StageT do
            stage[s].kind = STAGE_FILL | stage[s].kind = STAGE_WALK
            | stage[s].kind = STAGE_CLEAR
            | (stage[s].kind = STAGE_REQUEST & (stage[s].op != OP_READ | stage[s].line = line))
          endexists)
       | (FIX_QUEUE_INTERLOCK = 1 & QueuedTagWrite())
       | (FIX_ECC_LOCK = 1 & lock.active)
       | TagWriterWaiting(h);
end;

function HolderEligible(h: HolderT): boolean;
begin
  if BankStop() then
    return false;
  endif;
  if SHARED_READS = 1 & HolderOp(h) = OP_READ then
    return !ReadBlocked(HolderLine(h), h);
  endif;
  return !WriterBlocked();
end;

function WriterEligible(): boolean;
begin
  return !BankStop() & !WriterBlocked();
end;

-- A lookup at T0 that waits for the tag-write queue gets the bank first.
function NeedsQueue(): boolean;
var writer_waits: boolean;
    read_waits: boolean;
begin
  if FIX_QUEUE_INTERLOCK = 0 | queue_count = 0 then
    return false;
  endif;
  writer_waits := fill.state = FILL_READY | WalkWaiting() | ClearWaiting()
                | exists h: HolderT do holder[h].valid & HolderOp(h) != OP_READ endexists;
  read_waits := exists h: HolderT do holder[h].valid & HolderOp(h) = OP_READ endexists;
  if SHARED_READS = 1 then
    return writer_waits | (read_waits & QueuedTagWrite());
  endif;
  return writer_waits | read_waits;
end;

function PipeEmpty(): boolean;
begin
  return forall s: StageT do stage[s].kind = STAGE_EMPTY endforall;
end;

function AllIdle(): boolean;
begin
  return (forall i: IdT do issued[i] = NUM_SEQ
            & forall s: SeqT do req[i][s].state = REQ_DONE endforall
          endforall)
       & PipeEmpty()
       & queue_count = 0
       & read_count = 0
       & update_count = 0
       & !lock.active
       & !MaintRunning()
       & (forall w: WayT do !stash_clear[w].pending endforall)
       & fill.state = FILL_FREE
       & (forall m: MshrT do mshr[m].state = MSHR_FREE endforall)
       & (forall r: RecT do records[r].state = REC_FREE endforall);
end;

-- Resets

procedure ClearStage(s: StageT);
begin
  undefine stage[s];
  stage[s].kind := STAGE_EMPTY;
end;

procedure ClearTargets(var targets: TargetSet);
begin
  for i: IdT do
    for s: SeqT do
      targets[i][s] := false;
    endfor;
  endfor;
end;

procedure ClearFill();
begin
  undefine fill;
  fill.state := FILL_FREE;
end;

procedure Init();
begin
  for i: IdT do
    for s: SeqT do
      undefine req[i][s];
      req[i][s].state := REQ_IDLE;
    endfor;
    issued[i] := 0;
    blocked[i] := false;
    undefine blocked_seq[i];
    occupancy[i] := 0;
    stashed_count[i] := 0;
  endfor;
  for h: HolderT do
    undefine holder[h];
    holder[h].valid := false;
  endfor;
  ingress_lost := 0;
  fill_lost := 0;
  for s: StageT do
    ClearStage(s);
  endfor;
  for w: WayT do
    undefine tags[w];
    tags[w].valid := false;
    rrpv[w] := 1;
    undefine cells[w];
    undefine stash_clear[w];
    stash_clear[w].pending := false;
  endfor;
  undefine maint;
  maint.state := MAINT_IDLE;
  undefine queue;
  queue_count := 0;
  undefine read_queue;
  read_count := 0;
  undefine update_queue;
  update_count := 0;
  undefine lock;
  lock.active := false;
  for m: MshrT do
    undefine mshr[m];
    mshr[m].state := MSHR_FREE;
  endfor;
  ClearFill();
  for r: RecT do
    undefine records[r];
    records[r].state := REC_FREE;
  endfor;
  for l: LineT do
    memory[l] := 0;
    latest[l] := 0;
  endfor;
  last_version := 0;
end;

-- Tag-write queue

procedure QueueTag(view: TagView; row: RrpvRow);
begin
  assert queue_count < QUEUE_DEPTH "tag-write queue overflow";
  queue[queue_count].kind := QUEUE_TAG;
  queue[queue_count].tags := view;
  queue[queue_count].row := row;
  queue_count := queue_count + 1;
end;

procedure QueueRepl(row: RrpvRow);
begin
  assert queue_count < QUEUE_DEPTH "tag-write queue overflow";
  queue[queue_count].kind := QUEUE_REPL;
  undefine queue[queue_count].tags;
  queue[queue_count].row := row;
  queue_count := queue_count + 1;
end;

-- Hits promote their way, installs insert at the far value
procedure QueuePromote(row: RrpvRow; w: WayT);
var next: RrpvRow;
begin
  next := row;
  next[w] := 0;
  QueueRepl(next);
end;

procedure QueueDrain();
begin
  if queue[0].kind = QUEUE_TAG then
    for w: WayT do
      tags[w] := queue[0].tags[w];
    endfor;
  endif;
  rrpv := queue[0].row;
  for q: QueueT do
    if q + 1 < queue_count then
      queue[q] := queue[q + 1];
    endif;
  endfor;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
end;

-- Data bank queues

-- An operation behind an update of its way goes into the update queue, so
-- that it keeps serialization order.
procedure BankIssue(op: BankOp);
var to_update: boolean;
begin
  to_update := op.kind != BANK_READ
             | (FIX_BANK_BEHIND_UPDATE = 1
                & exists q: BankT do q < update_count & update_queue[q].way = op.way endexists);
  if to_update then
    assert update_count < BANK_DEPTH "bank update queue overflow";
    update_queue[update_count] := op;
    update_count := update_count + 1;
  else
    assert read_count < BANK_DEPTH "bank read queue overflow";
    read_queue[read_count] := op;
    read_count := read_count + 1;
  endif;
end;

procedure PopRead();
begin
  for q: BankT do
    if q + 1 < read_count then
      read_queue[q] := read_queue[q + 1];
    endif;
  endfor;
  read_count := read_count - 1;
  undefine read_queue[read_count];
end;

procedure PopUpdate();
begin
  for q: BankT do
    if q + 1 < update_count then
      update_queue[q] := update_queue[q + 1];
    endif;
  endfor;
  update_count := update_count - 1;
  undefine update_queue[update_count];
end;

-- An update does not start while a read of its way is queued.
function UpdateMayStart(): boolean;
begin
  return update_count > 0
       & (FIX_BANK_READ_FIRST = 0
          | !exists q: BankT do q < read_count & read_queue[q].way = update_queue[0].way endexists);
end;

procedure IssueRead(w: WayT; line: LineT; id: IdT; seq: SeqT);
var op: BankOp;
begin
  undefine op;
  op.kind := BANK_READ;
  op.way := w;
  op.line := line;
  op.id := id;
  op.seq := seq;
  BankIssue(op);
end;

procedure IssueWrite(w: WayT; line: LineT; version: VerT);
var op: BankOp;
begin
  undefine op;
  op.kind := BANK_WRITE;
  op.way := w;
  op.line := line;
  op.version := version;
  BankIssue(op);
end;

procedure IssueMerge(w: WayT; line: LineT; id: IdT; seq: SeqT);
var op: BankOp;
begin
  undefine op;
  op.kind := BANK_MERGE;
  op.way := w;
  op.line := line;
  op.id := id;
  op.seq := seq;
  BankIssue(op);
end;

procedure IssueReadout(w: WayT; line: LineT; version: VerT; rec: RecT);
var op: BankOp;
begin
  undefine op;
  op.kind := BANK_READOUT;
  op.way := w;
  op.victim := true;
  op.victim_line := line;
  op.victim_version := version;
  op.rec := rec;
  BankIssue(op);
end;

-- Ingress side of T4

procedure Nack(id: IdT; seq: SeqT; reason: NackT);
begin
  req[id][seq].state := REQ_PARKED;
  req[id][seq].reason := reason;
  undefine req[id][seq].floor;
  if FIX_BLOCKED_BIT = 1 then
    if !blocked[id] then
      blocked[id] := true;
      blocked_seq[id] := seq;
    elsif seq < blocked_seq[id] then
      blocked_seq[id] := seq;
    endif;
  endif;
end;

procedure Accept(id: IdT; seq: SeqT);
begin
  if blocked[id] & blocked_seq[id] = seq then
    blocked[id] := false;
    undefine blocked_seq[id];
  endif;
end;

procedure Done(id: IdT; seq: SeqT);
begin
  undefine req[id][seq];
  req[id][seq].state := REQ_DONE;
end;

procedure SerializeWrite(id: IdT; seq: SeqT);
var line: LineT;
begin
  line := req[id][seq].line;
  for s: SeqT do
    if s < seq & req[id][s].state != REQ_DONE & req[id][s].state != REQ_IDLE then
      if req[id][s].op != OP_READ & req[id][s].line = line then
        assert !isundefined(req[id][s].version)
          "writes of one ID took effect out of AW order";
      endif;
    endif;
  endfor;
  last_version := last_version + 1;
  req[id][seq].version := last_version;
  latest[line] := last_version;
end;

procedure ReadResult(id: IdT; seq: SeqT; version: VerT);
begin
  assert version >= req[id][seq].floor "read returned data older than its serialization";
  assert version <= last_version "read returned data not yet written";
  Done(id, seq);
end;

-- A victim is evicted on the T1 view. Data leaves for memory only when the
-- view says dirty. Memory takes the data at T4, which is what the read-out
-- must find in the bank.
procedure Evict(view: TagView; w: WayT; credit: boolean; rec: RecT);
var cell: Cell;
begin
  if view[w].valid then
    cell := ArchCell(w);
    occupancy[view[w].owner] := occupancy[view[w].owner] - 1;
    if view[w].stashed then
      stashed_count[view[w].owner] := stashed_count[view[w].owner] - 1;
    endif;
    if view[w].dirty then
      assert credit "dirty victim without a writeback credit";
      memory[view[w].line] := cell.version;
      records[rec].state := REC_READOUT;
      records[rec].line := view[w].line;
    else
      assert cell.line != view[w].line | cell.version = memory[view[w].line]
        "clean victim holds data newer than memory";
    endif;
  endif;
end;

procedure Install(view: TagView; w: WayT; line: LineT; owner: IdT; dirty: boolean;
                  stashed: boolean; version: VerT; row: RrpvRow; rec: RecT);
var next_tags: TagView;
    next: RrpvRow;
    op: BankOp;
    cell: Cell;
begin
  next_tags := view;
  next_tags[w].valid := true;
  next_tags[w].dirty := dirty;
  next_tags[w].stashed := stashed;
  next_tags[w].owner := owner;
  next_tags[w].line := line;
  next := row;
  next[w] := 1;
  QueueTag(next_tags, next);

  undefine op;
  op.kind := BANK_FILL;
  op.way := w;
  op.line := line;
  op.version := version;
  op.victim := view[w].valid & view[w].dirty;
  if op.victim then
    cell := ArchCell(w);
    op.victim_line := view[w].line;
    op.victim_version := cell.version;
    op.rec := rec;
  endif;
  BankIssue(op);

  occupancy[owner] := occupancy[owner] + 1;
  if stashed then
    stashed_count[owner] := stashed_count[owner] + 1;
  endif;
end;

function OwnsWay(view: TagView; owner: IdT): boolean;
begin
  return exists w: WayT do view[w].valid & view[w].owner = owner endexists;
end;

function NeedsVictim(s: Stage): boolean;
var m: MshrChoiceT;
begin
  if s.kind = STAGE_FILL then
    return true;
  endif;
  if s.kind != STAGE_REQUEST then
    return false;
  endif;
  alias r: req[s.id][s.seq] do
    if (r.op != OP_WRITE_FULL & r.op != OP_STASH) | ViewHit(s.view, r.line) != NUM_WAYS then
      return false;
    endif;
    m := MshrFor(r.line);
    return m = NUM_MSHRS & !FillOpen(r.line) & !FillBypassed(r.line)
         & !(FIX_BLOCKED_BIT = 1 & blocked[s.id] & blocked_seq[s.id] != s.seq);
  endalias;
end;

function VictimLegal(s: Stage; victim: WayChoiceT): boolean;
begin
  if !NeedsVictim(s) then
    return victim = 0;
  endif;
  if BypassInScope(s.line) then
    return victim = NUM_WAYS;
  endif;
  if victim != NUM_WAYS then
    return true;
  endif;
  if s.kind = STAGE_FILL then
    return !OwnsWay(s.view, fill.owner);
  endif;

  -- a stash write falls back to a write-through when its quota is full
  return !OwnsWay(s.view, s.id) | req[s.id][s.seq].op = OP_STASH;
end;

-- Walk operation of a command over one line

procedure DecideWalk(view: TagView; row: RrpvRow);
var hit: WayChoiceT;
    rec: RecT;
    next_tags: TagView;
    m: MshrChoiceT;
    cell: Cell;
begin
  hit := ViewHit(view, maint.line);
  if hit != NUM_WAYS then
    next_tags := view;
    if view[hit].dirty & maint.op != MAINT_INVAL then
      if !FreeRecordExists() then
        maint.state := MAINT_WAIT;
        maint.credit_wait := true;
        return;
      endif;
      rec := FreeRecord();
      records[rec].state := REC_READOUT;
      records[rec].line := maint.line;
      cell := ArchCell(hit);
      memory[maint.line] := cell.version;
      IssueReadout(hit, maint.line, cell.version, rec);
      next_tags[hit].dirty := false;
    elsif view[hit].dirty then
      -- dropped by the invalidate, so reads see memory from now on
      latest[maint.line] := memory[maint.line];
    endif;
    if maint.op != MAINT_CLEAN then
      occupancy[view[hit].owner] := occupancy[view[hit].owner] - 1;
      if view[hit].stashed then
        stashed_count[view[hit].owner] := stashed_count[view[hit].owner] - 1;
      endif;
      undefine next_tags[hit];
      next_tags[hit].valid := false;
    endif;
    QueueTag(next_tags, row);
  endif;

  -- walk ends
  m := MshrFor(maint.line);
  if m != NUM_MSHRS then
    mshr[m].counted := true;
  endif;
  if fill.state != FILL_FREE & fill.line = maint.line then
    fill.counted := true;
  endif;
  maint.state := MAINT_DRAIN;
  undefine maint.credit_wait;
end;

procedure DecideClear(w: WayT; view: TagView; row: RrpvRow);
var next_tags: TagView;
begin
  if view[w].valid & view[w].line = stash_clear[w].line & view[w].stashed then
    next_tags := view;
    next_tags[w].stashed := false;
    QueueTag(next_tags, row);
    stashed_count[view[w].owner] := stashed_count[view[w].owner] - 1;
  endif;
  undefine stash_clear[w];
  stash_clear[w].pending := false;
end;

procedure DecideRequest(id: IdT; seq: SeqT; view: TagView; row: RrpvRow; victim: WayChoiceT);
var hit: WayChoiceT;
    m: MshrChoiceT;
    rec: RecT;
    cell: Cell;
    next: RrpvRow;
    next_tags: TagView;
begin
  rec := 0;
  alias r: req[id][seq] do

  if FIX_BLOCKED_BIT = 1 & blocked[id] & seq != blocked_seq[id] then
    Nack(id, seq, NACK_ORDER);
    return;
  endif;

  hit := ViewHit(view, r.line);

  -- hit
  if hit != NUM_WAYS then
    Accept(id, seq);
    cell := ArchCell(hit);
    assert cell.line = r.line "hit on a way whose data is of another line";
    switch r.op
    case OP_READ:
      r.floor := latest[r.line];
      r.state := REQ_WAIT;
      IssueRead(hit, r.line, id, seq);
      if view[hit].stashed & !StashClearPass() then
        -- the read writes the tag row it saw at T1
        next_tags := view;
        next_tags[hit].stashed := false;
        next := row;
        next[hit] := 0;
        QueueTag(next_tags, next);
        stashed_count[view[hit].owner] := stashed_count[view[hit].owner] - 1;
      else
        if view[hit].stashed & !stash_clear[hit].pending then
          stash_clear[hit].pending := true;
          stash_clear[hit].in_pipe := false;
          stash_clear[hit].line := view[hit].line;
        endif;
        QueuePromote(row, hit);
      endif;
    case OP_WRITE_FULL, OP_STASH:
      SerializeWrite(id, seq);
      IssueWrite(hit, r.line, r.version);
      if view[hit].dirty then
        QueuePromote(row, hit);
      else
        next_tags := view;
        next_tags[hit].dirty := true;
        next := row;
        next[hit] := 0;
        QueueTag(next_tags, next);
      endif;
      Done(id, seq);
    case OP_WRITE_PART:
      if view[hit].dirty then
        SerializeWrite(id, seq);
        IssueWrite(hit, r.line, r.version);
        QueuePromote(row, hit);
        Done(id, seq);
      else
        lock.active := true;
        lock.id := id;
        lock.seq := seq;
        lock.way := hit;
        r.state := REQ_WAIT;
        IssueMerge(hit, r.line, id, seq);
      endif;
    endswitch;
    return;
  endif;

  if FIX_FILL_CLOSE = 1 & FillBypassed(r.line) then
    Nack(id, seq, NACK_LINE);
    return;
  endif;

  -- merge
  m := MshrFor(r.line);
  if m != NUM_MSHRS | FillOpen(r.line) then
    if r.op = OP_READ then
      if m != NUM_MSHRS & TargetCount(mshr[m].targets) < NUM_TARGETS then
        mshr[m].targets[id][seq] := true;
      elsif m = NUM_MSHRS & TargetCount(fill.targets) < NUM_TARGETS then
        fill.targets[id][seq] := true;
      else
        Nack(id, seq, NACK_TGT);
        return;
      endif;
      Accept(id, seq);
      r.floor := latest[r.line];
      r.state := REQ_WAIT;
    else
      Accept(id, seq);
      SerializeWrite(id, seq);
      if m != NUM_MSHRS then
        mshr[m].merged := true;
        mshr[m].version := r.version;
      else
        fill.merged := true;
        fill.version := r.version;
      endif;
      Done(id, seq);
    endif;
    return;
  endif;

  -- miss
  switch r.op
  case OP_READ:
    if !exists i: MshrT do mshr[i].state = MSHR_FREE endexists then
      Nack(id, seq, NACK_MSHR);
      return;
    endif;
    Accept(id, seq);
    for i: MshrT do
      if mshr[i].state = MSHR_FREE & m = NUM_MSHRS then
        m := i;
      endif;
    endfor;
    mshr[m].state := MSHR_WAIT;
    mshr[m].line := r.line;
    mshr[m].owner := id;
    mshr[m].merged := false;
    mshr[m].counted := false;
    undefine mshr[m].version;
    ClearTargets(mshr[m].targets);
    mshr[m].targets[id][seq] := true;
    r.floor := latest[r.line];
    r.state := REQ_WAIT;
  case OP_WRITE_FULL, OP_STASH:
    if victim = NUM_WAYS | (view[victim].valid & view[victim].dirty) then
      if !FreeRecordExists() then
        Nack(id, seq, NACK_WBB);
        return;
      endif;
      rec := FreeRecord();
    endif;
    Accept(id, seq);
    SerializeWrite(id, seq);
    if victim = NUM_WAYS then
      records[rec].state := REC_LIVE;
      records[rec].line := r.line;
      memory[r.line] := r.version;
    else
      Evict(view, victim, true, rec);
      Install(view, victim, r.line, id, true, r.op = OP_STASH, r.version, row, rec);
    endif;
    Done(id, seq);
  case OP_WRITE_PART:
    if !FreeRecordExists() then
      Nack(id, seq, NACK_WBB);
      return;
    endif;
    Accept(id, seq);
    SerializeWrite(id, seq);
    rec := FreeRecord();
    records[rec].state := REC_LIVE;
    records[rec].line := r.line;
    memory[r.line] := r.version;
    Done(id, seq);
  endswitch;

  endalias;
end;

procedure DecideFill(view: TagView; row: RrpvRow; victim: WayChoiceT);
var used: boolean;
begin
  used := false;
  if victim = NUM_WAYS then
    if fill.merged then
      records[fill.credit].state := REC_LIVE;
      records[fill.credit].line := fill.line;
      memory[fill.line] := fill.version;
      used := true;
    endif;
    fill.state := FILL_BYPASSED;
  else
    if view[victim].valid & view[victim].dirty then
      used := true;
    endif;
    Evict(view, victim, true, fill.credit);
    Install(view, victim, fill.line, fill.owner, fill.merged, false, fill.version, row,
            fill.credit);
    fill.state := FILL_INSTALLED;
  endif;
  if !used then
    undefine records[fill.credit];
    records[fill.credit].state := REC_FREE;
  endif;
  undefine fill.credit;
end;

-- The holder loses the granted entry, and a younger one moves up.
procedure HolderRemove(h: HolderT);
begin
  if h = 0 then
    holder[0] := holder[1];
  endif;
  undefine holder[1];
  holder[1].valid := false;
end;

-- One clock cycle of the tagpipe. The ingress holder, the fill queue and
-- the data banks change between clock edges, in any order. The fill-queue
-- level flag comes from fills of other sets, so it is a free input.

ruleset victim: WayChoiceT; force: boolean do
  rule "clock"
    VictimLegal(stage[4], victim) & (!force | fill.state = FILL_READY)
  ==>
  var stall: boolean;
      written: boolean;
      granted: boolean;
      older_ok: boolean;
      younger_ok: boolean;
      fill_ok: boolean;
      fill_first: boolean;
      before: QueueCountT;
      row: RrpvRow;
      source: SourceT;
      w: WayT;
  begin
    -- T4 decision, stalled only by a full tag-write queue. The replacement
    -- row it decides on must be the current one.
    stall := stage[4].kind != STAGE_EMPTY & queue_count = QUEUE_DEPTH;
    before := queue_count;
    if !stall & stage[4].kind != STAGE_EMPTY then
      assert SameRow(stage[4].rrpv, ArchRrpv()) "replacement row at T4 is out of date";
      switch stage[4].kind
      case STAGE_REQUEST:
        DecideRequest(stage[4].id, stage[4].seq, stage[4].view, stage[4].rrpv, victim);
      case STAGE_FILL:
        DecideFill(stage[4].view, stage[4].rrpv, victim);
      case STAGE_WALK:
        DecideWalk(stage[4].view, stage[4].rrpv);
      case STAGE_CLEAR:
        DecideClear(stage[4].way, stage[4].view, stage[4].rrpv);
      endswitch;
    endif;

    -- T4 forwards the row it wrote to the younger lookups in T1 to T3
    written := queue_count > before;
    if written then
      row := queue[queue_count - 1].row;
    else
      undefine row;
    endif;
    if SHARED_READS = 1 & FIX_RRPV_FORWARD = 1 & written then
      for s: StageT do
        if s < 4 & stage[s].kind != STAGE_EMPTY then
          stage[s].rrpv := row;
        endif;
      endfor;
    endif;

    -- T0 sources: internal operations, then the ingress and fills
    source := SRC_NONE;
    older_ok := false;
    younger_ok := false;
    fill_ok := false;
    if !stall then
      older_ok := holder[0].valid & HolderEligible(0);
      younger_ok := holder[1].valid & holder[1].id != holder[0].id & HolderEligible(1);
      fill_ok := fill.state = FILL_READY & WriterEligible();
      if WalkWaiting() & WriterEligible() then
        source := SRC_WALK;
      elsif ClearWaiting() & WriterEligible() then
        source := SRC_CLEAR;
      else
        if force then
          fill_first := ingress_lost < INGRESS_AGE;
        else
          fill_first := fill_lost = FILL_AGE;
        endif;
        if fill_ok & (fill_first | !(older_ok | younger_ok)) then
          source := SRC_FILL;
        elsif older_ok then
          source := SRC_OLDER;
        elsif younger_ok then
          source := SRC_YOUNGER;
        endif;
      endif;
    endif;

    -- bank arbitration between the tag-write queue and the grant
    granted := false;
    if queue_count > 0 & (source = SRC_NONE | queue_count >= QUEUE_PRIORITY | NeedsQueue()) then
      QueueDrain();
    elsif source != SRC_NONE then
      granted := true;
    endif;

    -- aging
    if granted then
      if source = SRC_OLDER | source = SRC_YOUNGER then
        ingress_lost := 0;
      elsif (older_ok | younger_ok) & ingress_lost < INGRESS_AGE then
        ingress_lost := ingress_lost + 1;
      endif;
      if source = SRC_FILL | !fill_ok then
        fill_lost := 0;
      elsif fill_lost < FILL_AGE then
        fill_lost := fill_lost + 1;
      endif;
    endif;

    -- shift
    if !stall then
      stage[4] := stage[3];
      stage[3] := stage[2];
      stage[2] := stage[1];
      ClearStage(1);
      if granted then
        switch source
        case SRC_OLDER, SRC_YOUNGER:
          alias h: holder[source = SRC_OLDER ? 0 : 1] do
            stage[1].kind := STAGE_REQUEST;
            stage[1].id := h.id;
            stage[1].seq := h.seq;
            stage[1].op := req[h.id][h.seq].op;
            stage[1].line := req[h.id][h.seq].line;
            req[h.id][h.seq].state := REQ_PIPE;
          endalias;
          HolderRemove(source = SRC_OLDER ? 0 : 1);
        case SRC_FILL:
          stage[1].kind := STAGE_FILL;
          stage[1].line := fill.line;
          fill.state := FILL_PIPE;
        case SRC_WALK:
          stage[1].kind := STAGE_WALK;
          stage[1].line := maint.line;
          maint.state := MAINT_PIPE;
        case SRC_CLEAR:
          w := ClearWay();
          stage[1].kind := STAGE_CLEAR;
          stage[1].line := stash_clear[w].line;
          stage[1].way := w;
          stash_clear[w].in_pipe := true;
        endswitch;
        for v: WayT do
          stage[1].view[v] := tags[v];
        endfor;
        if SHARED_READS = 1 & FIX_RRPV_FORWARD = 1 then
          stage[1].rrpv := ArchRrpv();
        else
          stage[1].rrpv := rrpv;
        endif;
      endif;
    endif;

    if !holder[0].valid then
      ingress_lost := 0;
    endif;
    if fill.state != FILL_READY then
      fill_lost := 0;
    endif;
  endrule;
endruleset;

ruleset op: MaintOpT; line: LineT do
  rule "software starts a maintenance command"
    MAINT = 1 & maint.state = MAINT_IDLE
  ==>
  begin
    maint.state := MAINT_WAIT;
    maint.op := op;
    maint.line := line;
    maint.credit_wait := false;
    if op != MAINT_CLEAN then
      maint.valid_at_go := exists w: WayT do ArchValid(w) & ArchLine(w) = line endexists;
    endif;
  endrule;
endruleset;

rule "MAINT_DONE"
  maint.state = MAINT_DRAIN
  & !(exists m: MshrT do mshr[m].state != MSHR_FREE & mshr[m].counted endexists)
  & !(fill.state != FILL_FREE & fill.counted)
==>
begin
  if maint.op != MAINT_CLEAN & maint.valid_at_go then
    assert !exists w: WayT do ArchValid(w) & ArchLine(w) = maint.line endexists
      "line valid at GO is still valid at MAINT_DONE";
  endif;
  undefine maint;
  maint.state := MAINT_OVER;
endrule;

-- Ingress into the holder

procedure HolderLoad(id: IdT; seq: SeqT);
begin
  if holder[0].valid then
    holder[1].valid := true;
    holder[1].id := id;
    holder[1].seq := seq;
  else
    holder[0].valid := true;
    holder[0].id := id;
    holder[0].seq := seq;
  endif;
  req[id][seq].state := REQ_HELD;
end;

ruleset id: IdT; op: OpT; line: LineT do
  rule "ingress issues a new request into the holder"
    !holder[1].valid
    & issued[id] < NUM_SEQ & !HasParked(id)
    & (op != OP_STASH | STASH = 1)
  ==>
  var seq: SeqT;
  begin
    seq := issued[id];
    issued[id] := issued[id] + 1;
    req[id][seq].op := op;
    req[id][seq].line := line;
    HolderLoad(id, seq);
  endrule;
endruleset;

ruleset id: IdT; seq: SeqT do
  rule "ingress retries a parked request into the holder"
    !holder[1].valid
    & req[id][seq].state = REQ_PARKED & !OlderParked(id, seq) & WakeLevel(id, seq)
  ==>
  begin
    undefine req[id][seq].reason;
    HolderLoad(id, seq);
  endrule;
endruleset;

-- Data banks. The bank may start either queue's head, within the order
-- rules, which covers the read-first choice and its aging.

rule "bank starts the head of the read queue"
  read_count > 0
==>
begin
  alias op: read_queue[0] do
    assert !isundefined(cells[op.way].line) & cells[op.way].line = op.line
      "read hit a way that holds another line";
    assert cells[op.way].version = req[op.id][op.seq].floor
      "hit read returned other data than its T4 pass";
    ReadResult(op.id, op.seq, cells[op.way].version);
  endalias;
  PopRead();
endrule;

rule "bank starts the head of the update queue"
  UpdateMayStart() & update_queue[0].kind != BANK_MERGE
==>
begin
  alias op: update_queue[0] do
    switch op.kind
    case BANK_READ:
      assert !isundefined(cells[op.way].line) & cells[op.way].line = op.line
        "read hit a way that holds another line";
      assert cells[op.way].version = req[op.id][op.seq].floor
        "hit read returned other data than its T4 pass";
      ReadResult(op.id, op.seq, cells[op.way].version);
    case BANK_WRITE:
      assert !isundefined(cells[op.way].line) & cells[op.way].line = op.line
        "write reached a way that holds another line";
      cells[op.way].version := op.version;
    case BANK_FILL, BANK_READOUT:
      if op.victim then
        assert cells[op.way].line = op.victim_line & cells[op.way].version = op.victim_version
          "victim read-out took other data than the line's last write";
        records[op.rec].state := REC_LIVE;
      endif;
      if op.kind = BANK_FILL then
        cells[op.way].line := op.line;
        cells[op.way].version := op.version;
      endif;
    case BANK_MERGE:
      error "merge started without its check";
    endswitch;
  endalias;
  PopUpdate();
endrule;

-- The merge of a partial write to a clean line checks the old word.

ruleset bad: boolean do
  rule "bank merges a partial write and checks the old word"
    UpdateMayStart() & update_queue[0].kind = BANK_MERGE & queue_count < QUEUE_DEPTH
  ==>
  var id: IdT;
      seq: SeqT;
      tag: Tag;
      view: TagView;
  begin
    assert lock.active & lock.id = update_queue[0].id & lock.seq = update_queue[0].seq
      & lock.way = update_queue[0].way "merge without its set lock";
    id := lock.id;
    seq := lock.seq;
    tag := ArchTag(lock.way);
    assert tag.valid & tag.line = req[id][seq].line
      "line lost while its partial write waits for the check";
    assert cells[lock.way].line = req[id][seq].line "partial write hit a way that holds another line";
    view := ArchRow();
    if bad then
      occupancy[tag.owner] := occupancy[tag.owner] - 1;
      if tag.stashed then
        stashed_count[tag.owner] := stashed_count[tag.owner] - 1;
      endif;
      undefine view[lock.way];
      view[lock.way].valid := false;
      QueueTag(view, ArchRrpv());
      Nack(id, seq, NACK_RETRY);
    else
      SerializeWrite(id, seq);
      cells[lock.way].version := req[id][seq].version;
      view[lock.way].dirty := true;
      QueueTag(view, ArchRrpv());
      Done(id, seq);
    endif;
    undefine lock;
    lock.active := false;
    PopUpdate();
  endrule;
endruleset;

-- MSHRs, fill queue, memory

ruleset m: MshrT do
  rule "MSHR issues its memory read"
    mshr[m].state = MSHR_WAIT & !LineHasRecord(mshr[m].line)
  ==>
  begin
    mshr[m].state := MSHR_READ;
  endrule;

  rule "memory returns the last R beat"
    mshr[m].state = MSHR_READ & fill.state = FILL_FREE
  ==>
  begin
    fill.state := FILL_CREDIT;
    fill.line := mshr[m].line;
    fill.owner := mshr[m].owner;
    fill.merged := mshr[m].merged;
    if mshr[m].merged then
      fill.version := mshr[m].version;
    else
      fill.version := memory[mshr[m].line];
    endif;
    fill.targets := mshr[m].targets;
    fill.counted := mshr[m].counted;
    undefine mshr[m];
    mshr[m].state := MSHR_FREE;
  endrule;
endruleset;

rule "fill takes a writeback credit"
  fill.state = FILL_CREDIT & FreeRecordExists()
==>
begin
  fill.credit := FreeRecord();
  records[fill.credit].state := REC_RESERVED;
  fill.state := FILL_READY;
endrule;

rule "fill-queue entry serves its targets and retires"
  fill.state = FILL_INSTALLED | fill.state = FILL_BYPASSED
==>
begin
  for i: IdT do
    for s: SeqT do
      if fill.targets[i][s] then
        ReadResult(i, s, fill.version);
      endif;
    endfor;
  endfor;
  ClearFill();
endrule;

ruleset r: RecT do
  rule "memory returns B"
    records[r].state = REC_LIVE
  ==>
  begin
    undefine records[r];
    records[r].state := REC_FREE;
  endrule;
endruleset;

-- Starting over when everything is idle leaves rumur's deadlock check to
-- flag only states that still have work.
rule "all traffic done, start over"
  AllIdle()
==>
begin
  Init();
endrule;

startstate "reset"
begin
  Init();
endstartstate;

-- Ownership and occupancy on the architectural tags

invariant "at most one valid copy of a line"
  forall a: WayT do forall b: WayT do
    a = b | !ArchValid(a) | !ArchValid(b) | ArchLine(a) != ArchLine(b)
  endforall endforall;

invariant "occupancy matches the tags"
  forall i: IdT do
    occupancy[i] = (ArchOwnedBy(0, i) ? 1 : 0) + (ArchOwnedBy(1, i) ? 1 : 0)
  endforall;

invariant "a cached line has no MSHR or open fill"
  forall w: WayT do
    !ArchValid(w)
    | (MshrFor(ArchLine(w)) = NUM_MSHRS & !FillOpen(ArchLine(w))
       & !FillBypassed(ArchLine(w)))
  endforall;

invariant "stash count matches the marked lines"
  forall i: IdT do
    stashed_count[i] = (ArchStashedBy(0, i) ? 1 : 0) + (ArchStashedBy(1, i) ? 1 : 0)
  endforall;

-- Data on the architectural view of the bank

invariant "a valid way's data is of the line its tag names"
  forall w: WayT do
    !ArchValid(w) | ArchCellLine(w) = ArchLine(w)
  endforall;
