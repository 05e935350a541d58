-- miss tracker m stage and resolve pipeline, one rule per clock cycle

const
  NumPort: 2;
  NumTrk: 2;
  NumSlot: 3;
  NumPage: 2;
  NumWalk: 2;
  MaxIssue: 3;
  MaxFence: 1;
  MaxSquash: 1;
  MarkStall: true;
  SameCycleBypass: true;
  HoldFreeOnMatch: true;
  DeniedStoreOk: true;
  FenceCovers: true;

type
  PortId: 0..NumPort-1;
  TrkId: 0..NumTrk-1;
  TrkOpt: 0..NumTrk;
  SlotId: 0..NumSlot-1;
  SlotOpt: 0..NumSlot;
  Page: 0..NumPage-1;
  WalkId: 0..NumWalk-1;
  WalkOpt: 0..NumWalk;
  Credit: 0..NumTrk;

  -- can_store is W with the U rule folded in
  Xlate: record
    ok: boolean;
    can_store: boolean;
    d: boolean;
  end;

  Lookup: record
    valid: boolean;
    page: Page;
    store: boolean;
    slot: SlotId;
    hit: boolean;
    x: Xlate;
  end;

  SlotState: enum { SlotFree, SlotLookup, SlotPending, SlotResolved, SlotDead };

  Slot: record
    state: SlotState;
    store: boolean;
    page: Page;
    trk: TrkId;
  end;

  TrkState: enum { TrkFree, TrkLookupPending, TrkLookupFlight, TrkWalkPending,
                   TrkWalking, TrkWaiting };

  Trk: record
    state: TrkState;
    page: Page;
    store: boolean;
    kept: Xlate;
  end;

  WalkState: enum { WalkFree, WalkBusy, WalkHeld };

  Walk: record
    state: WalkState;
    trk: TrkId;
    stale: boolean;
    covered: boolean;
    x: Xlate;
  end;

  StlbReq: record
    valid: boolean;
    trk: TrkId;
    covered: boolean;
  end;

  Entry: record
    valid: boolean;
    can_store: boolean;
    d: boolean;
    old: boolean;
  end;

  FencePhase: enum { FenceIdle, FenceMark, FenceSweep };

var
  t1: array[PortId] of Lookup;
  t2: array[PortId] of Lookup;
  m: array[PortId] of Lookup;
  slot: array[SlotId] of Slot;
  trk: array[TrkId] of Trk;
  walk: array[WalkId] of Walk;
  sq1: StlbReq;
  sq2: StlbReq;
  vtlb: array[Page] of Entry;
  stlb: array[Page] of Entry;
  pte_can_store: array[Page] of boolean;
  pte_d: array[Page] of boolean;
  credits: Credit;
  fence_phase: FencePhase;
  fence_covers: boolean;
  issued: 0..MaxIssue;
  fences: 0..MaxFence;
  squashes: 0..MaxSquash;

function busy_entries(): 0..NumTrk;
var n: 0..NumTrk;
begin
  n := 0;
  for e: TrkId do
    if trk[e].state != TrkFree then n := n + 1; end;
  end;
  return n;
end;

function lookups_in_flight(): 0..3 * NumPort;
var n: 0..3 * NumPort;
begin
  n := 0;
  for p: PortId do
    if t1[p].valid then n := n + 1; end;
    if t2[p].valid then n := n + 1; end;
    if m[p].valid then n := n + 1; end;
  end;
  return n;
end;

function pending_on(e: TrkId): boolean;
begin
  return exists s: SlotId do
    slot[s].state = SlotPending & slot[s].trk = e
  end;
end;

function free_slots(): 0..NumSlot;
var n: 0..NumSlot;
begin
  n := 0;
  for s: SlotId do
    if slot[s].state = SlotFree then n := n + 1; end;
  end;
  return n;
end;

-- the oldest pending store stands in for the head entry's grant
function grant(): TrkOpt;
begin
  for s: SlotId do
    if slot[s].state = SlotPending & slot[s].store then
      return slot[s].trk;
    end;
  end;
  return NumTrk;
end;

-- a lookup leaves the pipe: its slot gets the answer unless squashed
procedure answer(s: SlotId; x: Xlate);
begin
  if slot[s].state = SlotDead then
    undefine slot[s];
    slot[s].state := SlotFree;
  else
    assert slot[s].state = SlotLookup | slot[s].state = SlotPending
           "answer to a slot that expects none";
    assert !slot[s].store | !x.ok | x.d | !x.can_store
           "store given a D-clear translation that permits it";
    slot[s].state := SlotResolved;
    undefine slot[s].trk;
  end;
end;

procedure wait_on(s: SlotId; e: TrkId);
begin
  if slot[s].state = SlotDead then
    undefine slot[s];
    slot[s].state := SlotFree;
  else
    assert slot[s].state = SlotLookup "pending write to a slot that expects none";
    slot[s].state := SlotPending;
    slot[s].trk := e;
  end;
end;

procedure free_trk(e: TrkId);
begin
  undefine trk[e];
  trk[e].state := TrkFree;
end;

ruleset n: 0..NumPort; pa: Page; sa: boolean; sb: boolean; wd: WalkOpt;
        f: boolean; sq: SlotOpt do
rule "cycle"
  (n = 0 -> (pa = 0 & !sa & !sb)) &
  (n = 1 -> !sb) &
  (n = 2 -> pa = 0) &
  (n > 0 -> (fence_phase = FenceIdle & issued + n <= MaxIssue &
             credits >= n & free_slots() >= n)) &
  (f -> (fence_phase = FenceIdle & fences < MaxFence)) &
  (sq < NumSlot -> (squashes < MaxSquash &
                    (slot[sq].state = SlotLookup | slot[sq].state = SlotPending))) &
  (wd < NumWalk -> walk[wd].state = WalkBusy)
==>
var mark: boolean;
var returned: 0..3 * NumPort + NumTrk;
var res_valid: boolean;
var res_trk: TrkId;
var res_x: Xlate;
var res_walk: boolean;
var res_covered: boolean;
var store_ok: boolean;
var matched: array[TrkId] of boolean;
var was_free: array[TrkId] of boolean;
var was_pending: array[TrkId] of boolean;
var found: boolean;
var e: TrkId;
var g: TrkOpt;
var alloc: SlotId;
var stlb_busy: boolean;
var nt1: array[PortId] of Lookup;
var nt2: array[PortId] of Lookup;
var nm: array[PortId] of Lookup;
var nsq1: StlbReq;
var nsq2: StlbReq;
begin
  mark := fence_phase = FenceMark;
  returned := 0;
  g := grant();
  for t: TrkId do
    matched[t] := false;
    was_free[t] := trk[t].state = TrkFree;
    was_pending[t] := pending_on(t);
  end;

  -- resolved slots leave the scoreboard
  for s: SlotId do
    if slot[s].state = SlotResolved then
      undefine slot[s];
      slot[s].state := SlotFree;
    end;
  end;

  -- squash from a lower fault
  if sq < NumSlot then
    squashes := squashes + 1;
    if slot[sq].state = SlotLookup then
      slot[sq].state := SlotDead;
    else
      undefine slot[sq];
      slot[sq].state := SlotFree;
    end;
  end;

  -- shared tlb response, two cycles after acceptance
  res_valid := false;
  undefine res_trk;
  undefine res_x;
  res_walk := false;
  res_covered := false;
  if sq2.valid then
    e := sq2.trk;
    assert trk[e].state = TrkLookupFlight "shared tlb response for an entry that expects none";
    if mark & MarkStall then
      trk[e].state := TrkLookupPending;
    elsif stlb[trk[e].page].valid &
          (stlb[trk[e].page].d | !trk[e].store) then
      assert !sq2.covered "covered shared tlb lookup delivered";
      res_valid := true;
      res_trk := e;
      res_x.ok := true;
      res_x.can_store := stlb[trk[e].page].can_store;
      res_x.d := stlb[trk[e].page].d;
    else
      trk[e].state := TrkWalkPending;
    end;
  end;

  -- held walk result, when the shared tlb does not take the cycle
  if !res_valid & !(mark & MarkStall) then
    for w: WalkId do
      if !res_valid & walk[w].state = WalkHeld & !walk[w].stale then
        res_valid := true;
        res_trk := walk[w].trk;
        res_x := walk[w].x;
        res_walk := true;
        res_covered := walk[w].covered;
        assert trk[res_trk].state = TrkWalking "walk result for an entry that expects none";
        undefine walk[w];
        walk[w].state := WalkFree;
      end;
    end;
  end;

  -- resolve broadcast
  store_ok := false;
  if res_valid then
    store_ok := !res_x.ok | res_x.d | (!res_x.can_store & DeniedStoreOk);
    for s: SlotId do
      if slot[s].state = SlotPending & slot[s].trk = res_trk &
         (!slot[s].store | store_ok) then
        answer(s, res_x);
      end;
    end;
    if res_x.ok then
      assert !res_covered "fill from a walk that a fence covers";
      vtlb[trk[res_trk].page].valid := true;
      vtlb[trk[res_trk].page].can_store := res_x.can_store;
      vtlb[trk[res_trk].page].d := res_x.d;
      vtlb[trk[res_trk].page].old := false;
      if res_walk & fence_phase != FenceSweep then
        stlb[trk[res_trk].page] := vtlb[trk[res_trk].page];
      end;
    end;
  end;

  -- m stage, port order
  for p: PortId do
    if m[p].valid then
      found := false;
      for t: TrkId do
        if !found & !was_free[t] & trk[t].state != TrkFree &
           trk[t].page = m[p].page then
          found := true;
          e := t;
        end;
      end;
      if !found then
        for t: TrkId do
          if !found & was_free[t] & trk[t].state != TrkFree &
             trk[t].page = m[p].page then
            found := true;
            e := t;
          end;
        end;
      end;
      if found then
        returned := returned + 1;
        matched[e] := true;
        if res_valid & res_trk = e & SameCycleBypass &
           (!m[p].store | store_ok) then
          answer(m[p].slot, res_x);
        elsif trk[e].state = TrkWaiting & !(res_valid & res_trk = e) &
              !m[p].store then
          answer(m[p].slot, trk[e].kept);
        else
          wait_on(m[p].slot, e);
          trk[e].store := trk[e].store | m[p].store;
        end;
      else
        found := false;
        for t: TrkId do
          if !found & was_free[t] & trk[t].state = TrkFree then
            found := true;
            e := t;
          end;
        end;
        assert found "allocation found the tracker full";
        trk[e].state := TrkLookupPending;
        trk[e].page := m[p].page;
        trk[e].store := m[p].store;
        matched[e] := true;
        wait_on(m[p].slot, e);
      end;
    end;
  end;

  -- entry after its resolution
  if res_valid then
    if res_x.ok & !store_ok then
      trk[res_trk].state := TrkWaiting;
      trk[res_trk].kept := res_x;
    else
      free_trk(res_trk);
      returned := returned + 1;
    end;
  end;

  -- waiting entries with nothing pending are freed
  for t: TrkId do
    if trk[t].state = TrkWaiting & !(res_valid & res_trk = t) &
       !was_pending[t] & !(matched[t] & HoldFreeOnMatch) then
      free_trk(t);
      returned := returned + 1;
    end;
  end;

  -- mark cycle kills every covered entry
  if mark & fence_covers then
    for t: TrkId do
      if trk[t].state != TrkFree & !was_free[t] then
        for w: WalkId do
          if walk[w].state != WalkFree & walk[w].trk = t then
            walk[w].stale := true;
          end;
        end;
        if sq1.valid & sq1.trk = t then sq1.valid := false; end;
        if sq2.valid & sq2.trk = t then sq2.valid := false; end;
        trk[t].state := TrkLookupPending;
        undefine trk[t].kept;
      end;
    end;
    for pg: Page do
      undefine vtlb[pg];
      vtlb[pg].valid := false;
    end;
  end;

  -- grant sends a waiting entry back to the shared tlb
  if g < NumTrk & !mark then
    if trk[g].state = TrkWaiting & !was_free[g] then
      trk[g].state := TrkLookupPending;
      undefine trk[g].kept;
    end;
  end;

  -- memory response
  if wd < NumWalk & !mark then
    if walk[wd].stale then
      undefine walk[wd];
      walk[wd].state := WalkFree;
    else
      e := walk[wd].trk;
      if g = e & pte_can_store[trk[e].page] then
        pte_d[trk[e].page] := true;
      end;
      walk[wd].x.ok := true;
      walk[wd].x.can_store := pte_can_store[trk[e].page];
      walk[wd].x.d := pte_d[trk[e].page];
      walk[wd].state := WalkHeld;
    end;
  end;
  for w: WalkId do
    if walk[w].state = WalkHeld & walk[w].stale then
      undefine walk[w];
      walk[w].state := WalkFree;
    end;
  end;

  -- walk start, oldest walk pending entry first
  if !mark then
    found := false;
    for t: TrkId do
      if !found & trk[t].state = TrkWalkPending & !was_free[t] then
        for w: WalkId do
          if !found & walk[w].state = WalkFree then
            found := true;
            walk[w].state := WalkBusy;
            walk[w].trk := t;
            walk[w].stale := false;
            walk[w].covered := false;
            trk[t].state := TrkWalking;
          end;
        end;
      end;
    end;
  end;

  -- shared tlb issue; a fill takes the array
  nsq2 := sq1;
  undefine nsq1;
  nsq1.valid := false;
  stlb_busy := mark | fence_phase = FenceSweep | (res_valid & res_walk);
  if !stlb_busy then
    found := false;
    for t: TrkId do
      if !found & trk[t].state = TrkLookupPending & !was_free[t] then
        found := true;
        trk[t].state := TrkLookupFlight;
        nsq1.valid := true;
        nsq1.trk := t;
        nsq1.covered := false;
      end;
    end;
  end;

  -- t2: hits answer at once, misses go to m
  for p: PortId do
    undefine nm[p];
    nm[p].valid := false;
    if t2[p].valid then
      if t2[p].hit then
        answer(t2[p].slot, t2[p].x);
        returned := returned + 1;
      else
        nm[p] := t2[p];
      end;
    end;
  end;

  -- t1: compare against the array as it was at the start of the cycle
  for p: PortId do
    nt2[p] := t1[p];
    if t1[p].valid then
      if vtlb[t1[p].page].valid & !vtlb[t1[p].page].old &
         (vtlb[t1[p].page].d | !t1[p].store) then
        nt2[p].hit := true;
        nt2[p].x.ok := true;
        nt2[p].x.can_store := vtlb[t1[p].page].can_store;
        nt2[p].x.d := vtlb[t1[p].page].d;
      else
        nt2[p].hit := false;
        undefine nt2[p].x;
      end;
    end;
  end;

  -- e2: issue n lookups to distinct pages
  for p: PortId do
    undefine nt1[p];
    nt1[p].valid := false;
    if p < n then
      found := false;
      for s: SlotId do
        if !found & slot[s].state = SlotFree then
          found := true;
          alloc := s;
        end;
      end;
      slot[alloc].state := SlotLookup;
      slot[alloc].store := (p = 0 ? sa : sb);
      slot[alloc].page := (n = 2 ? p : pa);
      nt1[p].valid := true;
      nt1[p].page := slot[alloc].page;
      nt1[p].store := slot[alloc].store;
      nt1[p].slot := alloc;
    end;
  end;
  issued := issued + n;
  credits := credits + returned - n;

  t1 := nt1;
  t2 := nt2;
  m := nm;
  sq1 := nsq1;
  sq2 := nsq2;

  -- fence sequence: accept, mark, sweep and acknowledge
  if fence_phase = FenceMark then
    fence_phase := FenceSweep;
  elsif fence_phase = FenceSweep then
    for pg: Page do
      if fence_covers then
        undefine stlb[pg];
        stlb[pg].valid := false;
      end;
      assert !vtlb[pg].valid | !vtlb[pg].old "vector tlb entry survived its fence";
      assert !stlb[pg].valid | !stlb[pg].old "shared tlb entry survived its fence";
    end;
    fence_phase := FenceIdle;
    undefine fence_covers;
  elsif f then
    fences := fences + 1;
    fence_phase := FenceMark;
    fence_covers := FenceCovers;
    if FenceCovers then
      for w: WalkId do
        if walk[w].state != WalkFree then walk[w].covered := true; end;
      end;
      if sq1.valid then sq1.covered := true; end;
      if sq2.valid then sq2.covered := true; end;
      for pg: Page do
        if vtlb[pg].valid then vtlb[pg].old := true; end;
        if stlb[pg].valid then stlb[pg].old := true; end;
      end;
    end;
  end;
end;
end;

ruleset w0: boolean; w1: boolean do
startstate "start"
begin
  for p: PortId do
    undefine t1[p];
    t1[p].valid := false;
    undefine t2[p];
    t2[p].valid := false;
    undefine m[p];
    m[p].valid := false;
  end;
  for s: SlotId do
    undefine slot[s];
    slot[s].state := SlotFree;
  end;
  for e: TrkId do
    undefine trk[e];
    trk[e].state := TrkFree;
  end;
  for w: WalkId do
    undefine walk[w];
    walk[w].state := WalkFree;
  end;
  undefine sq1;
  sq1.valid := false;
  undefine sq2;
  sq2.valid := false;
  for pg: Page do
    undefine vtlb[pg];
    vtlb[pg].valid := false;
    undefine stlb[pg];
    stlb[pg].valid := false;
    pte_d[pg] := false;
  end;
  pte_can_store[0] := w0;
  pte_can_store[1] := w1;
  credits := NumTrk;
  fence_phase := FenceIdle;
  undefine fence_covers;
  issued := 0;
  fences := 0;
  squashes := 0;
end;
end;

invariant "credits conserved"
  credits + lookups_in_flight() + busy_entries() = NumTrk;

invariant "pending slot names a live entry of its page"
  forall s: SlotId do
    slot[s].state = SlotPending ->
      (trk[slot[s].trk].state != TrkFree & trk[slot[s].trk].page = slot[s].page)
  end;

invariant "one entry per page"
  forall a: TrkId do forall b: TrkId do
    (a != b & trk[a].state != TrkFree & trk[b].state != TrkFree) ->
      trk[a].page != trk[b].page
  end end;

liveness "every waiting element answered"
  issued = MaxIssue & fence_phase = FenceIdle &
  forall s: SlotId do slot[s].state = SlotFree end;
