-- load-store unit first-beat hold, issue stages and ordering output, one rule per clock cycle

const
  NumInst: 2;
  NumTag: 2;
  NumElem: 2;
  MaxKill: 1;
  MaxTrap: 1;
  MaxDeny: 1;
  HoldRegistered: true;
  HoldCountsOffered: true;
  DropRegistered: true;
  FaultStopsStage2: true;
  FreeSeesIssue: true;

type
  InstId: 0..NumInst-1;
  InstOpt: 0..NumInst;
  Tag: 0..NumTag-1;
  ElemId: 0..NumElem-1;
  ElemCount: 0..NumElem;

  Beat: enum { BeatNone, BeatReady, BeatSent };

  Inst: record
    valid: boolean;
    store: boolean;
    tag: Tag;
    killed: boolean;
    committed: boolean;
    beat: Beat;
    -- translation side
    flushed: boolean;
    released: boolean;
    trap: boolean;
    recorded: boolean;
    -- issue side
    next_elem: ElemCount;
    fault: boolean;
    outstanding: 0..NumElem;
    performed: array[ElemId] of boolean;
    completed: boolean;
    freed: boolean;
    -- a killed instruction whose record the first-beat hold waits for
    held: boolean;
  end;

  Stage: record
    valid: boolean;
    inst: InstId;
    elem: ElemId;
  end;

var
  inst: array[InstId] of Inst;
  count: InstOpt;
  next_tag: Tag;
  s1: Stage;
  s2: Stage;
  window_open: boolean;
  order_out: boolean;
  scalar_done: boolean;
  scalar_killed: boolean;
  scalar_seen: array[ElemId] of boolean;
  kills: 0..MaxKill;
  traps: 0..MaxTrap;
  denies: 0..MaxDeny;

function live(i: InstId): boolean;
begin
  return inst[i].valid & !inst[i].killed;
end;

function tag_busy(t: Tag): boolean;
begin
  return exists i: InstId do
    inst[i].valid & !inst[i].freed & inst[i].tag = t
  end;
end;

function in_issue(i: InstId): boolean;
begin
  return (s1.valid & s1.inst = i) | (s2.valid & s2.inst = i);
end;

function hold_pending(): boolean;
begin
  return exists i: InstId do inst[i].valid & inst[i].held end;
end;

-- store writes still to come for instruction 0, which the scalar load follows
function store_open(): boolean;
begin
  return inst[0].valid & inst[0].store & !inst[0].killed & !inst[0].fault &
         !inst[0].trap & !inst[0].flushed &
         (inst[0].next_elem < NumElem | in_issue(0));
end;

-- a killed instruction with a beat sent, or offered in the kill cycle, holds new first beats
procedure kill_from(i: InstId; offered: InstOpt);
begin
  for j: InstId do
    if j >= i & live(j) then
      assert !inst[j].committed "committed instruction killed";
      inst[j].killed := true;
      if inst[j].beat = BeatSent & !inst[j].recorded |
         HoldCountsOffered & inst[j].beat = BeatReady & j = offered then
        inst[j].held := true;
      end;
    end;
  end;
  if i = 0 then
    scalar_killed := true;
  end;
end;

-- the core takes a trap and drops everything younger, the scalar load included
procedure take_trap(i: InstId; offered: InstOpt);
begin
  if i = 0 then
    scalar_killed := true;
  end;
  if i < NumInst - 1 then
    kill_from(i + 1, offered);
  end;
end;

startstate "start"
begin
  for i: InstId do
    undefine inst[i];
    inst[i].valid := false;
  end;
  count := 0;
  next_tag := 0;
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  window_open := false;
  order_out := false;
  scalar_done := false;
  scalar_killed := false;
  for e: ElemId do
    scalar_seen[e] := false;
  end;
  kills := 0;
  traps := 0;
  denies := 0;
end;

-- inputs of the cycle: a new instruction (and whether it is a store), a kill,
-- a commit, translation ready, a result (and whether it traps), a record,
-- a PMP deny at stage 2, a load response and the scalar load
ruleset acc: boolean; st: boolean; kill: InstOpt; com: boolean;
        ready: boolean; res: boolean; trap: boolean; rec: boolean;
        deny: boolean; resp: InstOpt; scalar: boolean do
rule "cycle"
  (acc -> (count < NumInst & !tag_busy(next_tag))) &
  (!acc -> !st) &
  (kill < NumInst -> (kills < MaxKill & live(kill) & !inst[kill].committed)) &
  (trap -> (res & traps < MaxTrap)) &
  (deny -> (denies < MaxDeny & s2.valid)) &
  (resp < NumInst -> (inst[resp].valid & inst[resp].outstanding > 0)) &
  (scalar -> (!scalar_done & !scalar_killed & inst[0].valid))
==>
var offered: InstOpt;
var beat_taken: InstOpt;
var result_for: InstOpt;
var record_for: InstOpt;
var record_hold: boolean;
var sent: InstOpt;
var ord: boolean;
var i: InstId;
var fault: array[InstId] of boolean;
var busy: array[InstId] of boolean;
var outstanding: array[InstId] of 0..NumElem;
begin
  -- registered state that this cycle's logic reads
  for j: InstId do
    if inst[j].valid then
      fault[j] := inst[j].fault;
      busy[j] := in_issue(j);
      outstanding[j] := inst[j].outstanding;
    else
      fault[j] := false;
      busy[j] := false;
      outstanding[j] := 0;
    end;
  end;

  -- first beat on the element port, valid from the address generator
  offered := NumInst;
  for j: InstId do
    if offered = NumInst & inst[j].valid & inst[j].beat = BeatReady then
      offered := j;
    end;
  end;
  record_for := NumInst;
  if rec then
    for j: InstId do
      if record_for = NumInst & inst[j].valid & inst[j].released &
         !inst[j].recorded then
        record_for := j;
      end;
    end;
  end;
  if offered < NumInst & !inst[offered].killed & hold_pending() then
    -- the hold may look through a record taken in this cycle
    record_hold := true;
    if !HoldRegistered & record_for < NumInst then
      record_hold := exists j: InstId do
        inst[j].valid & inst[j].held & j != record_for
      end;
    end;
    if record_hold then
      offered := NumInst;
    end;
  end;
  beat_taken := NumInst;
  if offered < NumInst & ready then
    beat_taken := offered;
  end;

  -- translation result, at least one cycle after the beat
  result_for := NumInst;
  if res then
    for j: InstId do
      if result_for = NumInst & inst[j].valid & inst[j].beat = BeatSent &
         !inst[j].released then
        result_for := j;
      end;
    end;
  end;

  -- ordering output seen by the core in this cycle
  if DropRegistered then
    ord := order_out;
  else
    ord := store_open() & !(s2.valid & s2.inst = 0 & s2.elem = NumElem - 1);
  end;

  -- scalar load younger than instruction 0, held while its output is high
  if scalar & !(inst[0].store & ord) then
    for e: ElemId do
      scalar_seen[e] := inst[0].performed[e];
    end;
    scalar_done := true;
  end;

  -- issue stage 2: the PMP answer, then the request leaves
  sent := NumInst;
  if s2.valid then
    i := s2.inst;
    if deny then
      denies := denies + 1;
      inst[i].fault := true;
    elsif !inst[i].killed & !(FaultStopsStage2 & fault[i]) then
      sent := i;
      if inst[i].store then
        assert inst[i].committed "store write before commit";
        assert !inst[i].fault "store write above a denied element";
        assert !inst[i].performed[s2.elem] "store element written twice";
        inst[i].performed[s2.elem] := true;
      else
        inst[i].outstanding := inst[i].outstanding + 1;
      end;
    end;
  end;

  -- issue stage 1: the next element of the oldest instruction with a result
  undefine s2;
  s2.valid := false;
  if s1.valid then
    if !inst[s1.inst].killed & !fault[s1.inst] then
      s2 := s1;
    end;
  end;
  undefine s1;
  s1.valid := false;
  for j: InstId do
    if !s1.valid & live(j) & inst[j].released & !inst[j].trap &
       !inst[j].flushed & !fault[j] & inst[j].next_elem < NumElem &
       (forall k: InstId do
          (k < j & live(k)) ->
            (inst[k].next_elem = NumElem | inst[k].trap | inst[k].flushed |
             fault[k])
        end) then
      s1.valid := true;
      s1.inst := j;
      s1.elem := inst[j].next_elem;
      inst[j].next_elem := inst[j].next_elem + 1;
    end;
  end;

  -- load response
  if resp < NumInst then
    assert !inst[resp].freed "load response for a freed tag";
    inst[resp].outstanding := inst[resp].outstanding - 1;
  end;

  -- translation: beat, result, record and the flush window
  if beat_taken < NumInst then
    inst[beat_taken].beat := BeatSent;
    inst[beat_taken].flushed := window_open;
    inst[beat_taken].released := false;
    inst[beat_taken].recorded := false;
    inst[beat_taken].trap := false;
  end;
  if result_for < NumInst then
    inst[result_for].released := true;
    if trap & !inst[result_for].flushed then
      traps := traps + 1;
      inst[result_for].trap := true;
      window_open := true;
      for j: InstId do
        if j > result_for & inst[j].valid & inst[j].beat = BeatSent &
           !inst[j].recorded then
          inst[j].flushed := true;
        end;
      end;
    end;
  end;
  if record_for < NumInst then
    inst[record_for].recorded := true;
    inst[record_for].held := false;
    if inst[record_for].trap then
      window_open := false;
    end;
  end;

  -- completion record, taken by the core in the same cycle
  for j: InstId do
    if live(j) & !inst[j].completed & inst[j].recorded &
       outstanding[j] = 0 & !busy[j] &
       (inst[j].next_elem = NumElem | inst[j].trap | inst[j].flushed |
        fault[j]) then
      inst[j].completed := true;
      if inst[j].flushed then
        assert !inst[j].committed "committed instruction flushed";
        kill_from(j, offered);
      elsif inst[j].trap | fault[j] then
        take_trap(j, offered);
      end;
    end;
  end;

  -- core: kill, commit and a new instruction
  if kill < NumInst & live(kill) then
    kills := kills + 1;
    kill_from(kill, offered);
  end;
  if com then
    for j: InstId do
      if live(j) & !inst[j].committed &
         (forall k: InstId do (k < j & live(k)) -> inst[k].completed end) &
         (forall k: InstId do (k < j & live(k)) -> inst[k].committed end) then
        inst[j].committed := true;
      end;
    end;
  end;

  -- a killed beat still offered stays offered, a killed beat never offered is dropped
  for j: InstId do
    if inst[j].valid & inst[j].killed & inst[j].beat = BeatReady &
       j != offered then
      inst[j].beat := BeatNone;
    end;
  end;

  -- address generator: a beat is prepared for the oldest live instruction
  for j: InstId do
    if live(j) & inst[j].beat = BeatNone & !inst[j].completed &
       (inst[j].store -> inst[j].committed) &
       (forall k: InstId do (k < j & inst[k].valid) ->
          (inst[k].beat = BeatSent | (inst[k].killed & inst[k].beat = BeatNone))
        end) then
      inst[j].beat := BeatReady;
    end;
  end;

  -- tags free in ring order
  for j: InstId do
    if inst[j].valid & !inst[j].freed &
       (inst[j].killed | inst[j].completed & inst[j].committed) &
       inst[j].beat != BeatReady &
       (inst[j].beat = BeatNone | inst[j].recorded) &
       outstanding[j] = 0 & !(FreeSeesIssue & busy[j]) &
       (forall k: InstId do (k < j & inst[k].valid) -> inst[k].freed end) then
      inst[j].freed := true;
    end;
  end;

  -- a new instruction takes the next tag
  if acc then
    inst[count].valid := true;
    inst[count].store := st;
    inst[count].tag := next_tag;
    inst[count].killed := false;
    inst[count].committed := false;
    inst[count].beat := BeatNone;
    inst[count].flushed := false;
    inst[count].released := false;
    inst[count].trap := false;
    inst[count].recorded := false;
    inst[count].next_elem := 0;
    inst[count].fault := false;
    inst[count].outstanding := 0;
    for e: ElemId do
      inst[count].performed[e] := false;
    end;
    inst[count].completed := false;
    inst[count].freed := false;
    inst[count].held := false;
    next_tag := (next_tag + 1) % NumTag;
    count := count + 1;
  end;

  order_out := store_open();
end;
end;

-- properties

invariant "scalar load sees every older vector write"
  (scalar_done & !scalar_killed & live(0)) ->
    forall e: ElemId do inst[0].performed[e] -> scalar_seen[e] end;

invariant "killed store never written"
  forall i: InstId do
    (inst[i].valid & inst[i].killed & inst[i].store) ->
      forall e: ElemId do !inst[i].performed[e] end
  end;

rule "quiescent"
  count = NumInst &
  forall i: InstId do inst[i].freed end &
  (scalar_done | scalar_killed)
==>
begin
  for i: InstId do
    if live(i) & inst[i].store & !inst[i].trap & !inst[i].fault then
      assert forall e: ElemId do inst[i].performed[e] end
             "committed store not written";
    end;
  end;
end;
