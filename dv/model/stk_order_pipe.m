-- ============================================================================
-- stk_order_pipe.m
-- Channel queue ordering pipeline, cycle by cycle
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  LINES            : 2;
  QUEUE_DEPTH      : 3;
  DECODE_LATENCY   : 1;
  OLD_DATA_BUFFERS : 1;
  WRITES           : 2;
  READS            : 1;
  SCRUBS           : 1;
  FAULTS           : 1;
  REFRESHES        : 1;

  -- Rule variants. 0 is the specified pipeline with the decisions of the
  -- ordering model datasheet. The others reproduce its counterexamples.
  VARIANT             : 0;
  V_NO_RELEASE_BYPASS : 1;
  V_NO_ROWHIT_BYPASS  : 2;
  V_NO_COLUMN_MASK    : 3;
  V_NO_ROW_CANCEL     : 4;
  V_BLOCKED_HIT_HOLDS : 5;

-- ============================================================================
-- Types
-- ============================================================================

type
  Line      : 0..LINES-1;
  Entry     : 0..QUEUE_DEPTH-1;
  ColPick   : 0..QUEUE_DEPTH;
  Stage     : 0..DECODE_LATENCY-1;
  Value     : 0..LINES + WRITES - 1;
  Rank      : 0..WRITES;

  Kind      : enum { RD, WR, RMW, SCRUB };
  Input     : enum { IN_NONE, IN_READ, IN_WRITE, IN_PARTIAL, IN_SCRUB };
  RowOp     : enum { ROW_NONE, ROW_PRE, ROW_ACT, ROW_REFRESH };
  Status    : enum { CLEAN, CE_OTHER, UE, POISONED };
  Phase     : enum { WAITING, READ_ISSUED, MERGED };

  -- one bank, each line on its own row
  QueueEntry : record
    valid        : boolean;
    kind         : Kind;
    line         : Line;
    rowHit       : boolean;
    deps         : array [Entry] of boolean;
    phase        : Phase;
    value        : Value;
    old          : Value;
    expect       : Value;
    expectPoison : boolean;
  end;

  WriteData : record
    value  : Value;
    poison : boolean;
  end;

  DecodeStage : record
    valid  : boolean;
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
  -- queue tables
  queue        : array [Entry] of QueueEntry;
  older        : array [Entry] of array [Entry] of boolean;
  writeBuffer  : array [Entry] of WriteData;

  -- decoder and merge
  decode       : array [Stage] of DecodeStage;
  oldCredits   : 0..OLD_DATA_BUFFERS;

  -- bank and row lane
  bankOpen     : boolean;
  bankRow      : Line;
  rowNextOp    : RowOp;
  rowNextRow   : Line;
  bankTouched  : boolean;

  -- memory
  mem          : array [Line] of MemLine;

  -- budgets
  writesUsed   : 0..WRITES;
  readsUsed    : 0..READS;
  scrubsUsed   : 0..SCRUBS;
  faultsUsed   : 0..FAULTS;
  refreshUsed  : 0..REFRESHES;
  parked       : boolean;

  -- reference (ghost) state
  latest       : array [Line] of Value;
  admitRank    : array [Value] of Rank;
  rankCount    : Rank;
  lost         : array [Value] of boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function bad(s: Status): boolean;
begin
  return s = UE | s = POISONED;
end;

function depsClear(e: Entry): boolean;
begin
  return forall j: Entry do !queue[e].deps[j] endforall;
end;

function hasFree(): boolean;
begin
  return exists e: Entry do !queue[e].valid endexists;
end;

function firstFree(): Entry;
begin
  for e: Entry do
    if !queue[e].valid then return e; endif;
  endfor;
  error "no free queue entry";
end;

function decodeBusy(): boolean;
begin
  return exists s: Stage do decode[s].valid endexists;
end;

function queueEmpty(): boolean;
begin
  return forall e: Entry do !queue[e].valid endforall;
end;

function quiescent(): boolean;
begin
  return queueEmpty() & !decodeBusy();
end;

function columnLegal(c: ColPick): boolean;
var e: Entry;
begin
  if c = QUEUE_DEPTH then return true; endif;
  e := c;
  if !queue[e].valid | !queue[e].rowHit | !depsClear(e) then return false; endif;

  -- bank of this cycle's precharge is masked
  if (rowNextOp = ROW_PRE | rowNextOp = ROW_REFRESH) & VARIANT != V_NO_COLUMN_MASK then
    return false;
  endif;

  switch queue[e].phase
  case WAITING:
    if queue[e].kind = RMW | queue[e].kind = SCRUB then
      return oldCredits > 0;
    endif;
    return true;
  case MERGED:
    return true;
  else
    return false;
  endswitch;
end;

-- A hit keeps its row open only while the entry could issue. An RMW or scrub
-- read waiting for an old-data slot, and every entry behind it, does not,
-- because the slot is freed only by a write that may need another row.
function holdsRow(e: Entry): boolean;
begin
  if VARIANT = V_BLOCKED_HIT_HOLDS then return true; endif;
  return depsClear(e)
    & !(queue[e].phase = WAITING
        & (queue[e].kind = RMW | queue[e].kind = SCRUB) & oldCredits = 0);
end;

-- row picker works on registered state, one cycle ahead of issue
function rowLegal(op: RowOp; r: Line): boolean;
begin
  switch op
  case ROW_NONE:
    return r = 0;
  case ROW_PRE:
    return bankOpen & r = 0
      & forall e: Entry do !(queue[e].valid & queue[e].rowHit & holdsRow(e)) endforall;
  case ROW_ACT:
    return !bankOpen
      & exists e: Entry do queue[e].valid & depsClear(e) & queue[e].line = r endexists;
  case ROW_REFRESH:
    -- urgent refresh closes the row whatever hits it
    return bankOpen & r = 0 & refreshUsed < REFRESHES;
  endswitch;
end;

-- pickers are work-conserving, so an idle lane means nothing was eligible
function columnIdleAllowed(): boolean;
begin
  return forall e: Entry do !columnLegal(e) endforall;
end;

function rowIdleAllowed(): boolean;
begin
  return !(exists r: Line do rowLegal(ROW_ACT, r) endexists)
    & !(rowLegal(ROW_PRE, 0)
        & exists e: Entry do queue[e].valid & depsClear(e) endexists);
end;

function inputLegal(i: Input): boolean;
begin
  switch i
  case IN_NONE:
    return true;
  case IN_READ:
    return hasFree() & readsUsed < READS;
  case IN_WRITE, IN_PARTIAL:
    return hasFree() & writesUsed < WRITES;
  case IN_SCRUB:
    return hasFree() & scrubsUsed < SCRUBS;
  endswitch;
end;

function plainRead(k: Kind): boolean;
begin
  return k = RD;
end;

-- an entry can move without outside help
function progressPossible(): boolean;
begin
  if decodeBusy() | rowNextOp != ROW_NONE then return true; endif;
  return exists e: Entry do
    queue[e].valid & depsClear(e) & queue[e].phase != READ_ISSUED
  endexists;
end;

-- ============================================================================
-- Start state
-- ============================================================================

startstate
begin
  undefine queue;
  for e: Entry do
    queue[e].valid := false;
    for j: Entry do older[e][j] := false; endfor;
  endfor;
  undefine writeBuffer;
  undefine decode;
  for s: Stage do decode[s].valid := false; endfor;
  oldCredits  := OLD_DATA_BUFFERS;
  bankOpen    := false;
  undefine bankRow;
  rowNextOp   := ROW_NONE;
  rowNextRow  := 0;
  bankTouched := false;
  for l: Line do
    mem[l].value  := l;
    mem[l].status := CLEAN;
    latest[l]     := l;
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
  refreshUsed := 0;
  parked     := false;
end;

-- ============================================================================
-- One controller cycle
-- ============================================================================

ruleset i: Input; il: Line; c: ColPick; op: RowOp; r: Line do
  rule "cycle"
    inputLegal(i) & (i != IN_NONE | il = 0)
    & columnLegal(c) & rowLegal(op, r)
    & (c != QUEUE_DEPTH | columnIdleAllowed())
    & (op != ROW_NONE | rowIdleAllowed())
    & !(quiescent() & i = IN_NONE & rowNextOp = ROW_NONE & op = ROW_NONE)
  ==>
  var released    : array [Entry] of boolean;
      openAfter   : boolean;
      rowAfter    : Line;
      touched     : boolean;
      rowIssued   : boolean;
      autoPre     : boolean;
      e           : Entry;
      n           : Entry;
      l           : Line;
      out         : DecodeStage;
      newKind     : Kind;
      poison      : boolean;
  begin
    for j: Entry do released[j] := false; endfor;
    openAfter := bankOpen;
    if bankOpen then rowAfter := bankRow; else rowAfter := 0; endif;
    touched   := false;
    rowIssued := false;
    autoPre   := false;

    -- row lane
    if rowNextOp != ROW_NONE & !(bankTouched & VARIANT != V_NO_ROW_CANCEL) then
      rowIssued := true;
      touched   := true;
      if rowNextOp = ROW_ACT then
        if bankOpen then error "ACT to an open bank"; endif;
        openAfter := true;
        rowAfter  := rowNextRow;
      else
        if !bankOpen then error "PRE to a precharged bank"; endif;
        openAfter := false;
        rowAfter  := 0;
        if rowNextOp = ROW_REFRESH then refreshUsed := refreshUsed + 1; endif;
      endif;
    endif;

    -- decoder pipeline advances
    out := decode[DECODE_LATENCY - 1];
    for s: Stage do
      if s < DECODE_LATENCY - 1 then
        decode[DECODE_LATENCY - 1 - s] := decode[DECODE_LATENCY - 2 - s];
      endif;
    endfor;
    undefine decode[0];
    decode[0].valid := false;

    -- column lane
    if c != QUEUE_DEPTH then
      e := c;
      l := queue[e].line;
      if !(bankOpen & bankRow = l) | (rowIssued & (rowNextOp = ROW_PRE | rowNextOp = ROW_REFRESH)) then
        error "column command to a row that is not open";
      endif;

      -- an RMW or scrub read keeps the row for its own write
      autoPre := queue[e].phase != WAITING | queue[e].kind = RD | queue[e].kind = WR;
      autoPre := autoPre & forall j: Entry do
        j = e | !queue[j].valid | !queue[j].rowHit
      endforall;

      if queue[e].phase = WAITING & queue[e].kind = RD then
        assert mem[l].value = queue[e].expect
          "read does not see the last write admitted before it";
        assert bad(mem[l].status) = lost[queue[e].expect]
          "read poison differs from the reference";
        released[e] := true;
      elsif queue[e].phase = WAITING & queue[e].kind = WR then
        assert admitRank[writeBuffer[e].value] > admitRank[mem[l].value]
          "same-address writes reach memory out of admission order";
        mem[l].value  := writeBuffer[e].value;
        mem[l].status := CLEAN;
        released[e] := true;
      elsif queue[e].phase = WAITING then
        assert mem[l].value = queue[e].expect
          "RMW or scrub read does not see the last write admitted before it";
        queue[e].phase        := READ_ISSUED;
        queue[e].expectPoison := lost[queue[e].expect];
        oldCredits            := oldCredits - 1;
        decode[0].valid  := true;
        decode[0].entry  := e;
        decode[0].value  := mem[l].value;
        decode[0].status := mem[l].status;
      else
        -- merged write of an RMW or scrub
        assert mem[l].value = queue[e].old
          "line changed between the read and the write of an RMW or scrub";
        if queue[e].kind = WR then
          assert admitRank[writeBuffer[e].value] > admitRank[mem[l].value]
            "same-address writes reach memory out of admission order";
          lost[writeBuffer[e].value] := writeBuffer[e].poison;
        endif;
        oldCredits   := oldCredits + 1;
        mem[l].value := writeBuffer[e].value;
        if writeBuffer[e].poison then
          mem[l].status := POISONED;
        else
          mem[l].status := CLEAN;
        endif;
        released[e] := true;
      endif;

      if autoPre then
        touched   := true;
        openAfter := false;
        rowAfter  := 0;
      endif;
    endif;

    -- decoder output reaches the merge unit
    if out.valid then
      e := out.entry;
      if !queue[e].valid | queue[e].phase != READ_ISSUED then
        error "decode result for an entry that is not waiting for one";
      endif;
      queue[e].old := out.value;
      if queue[e].kind = RMW then
        -- RMW becomes a full write of the merged line
        writeBuffer[e].poison := bad(out.status);
        assert writeBuffer[e].poison = queue[e].expectPoison
          "merged line poison differs from the old line";
        queue[e].kind  := WR;
        queue[e].phase := MERGED;
      elsif queue[e].kind = SCRUB then
        if out.status = CE_OTHER then
          writeBuffer[e].value  := out.value;
          writeBuffer[e].poison := false;
          queue[e].phase := MERGED;
        else
          released[e] := true;
          oldCredits   := oldCredits + 1;
        endif;
      else
        error "decode result for an entry without a read-modify-write";
      endif;
    endif;

    -- row-hit bits follow every bank command
    if touched then
      for j: Entry do
        if queue[j].valid then
          queue[j].rowHit := openAfter & rowAfter = queue[j].line;
        endif;
      endfor;
    endif;

    -- enqueue, compared against the registered queue
    if i != IN_NONE then
      n := firstFree();
      switch i
      case IN_READ:
        newKind   := RD;
        readsUsed := readsUsed + 1;
      case IN_WRITE:
        newKind    := WR;
        writesUsed := writesUsed + 1;
      case IN_PARTIAL:
        newKind    := RMW;
        writesUsed := writesUsed + 1;
      case IN_SCRUB:
        newKind    := SCRUB;
        scrubsUsed := scrubsUsed + 1;
      endswitch;
      queue[n].valid := true;
      queue[n].kind  := newKind;
      queue[n].line  := il;
      queue[n].phase := WAITING;
      for j: Entry do
        queue[n].deps[j] := queue[j].valid & j != n & queue[j].line = il
                            & !(plainRead(newKind) & plainRead(queue[j].kind))
                            & !(released[j] & VARIANT != V_NO_RELEASE_BYPASS);
        older[n][j] := queue[j].valid & j != n & !released[j];
        older[j][n] := false;
      endfor;
      if VARIANT = V_NO_ROWHIT_BYPASS then
        queue[n].rowHit := bankOpen & bankRow = il;
      else
        queue[n].rowHit := openAfter & rowAfter = il;
      endif;
      if newKind != WR then
        queue[n].expect := latest[il];
      endif;
      if newKind = WR | newKind = RMW then
        queue[n].value := LINES + writesUsed - 1;
        writeBuffer[n].value  := LINES + writesUsed - 1;
        writeBuffer[n].poison := false;
        latest[il] := LINES + writesUsed - 1;
        rankCount  := rankCount + 1;
        admitRank[LINES + writesUsed - 1] := rankCount;
      endif;
    endif;

    -- release broadcast and retirement
    for j: Entry do
      if released[j] then
        undefine queue[j];
        queue[j].valid := false;
        undefine writeBuffer[j];
        for k: Entry do
          older[j][k] := false;
          older[k][j] := false;
        endfor;
      endif;
    endfor;
    for k: Entry do
      if queue[k].valid & !(i != IN_NONE & k = n & VARIANT = V_NO_RELEASE_BYPASS) then
        for j: Entry do
          if released[j] then queue[k].deps[j] := false; endif;
        endfor;
      endif;
    endfor;

    -- registers for the next cycle
    if openAfter then
      bankOpen := true;
      bankRow  := rowAfter;
    else
      bankOpen := false;
      undefine bankRow;
    endif;
    rowNextOp   := op;
    rowNextRow  := r;
    bankTouched := touched;
  endrule;
endruleset;

ruleset l: Line; f: Status do
  rule "inject fault"
    faultsUsed < FAULTS & mem[l].status = CLEAN & (f = CE_OTHER | f = UE)
  ==>
  begin
    mem[l].status := f;
    if f = UE then
      lost[mem[l].value] := true;
    endif;
    faultsUsed := faultsUsed + 1;
  endrule;
endruleset;

-- The finished state toggles a park bit, so the stuttering check flags only
-- states that still hold work.
rule "park"
  quiescent() & rowNextOp = ROW_NONE
==>
begin
  parked := !parked;
endrule;

-- ============================================================================
-- Properties
-- ============================================================================

invariant "row-hit bits match the bank"
  forall e: Entry do
    queue[e].valid -> queue[e].rowHit = (bankOpen & bankRow = queue[e].line)
  endforall;

invariant "dependencies name older live entries"
  forall e: Entry do
    queue[e].valid -> forall j: Entry do
      queue[e].deps[j] -> (queue[j].valid & older[e][j])
    endforall
  endforall;

invariant "every same-address hazard is a dependency"
  forall e: Entry do
    forall j: Entry do
      (queue[e].valid & queue[j].valid & older[e][j] & queue[e].line = queue[j].line
       & !(plainRead(queue[e].kind) & plainRead(queue[j].kind)))
      -> queue[e].deps[j]
    endforall
  endforall;

invariant "age matrix is an order"
  forall e: Entry do
    forall j: Entry do
      (queue[e].valid & queue[j].valid & e != j) -> (older[e][j] != older[j][e])
    endforall
  endforall;

-- one writer or any number of readers per line
invariant "exclusive ownership"
  forall e: Entry do
    (queue[e].valid & !plainRead(queue[e].kind) & depsClear(e))
    -> forall j: Entry do
         j = e | !queue[j].valid | queue[j].line != queue[e].line | !depsClear(j)
       endforall
  endforall;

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

invariant "pending work can progress"
  quiescent() | progressPossible();

