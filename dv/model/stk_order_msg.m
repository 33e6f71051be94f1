-- ============================================================================
-- stk_order_msg.m
-- Request-path ordering model at message level
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  PORTS            : 2;
  LINES            : 2;
  QUEUE_DEPTH      : 3;
  VOQ_DEPTH        : 1;
  SLOTS            : 2;
  IDS              : 2;
  READ_TRACKERS    : 2;
  WRITE_TRACKERS   : 1;
  MAX_BURST        : 2;
  WRITE_LINES      : 2;
  READ_LINES       : 2;
  SCRUBS           : 1;
  FAULTS           : 1;
  OLD_DATA_BUFFERS : 1;
  RETURN_DEPTH     : 2;
  PARTIAL_WRITES   : 1;

  -- Rule variants. 0 is the specified protocol. The others reproduce the
  -- counterexamples listed in the ordering model datasheet.
  VARIANT          : 0;
  V_SLOT_ANY_ORDER : 1;
  V_SCRUB_EARLY    : 2;
  V_POISON_DROP    : 3;
  V_EARLY_B        : 4;
  V_RMW_IS_READ    : 5;

-- ============================================================================
-- Types
-- ============================================================================

type
  Port      : scalarset(PORTS);
  Line      : 0..LINES-1;
  Entry     : 0..QUEUE_DEPTH-1;
  VoqIndex  : 0..VOQ_DEPTH-1;
  VoqCount  : 0..VOQ_DEPTH;
  Slot      : 0..SLOTS-1;
  Id        : scalarset(IDS);
  ReadTrk   : 0..READ_TRACKERS-1;
  WriteTrk  : 0..WRITE_TRACKERS-1;
  Beat      : 0..MAX_BURST-1;
  BeatCount : 0..MAX_BURST;
  Length    : 1..MAX_BURST;
  Value     : 0..LINES + WRITE_LINES - 1;
  ReturnIdx : 0..RETURN_DEPTH-1;
  ReturnCnt : 0..RETURN_DEPTH;

  Kind      : enum { RD, WR, RMW, SCRUB };
  Request   : enum { REQ_READ, REQ_WRITE, REQ_PARTIAL };
  Status    : enum { CLEAN, CE_ERASED, CE_OTHER, UE, POISONED };
  Phase     : enum { WAITING, READ_ISSUED, MERGED };
  SlotState : enum { FREE, RESERVED, FILLED };

  ReadTracker : record
    valid    : boolean;
    id       : Id;
    length   : Length;
    base     : Line;
    split    : BeatCount;
    order    : ReadTrk;
    ahead    : ReadTrk;
    slot     : array [Beat] of Slot;
    floor    : array [Beat] of Value;
  end;

  WriteTracker : record
    valid    : boolean;
    id       : Id;
    length   : Length;
    base     : Line;
    partial  : boolean;
    sent     : BeatCount;
    admitted : BeatCount;
    answered : boolean;
    order    : WriteTrk;
    ahead    : WriteTrk;
    value    : array [Beat] of Value;
  end;

  ResponseSlot : record
    state    : SlotState;
    tracker  : ReadTrk;
    beat     : Beat;
    value    : Value;
    poison   : boolean;
  end;

  VoqItem : record
    request  : Request;
    line     : Line;
    value    : Value;
    slot     : Slot;
    tracker  : WriteTrk;
  end;

  QueueEntry : record
    valid        : boolean;
    kind         : Kind;
    line         : Line;
    port         : Port;
    slot         : Slot;
    value        : Value;
    phase        : Phase;
    deps         : array [Entry] of boolean;
    old          : Value;
    oldStatus    : Status;
    expect       : Value;
    expectPoison : boolean;
  end;

  ReadReturn : record
    port   : Port;
    slot   : Slot;
    value  : Value;
    poison : boolean;
  end;

  DecodeReturn : record
    entry  : Entry;
    value  : Value;
    status : Status;
  end;

  MemLine : record
    value  : Value;
    status : Status;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  -- ports
  readTrk      : array [Port] of array [ReadTrk] of ReadTracker;
  writeTrk     : array [Port] of array [WriteTrk] of WriteTracker;
  respSlot     : array [Port] of array [Slot] of ResponseSlot;
  voq          : array [Port] of array [VoqIndex] of VoqItem;
  voqCount     : array [Port] of VoqCount;

  -- scrubber
  scrubValid   : boolean;
  scrubLine    : Line;

  -- channel
  queue        : array [Entry] of QueueEntry;
  oldCredits   : 0..OLD_DATA_BUFFERS;
  readRet      : array [ReturnIdx] of ReadReturn;
  readRetCount : ReturnCnt;
  decodeRet    : DecodeReturn;
  decodeValid  : boolean;
  mem          : array [Line] of MemLine;

  -- budgets
  writesUsed   : 0..WRITE_LINES;
  readsUsed    : 0..READ_LINES;
  scrubsUsed   : 0..SCRUBS;
  faultsUsed   : 0..FAULTS;

  -- reference (ghost) state
  latest       : array [Line] of Value;
  admitRank    : array [Value] of 0..WRITE_LINES;
  rankCount    : 0..WRITE_LINES;
  lastAcked    : array [Line] of Value;
  lost         : array [Value] of boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function lineOf(base: Line; beat: Beat): Line;
begin
  return (base + beat) % LINES;
end;

function bad(s: Status): boolean;
begin
  return s = UE | s = POISONED;
end;

function plainRead(k: Kind): boolean;
begin
  return k = RD;
end;

-- RMW entry passes as a read until its read issues in V_RMW_IS_READ
function readLike(e: Entry): boolean;
begin
  if plainRead(queue[e].kind) then return true; endif;
  if VARIANT = V_RMW_IS_READ & queue[e].kind = RMW & queue[e].phase = WAITING then
    return true;
  endif;
  return false;
end;

procedure clearEntry(e: Entry);
begin
  undefine queue[e];
  queue[e].valid := false;
end;

-- order fields stay dense, so equal histories give equal states
procedure clearReadTrk(p: Port; t: ReadTrk);
begin
  if readTrk[p][t].valid then
    for u: ReadTrk do
      if u != t & readTrk[p][u].valid then
        if readTrk[p][u].order > readTrk[p][t].order then
          readTrk[p][u].order := readTrk[p][u].order - 1;
        endif;
        if readTrk[p][u].id = readTrk[p][t].id & readTrk[p][u].ahead > 0 then
          readTrk[p][u].ahead := readTrk[p][u].ahead - 1;
        endif;
      endif;
    endfor;
  endif;
  undefine readTrk[p][t];
  readTrk[p][t].valid := false;
end;

procedure clearWriteTrk(p: Port; t: WriteTrk);
begin
  if writeTrk[p][t].valid then
    for u: WriteTrk do
      if u != t & writeTrk[p][u].valid then
        if writeTrk[p][u].order > writeTrk[p][t].order then
          writeTrk[p][u].order := writeTrk[p][u].order - 1;
        endif;
        if writeTrk[p][u].id = writeTrk[p][t].id & writeTrk[p][u].ahead > 0 then
          writeTrk[p][u].ahead := writeTrk[p][u].ahead - 1;
        endif;
      endif;
    endfor;
  endif;
  undefine writeTrk[p][t];
  writeTrk[p][t].valid := false;
end;

function firstFreeReadTrk(p: Port; t: ReadTrk): boolean;
begin
  return !readTrk[p][t].valid
    & forall u: ReadTrk do u >= t | readTrk[p][u].valid endforall;
end;

function firstFreeWriteTrk(p: Port; t: WriteTrk): boolean;
begin
  return !writeTrk[p][t].valid
    & forall u: WriteTrk do u >= t | writeTrk[p][u].valid endforall;
end;

function firstFreeSlot(p: Port; s: Slot): boolean;
begin
  return respSlot[p][s].state = FREE
    & forall u: Slot do u >= s | respSlot[p][u].state != FREE endforall;
end;

function readTrkCount(p: Port; i: Id; anyId: boolean): ReadTrk;
var n: 0..READ_TRACKERS;
begin
  n := 0;
  for u: ReadTrk do
    if readTrk[p][u].valid & (anyId | readTrk[p][u].id = i) then n := n + 1; endif;
  endfor;
  return n;
end;

function writeTrkCount(p: Port; i: Id; anyId: boolean): WriteTrk;
var n: 0..WRITE_TRACKERS;
begin
  n := 0;
  for u: WriteTrk do
    if writeTrk[p][u].valid & (anyId | writeTrk[p][u].id = i) then n := n + 1; endif;
  endfor;
  return n;
end;

procedure clearSlot(p: Port; s: Slot);
begin
  undefine respSlot[p][s];
  respSlot[p][s].state := FREE;
end;

-- final command issued: entry leaves and its dependents are released
procedure retire(e: Entry);
begin
  clearEntry(e);
  for i: Entry do
    if queue[i].valid then
      queue[i].deps[e] := false;
    endif;
  endfor;
end;

function depsClear(e: Entry): boolean;
begin
  return forall j: Entry do !queue[e].deps[j] endforall;
end;

function queueFull(): boolean;
begin
  return forall e: Entry do queue[e].valid endforall;
end;

function freeEntry(): Entry;
begin
  for e: Entry do
    if !queue[e].valid then return e; endif;
  endfor;
  error "no free queue entry";
end;

procedure voqPop(p: Port);
begin
  for i: VoqIndex do
    if i < VOQ_DEPTH - 1 then
      voq[p][i] := voq[p][i + 1];
    endif;
  endfor;
  voqCount[p] := voqCount[p] - 1;
  for i: VoqIndex do
    if i >= voqCount[p] then undefine voq[p][i]; endif;
  endfor;
end;

procedure readRetPop();
begin
  for i: ReturnIdx do
    if i < RETURN_DEPTH - 1 then
      readRet[i] := readRet[i + 1];
    endif;
  endfor;
  readRetCount := readRetCount - 1;
  for i: ReturnIdx do
    if i >= readRetCount then undefine readRet[i]; endif;
  endfor;
end;

-- enqueue with the same-address dependency compare
procedure enqueue(k: Kind; l: Line; v: Value; var e: Entry);
begin
  e := freeEntry();
  queue[e].valid := true;
  queue[e].kind  := k;
  queue[e].line  := l;
  queue[e].phase := WAITING;
  if k = WR | k = RMW then
    queue[e].value := v;
  endif;
  for j: Entry do
    queue[e].deps[j] := j != e & queue[j].valid & queue[j].line = l
                        & !(plainRead(k) & readLike(j));
  endfor;

  -- reference order is admission order
  if k != WR then
    queue[e].expect := latest[l];
  endif;
  if k = WR | k = RMW then
    latest[l] := v;
    rankCount := rankCount + 1;
    admitRank[v] := rankCount;
  endif;
end;

function oldestReadToSplit(p: Port; t: ReadTrk): boolean;
begin
  if !readTrk[p][t].valid | readTrk[p][t].split >= readTrk[p][t].length then
    return false;
  endif;
  if VARIANT = V_SLOT_ANY_ORDER then return true; endif;
  return forall u: ReadTrk do
    !(readTrk[p][u].valid & readTrk[p][u].split < readTrk[p][u].length
      & readTrk[p][u].order < readTrk[p][t].order)
  endforall;
end;

function oldestWriteToSend(p: Port; t: WriteTrk): boolean;
begin
  if !writeTrk[p][t].valid | writeTrk[p][t].sent >= writeTrk[p][t].length then
    return false;
  endif;
  return forall u: WriteTrk do
    !(writeTrk[p][u].valid & writeTrk[p][u].sent < writeTrk[p][u].length
      & writeTrk[p][u].order < writeTrk[p][t].order)
  endforall;
end;

function readDone(p: Port; t: ReadTrk): boolean;
begin
  return readTrk[p][t].valid & readTrk[p][t].split = readTrk[p][t].length
    & forall b: Beat do
        b >= readTrk[p][t].length | respSlot[p][readTrk[p][t].slot[b]].state = FILLED
      endforall;
end;

function headOfId(p: Port; t: ReadTrk): boolean;
begin
  return forall u: ReadTrk do
    !(readTrk[p][u].valid & readTrk[p][u].id = readTrk[p][t].id
      & readTrk[p][u].order < readTrk[p][t].order)
  endforall;
end;

function writeHeadOfId(p: Port; t: WriteTrk): boolean;
begin
  return forall u: WriteTrk do
    !(writeTrk[p][u].valid & writeTrk[p][u].id = writeTrk[p][t].id
      & writeTrk[p][u].order < writeTrk[p][t].order)
  endforall;
end;

function bReady(p: Port; t: WriteTrk): boolean;
begin
  if !writeTrk[p][t].valid | writeTrk[p][t].answered then return false; endif;
  if VARIANT = V_EARLY_B then
    return writeTrk[p][t].admitted >= 1 & writeHeadOfId(p, t);
  endif;
  return writeTrk[p][t].admitted = writeTrk[p][t].length & writeHeadOfId(p, t);
end;

function freeSlotExists(p: Port): boolean;
begin
  return exists s: Slot do respSlot[p][s].state = FREE endexists;
end;

function quiescent(): boolean;
begin
  return (forall e: Entry do !queue[e].valid endforall)
    & (forall p: Port do
         voqCount[p] = 0
         & (forall t: ReadTrk do !readTrk[p][t].valid endforall)
         & (forall t: WriteTrk do !writeTrk[p][t].valid endforall)
       endforall)
    & !scrubValid & !decodeValid & readRetCount = 0;
end;

function canIssueFirst(e: Entry): boolean;
begin
  if !queue[e].valid | queue[e].phase != WAITING | !depsClear(e) then
    return false;
  endif;
  if queue[e].kind = RD then
    return readRetCount < RETURN_DEPTH;
  endif;
  if queue[e].kind = RMW | queue[e].kind = SCRUB then
    return oldCredits > 0 & !decodeValid;
  endif;
  return true;
end;

-- every rule guard below, collected, to state that pending work can move
function progressPossible(): boolean;
begin
  if decodeValid | readRetCount > 0 | scrubValid then return true; endif;
  for e: Entry do
    if canIssueFirst(e) then return true; endif;
    if queue[e].valid & queue[e].phase = MERGED then return true; endif;
  endfor;
  for p: Port do
    if voqCount[p] > 0 & !queueFull() then return true; endif;
    for t: ReadTrk do
      if oldestReadToSplit(p, t) & freeSlotExists(p) & voqCount[p] < VOQ_DEPTH then
        return true;
      endif;
      if readDone(p, t) & headOfId(p, t) then return true; endif;
    endfor;
    for t: WriteTrk do
      if oldestWriteToSend(p, t) & voqCount[p] < VOQ_DEPTH then return true; endif;
      if bReady(p, t) then return true; endif;
    endfor;
  endfor;
  return false;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  undefine readTrk;
  undefine writeTrk;
  for p: Port do
    for t: ReadTrk do readTrk[p][t].valid := false; endfor;
    for t: WriteTrk do writeTrk[p][t].valid := false; endfor;
    for s: Slot do clearSlot(p, s); endfor;
    undefine voq[p];
    voqCount[p] := 0;
  endfor;
  scrubValid := false;
  undefine scrubLine;
  for e: Entry do clearEntry(e); endfor;
  oldCredits := OLD_DATA_BUFFERS;
  undefine readRet;
  readRetCount := 0;
  undefine decodeRet;
  decodeValid := false;
  for l: Line do
    mem[l].value  := l;
    mem[l].status := CLEAN;
    latest[l]     := l;
    lastAcked[l]  := l;
  endfor;
  for v: Value do
    admitRank[v] := 0;
    lost[v]      := false;
  endfor;
  rankCount  := 0;
  writesUsed := 0;
  readsUsed  := 0;
  scrubsUsed := 0;
  faultsUsed := 0;
end;

-- ============================================================================
-- Port rules
-- ============================================================================

-- AR accepted into a read tracker
ruleset p: Port; t: ReadTrk; i: Id; n: Length; b: Line do
  rule "read accept"
    firstFreeReadTrk(p, t) & readsUsed + n <= READ_LINES
  ==>
  begin
    readTrk[p][t].order   := readTrkCount(p, i, true);
    readTrk[p][t].ahead   := readTrkCount(p, i, false);
    readTrk[p][t].valid   := true;
    readTrk[p][t].id      := i;
    readTrk[p][t].length  := n;
    readTrk[p][t].base    := b;
    readTrk[p][t].split   := 0;
    for k: Beat do
      if k < n then
        readTrk[p][t].floor[k] := lastAcked[lineOf(b, k)];
      endif;
    endfor;
    readsUsed        := readsUsed + n;
  endrule;
endruleset;

-- burst split takes a response slot, oldest transaction first
ruleset p: Port; t: ReadTrk; s: Slot do
  rule "read split"
    oldestReadToSplit(p, t) & firstFreeSlot(p, s) & voqCount[p] < VOQ_DEPTH
  ==>
  var k: Beat;
  begin
    k := readTrk[p][t].split;
    respSlot[p][s].state   := RESERVED;
    respSlot[p][s].tracker := t;
    respSlot[p][s].beat    := k;
    readTrk[p][t].slot[k]  := s;
    readTrk[p][t].split    := k + 1;
    voq[p][voqCount[p]].request := REQ_READ;
    voq[p][voqCount[p]].line    := lineOf(readTrk[p][t].base, k);
    voq[p][voqCount[p]].slot    := s;
    voqCount[p] := voqCount[p] + 1;
  endrule;
endruleset;

-- AW accepted into a write tracker, each line with its own value
ruleset p: Port; t: WriteTrk; i: Id; n: Length; b: Line; partial: boolean do
  rule "write accept"
    firstFreeWriteTrk(p, t) & writesUsed + n <= WRITE_LINES
    & (!partial | PARTIAL_WRITES = 1)
  ==>
  begin
    writeTrk[p][t].order    := writeTrkCount(p, i, true);
    writeTrk[p][t].ahead    := writeTrkCount(p, i, false);
    writeTrk[p][t].valid    := true;
    writeTrk[p][t].id       := i;
    writeTrk[p][t].length   := n;
    writeTrk[p][t].base     := b;
    writeTrk[p][t].partial  := partial;
    writeTrk[p][t].sent     := 0;
    writeTrk[p][t].admitted := 0;
    writeTrk[p][t].answered := false;
    for k: Beat do
      if k < n then
        writeTrk[p][t].value[k] := LINES + writesUsed + k;
      endif;
    endfor;
    writesUsed        := writesUsed + n;
  endrule;
endruleset;

-- a write line enters its queue once its W beats are complete
ruleset p: Port; t: WriteTrk do
  rule "write data complete"
    oldestWriteToSend(p, t) & voqCount[p] < VOQ_DEPTH
  ==>
  var k: Beat;
  begin
    k := writeTrk[p][t].sent;
    if writeTrk[p][t].partial then
      voq[p][voqCount[p]].request := REQ_PARTIAL;
    else
      voq[p][voqCount[p]].request := REQ_WRITE;
    endif;
    voq[p][voqCount[p]].line    := lineOf(writeTrk[p][t].base, k);
    voq[p][voqCount[p]].value   := writeTrk[p][t].value[k];
    voq[p][voqCount[p]].tracker := t;
    voqCount[p] := voqCount[p] + 1;
    writeTrk[p][t].sent := k + 1;
  endrule;
endruleset;

-- B after every line of the transaction is admitted, per ID in order
-- An early B in V_EARLY_B keeps the tracker until its last line is admitted.
ruleset p: Port; t: WriteTrk do
  rule "write response"
    bReady(p, t)
  ==>
  var l: Line;
      v: Value;
  begin
    assert writeTrk[p][t].ahead = 0 "write response out of ID order";
    for k: Beat do
      if k < writeTrk[p][t].length then
        v := writeTrk[p][t].value[k];
        l := lineOf(writeTrk[p][t].base, k);
        if admitRank[v] >= admitRank[lastAcked[l]] then
          lastAcked[l] := v;
        endif;
      endif;
    endfor;
    if writeTrk[p][t].admitted = writeTrk[p][t].length then
      clearWriteTrk(p, t);
    else
      writeTrk[p][t].answered := true;
    endif;
  endrule;
endruleset;

-- read response delivered to its reserved slot
rule "read data return"
  readRetCount > 0
==>
var p: Port;
    s: Slot;
begin
  p := readRet[0].port;
  s := readRet[0].slot;
  if respSlot[p][s].state != RESERVED then
    error "read data for a slot that is not waiting";
  endif;
  respSlot[p][s].state  := FILLED;
  respSlot[p][s].value  := readRet[0].value;
  respSlot[p][s].poison := readRet[0].poison;
  readRetPop();
endrule;

-- per-ID in-order release, beats of one transaction back to back
ruleset p: Port; t: ReadTrk do
  rule "read release"
    readDone(p, t) & headOfId(p, t)
  ==>
  begin
    assert readTrk[p][t].ahead = 0 "read released out of ID order";
    for k: Beat do
      if k < readTrk[p][t].length then
        clearSlot(p, readTrk[p][t].slot[k]);
      endif;
    endfor;
    clearReadTrk(p, t);
  endrule;
endruleset;

-- ============================================================================
-- Admission
-- ============================================================================

ruleset p: Port do
  rule "admit port head"
    voqCount[p] > 0 & !queueFull()
  ==>
  var t: WriteTrk;
      e: Entry;
  begin
    switch voq[p][0].request
    case REQ_READ:
      enqueue(RD, voq[p][0].line, 0, e);
      queue[e].port := p;
      queue[e].slot := voq[p][0].slot;
    case REQ_WRITE:
      enqueue(WR, voq[p][0].line, voq[p][0].value, e);
    case REQ_PARTIAL:
      enqueue(RMW, voq[p][0].line, voq[p][0].value, e);
    endswitch;
    if voq[p][0].request != REQ_READ then
      t := voq[p][0].tracker;
      if !writeTrk[p][t].valid then
        error "write line admitted for a closed tracker";
      endif;
      writeTrk[p][t].admitted := writeTrk[p][t].admitted + 1;
      if writeTrk[p][t].answered & writeTrk[p][t].admitted = writeTrk[p][t].length then
        clearWriteTrk(p, t);
      endif;
    endif;
    voqPop(p);
  endrule;
endruleset;

ruleset l: Line do
  rule "scrub request"
    !scrubValid & scrubsUsed < SCRUBS
  ==>
  begin
    scrubValid := true;
    scrubLine  := l;
    scrubsUsed := scrubsUsed + 1;
  endrule;
endruleset;

rule "admit scrub"
  scrubValid & !queueFull()
==>
var e: Entry;
begin
  enqueue(SCRUB, scrubLine, 0, e);
  scrubValid := false;
  undefine scrubLine;
endrule;

-- ============================================================================
-- Channel issue, decode and merge
-- ============================================================================

ruleset e: Entry do
  rule "issue first command"
    canIssueFirst(e)
  ==>
  var l: Line;
      r: ReadReturn;
      p: Port;
      s: Slot;
      t: ReadTrk;
  begin
    l := queue[e].line;
    switch queue[e].kind
    case RD:
      assert mem[l].value = queue[e].expect
        "read does not see the last write admitted before it";
      assert bad(mem[l].status) = lost[queue[e].expect]
        "read poison differs from the reference";
      p := queue[e].port;
      s := queue[e].slot;
      t := respSlot[p][s].tracker;
      assert admitRank[mem[l].value]
             >= admitRank[readTrk[p][t].floor[respSlot[p][s].beat]]
        "read older than a write acknowledged before the read was accepted";
      r.port   := p;
      r.slot   := s;
      r.value  := mem[l].value;
      r.poison := bad(mem[l].status);
      readRet[readRetCount] := r;
      readRetCount := readRetCount + 1;
      retire(e);
    case WR:
      assert admitRank[queue[e].value] > admitRank[mem[l].value]
        "same-address writes reach memory out of admission order";
      mem[l].value  := queue[e].value;
      mem[l].status := CLEAN;
      retire(e);
    case RMW, SCRUB:
      assert mem[l].value = queue[e].expect
        "RMW or scrub read does not see the last write admitted before it";
      queue[e].phase        := READ_ISSUED;
      queue[e].expectPoison := lost[queue[e].expect];
      oldCredits            := oldCredits - 1;
      decodeValid           := true;
      decodeRet.entry       := e;
      decodeRet.value       := mem[l].value;
      decodeRet.status      := mem[l].status;
      if VARIANT = V_SCRUB_EARLY & queue[e].kind = SCRUB then
        for i: Entry do
          if queue[i].valid then queue[i].deps[e] := false; endif;
        endfor;
      endif;
    endswitch;
  endrule;
endruleset;

-- decoder result reaches the merge unit
rule "decode result"
  decodeValid
==>
var e: Entry;
begin
  e := decodeRet.entry;
  if !queue[e].valid | queue[e].phase != READ_ISSUED then
    error "decode result for an entry that is not waiting for one";
  endif;
  queue[e].old       := decodeRet.value;
  queue[e].oldStatus := decodeRet.status;
  decodeValid := false;
  undefine decodeRet;
  switch queue[e].kind
  case RMW:
    queue[e].phase := MERGED;
  case SCRUB:
    if queue[e].oldStatus = CE_OTHER then
      queue[e].phase := MERGED;
    else
      oldCredits := oldCredits + 1;
      retire(e);
    endif;
  else
    error "decode result for an entry without a read-modify-write";
  endswitch;
endrule;

ruleset e: Entry do
  rule "issue merged write"
    queue[e].valid & queue[e].phase = MERGED
  ==>
  var l: Line;
      poison: boolean;
  begin
    l := queue[e].line;
    assert depsClear(e) "merged write with a dependency outstanding";
    assert mem[l].value = queue[e].old
      "line changed between the read and the write of an RMW or scrub";
    if queue[e].kind = RMW then
      poison := bad(queue[e].oldStatus) & VARIANT != V_POISON_DROP;
      assert poison = queue[e].expectPoison
        "merged line poison differs from the old line";
      assert admitRank[queue[e].value] > admitRank[mem[l].value]
        "same-address writes reach memory out of admission order";
      lost[queue[e].value] := poison;
      mem[l].value := queue[e].value;
      if poison then
        mem[l].status := POISONED;
      else
        mem[l].status := CLEAN;
      endif;
    else
      mem[l].status := CLEAN;
    endif;
    oldCredits := oldCredits + 1;
    retire(e);
  endrule;
endruleset;

-- ============================================================================
-- Faults
-- ============================================================================

ruleset l: Line; f: Status do
  rule "inject fault"
    faultsUsed < FAULTS & mem[l].status = CLEAN
    & (f = CE_OTHER | f = UE)
  ==>
  begin
    mem[l].status := f;
    if f = UE then
      lost[mem[l].value] := true;
    endif;
    faultsUsed := faultsUsed + 1;
  endrule;
endruleset;

rule "idle"
  quiescent()
==>
begin
endrule;

-- ============================================================================
-- Properties
-- ============================================================================

-- one writer or any number of readers per line
invariant "exclusive ownership"
  forall e: Entry do
    (queue[e].valid & !plainRead(queue[e].kind) & depsClear(e))
    -> forall j: Entry do
         j = e | !queue[j].valid | queue[j].line != queue[e].line | !depsClear(j)
       endforall
  endforall;

-- the latest admitted value is held by memory or by exactly one entry
invariant "single owner of the latest value"
  forall l: Line do
    latest[l] = mem[l].value
    | exists e: Entry do
        queue[e].valid & (queue[e].kind = WR | queue[e].kind = RMW)
        & queue[e].line = l & queue[e].value = latest[l]
      endexists
  endforall;

invariant "memory holds the latest value when idle"
  quiescent() -> forall l: Line do mem[l].value = latest[l] endforall;

invariant "dependencies name live entries"
  forall e: Entry do
    queue[e].valid -> forall j: Entry do queue[e].deps[j] -> queue[j].valid endforall
  endforall;

invariant "pending work can progress"
  quiescent() | progressPossible();

