-- Banihal-LLC slice ordering and replay protocol, message level

const
  -- Three IDs of one request each keep the run short with maintenance on.
  -- The per-ID order rules need two requests per ID (2 and 2), and two
  -- refusals of one ID waiting at once need one ID of three (1 and 3, with
  -- RESIDENT at 1).
  NUM_IDS: 3;
  NUM_SEQ: 1;
  NUM_LINES: 2;
  NUM_WAYS: 2;
  NUM_MSHRS: 2;
  MSHR_CAP: 1;
  NUM_TARGETS: 2;
  NUM_RECORDS: 2;
  NUM_WBB: 2;
  PIPE_DEPTH: 2;
  MAX_VERSION: 4;
  -- partial-write checks that can wait at once, each on its own line
  NUM_LOCKS: 2;
  -- 1 starts every round with both lines resident clean
  RESIDENT: 0;

  -- Each rule found necessary by the model can be switched off (0) to
  -- replay its counterexample.
  FIX_BLOCKED_BIT: 1;
  -- 1 keeps a refusal list per ID, 0 only its oldest refused number
  FIX_BLOCKED_ALL: 1;
  FIX_FILL_CLOSE: 1;
  FIX_INVAL_CHECK: 1;
  FIX_YOUNGEST_RECORD: 1;
  FIX_ERROR_WRITE_THROUGH: 1;
  FIX_RETRY_BLOCKS: 1;
  -- replays only with NUM_WBB set to 1
  FIX_COPY_DECOUPLED: 1;
  FIX_CLEAN_BYPASS: 1;

  -- whole-line writes may fall back to a write-through like a stash write
  STASH: 1;
  -- commands per round (0 or 1)
  MAINT: 1;
  -- uncorrectable data words on read hits and under partial writes
  ECC_ERRORS: 1;

  -- maintenance completion and scope
  FIX_MAINT_BYPASS: 1;
  FIX_MAINT_WAIT_FILLS: 1;
  FIX_MAINT_WAIT_RECORDS: 1;

type
  IdT: scalarset(NUM_IDS);
  SeqT: 0..NUM_SEQ-1;
  CountT: 0..NUM_SEQ;
  LineT: scalarset(NUM_LINES);
  WayT: 0..NUM_WAYS-1;
  WayChoiceT: 0..NUM_WAYS;
  PartT: 0..1;
  VerT: 0..MAX_VERSION;
  WrittenT: 1..MAX_VERSION;
  MshrT: scalarset(NUM_MSHRS);
  LockT: scalarset(NUM_LOCKS);
  RecT: scalarset(NUM_RECORDS);
  PipeT: 0..PIPE_DEPTH-1;
  PipeCountT: 0..PIPE_DEPTH;
  SmallCountT: 0..8;

  LineData: array [PartT] of VerT;
  PartMask: array [PartT] of boolean;
  TargetSet: array [IdT] of array [SeqT] of boolean;

  OpT: enum { OP_READ, OP_WRITE_FULL, OP_WRITE_PART };
  ReqStateT: enum { REQ_IDLE, REQ_PIPE, REQ_PARKED, REQ_WAIT, REQ_READY, REQ_DONE };
  NackT: enum { NACK_MSHR, NACK_TGT, NACK_WBB, NACK_LINE, NACK_ORDER, NACK_RETRY };

  Request: record
    state: ReqStateT;
    op: OpT;
    line: LineT;
    part: PartT;
    reason: NackT;
    version: VerT;
    floor: LineData;
    data: LineData;
    slverr: boolean;
  end;

  Way: record
    valid: boolean;
    dirty: boolean;
    owner: IdT;
    line: LineT;
    data: LineData;
  end;

  MshrStateT: enum { MSHR_FREE, MSHR_COPY, MSHR_WAIT, MSHR_READ, MSHR_DATA };

  Mshr: record
    state: MshrStateT;
    line: LineT;
    partid: IdT;
    data: LineData;
    merged: PartMask;
    targets: TargetSet;
    source: RecT;
    failed: boolean;
    counted: boolean;
  end;

  FillStateT: enum { FILL_FREE, FILL_CREDIT, FILL_READY, FILL_PIPE, FILL_INSTALLED, FILL_BYPASSED };

  Fill: record
    state: FillStateT;
    line: LineT;
    partid: IdT;
    data: LineData;
    merged: PartMask;
    targets: TargetSet;
    failed: boolean;
    credit: RecT;
    counted: boolean;
  end;

  RecStateT: enum { REC_FREE, REC_RESERVED, REC_WAIT, REC_READY, REC_SENT };

  WriteRecord: record
    state: RecStateT;
    line: LineT;
    mask: PartMask;
    data: LineData;
    held: boolean;
    pinned: boolean;
    counted: boolean;
  end;

  PipeKindT: enum { PIPE_REQUEST, PIPE_FILL, PIPE_INVAL, PIPE_WALK };

  PipeEntry: record
    kind: PipeKindT;
    id: IdT;
    seq: SeqT;
  end;

  InvalStateT: enum { INVAL_NONE, INVAL_WAIT, INVAL_PIPE };

  InvalOp: record
    state: InvalStateT;
    way: WayT;
    line: LineT;
  end;

  EccLock: record
    active: boolean;
    id: IdT;
    seq: SeqT;
    way: WayT;
  end;

  MaintOpT: enum { MAINT_CLEAN, MAINT_INVAL, MAINT_FLUSH };
  MaintStateT: enum { MAINT_IDLE, MAINT_WAIT, MAINT_PIPE, MAINT_DRAIN, MAINT_OVER };

  -- one command over the range of one line
  Maint: record
    state: MaintStateT;
    op: MaintOpT;
    line: LineT;
    credit_wait: boolean;
    valid_at_go: boolean;
    acked_at_go: LineData;
  end;

var
  req: array [IdT] of array [SeqT] of Request;
  issued: array [IdT] of CountT;
  blocked: array [IdT] of array [SeqT] of boolean;

  pipe: array [PipeT] of PipeEntry;
  pipe_count: PipeCountT;

  tags: array [WayT] of Way;
  lock: array [LockT] of EccLock;
  inval: InvalOp;

  mshr: array [MshrT] of Mshr;
  fill: Fill;
  records: array [RecT] of WriteRecord;

  memory: array [LineT] of LineData;
  maint: Maint;

  -- ghost state for the data check
  image: array [LineT] of LineData;
  last_version: VerT;
  written_line: array [WrittenT] of LineT;
  written_mask: array [WrittenT] of PartMask;

-- Queries

function IsWrite(op: OpT): boolean;
begin
  return op != OP_READ;
end;

function HitWay(line: LineT): WayChoiceT;
var result: WayChoiceT;
begin
  result := NUM_WAYS;
  for w: WayT do
    if tags[w].valid & tags[w].line = line then
      result := w;
    endif;
  endfor;
  return result;
end;

-- A lock stands for its set, so it holds only its own line here. The two
-- lines still share the ways, and a locked way is never a victim.
function LineLocked(line: LineT): boolean;
begin
  return exists k: LockT do lock[k].active & tags[lock[k].way].line = line endexists;
end;

function WayLocked(way: WayChoiceT): boolean;
begin
  return way != NUM_WAYS
       & exists k: LockT do lock[k].active & lock[k].way = way endexists;
end;

function LockFree(): boolean;
begin
  return exists k: LockT do !lock[k].active endexists;
end;

function MshrExists(line: LineT): boolean;
begin
  return exists m: MshrT do mshr[m].state != MSHR_FREE & mshr[m].line = line endexists;
end;

function MshrFor(line: LineT): MshrT;
begin
  for m: MshrT do
    if mshr[m].state != MSHR_FREE & mshr[m].line = line then
      return m;
    endif;
  endfor;
  error "no MSHR for the line";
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

function MaintRunning(): boolean;
begin
  return maint.state = MAINT_WAIT | maint.state = MAINT_PIPE | maint.state = MAINT_DRAIN;
end;

-- While a command runs, allocations in its scope bypass. Without it a
-- clean command would leave a write merged before GO only in the cache.
function BypassInScope(line: LineT): boolean;
begin
  return FIX_MAINT_BYPASS = 1 & MaintRunning() & maint.line = line
       & (maint.op != MAINT_CLEAN | FIX_CLEAN_BYPASS = 1);
end;

function MshrsOf(partid: IdT): SmallCountT;
var count: SmallCountT;
begin
  count := 0;
  for m: MshrT do
    if mshr[m].state != MSHR_FREE & mshr[m].partid = partid then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function MshrAvailable(partid: IdT): boolean;
begin
  return (exists m: MshrT do mshr[m].state = MSHR_FREE endexists)
       & MshrsOf(partid) < MSHR_CAP;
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

function RecordLive(rec: RecT): boolean;
begin
  return records[rec].state = REC_WAIT
       | records[rec].state = REC_READY
       | records[rec].state = REC_SENT;
end;

function LineHasRecord(line: LineT): boolean;
begin
  return exists r: RecT do RecordLive(r) & records[r].line = line endexists;
end;

function WbbUsed(): SmallCountT;
var count: SmallCountT;
begin
  count := 0;
  for r: RecT do
    if records[r].state = REC_RESERVED
     | (RecordLive(r) & records[r].held) then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function CreditAvailable(): boolean;
begin
  return WbbUsed() < NUM_WBB
       & exists r: RecT do records[r].state = REC_FREE endexists;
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

-- The youngest record of a line is the one still waiting behind an
-- older record of that line, else the only one.
procedure YoungestRecord(line: LineT; var found: boolean; var result: RecT);
begin
  found := false;
  for r: RecT do
    if RecordLive(r) & records[r].line = line then
      if !found then
        found := true;
        result := r;
      elsif FIX_YOUNGEST_RECORD = 1 & records[r].state = REC_WAIT then
        result := r;
      elsif FIX_YOUNGEST_RECORD = 0 & records[result].state = REC_WAIT then
        result := r;
      endif;
    endif;
  endfor;
end;

function TargetsWaiting(line: LineT): boolean;
begin
  if MshrExists(line) then
    return TargetCount(mshr[MshrFor(line)].targets) = NUM_TARGETS;
  endif;
  if FillOpen(line) then
    return TargetCount(fill.targets) = NUM_TARGETS;
  endif;
  return false;
end;

function OlderParked(id: IdT; seq: SeqT): boolean;
begin
  return exists s: SeqT do s < seq & req[id][s].state = REQ_PARKED endexists;
end;

function HasParked(id: IdT): boolean;
begin
  return exists s: SeqT do req[id][s].state = REQ_PARKED endexists;
end;

-- Levels, not pulses: a parked request may retry whenever this holds.
function WakeLevel(id: IdT; seq: SeqT): boolean;
var line: LineT;
begin
  line := req[id][seq].line;
  switch req[id][seq].reason
  case NACK_MSHR:
    return MshrAvailable(id);
  case NACK_TGT:
    return !TargetsWaiting(line);
  case NACK_WBB:
    return CreditAvailable();
  case NACK_LINE:
    return !FillBypassed(line);
  else
    return true;
  endswitch;
end;

function AllIdle(): boolean;
begin
  return (forall i: IdT do issued[i] = NUM_SEQ
            & forall s: SeqT do req[i][s].state = REQ_DONE endforall
          endforall)
       & pipe_count = 0
       & (forall k: LockT do !lock[k].active endforall)
       & inval.state = INVAL_NONE
       & fill.state = FILL_FREE
       & (forall m: MshrT do mshr[m].state = MSHR_FREE endforall)
       & (forall r: RecT do records[r].state = REC_FREE endforall)
       & !MaintRunning();
end;

-- Resets

procedure ClearRequest(var r: Request);
begin
  undefine r;
  r.state := REQ_IDLE;
end;

procedure ClearWay(var w: Way);
begin
  undefine w;
  w.valid := false;
end;

procedure ClearMshr(var m: Mshr);
begin
  undefine m;
  m.state := MSHR_FREE;
end;

procedure ClearFill();
begin
  undefine fill;
  fill.state := FILL_FREE;
end;

procedure ClearRecord(var r: WriteRecord);
begin
  undefine r;
  r.state := REC_FREE;
end;

procedure ClearTargets(var targets: TargetSet);
begin
  for i: IdT do
    for s: SeqT do
      targets[i][s] := false;
    endfor;
  endfor;
end;

-- Each line takes a way of its own, clean and as in memory, as if one ID
-- had read both in an earlier round.
procedure Preload();
var w: WayChoiceT;
    owner: IdT;
begin
  for i: IdT do
    owner := i;
  endfor;
  w := 0;
  for l: LineT do
    if w < NUM_WAYS then
      tags[w].valid := true;
      tags[w].dirty := false;
      tags[w].owner := owner;
      tags[w].line := l;
      tags[w].data := memory[l];
      w := w + 1;
    endif;
  endfor;
end;

procedure Init();
begin
  for i: IdT do
    for s: SeqT do
      ClearRequest(req[i][s]);
      blocked[i][s] := false;
    endfor;
    issued[i] := 0;
  endfor;
  undefine pipe;
  pipe_count := 0;
  for w: WayT do
    ClearWay(tags[w]);
  endfor;
  for k: LockT do
    undefine lock[k];
    lock[k].active := false;
  endfor;
  undefine inval;
  inval.state := INVAL_NONE;
  for m: MshrT do
    ClearMshr(mshr[m]);
  endfor;
  ClearFill();
  for r: RecT do
    ClearRecord(records[r]);
  endfor;
  for l: LineT do
    for p: PartT do
      memory[l][p] := 0;
      image[l][p] := 0;
    endfor;
  endfor;
  last_version := 0;
  undefine written_line;
  undefine written_mask;
  undefine maint;
  maint.state := MAINT_IDLE;
  if RESIDENT = 1 then
    Preload();
  endif;
end;

-- Checks

procedure CheckRead(id: IdT; seq: SeqT);
var v: VerT;
begin
  alias r: req[id][seq] do
    if !r.slverr then
      for p: PartT do
        v := r.data[p];
        assert v <= last_version "read returned data not yet written";
        if v != 0 then
          assert written_line[v] = r.line & written_mask[v][p]
            "read returned data never written to its bytes";
        endif;
        assert v >= r.floor[p] "read returned data older than its serialization";
      endfor;
    endif;
  end;
end;

-- Pipe

procedure PipePush(kind: PipeKindT);
begin
  pipe[pipe_count].kind := kind;
  pipe_count := pipe_count + 1;
end;

procedure PipePushRequest(id: IdT; seq: SeqT);
begin
  pipe[pipe_count].kind := PIPE_REQUEST;
  pipe[pipe_count].id := id;
  pipe[pipe_count].seq := seq;
  pipe_count := pipe_count + 1;
end;

procedure PipePop();
begin
  for i: PipeT do
    if i + 1 < pipe_count then
      pipe[i] := pipe[i + 1];
    endif;
  endfor;
  pipe_count := pipe_count - 1;
  undefine pipe[pipe_count];
end;

-- Write records and the writeback buffer

procedure AllocRecord(rec: RecT; line: LineT; mask: PartMask; data: LineData);
var older: boolean;
begin
  older := LineHasRecord(line);
  records[rec].line := line;
  records[rec].mask := mask;
  for p: PartT do
    if mask[p] then
      records[rec].data[p] := data[p];
    else
      undefine records[rec].data[p];
    endif;
  endfor;
  records[rec].held := true;
  records[rec].pinned := false;
  records[rec].counted := false;
  if older then
    records[rec].state := REC_WAIT;
  else
    records[rec].state := REC_READY;
  endif;
end;

procedure ReleaseCredit();
begin
  ClearRecord(records[fill.credit]);
end;

-- A record made by a fill that maintenance waits for is waited for too.
procedure FillRecord(line: LineT; mask: PartMask; data: LineData);
begin
  AllocRecord(fill.credit, line, mask, data);
  records[fill.credit].counted := fill.counted;
end;

-- What memory will hold for a word once every record of the line has its B
function OutsideValue(line: LineT; p: PartT): VerT;
var result: VerT;
begin
  result := memory[line][p];
  for r: RecT do
    if RecordLive(r) & records[r].line = line & records[r].mask[p]
     & records[r].state != REC_WAIT then
      result := records[r].data[p];
    endif;
  endfor;
  for r: RecT do
    if RecordLive(r) & records[r].line = line & records[r].mask[p]
     & records[r].state = REC_WAIT then
      result := records[r].data[p];
    endif;
  endfor;
  return result;
end;

-- T4 decisions

-- The refusal list of an ID, one bit per sequence number. The head is the
-- oldest.
function ListHeld(id: IdT): boolean;
begin
  return exists s: SeqT do blocked[id][s] endexists;
end;

function ListHead(id: IdT): SeqT;
begin
  for s: SeqT do
    if blocked[id][s] then
      return s;
    endif;
  endfor;
  error "refusal list is empty";
end;

procedure Nack(id: IdT; seq: SeqT; reason: NackT);
begin
  alias r: req[id][seq] do
    r.state := REQ_PARKED;
    r.reason := reason;
    undefine r.version;
    undefine r.floor;
    undefine r.data;
    undefine r.slverr;
  end;
  if reason != NACK_RETRY | FIX_RETRY_BLOCKS = 1 then
    if FIX_BLOCKED_BIT = 1 then
      if FIX_BLOCKED_ALL = 0 then
        if !exists s: SeqT do s <= seq & blocked[id][s] endexists then
          for s: SeqT do
            blocked[id][s] := s = seq;
          endfor;
        endif;
      elsif reason = NACK_RETRY then
        blocked[id][seq] := true;
      elsif reason != NACK_ORDER & !ListHeld(id) then
        blocked[id][seq] := true;
      endif;
    endif;
  endif;
end;

procedure Accept(id: IdT; seq: SeqT);
begin
  blocked[id][seq] := false;
end;

-- Everything but the head of a held list is refused. The old bit held one
-- sequence number, which was then the head.
function Refused(id: IdT; seq: SeqT): boolean;
begin
  return ListHeld(id) & ListHead(id) != seq;
end;

procedure Respond(id: IdT; seq: SeqT);
begin
  req[id][seq].state := REQ_READY;
  if req[id][seq].op = OP_READ then
    CheckRead(id, seq);
  endif;
end;

-- Serialize a write: it takes effect here, so same-ID writes to the line
-- must already have taken effect in AW order.
procedure SerializeWrite(id: IdT; seq: SeqT);
var v: VerT;
begin
  alias r: req[id][seq] do
    for s: SeqT do
      if s < seq & req[id][s].state != REQ_DONE & req[id][s].state != REQ_IDLE then
        if IsWrite(req[id][s].op) & req[id][s].line = r.line then
          assert !isundefined(req[id][s].version)
            "writes of one ID took effect out of AW order";
        endif;
      endif;
    endfor;
    v := last_version + 1;
    last_version := v;
    r.version := v;
    written_line[v] := r.line;
    for p: PartT do
      written_mask[v][p] := r.op != OP_WRITE_PART | r.part = p;
      if written_mask[v][p] then
        image[r.line][p] := v;
      endif;
    endfor;
  end;
end;

procedure WriteData(id: IdT; seq: SeqT; var data: LineData);
begin
  alias r: req[id][seq] do
    for p: PartT do
      if r.op != OP_WRITE_PART | r.part = p then
        data[p] := r.version;
      endif;
    endfor;
  end;
end;

function WriteMask(id: IdT; seq: SeqT): PartMask;
var mask: PartMask;
begin
  for p: PartT do
    mask[p] := req[id][seq].op != OP_WRITE_PART | req[id][seq].part = p;
  endfor;
  return mask;
end;

function OwnsWayIn(partid: IdT): boolean;
begin
  return exists w: WayT do tags[w].valid & tags[w].owner = partid endexists;
end;

-- Legal victim choice: any way, or bypass when the requester owns no way
-- of the set.
function VictimLegal(partid: IdT; victim: WayChoiceT): boolean;
begin
  return !WayLocked(victim) & (victim != NUM_WAYS | !OwnsWayIn(partid));
end;

-- Only whole-line writes choose a victim. Any of them may go through to
-- memory, which covers a stash write over its quota. A stash write that
-- allocates is an ordinary whole-line write here, since its mark changes
-- nothing in this model.
function RequestVictimLegal(id: IdT; seq: SeqT; victim: WayChoiceT): boolean;
begin
  alias r: req[id][seq] do
    if r.op != OP_WRITE_FULL then
      return victim = 0;
    endif;
    if BypassInScope(r.line) then
      return victim = NUM_WAYS;
    endif;
    return !WayLocked(victim) & (STASH = 1 | VictimLegal(id, victim));
  endalias;
end;

-- A request of a locked line waits, and so does a partial write that needs
-- a lock when none is free.
function RequestMayDecide(id: IdT; seq: SeqT): boolean;
var hit: WayChoiceT;
begin
  alias r: req[id][seq] do
    if LineLocked(r.line) then
      return false;
    endif;
    hit := HitWay(r.line);
    return r.op != OP_WRITE_PART | hit = NUM_WAYS | tags[hit].dirty
         | Refused(id, seq) | LockFree();
  endalias;
end;

function VictimNeedsCredit(victim: WayChoiceT): boolean;
begin
  return victim != NUM_WAYS & tags[victim].valid & tags[victim].dirty;
end;

procedure T4Request(id: IdT; seq: SeqT; victim: WayChoiceT; ecc_bad: boolean);
var hit: WayChoiceT;
    m: MshrT;
    merge: boolean;
    rec: RecT;
    source: RecT;
    found: boolean;
    data: LineData;
    mask: PartMask;
begin
  alias r: req[id][seq] do

  if FIX_BLOCKED_ALL = 1 & ListHeld(id) then
    assert seq >= ListHead(id) "request older than the head of its refusal list reached T4";
  endif;
  if Refused(id, seq) then
    Nack(id, seq, NACK_ORDER);
    return;
  endif;

  hit := HitWay(r.line);

  -- hit
  if hit != NUM_WAYS then
    alias way: tags[hit] do
    switch r.op
    case OP_READ:
      if ecc_bad & !way.dirty then
        -- Refetch after the way is invalidated by its own tagpipe pass.
        Nack(id, seq, NACK_RETRY);
        inval.state := INVAL_WAIT;
        inval.way := hit;
        inval.line := r.line;
        return;
      endif;
      Accept(id, seq);
      r.floor := image[r.line];
      if ecc_bad then
        r.slverr := true;
        undefine r.data;
      else
        r.slverr := false;
        r.data := way.data;
      endif;
      Respond(id, seq);
    case OP_WRITE_FULL:
      Accept(id, seq);
      SerializeWrite(id, seq);
      WriteData(id, seq, way.data);
      way.dirty := true;
      r.slverr := false;
      Respond(id, seq);
    case OP_WRITE_PART:
      Accept(id, seq);
      if way.dirty then
        SerializeWrite(id, seq);
        WriteData(id, seq, way.data);
        r.slverr := false;
        Respond(id, seq);
      else
        found := false;
        for k: LockT do
          if !lock[k].active & !found then
            found := true;
            lock[k].active := true;
            lock[k].id := id;
            lock[k].seq := seq;
            lock[k].way := hit;
          endif;
        endfor;
        r.state := REQ_WAIT;
      endif;
    endswitch;
    endalias;
    return;
  endif;

  -- line closed after a fill that did not install
  if FIX_FILL_CLOSE = 1 & FillBypassed(r.line) then
    Nack(id, seq, NACK_LINE);
    return;
  endif;

  -- merge into an MSHR or an open fill-queue entry
  merge := MshrExists(r.line);
  if merge then
    m := MshrFor(r.line);
  endif;
  if merge | FillOpen(r.line) then
    if r.op = OP_READ then
      if merge & TargetCount(mshr[m].targets) < NUM_TARGETS then
        mshr[m].targets[id][seq] := true;
      elsif !merge & TargetCount(fill.targets) < NUM_TARGETS then
        fill.targets[id][seq] := true;
      else
        Nack(id, seq, NACK_TGT);
        return;
      endif;
      Accept(id, seq);
      r.floor := image[r.line];
      r.state := REQ_WAIT;
    else
      Accept(id, seq);
      SerializeWrite(id, seq);
      mask := WriteMask(id, seq);
      if merge then
        WriteData(id, seq, mshr[m].data);
        for p: PartT do
          mshr[m].merged[p] := mshr[m].merged[p] | mask[p];
        endfor;
      else
        WriteData(id, seq, fill.data);
        for p: PartT do
          fill.merged[p] := fill.merged[p] | mask[p];
        endfor;
      endif;
      r.slverr := false;
      Respond(id, seq);
    endif;
    return;
  endif;

  -- miss with no owner
  switch r.op
  case OP_READ:
    if !MshrAvailable(id) then
      Nack(id, seq, NACK_MSHR);
      return;
    endif;
    Accept(id, seq);
    found := false;
    for i: MshrT do
      if mshr[i].state = MSHR_FREE & !found then
        m := i;
        found := true;
      endif;
    endfor;
    alias e: mshr[m] do
      e.line := r.line;
      e.partid := id;
      e.counted := false;
      undefine e.data;
      e.merged[0] := false;
      e.merged[1] := false;
      ClearTargets(e.targets);
      e.targets[id][seq] := true;
      YoungestRecord(r.line, found, source);
      if found & records[source].held
       & records[source].mask[0] & records[source].mask[1] then
        e.state := MSHR_COPY;
        e.source := source;
        records[source].pinned := true;
      else
        e.state := MSHR_WAIT;
      endif;
    endalias;
    r.floor := image[r.line];
    r.state := REQ_WAIT;
  case OP_WRITE_FULL:
    if victim = NUM_WAYS | VictimNeedsCredit(victim) then
      if !CreditAvailable() then
        Nack(id, seq, NACK_WBB);
        return;
      endif;
      rec := FreeRecord();
    endif;
    Accept(id, seq);
    SerializeWrite(id, seq);
    WriteData(id, seq, data);
    if victim = NUM_WAYS then
      AllocRecord(rec, r.line, WriteMask(id, seq), data);
    else
      if VictimNeedsCredit(victim) then
        for p: PartT do
          mask[p] := true;
        endfor;
        AllocRecord(rec, tags[victim].line, mask, tags[victim].data);
      endif;
      tags[victim].valid := true;
      tags[victim].dirty := true;
      tags[victim].owner := id;
      tags[victim].line := r.line;
      tags[victim].data := data;
    endif;
    r.slverr := false;
    Respond(id, seq);
  case OP_WRITE_PART:
    if !CreditAvailable() then
      Nack(id, seq, NACK_WBB);
      return;
    endif;
    Accept(id, seq);
    SerializeWrite(id, seq);
    WriteData(id, seq, data);
    AllocRecord(FreeRecord(), r.line, WriteMask(id, seq), data);
    r.slverr := false;
    Respond(id, seq);
  endswitch;

  endalias;
end;

procedure T4Fill(victim: WayChoiceT);
var full: boolean;
    any: boolean;
    mask: PartMask;
begin
  full := fill.merged[0] & fill.merged[1];
  any := fill.merged[0] | fill.merged[1];

  -- memory error without a whole line of merged writes
  if fill.failed & !full then
    if any then
      if FIX_ERROR_WRITE_THROUGH = 1 then
        FillRecord(fill.line, fill.merged, fill.data);
      else
        ReleaseCredit();
      endif;
    else
      ReleaseCredit();
    endif;
    fill.state := FILL_BYPASSED;
    return;
  endif;

  -- bypass
  if victim = NUM_WAYS then
    if any then
      for p: PartT do
        mask[p] := true;
      endfor;
      FillRecord(fill.line, mask, fill.data);
    else
      ReleaseCredit();
    endif;
    fill.state := FILL_BYPASSED;
    return;
  endif;

  -- install
  if VictimNeedsCredit(victim) then
    for p: PartT do
      mask[p] := true;
    endfor;
    FillRecord(tags[victim].line, mask, tags[victim].data);
  else
    ReleaseCredit();
  endif;
  tags[victim].valid := true;
  tags[victim].dirty := any;
  tags[victim].owner := fill.partid;
  tags[victim].line := fill.line;
  tags[victim].data := fill.data;
  fill.state := FILL_INSTALLED;
end;

procedure T4Inval();
begin
  alias way: tags[inval.way] do
    if way.valid & way.line = inval.line
     & (!way.dirty | FIX_INVAL_CHECK = 0) then
      ClearWay(way);
    endif;
  endalias;
  undefine inval;
  inval.state := INVAL_NONE;
end;

-- Ingress

-- Partial writes write word 0 only, to keep the run short. Letting them
-- write either word more than doubled the state count and found nothing more.
ruleset id: IdT; op: OpT; line: LineT do
  rule "ingress issues a new request"
    issued[id] < NUM_SEQ & !HasParked(id) & pipe_count < PIPE_DEPTH
  ==>
  var seq: SeqT;
  begin
    seq := issued[id];
    issued[id] := issued[id] + 1;
    alias r: req[id][seq] do
      r.state := REQ_PIPE;
      r.op := op;
      r.line := line;
      if op = OP_WRITE_PART then
        r.part := 0;
      endif;
    endalias;
    PipePushRequest(id, seq);
  endrule;
endruleset;

ruleset id: IdT; seq: SeqT do
  rule "ingress retries a parked request"
    req[id][seq].state = REQ_PARKED & !OlderParked(id, seq)
    & pipe_count < PIPE_DEPTH & WakeLevel(id, seq)
  ==>
  begin
    req[id][seq].state := REQ_PIPE;
    undefine req[id][seq].reason;
    PipePushRequest(id, seq);
  endrule;

  rule "ingress returns a response in ID order"
    req[id][seq].state = REQ_READY
    & forall s: SeqT do s >= seq | req[id][s].state = REQ_DONE endforall
  ==>
  begin
    ClearRequest(req[id][seq]);
    req[id][seq].state := REQ_DONE;
  endrule;
endruleset;

-- Tagpipe

ruleset victim: WayChoiceT; ecc_bad: boolean do
  rule "T4 decides a request"
    pipe_count > 0 & pipe[0].kind = PIPE_REQUEST
    & RequestMayDecide(pipe[0].id, pipe[0].seq)
    & RequestVictimLegal(pipe[0].id, pipe[0].seq, victim)
    & (!ecc_bad | (ECC_ERRORS = 1 & req[pipe[0].id][pipe[0].seq].op = OP_READ))
    & (!ecc_bad | inval.state = INVAL_NONE)
  ==>
  var id: IdT;
      seq: SeqT;
  begin
    id := pipe[0].id;
    seq := pipe[0].seq;
    PipePop();
    T4Request(id, seq, victim, ecc_bad);
  endrule;
endruleset;

ruleset victim: WayChoiceT do
  rule "T4 decides a fill"
    pipe_count > 0 & pipe[0].kind = PIPE_FILL
    & (BypassInScope(fill.line) ? victim = NUM_WAYS : VictimLegal(fill.partid, victim))
  ==>
  begin
    PipePop();
    T4Fill(victim);
  endrule;
endruleset;

rule "T4 runs an ECC invalidate"
  pipe_count > 0 & pipe[0].kind = PIPE_INVAL & !LineLocked(inval.line)
==>
begin
  PipePop();
  T4Inval();
endrule;

rule "ECC invalidate enters the tagpipe"
  inval.state = INVAL_WAIT & pipe_count < PIPE_DEPTH
==>
begin
  inval.state := INVAL_PIPE;
  PipePush(PIPE_INVAL);
endrule;

-- Partial write hit on a clean line, old word checked

ruleset k: LockT; bad: boolean do
  rule "data unit checks the old word"
    lock[k].active & (!bad | ECC_ERRORS = 1)
  ==>
  var id: IdT;
      seq: SeqT;
  begin
    id := lock[k].id;
    seq := lock[k].seq;
    if bad then
      ClearWay(tags[lock[k].way]);
      Nack(id, seq, NACK_RETRY);
    else
      SerializeWrite(id, seq);
      WriteData(id, seq, tags[lock[k].way].data);
      tags[lock[k].way].dirty := true;
      req[id][seq].slverr := false;
      Respond(id, seq);
    endif;
    undefine lock[k];
    lock[k].active := false;
  endrule;
endruleset;

-- MSHRs and the fill queue

procedure MoveToFill(m: MshrT);
begin
  fill.state := FILL_CREDIT;
  fill.line := mshr[m].line;
  fill.partid := mshr[m].partid;
  fill.data := mshr[m].data;
  fill.merged := mshr[m].merged;
  fill.targets := mshr[m].targets;
  fill.failed := mshr[m].failed;
  fill.counted := mshr[m].counted;
  ClearMshr(mshr[m]);
end;

ruleset m: MshrT do
  rule "MSHR issues its memory read"
    mshr[m].state = MSHR_WAIT & !LineHasRecord(mshr[m].line)
  ==>
  begin
    mshr[m].state := MSHR_READ;
  endrule;

  rule "MSHR finishes copying a write record"
    mshr[m].state = MSHR_COPY
    & (FIX_COPY_DECOUPLED = 1 | fill.state = FILL_FREE)
  ==>
  var rec: RecT;
  begin
    rec := mshr[m].source;
    for p: PartT do
      if !mshr[m].merged[p] then
        mshr[m].data[p] := records[rec].data[p];
      endif;
    endfor;
    records[rec].pinned := false;
    if records[rec].state = REC_SENT then
      records[rec].held := false;
    endif;
    undefine mshr[m].source;
    mshr[m].failed := false;
    mshr[m].state := MSHR_DATA;
    if FIX_COPY_DECOUPLED = 0 then
      MoveToFill(m);
    endif;
  endrule;

  rule "MSHR hands its line to the fill queue"
    mshr[m].state = MSHR_DATA & fill.state = FILL_FREE
  ==>
  begin
    MoveToFill(m);
  endrule;
endruleset;

ruleset m: MshrT; failed: boolean do
  rule "memory returns the last R beat"
    mshr[m].state = MSHR_READ
  ==>
  begin
    for p: PartT do
      if !mshr[m].merged[p] then
        mshr[m].data[p] := memory[mshr[m].line][p];
      endif;
    endfor;
    mshr[m].failed := failed;
    mshr[m].state := MSHR_DATA;
  endrule;
endruleset;

rule "fill takes a writeback credit"
  fill.state = FILL_CREDIT & CreditAvailable()
==>
begin
  fill.credit := FreeRecord();
  records[fill.credit].state := REC_RESERVED;
  fill.state := FILL_READY;
endrule;

rule "fill enters the tagpipe"
  fill.state = FILL_READY & pipe_count < PIPE_DEPTH
==>
begin
  fill.state := FILL_PIPE;
  PipePush(PIPE_FILL);
endrule;

rule "fill-queue entry serves its targets and retires"
  fill.state = FILL_INSTALLED | fill.state = FILL_BYPASSED
==>
begin
  for i: IdT do
    for s: SeqT do
      if fill.targets[i][s] then
        req[i][s].slverr := fill.failed;
        if !fill.failed then
          req[i][s].data := fill.data;
        endif;
        Respond(i, s);
      endif;
    endfor;
  endfor;
  ClearFill();
endrule;

-- Egress and memory

ruleset rec: RecT do
  rule "egress sends a writeback"
    records[rec].state = REC_READY
  ==>
  begin
    records[rec].state := REC_SENT;
    if !records[rec].pinned then
      records[rec].held := false;
    endif;
  endrule;

  -- A pinned record waits for its copy to end before it frees, which only
  -- delays the B.
  rule "memory takes a write and returns B"
    records[rec].state = REC_SENT & !records[rec].pinned
  ==>
  var line: LineT;
  begin
    line := records[rec].line;
    assert exists p: PartT do
        records[rec].mask[p] & records[rec].data[p] > memory[line][p]
      endexists
      "memory write carries nothing new (duplicate writeback)";
    for p: PartT do
      if records[rec].mask[p] then
        assert records[rec].data[p] >= memory[line][p] "memory write older than memory";
        memory[line][p] := records[rec].data[p];
      endif;
    endfor;
    ClearRecord(records[rec]);
    for r: RecT do
      if records[r].state = REC_WAIT & records[r].line = line then
        records[r].state := REC_READY;
      endif;
    endfor;
  endrule;
endruleset;

-- Maintenance

procedure T4Walk();
var hit: WayChoiceT;
    rec: RecT;
    mask: PartMask;
begin
  hit := HitWay(maint.line);
  if hit != NUM_WAYS then
    alias way: tags[hit] do
      if way.dirty & maint.op != MAINT_INVAL then
        if !CreditAvailable() then
          maint.state := MAINT_WAIT;
          maint.credit_wait := true;
          return;
        endif;
        rec := FreeRecord();
        for p: PartT do
          mask[p] := true;
        endfor;
        AllocRecord(rec, maint.line, mask, way.data);
        records[rec].counted := true;
        way.dirty := false;
      elsif way.dirty then
        -- An invalidate drops dirty data, and reads then see memory.
        for p: PartT do
          image[maint.line][p] := OutsideValue(maint.line, p);
        endfor;
      endif;
      if maint.op != MAINT_CLEAN then
        ClearWay(way);
      endif;
    endalias;
  endif;

  -- walk ends
  if FIX_MAINT_WAIT_RECORDS = 1 then
    for r: RecT do
      if RecordLive(r) then
        records[r].counted := true;
      endif;
    endfor;
  endif;
  if FIX_MAINT_WAIT_FILLS = 1 then
    for m: MshrT do
      if mshr[m].state != MSHR_FREE & mshr[m].line = maint.line then
        mshr[m].counted := true;
      endif;
    endfor;
    if fill.state != FILL_FREE & fill.line = maint.line then
      fill.counted := true;
    endif;
  endif;
  maint.state := MAINT_DRAIN;
  undefine maint.credit_wait;
end;

-- A serialized write whose request has left the table has had its B.
function Acked(v: WrittenT): boolean;
begin
  return !exists i: IdT do exists s: SeqT do
    req[i][s].state != REQ_IDLE & req[i][s].state != REQ_DONE
    & IsWrite(req[i][s].op) & !isundefined(req[i][s].version)
    & req[i][s].version = v
  endexists endexists;
end;

function MaintPending(): boolean;
begin
  return (exists m: MshrT do mshr[m].state != MSHR_FREE & mshr[m].counted endexists)
       | (fill.state != FILL_FREE & fill.counted)
       | (exists r: RecT do RecordLive(r) & records[r].counted endexists);
end;

ruleset op: MaintOpT; line: LineT do
  rule "software starts a maintenance command"
    MAINT = 1 & maint.state = MAINT_IDLE
  ==>
  var newest: VerT;
  begin
    maint.state := MAINT_WAIT;
    maint.op := op;
    maint.line := line;
    maint.credit_wait := false;
    if op != MAINT_CLEAN then
      maint.valid_at_go := HitWay(line) != NUM_WAYS;
    endif;
    if op != MAINT_INVAL then
      for p: PartT do
        newest := 0;
        for v: WrittenT do
          if v <= last_version & Acked(v)
           & written_line[v] = line & written_mask[v][p] then
            newest := v;
          endif;
        endfor;
        maint.acked_at_go[p] := newest;
      endfor;
    endif;
  endrule;
endruleset;

rule "walk enters the tagpipe"
  maint.state = MAINT_WAIT & pipe_count < PIPE_DEPTH
  & (!maint.credit_wait | CreditAvailable())
==>
begin
  maint.state := MAINT_PIPE;
  PipePush(PIPE_WALK);
endrule;

rule "T4 runs a walk operation"
  pipe_count > 0 & pipe[0].kind = PIPE_WALK & !LineLocked(maint.line)
==>
begin
  PipePop();
  T4Walk();
endrule;

rule "MAINT_DONE"
  maint.state = MAINT_DRAIN & !MaintPending()
==>
begin
  if maint.op != MAINT_CLEAN & maint.valid_at_go then
    assert HitWay(maint.line) = NUM_WAYS
      "line valid at GO is still valid at MAINT_DONE";
  endif;
  if maint.op != MAINT_INVAL then
    for p: PartT do
      assert memory[maint.line][p] >= maint.acked_at_go[p]
        "write with B before GO is not in memory at MAINT_DONE";
    endfor;
  endif;
  undefine maint;
  maint.state := MAINT_OVER;
endrule;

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

-- Ownership

invariant "at most one valid copy of a line"
  forall l: LineT do
    !exists a: WayT do exists b: WayT do
      a < b & tags[a].valid & tags[b].valid
      & tags[a].line = l & tags[b].line = l
    endexists endexists
  endforall;

invariant "at most one MSHR or open fill-queue entry per line"
  forall l: LineT do
    !exists a: MshrT do exists b: MshrT do
      a != b & mshr[a].state != MSHR_FREE & mshr[b].state != MSHR_FREE
      & mshr[a].line = l & mshr[b].line = l
    endexists endexists
    & !(MshrExists(l) & fill.state != FILL_FREE
        & fill.state != FILL_INSTALLED & fill.line = l)
  endforall;

invariant "a cached line has no MSHR or open fill"
  forall l: LineT do
    HitWay(l) = NUM_WAYS
    | (!MshrExists(l) & !FillOpen(l) & !FillBypassed(l))
  endforall;

