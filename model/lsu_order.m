-- load-store unit ordering: vector and scalar accesses, commit, kill, translation flush

const
  NumVec: 2;
  NumScalar: 2;
  NumInst: 4;
  NumTag: 2;
  MaxKill: 1;
  MaxTrap: 1;
  MaxDeny: 1;
  FirstBeatHold: true;
  CommitAfterOlder: true;
  TagFreeAfterRecord: true;
  TagFreeAfterWrites: true;
  OrderHeldToFree: true;
  CompletionAfterRecord: true;

type
  Pos: 0..NumInst-1;
  PosOpt: 0..NumInst;
  Tag: 0..NumTag-1;
  Line: scalarset(2);

  -- the position of the store that wrote a line, NumInst before any store
  Value: 0..NumInst;

  VecState: enum { VecWait, VecQueued, VecDone };
  Beat: enum { BeatNone, BeatOffered, BeatSent };
  Result: enum { ResultNone, ResultOk, ResultSquash };
  Outcome: enum { OutcomeComplete, OutcomeTrap, OutcomeFlush };
  Request: enum { RequestNone, RequestOutstanding, RequestDone };

  -- a trap above element 0 releases element 0 and still opens the window
  Xlate: enum { XlateOk, XlateTrap, XlateTrapAbove };

  Inst: record
    valid: boolean;
    vector: boolean;
    store: boolean;
    line: Line;
    killed: boolean;
    committed: boolean;
    trapped: boolean;
    performed: boolean;
    value: Value;
    -- vector only
    state: VecState;
    tag: Tag;
    beat: Beat;
    result: Result;
    req: Request;
    completed: boolean;
    denied: boolean;
    -- translation side
    flushed: boolean;
    released: boolean;
    recorded: boolean;
    outcome: Outcome;
  end;

var
  inst: array[Pos] of Inst;
  mem: array[Line] of Value;
  next_pos: PosOpt;
  vectors: 0..NumVec;
  scalars: 0..NumScalar;
  next_tag: Tag;
  holder: array[Tag] of PosOpt;
  order_in: array[Tag] of boolean;
  window_open: boolean;
  kills: 0..MaxKill;
  traps: 0..MaxTrap;
  denies: 0..MaxDeny;

-- helpers

function live(p: Pos): boolean;
begin
  return inst[p].valid & !inst[p].killed;
end;

function accepted(p: Pos): boolean;
begin
  return inst[p].valid & inst[p].vector & inst[p].state != VecWait;
end;

-- high from acceptance until the store writes, is squashed or is killed
function order_out(p: Pos): boolean;
begin
  return accepted(p) & inst[p].state = VecQueued & inst[p].store &
         !inst[p].killed & inst[p].result != ResultSquash & inst[p].req != RequestDone &
         !inst[p].trapped;
end;

-- the core holds a scalar access behind every older vector store
function hold_clear(p: Pos): boolean;
begin
  for q: Pos do
    if q < p & live(q) & inst[q].vector & inst[q].store &
       (inst[q].state = VecWait | order_out(q)) then
      return false;
    end;
  end;
  return true;
end;

function older_scalar_stores_done(p: Pos): boolean;
begin
  for q: Pos do
    if q < p & live(q) & !inst[q].vector & inst[q].store &
       !inst[q].performed then
      return false;
    end;
  end;
  return true;
end;

function latest_store(p: PosOpt; l: Line): Value;
var v: Value;
begin
  v := NumInst;
  for q: Pos do
    if q < p & live(q) & inst[q].store & inst[q].line = l &
       !inst[q].trapped then
      v := q;
    end;
  end;
  return v;
end;

function killed_record_pending(): boolean;
begin
  return exists q: Pos do
    inst[q].valid & inst[q].vector & inst[q].killed &
    inst[q].beat != BeatNone & !inst[q].recorded
  end;
end;

function beat_offered(): boolean;
begin
  return exists q: Pos do
    inst[q].valid & inst[q].vector & inst[q].beat = BeatOffered
  end;
end;

function can_free(p: Pos): boolean;
begin
  return (inst[p].killed | (inst[p].completed & inst[p].committed)) &
         inst[p].beat != BeatOffered &
         (inst[p].beat = BeatNone | inst[p].recorded | !TagFreeAfterRecord) &
         inst[p].req != RequestOutstanding &
         (TagFreeAfterWrites & inst[p].store & !inst[p].killed ->
           inst[p].result = ResultSquash | inst[p].req = RequestDone);
end;

-- the core kills p and every younger instruction
-- nothing of the instruction is left at any port, so its fields can go
function finished(p: Pos): boolean;
begin
  return (inst[p].beat = BeatNone | inst[p].recorded) &
         (inst[p].killed | !inst[p].store | inst[p].req = RequestDone |
          inst[p].result = ResultSquash);
end;

procedure kill_from(p: Pos);
begin
  for q: Pos do
    if q >= p & live(q) then
      assert !inst[q].committed "committed instruction killed";
      inst[q].killed := true;
      if inst[q].vector & inst[q].state = VecWait then
        inst[q].state := VecDone;
      end;
    end;
  end;
end;

-- the core takes a trap once its instruction is committed
procedure take_trap(p: Pos);
begin
  if p < NumInst - 1 then
    kill_from(p + 1);
  end;
end;

startstate "start"
begin
  for p: Pos do
    undefine inst[p];
    inst[p].valid := false;
  end;
  for m: Line do
    mem[m] := NumInst;
  end;
  next_pos := 0;
  vectors := 0;
  scalars := 0;
  next_tag := 0;
  for t: Tag do
    holder[t] := NumInst;
    order_in[t] := false;
  end;
  window_open := false;
  kills := 0;
  traps := 0;
  denies := 0;
end;

-- core dispatch

ruleset vec: boolean; st: boolean; l: Line do
  rule "dispatch"
    next_pos < NumInst &
    (vec -> vectors < NumVec) & (!vec -> scalars < NumScalar)
  ==>
  var p: Pos;
  begin
    p := next_pos;
    next_pos := next_pos + 1;
    inst[p].valid := true;
    inst[p].vector := vec;
    inst[p].store := st;
    inst[p].line := l;
    inst[p].killed := false;
    inst[p].committed := false;
    inst[p].trapped := false;
    inst[p].performed := false;
    if vec then
      vectors := vectors + 1;
      inst[p].state := VecWait;
      inst[p].beat := BeatNone;
      inst[p].result := ResultNone;
      inst[p].req := RequestNone;
      inst[p].completed := false;
      inst[p].denied := false;
      inst[p].flushed := false;
      inst[p].released := false;
      inst[p].recorded := false;
    else
      scalars := scalars + 1;
    end;
  end;
end;

ruleset p: Pos do
  -- instruction port, in program order and in tag ring order
  rule "accept"
    live(p) & inst[p].vector & inst[p].state = VecWait &
    holder[next_tag] = NumInst &
    forall q: Pos do
      (q < p & inst[q].valid & inst[q].vector) -> inst[q].state != VecWait
    end
  ==>
  begin
    assert !order_in[next_tag] "ordering input high for a new tag";
    inst[p].state := VecQueued;
    inst[p].tag := next_tag;
    holder[next_tag] := p;
    next_tag := (next_tag + 1) % NumTag;
  end;

  -- commit names the oldest uncommitted instruction
  rule "commit"
    live(p) & !inst[p].committed &
    (forall q: Pos do (q < p & live(q)) -> inst[q].committed end) &
    (inst[p].vector -> inst[p].state != VecWait) &
    ((!inst[p].vector & !inst[p].store) -> inst[p].performed) &
    (CommitAfterOlder ->
      forall q: Pos do
        (q < p & live(q) & inst[q].vector & !inst[q].trapped) ->
          inst[q].completed
      end)
  ==>
  begin
    assert !inst[p].vector | holder[inst[p].tag] = p
           "commit for a tag that holds another instruction";
    inst[p].committed := true;
    if inst[p].trapped then
      take_trap(p);
    end;
  end;

  rule "kill"
    live(p) & !inst[p].committed & kills < MaxKill
  ==>
  begin
    kills := kills + 1;
    kill_from(p);
  end;

  rule "ordering input"
    live(p) & inst[p].vector & inst[p].state = VecQueued &
    !order_in[inst[p].tag] & (OrderHeldToFree | !inst[p].completed) &
    older_scalar_stores_done(p)
  ==>
  begin
    order_in[inst[p].tag] := true;
  end;

  -- scalar accesses

  rule "scalar load"
    live(p) & !inst[p].vector & !inst[p].store & !inst[p].performed &
    older_scalar_stores_done(p) & hold_clear(p)
  ==>
  begin
    inst[p].value := mem[inst[p].line];
    inst[p].performed := true;
  end;

  rule "scalar store"
    live(p) & !inst[p].vector & inst[p].store & !inst[p].performed &
    inst[p].committed & older_scalar_stores_done(p) & hold_clear(p)
  ==>
  begin
    mem[inst[p].line] := p;
    inst[p].performed := true;
  end;

  -- address generator, one beat per instruction, in program order
  rule "offer beat"
    live(p) & inst[p].vector & inst[p].state = VecQueued &
    inst[p].beat = BeatNone & (inst[p].store -> inst[p].committed) &
    !beat_offered() &
    (forall q: Pos do
      (q < p & accepted(q) & !inst[q].killed) ->
        (inst[q].state = VecDone | inst[q].beat = BeatSent)
    end) &
    (FirstBeatHold -> !killed_record_pending())
  ==>
  begin
    inst[p].beat := BeatOffered;
  end;

  -- translation unit

  rule "translation accepts beat"
    inst[p].valid & inst[p].vector & inst[p].beat = BeatOffered
  ==>
  begin
    assert forall q: Pos do
      (q != p & inst[q].valid & inst[q].vector & inst[q].beat = BeatSent &
       !inst[q].recorded) -> inst[q].tag != inst[p].tag
    end "first beat on a tag whose record is pending";
    inst[p].beat := BeatSent;
    inst[p].flushed := window_open;
  end;

  ruleset x: Xlate do
    rule "translation result"
      inst[p].valid & inst[p].vector & inst[p].beat = BeatSent &
      !inst[p].released &
      (x != XlateOk -> (traps < MaxTrap & !inst[p].flushed)) &
      (x = XlateTrapAbove -> !inst[p].store) &
      forall q: Pos do
        (q < p & inst[q].valid & inst[q].vector & inst[q].beat = BeatSent) ->
          inst[q].released
      end
    ==>
    begin
      assert holder[inst[p].tag] = p "result for a tag that expects none";
      assert inst[p].result = ResultNone "second result";
      inst[p].released := true;
      if inst[p].flushed then
        inst[p].outcome := OutcomeFlush;
      elsif x != XlateOk then
        traps := traps + 1;
        inst[p].outcome := OutcomeTrap;
        window_open := true;
        for q: Pos do
          if q > p & inst[q].valid & inst[q].vector &
             inst[q].beat = BeatSent & !inst[q].recorded then
            inst[q].flushed := true;
          end;
        end;
      else
        inst[p].outcome := OutcomeComplete;
      end;
      if inst[p].outcome = OutcomeComplete | x = XlateTrapAbove then
        inst[p].result := ResultOk;
      else
        inst[p].result := ResultSquash;
      end;
    end;
  end;

  -- the window closes after the trap's record is accepted
  rule "translation record"
    inst[p].valid & inst[p].vector & inst[p].beat = BeatSent &
    inst[p].released & !inst[p].recorded &
    forall q: Pos do
      (q < p & inst[q].valid & inst[q].vector & inst[q].beat = BeatSent) ->
        inst[q].recorded
    end
  ==>
  begin
    assert holder[inst[p].tag] = p "record for a tag that expects none";
    inst[p].recorded := true;
    if inst[p].outcome = OutcomeTrap then
      window_open := false;
    end;
  end;

  -- memory port, in program order across vector instructions
  ruleset deny: boolean do
  rule "memory request"
    live(p) & inst[p].vector & inst[p].state = VecQueued &
    inst[p].result = ResultOk &
    inst[p].req = RequestNone & order_in[inst[p].tag] &
    (deny -> (denies < MaxDeny & !inst[p].store)) &
    forall q: Pos do
      (q < p & accepted(q) & !inst[q].killed) ->
        (inst[q].state = VecDone | inst[q].req != RequestNone |
         inst[q].result = ResultSquash)
    end
  ==>
  begin
    assert holder[inst[p].tag] = p "memory request from a freed tag";
    if deny then
      denies := denies + 1;
      inst[p].denied := true;
      inst[p].req := RequestDone;
    elsif inst[p].store then
      assert inst[p].committed "store performed before commit";
      assert !inst[p].performed "store performed twice";
      mem[inst[p].line] := p;
      inst[p].performed := true;
      inst[p].req := RequestDone;
    else
      inst[p].value := mem[inst[p].line];
      inst[p].req := RequestOutstanding;
    end;
  end;
  end;

  rule "memory response"
    inst[p].valid & inst[p].vector & inst[p].state = VecQueued &
    inst[p].req = RequestOutstanding
  ==>
  begin
    assert holder[inst[p].tag] = p "load response for a tag that expects none";
    inst[p].req := RequestDone;
    if !inst[p].killed then
      inst[p].performed := true;
    end;
  end;

  -- completion record, taken by the core at once
  rule "completion"
    live(p) & inst[p].vector & inst[p].state = VecQueued &
    !inst[p].completed & inst[p].released &
    (inst[p].recorded | (!CompletionAfterRecord & inst[p].denied)) &
    (inst[p].store | inst[p].result = ResultSquash |
     inst[p].req = RequestDone)
  ==>
  begin
    inst[p].completed := true;
    if inst[p].denied then
      inst[p].outcome := OutcomeTrap;
    end;
    if !OrderHeldToFree then
      order_in[inst[p].tag] := false;
    end;
    if inst[p].outcome = OutcomeTrap then
      inst[p].trapped := true;
      if inst[p].committed then
        take_trap(p);
      end;
    elsif inst[p].outcome = OutcomeFlush then
      assert !inst[p].committed "committed instruction flushed";
      kill_from(p);
    end;
  end;

  -- tags free in ring order
  rule "free tag"
    accepted(p) & inst[p].state = VecQueued & can_free(p) &
    forall q: Pos do
      (q < p & accepted(q)) -> inst[q].state = VecDone
    end
  ==>
  begin
    holder[inst[p].tag] := NumInst;
    order_in[inst[p].tag] := false;
    inst[p].state := VecDone;
    if finished(p) then
      inst[p].beat := BeatNone;
      undefine inst[p].tag;
      undefine inst[p].result;
      undefine inst[p].req;
      undefine inst[p].denied;
      undefine inst[p].flushed;
      undefine inst[p].released;
      undefine inst[p].recorded;
      undefine inst[p].outcome;
      if inst[p].killed then
        undefine inst[p].value;
        undefine inst[p].completed;
      end;
    end;
  end;
end;

-- properties

invariant "load sees the latest older store"
  forall p: Pos do
    (live(p) & !inst[p].store & inst[p].committed & !inst[p].trapped &
     inst[p].performed) ->
      inst[p].value = latest_store(p, inst[p].line)
  end;

invariant "killed store never performed"
  forall p: Pos do
    (inst[p].valid & inst[p].killed & inst[p].store) -> !inst[p].performed
  end;

invariant "tag holder agrees"
  forall p: Pos do
    (accepted(p) & inst[p].state = VecQueued) -> holder[inst[p].tag] = p
  end;

-- everything dispatched has finished, so the end state is not a deadlock
rule "quiescent"
  next_pos = NumInst &
  forall p: Pos do
    inst[p].killed |
    (inst[p].committed &
     (inst[p].vector -> inst[p].state = VecDone) &
     (!inst[p].vector -> inst[p].performed))
  end
==>
begin
  for p: Pos do
    if live(p) & inst[p].store & !inst[p].trapped then
      assert inst[p].performed "committed store never performed";
    end;
  end;
  for l: Line do
    assert mem[l] = latest_store(NumInst, l) "line holds a store out of order";
  end;
end;
