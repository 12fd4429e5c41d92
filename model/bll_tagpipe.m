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

  -- commands per round (0 or 1), stash writes issued (1) or not (0)
  MAINT: 1;
  STASH: 1;

  -- Reads wait only for older tag writers of the set and older requests of
  -- the same line (1), or for everything in the set (0).
  SHARED_READS: 1;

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
  StageT: 0..4;
  SmallCountT: 0..8;
  RrpvT: 0..1;

  TargetSet: array [IdT] of array [SeqT] of boolean;

  OpT: enum { OP_READ, OP_WRITE_FULL, OP_WRITE_PART, OP_STASH };
  ReqStateT: enum { REQ_IDLE, REQ_PIPE, REQ_PARKED, REQ_WAIT, REQ_DONE };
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

  RecStateT: enum { REC_FREE, REC_RESERVED, REC_LIVE };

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

  stage: array [StageT] of Stage;
  tags: array [WayT] of Tag;
  rrpv: RrpvRow;
  queue: array [QueueT] of QueueEntry;
  queue_count: QueueCountT;
  lock: EccLock;
  stash_clear: array [WayT] of StashClear;
  maint: Maint;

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

function SameRow(a: RrpvRow; b: RrpvRow): boolean;
begin
  return forall w: WayT do a[w] = b[w] endforall;
end;

function QueuedTagWrite(): boolean;
begin
  return exists q: QueueT do q < queue_count & queue[q].kind = QUEUE_TAG endexists;
end;

-- A read at T0 under SHARED_READS waits for fills and writes of the set and
-- for any request of its own line in T1 to T4.
function ReadBlocked(line: LineT): boolean;
begin
  return exists s: StageT do
    s > 0 & (stage[s].kind = STAGE_FILL | stage[s].kind = STAGE_WALK
             | stage[s].kind = STAGE_CLEAR
             | (stage[s].kind = STAGE_REQUEST & (stage[s].op != OP_READ | stage[s].line = line)))
  endexists;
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
  return exists r: RecT do records[r].state = REC_LIVE & records[r].line = line endexists;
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
-- view says dirty.
procedure Evict(view: TagView; w: WayT; credit: boolean; rec: RecT);
begin
  if view[w].valid then
    occupancy[view[w].owner] := occupancy[view[w].owner] - 1;
    if view[w].stashed then
      stashed_count[view[w].owner] := stashed_count[view[w].owner] - 1;
    endif;
    if view[w].dirty then
      assert credit "dirty victim without a writeback credit";
      memory[view[w].line] := cells[w].version;
      records[rec].state := REC_LIVE;
      records[rec].line := view[w].line;
    else
      assert cells[w].line != view[w].line | cells[w].version = memory[view[w].line]
        "clean victim holds data newer than memory";
    endif;
  endif;
end;

procedure Install(view: TagView; w: WayT; line: LineT; owner: IdT; dirty: boolean;
                  stashed: boolean; version: VerT; row: RrpvRow);
var next_tags: TagView;
    next: RrpvRow;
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
  cells[w].line := line;
  cells[w].version := version;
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
      records[rec].state := REC_LIVE;
      records[rec].line := maint.line;
      memory[maint.line] := cells[hit].version;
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
    tag: Tag;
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
    switch r.op
    case OP_READ:
      assert cells[hit].line = r.line "read hit a way that holds another line";
      r.floor := latest[r.line];
      ReadResult(id, seq, cells[hit].version);
      if view[hit].stashed & FIX_STASH_CLEAR_PASS = 0 then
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
      assert cells[hit].line = r.line "write hit a way that holds another line";
      cells[hit].version := r.version;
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
        assert cells[hit].line = r.line "write hit a way that holds another line";
        cells[hit].version := r.version;
        QueuePromote(row, hit);
        Done(id, seq);
      else
        lock.active := true;
        lock.id := id;
        lock.seq := seq;
        lock.way := hit;
        r.state := REQ_WAIT;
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
      Install(view, victim, r.line, id, true, r.op = OP_STASH, r.version, row);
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
    Install(view, victim, fill.line, fill.owner, fill.merged, false, fill.version, row);
    fill.state := FILL_INSTALLED;
  endif;
  if !used then
    undefine records[fill.credit];
    records[fill.credit].state := REC_FREE;
  endif;
  undefine fill.credit;
end;

-- One clock cycle of the tagpipe. T0 is loaded by the rules after this one,
-- between clock edges.

ruleset victim: WayChoiceT do
  rule "clock"
    VictimLegal(stage[4], victim)
  ==>
  var stall: boolean;
      advance: boolean;
      want: boolean;
      interlock: boolean;
      needs_queue: boolean;
      written: boolean;
      before: QueueCountT;
      row: RrpvRow;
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
    if FIX_RRPV_FORWARD = 1 & written then
      for s: StageT do
        if s > 0 & s < 4 & stage[s].kind != STAGE_EMPTY then
          stage[s].rrpv := row;
        endif;
      endfor;
    endif;

    -- bank arbitration and the T0 interlock
    if stage[0].kind = STAGE_REQUEST & stage[0].op = OP_READ & SHARED_READS = 1 then
      needs_queue := FIX_QUEUE_INTERLOCK = 1 & QueuedTagWrite();
      interlock := ReadBlocked(stage[0].line) | needs_queue
                 | (FIX_ECC_LOCK = 1 & lock.active);
    else
      needs_queue := stage[0].kind != STAGE_EMPTY & FIX_QUEUE_INTERLOCK = 1 & queue_count > 0;
      interlock := stage[1].kind != STAGE_EMPTY | stage[2].kind != STAGE_EMPTY
                 | stage[3].kind != STAGE_EMPTY | stage[4].kind != STAGE_EMPTY
                 | needs_queue
                 | (FIX_ECC_LOCK = 1 & lock.active);
    endif;
    want := stage[0].kind != STAGE_EMPTY & !interlock & !stall;
    advance := false;
    if queue_count > 0 & (!want | queue_count >= QUEUE_PRIORITY | needs_queue) then
      QueueDrain();
    elsif want then
      advance := true;
    endif;

    -- shift
    if !stall then
      stage[4] := stage[3];
      stage[3] := stage[2];
      stage[2] := stage[1];
      ClearStage(1);
      if advance then
        stage[1] := stage[0];
        for w: WayT do
          stage[1].view[w] := tags[w];
        endfor;
        if FIX_RRPV_FORWARD = 1 then
          stage[1].rrpv := ArchRrpv();
        else
          stage[1].rrpv := rrpv;
        endif;
        ClearStage(0);
      endif;
    endif;
  endrule;
endruleset;

rule "fill enters T0"
  stage[0].kind = STAGE_EMPTY & fill.state = FILL_READY
==>
begin
  stage[0].kind := STAGE_FILL;
  stage[0].line := fill.line;
  fill.state := FILL_PIPE;
endrule;

rule "walk enters T0"
  stage[0].kind = STAGE_EMPTY & maint.state = MAINT_WAIT
  & (!maint.credit_wait | FreeRecordExists())
==>
begin
  stage[0].kind := STAGE_WALK;
  stage[0].line := maint.line;
  maint.state := MAINT_PIPE;
endrule;

ruleset w: WayT do
  rule "stash clear enters T0"
    stage[0].kind = STAGE_EMPTY & stash_clear[w].pending & !stash_clear[w].in_pipe
  ==>
  begin
    stage[0].kind := STAGE_CLEAR;
    stage[0].line := stash_clear[w].line;
    stage[0].way := w;
    stash_clear[w].in_pipe := true;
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

-- The fill and the ingress load T0 in either order, which covers every
-- arbitration rule at T0.

ruleset id: IdT; op: OpT; line: LineT do
  rule "ingress issues a new request into T0"
    stage[0].kind = STAGE_EMPTY
    & issued[id] < NUM_SEQ & !HasParked(id)
    & (op != OP_STASH | STASH = 1)
  ==>
  var seq: SeqT;
  begin
    seq := issued[id];
    issued[id] := issued[id] + 1;
    req[id][seq].state := REQ_PIPE;
    req[id][seq].op := op;
    req[id][seq].line := line;
    stage[0].kind := STAGE_REQUEST;
    stage[0].id := id;
    stage[0].seq := seq;
    stage[0].op := op;
    stage[0].line := line;
  endrule;
endruleset;

ruleset id: IdT; seq: SeqT do
  rule "ingress retries a parked request into T0"
    stage[0].kind = STAGE_EMPTY
    & req[id][seq].state = REQ_PARKED & !OlderParked(id, seq) & WakeLevel(id, seq)
  ==>
  begin
    req[id][seq].state := REQ_PIPE;
    undefine req[id][seq].reason;
    stage[0].kind := STAGE_REQUEST;
    stage[0].id := id;
    stage[0].seq := seq;
    stage[0].op := req[id][seq].op;
    stage[0].line := req[id][seq].line;
  endrule;
endruleset;

-- Data unit check of the old word under a partial write to a clean line

ruleset bad: boolean do
  rule "data unit checks the old word"
    lock.active & queue_count < QUEUE_DEPTH
  ==>
  var id: IdT;
      seq: SeqT;
      tag: Tag;
      view: TagView;
  begin
    id := lock.id;
    seq := lock.seq;
    tag := ArchTag(lock.way);
    assert tag.valid & tag.line = req[id][seq].line
      "line lost while its partial write waits for the check";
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
      assert cells[lock.way].line = req[id][seq].line "partial write hit a way that holds another line";
      cells[lock.way].version := req[id][seq].version;
      view[lock.way].dirty := true;
      QueueTag(view, ArchRrpv());
      Done(id, seq);
    endif;
    undefine lock;
    lock.active := false;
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
