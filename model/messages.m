-- miss path messages: scoreboard slots, tracker entries, walker, tlbs, fence

const
  NumElem: 2;
  NumTrk: 2;
  NumWalk: 2;
  NumVtlb: 1;
  NumAsid: 2;
  NumRoot: 2;
  MaxFence: 1;
  MaxSwitch: 2;
  MaxRebind: 1;
  HwAd: true;
  DeniedStoreOk: true;
  CheckLiveness: false;

type
  ElemId: 0..NumElem-1;
  ElemCount: 0..NumElem;
  TrkId: 0..NumTrk-1;
  WalkId: 0..NumWalk-1;
  VtlbId: 0..NumVtlb-1;
  Gen: 0..1;
  Asid: 0..NumAsid-1;
  Root: 0..NumRoot-1;
  Credit: 0..NumTrk;

  -- can_store is W with the U rule of the generation folded in
  Xlate: record
    ok: boolean;
    root: Root;
    can_store: boolean;
    d: boolean;
  end;

  ElemState: enum { ElemIdle, ElemAccepted, ElemLookup, ElemMiss,
                    ElemPending, ElemDone, ElemReleased };

  Elem: record
    state: ElemState;
    store: boolean;
    gen: Gen;
    flushed: boolean;
    checked: boolean;
    trk: TrkId;
    res: Xlate;
  end;

  TrkState: enum { TrkFree, TrkLookupPending, TrkLookupFlight, TrkWalkPending,
                   TrkWalking, TrkWaiting };

  Trk: record
    state: TrkState;
    gen: Gen;
    store: boolean;
    walk: WalkId;
    kept: Xlate;
  end;

  WalkState: enum { WalkFree, WalkStart, WalkUpper, WalkLeaf, WalkCas,
                    WalkResult };

  Walk: record
    state: WalkState;
    trk: TrkId;
    gen: Gen;
    root: Root;
    stale: boolean;
    covered: boolean;
    res: Xlate;
  end;

  Entry: record
    valid: boolean;
    asid: Asid;
    root: Root;
    can_store: boolean;
    d: boolean;
    old: boolean;
  end;

  Ctx: record
    asid: Asid;
    root: Root;
  end;

  FencePhase: enum { FenceIdle, FenceMark, FenceSweep };

  Pte: record
    valid: boolean;
    can_store: boolean;
    d: boolean;
  end;

var
  elem: array[ElemId] of Elem;
  trk: array[TrkId] of Trk;
  walk: array[WalkId] of Walk;
  vtlb: array[VtlbId] of Entry;
  stlb: Entry;
  wc: Entry;
  stlb_flight: array[TrkId] of boolean;
  stlb_covered: array[TrkId] of boolean;
  credits: Credit;

  ctx: array[Gen] of Ctx;
  cur: Gen;
  switches: 0..MaxSwitch;
  asid_root: array[Asid] of Root;
  need_fence: array[Asid] of boolean;
  rebinds: 0..MaxRebind;

  fence_phase: FencePhase;
  fence_all: boolean;
  fence_asid: Asid;
  fences: 0..MaxFence;

  pte: array[Root] of Pte;
  other_hart: boolean;

  next_elem: ElemCount;
  trap_window: boolean;
  dirty_for: ElemCount;

-- helpers

function gen_active(g: Gen): boolean;
begin
  return exists i: ElemId do
    elem[i].state != ElemIdle & elem[i].state != ElemReleased & elem[i].gen = g
  end;
end;

function gen_released(g: Gen): boolean;
begin
  return g != cur & !gen_active(g);
end;

function tlb_ok(g: Gen): boolean;
begin
  return g = cur | ctx[g].asid != ctx[cur].asid | ctx[g].root = ctx[cur].root;
end;

function covers(g: Gen): boolean;
begin
  return fence_all | ctx[g].asid = fence_asid;
end;

function head(): ElemCount;
begin
  for i: ElemId do
    if elem[i].state != ElemIdle & elem[i].state != ElemReleased then
      return i;
    end;
  end;
  return NumElem;
end;

function grant_for(e: TrkId): boolean;
var h: ElemCount;
begin
  h := head();
  if h = NumElem then return false; end;
  return elem[h].store & !elem[h].flushed & elem[h].state = ElemPending &
         elem[h].trk = e;
end;

function entry_hit(x: Entry; g: Gen; store: boolean): boolean;
begin
  return x.valid & tlb_ok(g) & x.asid = ctx[g].asid & (x.d | !store | !HwAd);
end;

function pending_on(e: TrkId): boolean;
begin
  return exists i: ElemId do
    elem[i].state = ElemPending & elem[i].trk = e
  end;
end;

function in_mark(): boolean;
begin
  return fence_phase = FenceMark;
end;

function holds_credit(i: ElemId): boolean;
begin
  return elem[i].state = ElemLookup | elem[i].state = ElemMiss;
end;

function busy_entries(): 0..NumTrk;
var n: 0..NumTrk;
begin
  n := 0;
  for e: TrkId do
    if trk[e].state != TrkFree then n := n + 1; end;
  end;
  return n;
end;

function credits_held(): 0..NumElem;
var n: 0..NumElem;
begin
  n := 0;
  for i: ElemId do
    if holds_credit(i) then n := n + 1; end;
  end;
  return n;
end;

procedure deliver(i: ElemId; x: Xlate);
begin
  assert elem[i].state = ElemMiss | elem[i].state = ElemPending |
         elem[i].state = ElemLookup "translation to a slot that expects none";
  assert !x.ok | !elem[i].checked | x.root = ctx[elem[i].gen].root
         "translation from another root";
  elem[i].state := ElemDone;
  elem[i].res := x;
  undefine elem[i].trk;
end;

procedure free_trk(e: TrkId);
begin
  undefine trk[e];
  trk[e].state := TrkFree;
  stlb_flight[e] := false;
  stlb_covered[e] := false;
  credits := credits + 1;
end;

procedure fill(x: Xlate; g: Gen; from_walk: boolean; covered: boolean);
var victim: VtlbId;
begin
  if x.ok & g = cur then
    assert !covered "fill from a walk that a fence covers";
    victim := 0;
    for v: VtlbId do
      if !vtlb[v].valid then victim := v; end;
    end;
    for v: VtlbId do
      if vtlb[v].valid & vtlb[v].asid = ctx[g].asid then victim := v; end;
    end;
    vtlb[victim].valid := true;
    vtlb[victim].asid := ctx[g].asid;
    vtlb[victim].root := x.root;
    vtlb[victim].can_store := x.can_store;
    vtlb[victim].d := x.d;
    vtlb[victim].old := false;
    if from_walk & fence_phase != FenceSweep then
      stlb := vtlb[victim];
    end;
  end;
end;

-- broadcast to every slot pending on an entry
procedure resolve(e: TrkId; x: Xlate; from_walk: boolean; covered: boolean);
var store_ok: boolean;
begin
  store_ok := !x.ok | x.d | !HwAd | (!x.can_store & DeniedStoreOk);
  for i: ElemId do
    if elem[i].state = ElemPending & elem[i].trk = e &
       (!elem[i].store | store_ok) then
      deliver(i, x);
    end;
  end;
  fill(x, trk[e].gen, from_walk, covered);
  if x.ok & !store_ok then
    trk[e].state := TrkWaiting;
    trk[e].kept := x;
    undefine trk[e].walk;
  else
    free_trk(e);
  end;
end;

-- a fence restarts the entry, a generation release frees it
procedure kill(e: TrkId; restart: boolean);
begin
  if trk[e].state = TrkWalking then
    walk[trk[e].walk].stale := true;
  end;
  stlb_flight[e] := false;
  stlb_covered[e] := false;
  if restart then
    trk[e].state := TrkLookupPending;
    undefine trk[e].walk;
    undefine trk[e].kept;
  else
    free_trk(e);
  end;
end;

procedure release_gen(g: Gen);
begin
  for e: TrkId do
    if trk[e].state != TrkFree & trk[e].gen = g then
      kill(e, false);
    end;
  end;
end;

procedure release(i: ElemId; squash: boolean);
begin
  if squash then
    assert dirty_for != i | !elem[i].checked
           "D set for a store that is not performed";
  elsif elem[i].store & HwAd then
    assert pte[elem[i].res.root].d "store performed with D clear in memory";
  end;
  if dirty_for = i then dirty_for := NumElem; end;
  if holds_credit(i) then credits := credits + 1; end;
  elem[i].state := ElemReleased;
  undefine elem[i].trk;
  undefine elem[i].res;
  undefine elem[i].gen;
  undefine elem[i].store;
  undefine elem[i].flushed;
  undefine elem[i].checked;
end;

ruleset w0: boolean; w1: boolean do
startstate "start"
begin
  for i: ElemId do
    undefine elem[i];
    elem[i].state := ElemIdle;
  end;
  for e: TrkId do
    undefine trk[e];
    trk[e].state := TrkFree;
    stlb_flight[e] := false;
    stlb_covered[e] := false;
  end;
  for w: WalkId do
    undefine walk[w];
    walk[w].state := WalkFree;
  end;
  for v: VtlbId do
    undefine vtlb[v];
    vtlb[v].valid := false;
  end;
  undefine stlb;
  stlb.valid := false;
  undefine wc;
  wc.valid := false;
  credits := NumTrk;
  for g: Gen do
    ctx[g].asid := 0;
    ctx[g].root := 0;
  end;
  cur := 0;
  switches := 0;
  for a: Asid do
    asid_root[a] := 0;
    need_fence[a] := false;
  end;
  rebinds := 0;
  fence_phase := FenceIdle;
  undefine fence_all;
  undefine fence_asid;
  fences := 0;
  pte[0].valid := true;
  pte[0].can_store := w0;
  pte[0].d := false;
  pte[1].valid := true;
  pte[1].can_store := w1;
  pte[1].d := false;
  other_hart := false;
  next_elem := 0;
  trap_window := false;
  dirty_for := NumElem;
end;
end;

-- address generator and release

ruleset st: boolean do
  rule "accept"
    next_elem < NumElem & fence_phase = FenceIdle
  ==>
  begin
    elem[next_elem].state := ElemAccepted;
    elem[next_elem].store := st;
    elem[next_elem].gen := cur;
    elem[next_elem].flushed := trap_window;
    elem[next_elem].checked := !need_fence[ctx[cur].asid];
    next_elem := next_elem + 1;
  end;
end;

rule "release head"
  head() != NumElem &
  (elem[head()].flushed | elem[head()].state = ElemDone)
==>
var h: ElemId;
var pass: boolean;
begin
  h := head();
  if elem[h].flushed then
    release(h, true);
  else
    pass := elem[h].res.ok &
            (!elem[h].store | (elem[h].res.can_store & elem[h].res.d));
    release(h, !pass);
    if !pass then
      trap_window := true;
      for i: ElemId do
        if i > h & elem[i].state != ElemIdle then
          elem[i].flushed := true;
        end;
      end;
    end;
  end;
end;

rule "trap record accepted"
  trap_window
==>
begin
  trap_window := false;
end;

-- lookups and merges

ruleset i: ElemId do
  rule "issue lookup"
    elem[i].state = ElemAccepted & !elem[i].flushed & credits > 0
  ==>
  begin
    credits := credits - 1;
    elem[i].state := ElemLookup;
  end;

  rule "vector tlb response"
    elem[i].state = ElemLookup & !in_mark()
  ==>
  var x: Xlate;
  var hit: boolean;
  begin
    hit := false;
    for v: VtlbId do
      if !hit & entry_hit(vtlb[v], elem[i].gen, elem[i].store) then
        hit := true;
        x.ok := true;
        x.root := vtlb[v].root;
        x.can_store := vtlb[v].can_store;
        x.d := vtlb[v].d;
      end;
    end;
    if hit then
      credits := credits + 1;
      deliver(i, x);
    else
      elem[i].state := ElemMiss;
    end;
  end;

  rule "merge or allocate"
    elem[i].state = ElemMiss
  ==>
  var found: boolean;
  var e: TrkId;
  begin
    assert !gen_released(elem[i].gen) "lookup of a released generation";
    found := false;
    for t: TrkId do
      if trk[t].state != TrkFree & trk[t].gen = elem[i].gen then
        assert !found "two entries for one page and generation";
        found := true;
        e := t;
      end;
    end;
    if found then
      credits := credits + 1;
      if trk[e].state = TrkWaiting & !elem[i].store then
        deliver(i, trk[e].kept);
      else
        elem[i].state := ElemPending;
        elem[i].trk := e;
        trk[e].store := trk[e].store | elem[i].store;
      end;
    else
      found := false;
      for t: TrkId do
        if !found & trk[t].state = TrkFree then
          found := true;
          e := t;
        end;
      end;
      assert found "allocation found the tracker full";
      trk[e].state := TrkLookupPending;
      trk[e].gen := elem[i].gen;
      trk[e].store := elem[i].store;
      elem[i].state := ElemPending;
      elem[i].trk := e;
    end;
  end;
end;

-- tracker entries

ruleset e: TrkId do
  rule "shared tlb lookup"
    trk[e].state = TrkLookupPending & fence_phase != FenceMark &
    fence_phase != FenceSweep
  ==>
  begin
    trk[e].state := TrkLookupFlight;
    stlb_flight[e] := true;
  end;

  rule "shared tlb response"
    trk[e].state = TrkLookupFlight & stlb_flight[e] & !in_mark()
  ==>
  var x: Xlate;
  begin
    assert !stlb_covered[e] "covered shared tlb lookup delivered";
    stlb_flight[e] := false;
    if entry_hit(stlb, trk[e].gen, trk[e].store) then
      x.ok := true;
      x.root := stlb.root;
      x.can_store := stlb.can_store;
      x.d := stlb.d;
      resolve(e, x, false, false);
    else
      trk[e].state := TrkWalkPending;
    end;
  end;

  ruleset w: WalkId do
    rule "walk issue"
      trk[e].state = TrkWalkPending & walk[w].state = WalkFree & !in_mark()
    ==>
    begin
      walk[w].state := WalkStart;
      walk[w].trk := e;
      walk[w].gen := trk[e].gen;
      walk[w].stale := false;
      walk[w].covered := false;
      trk[e].state := TrkWalking;
      trk[e].walk := w;
    end;
  end;

  rule "waiting entry freed"
    trk[e].state = TrkWaiting & !pending_on(e)
  ==>
  begin
    free_trk(e);
  end;

  rule "waiting entry granted"
    trk[e].state = TrkWaiting & grant_for(e) & !in_mark()
  ==>
  begin
    trk[e].state := TrkLookupPending;
    undefine trk[e].kept;
  end;
end;

-- walker

ruleset w: WalkId do
  rule "walk start"
    walk[w].state = WalkStart & !in_mark()
  ==>
  var g: Gen;
  begin
    g := walk[w].gen;
    if walk[w].stale then
      undefine walk[w];
      walk[w].state := WalkFree;
    elsif wc.valid & tlb_ok(g) & wc.asid = ctx[g].asid then
      walk[w].root := wc.root;
      walk[w].state := WalkLeaf;
    else
      walk[w].root := ctx[g].root;
      walk[w].state := WalkUpper;
    end;
  end;

  rule "upper level response"
    walk[w].state = WalkUpper & !in_mark()
  ==>
  begin
    if walk[w].stale then
      undefine walk[w];
      walk[w].state := WalkFree;
    else
      if walk[w].gen = cur then
        assert !walk[w].covered "walk cache fill from a covered walk";
        wc.valid := true;
        wc.asid := ctx[walk[w].gen].asid;
        wc.root := walk[w].root;
        wc.old := false;
      end;
      walk[w].state := WalkLeaf;
    end;
  end;

  rule "leaf response"
    walk[w].state = WalkLeaf & !in_mark()
  ==>
  var r: Root;
  begin
    r := walk[w].root;
    if walk[w].stale then
      undefine walk[w];
      walk[w].state := WalkFree;
    elsif pte[r].valid & pte[r].can_store & !pte[r].d & HwAd &
          grant_for(walk[w].trk)
    then
      dirty_for := head();
      walk[w].state := WalkCas;
    else
      walk[w].res.ok := pte[r].valid;
      walk[w].res.root := r;
      walk[w].res.can_store := pte[r].can_store;
      walk[w].res.d := pte[r].d;
      walk[w].state := WalkResult;
    end;
  end;

  -- memory acts on the swap whether or not the walk has gone stale
  rule "swap response"
    walk[w].state = WalkCas & !in_mark()
  ==>
  var r: Root;
  begin
    r := walk[w].root;
    pte[r].d := true;
    if walk[w].stale then
      undefine walk[w];
      walk[w].state := WalkFree;
    else
      walk[w].res.ok := true;
      walk[w].res.root := r;
      walk[w].res.can_store := pte[r].can_store;
      walk[w].res.d := true;
      walk[w].state := WalkResult;
    end;
  end;

  rule "walk result"
    walk[w].state = WalkResult & !in_mark()
  ==>
  var e: TrkId;
  begin
    e := walk[w].trk;
    if !walk[w].stale then
      assert trk[e].state = TrkWalking & trk[e].walk = w
             "walk result for an entry that expects none";
      resolve(e, walk[w].res, true, walk[w].covered);
    end;
    undefine walk[w];
    walk[w].state := WalkFree;
  end;
end;

-- another hart sets D between our read and our swap
rule "other hart sets D"
  !other_hart & pte[0].can_store
==>
begin
  other_hart := true;
  pte[0].d := true;
end;

-- fence sequence

ruleset all: boolean; a: Asid do
  rule "fence accept"
    fence_phase = FenceIdle & fences < MaxFence
  ==>
  begin
    fences := fences + 1;
    fence_phase := FenceMark;
    fence_all := all;
    if all then undefine fence_asid; else fence_asid := a; end;
    for w: WalkId do
      if walk[w].state != WalkFree & covers(walk[w].gen) then
        walk[w].covered := true;
      end;
    end;
    for e: TrkId do
      if stlb_flight[e] & covers(trk[e].gen) then
        stlb_covered[e] := true;
      end;
    end;
    for v: VtlbId do
      if vtlb[v].valid & (all | vtlb[v].asid = a) then vtlb[v].old := true; end;
    end;
    if stlb.valid & (all | stlb.asid = a) then stlb.old := true; end;
    if wc.valid & (all | wc.asid = a) then wc.old := true; end;
  end;
end;

rule "fence mark"
  fence_phase = FenceMark
==>
begin
  for e: TrkId do
    if trk[e].state != TrkFree & covers(trk[e].gen) then
      kill(e, true);
    end;
  end;
  for v: VtlbId do
    if vtlb[v].valid & (fence_all | vtlb[v].asid = fence_asid) then
      undefine vtlb[v];
      vtlb[v].valid := false;
    end;
  end;
  if wc.valid & (fence_all | wc.asid = fence_asid) then
    undefine wc;
    wc.valid := false;
  end;
  fence_phase := FenceSweep;
end;

-- the acknowledge follows the last shared tlb clear
rule "fence sweep and ack"
  fence_phase = FenceSweep
==>
begin
  if stlb.valid & (fence_all | stlb.asid = fence_asid) then
    undefine stlb;
    stlb.valid := false;
  end;
  assert !stlb.valid | !stlb.old "shared tlb entry survived its fence";
  assert !wc.valid | !wc.old "walk cache entry survived its fence";
  for v: VtlbId do
    assert !vtlb[v].valid | !vtlb[v].old "vector tlb entry survived its fence";
  end;
  for a: Asid do
    if fence_all | a = fence_asid then need_fence[a] := false; end;
  end;
  fence_phase := FenceIdle;
  undefine fence_all;
  undefine fence_asid;
end;

-- generations

rule "generation release"
  gen_released(1 - cur) &
  exists e: TrkId do trk[e].state != TrkFree & trk[e].gen = 1 - cur end
==>
begin
  release_gen(1 - cur);
end;

ruleset a: Asid; r: Root do
  rule "context write"
    switches < MaxSwitch & !gen_active(1 - cur) &
    (asid_root[a] = r | rebinds < MaxRebind)
  ==>
  begin
    if asid_root[a] != r then
      rebinds := rebinds + 1;
      asid_root[a] := r;
      need_fence[a] := true;
    end;
    release_gen(1 - cur);
    switches := switches + 1;
    ctx[1 - cur].asid := a;
    ctx[1 - cur].root := r;
    cur := 1 - cur;
  end;

  -- software moves an ASID to new tables and owes a fence for it; until the
-- fence is acknowledged its new instructions may still see the old tables
  rule "asid rebind"
    rebinds < MaxRebind & fence_phase = FenceIdle & ctx[cur].asid != a &
    asid_root[a] != r
  ==>
  begin
    rebinds := rebinds + 1;
    asid_root[a] := r;
    need_fence[a] := true;
  end;
end;

-- properties

invariant "credits conserved"
  credits + credits_held() + busy_entries() = NumTrk;

invariant "pending slot names a live entry of its generation"
  forall i: ElemId do
    elem[i].state = ElemPending ->
      (trk[elem[i].trk].state != TrkFree & trk[elem[i].trk].gen = elem[i].gen)
  end;

invariant "only stores wait on a waiting entry"
  forall i: ElemId do
    (elem[i].state = ElemPending & trk[elem[i].trk].state = TrkWaiting) ->
      elem[i].store
  end;

invariant "live walk and its entry agree"
  forall w: WalkId do
    (walk[w].state != WalkFree & !walk[w].stale) ->
      (trk[walk[w].trk].state = TrkWalking & trk[walk[w].trk].walk = w)
  end;

liveness "every element answered"
  !CheckLiveness | next_elem = NumElem &
  forall i: ElemId do elem[i].state = ElemReleased end;

liveness "fence acknowledged"
  !CheckLiveness | fence_phase = FenceIdle;

-- the end state must not read as a deadlock
rule "quiescent"
  next_elem = NumElem & forall i: ElemId do elem[i].state = ElemReleased end
==>
begin
end;
