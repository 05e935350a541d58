#include "tb_directed.h"

namespace tb {

using namespace cvtm;

namespace {

const Insn *one(Harness &h, const Insn &in, uint64_t max_cycles = 20000) {
  const Insn *p = h.send(in);
  wait_record(h, p, max_cycles);
  return p;
}

uint64_t pa_of(uint64_t ppn, uint64_t va) { return (ppn << 12) | (va & 0xfff); }

const uint64_t kClean = kPteV | kPteR | kPteW | kPteA;

// non-canonical and bare translation

bool noncanonical_bare(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "noncanonical_bare");
  Tables &t = h.tables;
  Space s39 = t.make_space(Mode::Sv39, 1);
  Space s48 = t.make_space(Mode::Sv48, 2);
  t.map(s39, 0xffffffc000001000ull, Size4K, 0xd000, kRw);
  t.map(s48, 0x4000001000ull, Size4K, 0xd001, kRw);
  t.map(s48, 0xffff800000002000ull, Size4K, 0xd002, kRw);

  set_context(h, ctx_of(s39));
  auto *a = one(h, make_insn(false, {1ull << 39}));
  expect_record(h, a, Outcome::Trap, 13, 0, 1ull << 39, "sv39 bit 39 set");
  auto *b = one(h, make_insn(true, {0xffffffc000001000ull, 0x8000000000001000ull}));
  expect_record(h, b, Outcome::Trap, 15, 1, 0x8000000000001000ull, "sv39 store, bit 63 only");
  expect_pa(h, b, 0, 0xd000000, "sv39 upper half");
  auto *c = one(h, make_insn(false, {0xffffffbffffffff8ull}));
  expect_record(h, c, Outcome::Trap, 13, 0, 0xffffffbffffffff8ull, "sv39 just below upper half");

  if (h.model->options().sv48) {
    set_context(h, ctx_of(s48));
    auto *d = one(h, make_insn(false, {0x4000001008ull, 0xffff800000002010ull, 1ull << 48}));
    expect_record(h, d, Outcome::Trap, 13, 2, 1ull << 48, "sv48 bit 48 set");
    expect_pa(h, d, 0, 0xd001008, "sv48 above the sv39 range");
    expect_pa(h, d, 1, 0xd002010, "sv48 upper half");
  }

  // bare: satp mode bare, then machine privilege over sv39
  uint64_t reads = h.mem_reads;
  Context bare;
  bare.mode = Mode::Bare;
  bare.priv = Priv::S;
  set_context(h, bare);
  auto *e = one(h, make_insn(false, {0x123456789abcull, 0x00ffffffffffff00ull, 0x0100000000000000ull}));
  expect_record(h, e, Outcome::Trap, 5, 2, 0x0100000000000000ull, "bare, bit 56 set");
  expect_pa(h, e, 0, 0x123456789abcull, "bare identity");
  expect_pa(h, e, 1, 0x00ffffffffffff00ull, "bare identity, top of the physical range");
  auto *f = one(h, make_insn(true, {0xff00000000000000ull}));
  expect_record(h, f, Outcome::Trap, 7, 0, 0xff00000000000000ull, "bare store, high bits");
  Context m = ctx_of(s39, Priv::M);
  set_context(h, m);
  auto *g = one(h, make_insn(true, {1ull << 39, 0x1ffc}, 3));
  expect_record(h, g, Outcome::Complete, 0, 0, 0, "machine mode is bare");
  expect_pa(h, g, 0, 1ull << 39, "machine mode identity");
  if (auto *l = h.element(g, 1)) {
    if (!l->straddle || l->pa2 != 0x2000 || l->psize != Size4K)
      h.fail("bare straddle: wrong second part or page size");
  }
  if (h.mem_reads != reads) h.fail("bare translation made memory requests");

  // all-squashed beats and bare beats into an empty ring
  std::vector<uint64_t> vas(24, 0x5000);
  vas[0] = 0x0200000000000000ull;
  Insn squashed = make_insn(false, vas);
  auto *k = one(h, squashed);
  expect_record(h, k, Outcome::Trap, 5, 0, 0x0200000000000000ull, "bare fault in the first beat");
  set_context(h, ctx_of(s39));
  vas[0] = 1ull << 45;
  auto *n = one(h, make_insn(true, vas));
  expect_record(h, n, Outcome::Trap, 15, 0, 1ull << 45, "non-canonical store in the first beat");
  return finish(h, "noncanonical_bare");
}

// a store after its D update hits the shared TLB

bool store_walk_count(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "store_walk_count");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  const uint64_t p = 0x100000;
  uint64_t leaf = t.map(s, p, Size4K, 0xe200, kClean);
  std::vector<uint64_t> others;
  for (int k = 0; k < 48; ++k) {
    uint64_t va = 0x300000 + uint64_t(k) * 0x1000;
    t.map(s, va, Size4K, 0xe300 + uint64_t(k), kRw);
    others.push_back(va);
  }
  set_context(h, ctx_of(s));
  one(h, make_insn(false, {p}));
  one(h, make_insn(true, {p + 8}));
  expect_bits(h, leaf, kPteD, true, "first store on a clean page");
  for (int round = 0; round < 3; ++round) {
    one(h, make_insn(false, others));
    uint64_t before = h.mem_reads + h.mem_cas;
    auto *st = one(h, make_insn(true, {p + 16 + uint64_t(round) * 8}));
    expect_record(h, st, Outcome::Complete, 0, 0, 0, "store after the vector TLB entry is evicted");
    if (h.mem_reads + h.mem_cas != before)
      h.fail("store after a D update walked again (" + std::to_string(h.mem_reads + h.mem_cas - before) +
             " memory requests)");
  }
  return finish(h, "store_walk_count");
}

// a load and a store on one D-clear page

bool dgrant_load_store(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "dgrant_load_store");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  set_context(h, ctx_of(s));
  for (int order = 0; order < 2; ++order) {
    uint64_t va = 0x100000 + uint64_t(order) * 0x1000;
    uint64_t leaf = t.map(s, va, Size4K, 0xe000 + uint64_t(order), kClean);
    h.lat_min = h.lat_max = 30;
    auto *first = h.send(make_insn(order == 1, {va, va + 8}));
    auto *second = h.send(make_insn(order == 0, {va + 16, va + 24}));
    wait_record(h, second);
    expect_record(h, first, Outcome::Complete, 0, 0, 0, "first of a load and store pair");
    expect_record(h, second, Outcome::Complete, 0, 0, 0, "second of a load and store pair");
    if (TB_HW_AD) expect_bits(h, leaf, kPteD, true, "store on a D-clear page");
  }

  // the scatter faults at element 0, its later lanes on the clean page are squashed
  uint64_t va = 0x110000;
  uint64_t leaf = t.map(s, va, Size4K, 0xe010, kClean);
  h.lat_min = 1;
  h.lat_max = 40;
  auto *g = h.send(make_insn(false, {va}));
  auto *sc = h.send(make_insn(true, {0x1f0000, va + 8, va + 16}));
  wait_record(h, sc);
  expect_record(h, g, Outcome::Complete, 0, 0, 0, "gather before a faulting scatter");
  expect_record(h, sc, Outcome::Trap, 15, 0, 0x1f0000, "scatter faulting at element 0");
  expect_bits(h, leaf, kPteD, false, "squashed store");

  // no tracker entry or generation may leak: two context writes must land
  Space s2 = t.make_space(Mode::Sv39, 2);
  set_context(h, ctx_of(s2), 500);
  set_context(h, ctx_of(s), 500);
  auto *late = one(h, make_insn(true, {va + 32}));
  expect_record(h, late, Outcome::Complete, 0, 0, 0, "store after the squashed one");
  if (TB_HW_AD) expect_bits(h, leaf, kPteD, true, "store after the squashed one");
  return finish(h, "dgrant_load_store");
}

// the D grant waits for every lower lane

bool dgrant_lower_lanes(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "dgrant_lower_lanes");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  uint64_t p = 0x100000, ro = 0x101000, up = 0x102000;
  uint64_t leaf = t.map(s, p, Size4K, 0xe100, kClean);
  t.map(s, ro, Size4K, 0xe101, kRo);
  t.map(s, up, Size4K, 0xe102, kRw | kPteU);
  set_context(h, ctx_of(s));
  h.lat_min = 1;
  h.lat_max = 20;
  h.mem_random_order = true;

  auto *a = one(h, make_insn(true, {0x1f0000, p}));
  expect_record(h, a, Outcome::Trap, 15, 0, 0x1f0000, "lane 0 page fault, lane 1 clean store");
  auto *b = one(h, make_insn(true, {ro, ro + 8, ro + 16, ro + 24, p}));
  expect_record(h, b, Outcome::Trap, 15, 0, ro, "lane 0 fails W, lane 4 clean store");
  auto *c = one(h, make_insn(true, {up, p + 8, p + 16, p + 24, p + 32}));
  expect_record(h, c, Outcome::Trap, 15, 0, up, "lane 0 fails the U rule, lane 1 clean store");
  expect_bits(h, leaf, kPteD, false, "stores above a failing lane");

  auto *d = one(h, make_insn(true, {p, ro}));
  expect_record(h, d, Outcome::Trap, 15, 1, ro, "clean store below a failing lane");
  if (TB_HW_AD) expect_bits(h, leaf, kPteD, true, "clean store below a failing lane");
  return finish(h, "dgrant_lower_lanes");
}

// every fence form against a populated tlb

bool fence_forms(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "fence_forms");
  Tables &t = h.tables;
  Space s1 = t.make_space(Mode::Sv39, 1);
  Space s2 = t.make_space(Mode::Sv39, 2);
  const uint64_t n1 = 0x100000, n2 = 0x101000, g = 0x102000, sp = 0x600000, m1 = 0x100000;
  struct Mapping {
    const Space *s;
    uint64_t va;
    int size;
    uint64_t flags;
  };
  std::vector<Mapping> maps = {{&s1, n1, Size4K, kRw},
                               {&s1, n2, Size4K, kRw},
                               {&s1, g, Size4K, kRw | kPteG},
                               {&s1, sp, Size2M, kRw},
                               {&s2, m1, Size4K, kRw}};
  uint64_t round = 1;
  auto remap = [&]() {
    for (size_t k = 0; k < maps.size(); ++k) {
      Mapping &m = maps[k];
      uint64_t ppn = m.size == Size2M ? (0x10000 + round * 0x100) << 9 : 0x10000 + round * 0x100 + k;
      t.map(*m.s, m.va, m.size, ppn, m.flags);
    }
    ++round;
  };
  remap();

  auto touch = [&](int who) {
    set_context(h, ctx_of(who == 1 ? s1 : s2));
    std::vector<uint64_t> vas;
    for (auto &m : maps)
      if ((m.s == &s1) == (who == 1)) vas.push_back(m.va + 0x18 + (m.size == Size2M ? 0x3000 : 0));
    one(h, make_insn(false, vas));
  };

  Fence forms[6];
  forms[1].rs2_nz = true;
  forms[1].asid = 1;
  forms[2].rs1_nz = true;
  forms[2].va = n1 + 0x10;
  forms[3].rs1_nz = forms[3].rs2_nz = true;
  forms[3].va = n2 + 0x20;
  forms[3].asid = 1;
  forms[4].rs1_nz = forms[4].rs2_nz = true;
  forms[4].va = g;
  forms[4].asid = 1;
  forms[5].rs1_nz = true;
  forms[5].va = sp + 0x1ff000;
  for (const Fence &f : forms) {
    touch(1);
    touch(2);
    remap();
    do_fence(h, f, 400);
    touch(1);
    touch(2);
  }
  return finish(h, "fence_forms");
}

// reset alone, in mid-traffic and with an access in the first cycle after it

bool reset_alone(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "reset_alone");
  h.run(20);
  h.random_inputs_in_reset = true;
  h.reset(10);
  h.random_inputs_in_reset = false;
  h.run(5);
  h.reset(1);
  Space s = h.tables.make_space(Mode::Sv39, 1);
  h.tables.map(s, 0x10000, Size4K, 0x1234, kRw);
  set_context(h, ctx_of(s));
  auto *a = one(h, make_insn(false, {0x10010}));
  expect_pa(h, a, 0, 0x1234010, "after reset");
  return finish(h, "reset_alone");
}

bool reset_traffic(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "reset_traffic");
  World w(h);
  h.result_ready_p = 0.7;
  h.fault_ready_p = 0.7;
  h.lat_min = 1;
  h.lat_max = 50;
  h.mem_random_order = true;
  h.race_p = 0.2;
  for (int round = 0; round < 4 && !h.failed(); ++round) {
    h.context(w.random_context());
    uint64_t stop = h.cycle + h.rng.range(50, 1500);
    while (h.cycle < stop && !h.failed()) {
      if (h.pending_insns() < 2) {
        h.send(w.random_insn());
        if (h.rng.chance(0.1) && !h.fence_busy()) h.fence(w.random_fence());
      }
      h.tick();
    }
    h.random_inputs_in_reset = round & 1;
    h.reset(unsigned(h.rng.range(1, 6)));
    h.inject_stray_response(unsigned(h.rng.range(0, 7)));
    w.space = -1;
  }
  h.random_inputs_in_reset = false;
  h.context(w.random_context());
  for (int i = 0; i < 40 && !h.failed(); ++i) {
    h.send(w.random_insn());
    h.run_until([&] { return h.pending_insns() < 2; }, 20000);
  }
  return finish(h, "reset_traffic");
}

bool reset_first_cycle(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "reset_first_cycle");
  Space s = h.tables.make_space(Mode::Sv39, 1);
  h.tables.map(s, 0x10000, Size4K, 0x1234, kRw);
  for (int variant = 0; variant < 4 && !h.failed(); ++variant) {
    h.reset(3);
    bool beat = variant == 0 || variant == 1;
    bool ctx = variant == 0 || variant == 2;
    bool fence = variant == 0 || variant == 3;
    const Insn *a = nullptr;
    if (beat) a = h.send(make_insn(false, {0x10010, 0x00ff000000001000ull}));
    if (ctx) h.context(ctx_of(s));
    if (fence) h.fence(Fence());
    uint64_t start = h.cycle;
    h.tick();
    if (beat && !a->started) h.fail("beat not accepted in the first cycle after reset");
    if (ctx && h.ctx_accept_cycle != start) h.fail("context not accepted in the first cycle");
    if (fence && h.fence_accept_cycle != start) h.fail("fence not accepted in the first cycle");
    if (a) {
      wait_record(h, a);
      expect_record(h, a, Outcome::Complete, 0, 0, 0, "first beat after reset binds to bare");
      expect_pa(h, a, 0, 0x10010, "first beat after reset, bare identity");
    }
    h.drain();
    if (!ctx) set_context(h, ctx_of(s));
    auto *b = one(h, make_insn(false, {0x10018}));
    expect_pa(h, b, 0, 0x1234018, "gather after the first cycle");
  }
  return finish(h, "reset_first_cycle");
}

// generation reuse with a leftover walk

bool review_gen_reuse(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "review_gen_reuse");
  Tables &t = h.tables;
  Space s5 = t.make_space(Mode::Sv39, 5);
  Space s7 = t.make_space(Mode::Sv39, 7);
  Space s9 = t.make_space(Mode::Sv39, 9);
  const uint64_t p = 0x100000, f = 0x1f0000;
  t.map(s5, p, Size4K, 0xf005, kRw);
  t.map(s9, p, Size4K, 0xf009, kRw);
  t.map(s7, p, Size4K, 0xf007, kRw);
  set_context(h, ctx_of(s5));
  h.hold_addrs = {t.pte_addr(s5, p, 0)};
  auto *g1 = h.send(make_insn(false, {f, p}));
  wait_record(h, g1);
  expect_record(h, g1, Outcome::Trap, 13, 0, f, "gather faulting at element 0");
  set_context(h, ctx_of(s7), 200);
  set_context(h, ctx_of(s9), 200);
  auto *g2 = h.send(make_insn(false, {p + 8}));
  h.run(100);
  h.hold_addrs.clear();
  wait_record(h, g2);
  expect_pa(h, g2, 0, 0xf009008, "gather in the reused generation");
  return finish(h, "review_gen_reuse");
}

// a store matching a load's entry in its resolving cycle

bool review_store_resolving(uint64_t seed) {
  bool pass = true;
  for (int offset = 0; offset < 14; ++offset) {
    Harness h(seed + uint64_t(offset), TB_HW_AD, "review_store_resolving");
    Tables &t = h.tables;
    Space s = t.make_space(Mode::Sv39, 1);
    const uint64_t p = 0x100000;
    uint64_t leaf = t.map(s, p, Size4K, 0xf100, kClean);
    set_context(h, ctx_of(s));
    h.hold_addrs = {leaf};
    auto *ld = h.send(make_insn(false, {p}));
    h.run_until([&] { return h.outstanding() > 0; }, 200);
    h.run(20);
    auto *st = h.send(make_insn(true, {p + 8}));
    h.run(uint64_t(offset));
    h.hold_addrs.clear();
    wait_record(h, st);
    expect_record(h, ld, Outcome::Complete, 0, 0, 0, "load");
    expect_record(h, st, Outcome::Complete, 0, 0, 0, "store joining the resolving entry");
    if (TB_HW_AD) expect_bits(h, leaf, kPteD, true, "store joining the resolving entry");
    pass = finish(h, "review_store_resolving offset " + std::to_string(offset)) && pass;
  }
  return pass;
}

// an older generation and an asid recycled after its fence

bool review_recycled_asid(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "review_recycled_asid");
  Tables &t = h.tables;
  Space a = t.make_space(Mode::Sv39, 5);
  Space b = t.make_space(Mode::Sv39, 5);
  Space c = t.make_space(Mode::Sv39, 7);
  const uint64_t p = 0x100000;
  t.map(a, p, Size4K, 0xf200, kRw);
  t.map(b, p, Size4K, 0xf201, kRw);
  t.map(c, p, Size4K, 0xf202, kRw);
  set_context(h, ctx_of(a));
  h.hold_addrs = {t.pte_addr(a, p, 0)};
  auto *g1 = h.send(make_insn(false, {p}));
  h.run_until([&] { return h.outstanding() > 0; }, 200);
  set_context(h, ctx_of(c), 50);
  Fence f;
  f.rs2_nz = true;
  f.asid = 5;
  do_fence(h, f, 400);
  h.hold_addrs.clear();
  wait_record(h, g1);
  expect_pa(h, g1, 0, 0xf200000, "older gather under root A");
  set_context(h, ctx_of(b), 200);
  auto *g2 = one(h, make_insn(false, {p + 0x10}));
  expect_pa(h, g2, 0, 0xf201010, "recycled asid under root B");
  return finish(h, "review_recycled_asid");
}

// a store merging into a waiting entry as it is freed

bool review_merge_freed(uint64_t seed) {
  bool pass = true;
  for (int offset = 0; offset < 12; ++offset) {
    Harness h(seed + uint64_t(offset), TB_HW_AD, "review_merge_freed");
    Tables &t = h.tables;
    Space s = t.make_space(Mode::Sv39, 1);
    const uint64_t p = 0x100000, q = 0x101000;
    uint64_t leaf = t.map(s, p, Size4K, 0xf300, kClean);
    t.map(s, q + 0x1000, Size4K, 0xf302, kRw);
    uint64_t qleaf = t.pte_addr(s, q, 0);
    set_context(h, ctx_of(s));
    h.hold_addrs = {qleaf};
    auto *s0 = h.send(make_insn(true, {q, p}));
    h.run(60);
    auto *s1 = h.send(make_insn(true, {p + 8}));
    h.run(uint64_t(offset));
    h.hold_addrs.clear();
    wait_record(h, s1);
    expect_record(h, s0, Outcome::Trap, 15, 0, q, "scatter faulting at element 0");
    expect_bits(h, leaf, kPteD, false, "stores of a trapped and a flushed scatter");
    auto *s2 = one(h, make_insn(true, {p + 16}));
    expect_record(h, s2, Outcome::Complete, 0, 0, 0, "later store");
    if (TB_HW_AD) expect_bits(h, leaf, kPteD, true, "later store");
    pass = finish(h, "review_merge_freed offset " + std::to_string(offset)) && pass;
  }
  return pass;
}

// a load and a store merged on a D-clear page

bool review_noad_merge(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "review_noad_merge");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  const uint64_t p = 0x100000, q = 0x101000;
  t.map(s, p, Size4K, 0xf400, kClean);
  t.map(s, q, Size4K, 0xf401, kClean);
  set_context(h, ctx_of(s));
  h.lat_min = h.lat_max = 30;
  auto *ld = h.send(make_insn(false, {p}));
  auto *st = h.send(make_insn(true, {p + 8}));
  wait_record(h, st);
  expect_record(h, ld, Outcome::Complete, 0, 0, 0, "load merged with a store");
  if (TB_HW_AD)
    expect_record(h, st, Outcome::Complete, 0, 0, 0, "store merged with a load");
  else
    expect_record(h, st, Outcome::Trap, 15, 0, p + 8, "store merged with a load");
  auto *st2 = h.send(make_insn(true, {q}));
  auto *ld2 = h.send(make_insn(false, {q + 8}));
  wait_record(h, ld2);
  if (TB_HW_AD) {
    expect_record(h, st2, Outcome::Complete, 0, 0, 0, "store before a load");
    expect_record(h, ld2, Outcome::Complete, 0, 0, 0, "load after a store");
  } else {
    expect_record(h, st2, Outcome::Trap, 15, 0, q, "store before a load");
    expect_record(h, ld2, Outcome::Flush, 0, 0, 0, "load after a trapping store");
  }
  return finish(h, "review_noad_merge");
}

// a younger store after an older trap

bool review_store_after_trap(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "review_store_after_trap");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  const uint64_t p = 0x100000, f = 0x102000;
  uint64_t leaf = t.map(s, p, Size4K, 0xf500, kClean);
  t.map(s, 0x103000, Size4K, 0xf503, kRw);
  uint64_t fleaf = t.pte_addr(s, f, 0);
  set_context(h, ctx_of(s));
  h.hold_addrs = {fleaf};
  auto *g = h.send(make_insn(false, {f}));
  auto *sc = h.send(make_insn(true, {p, p + 8}));
  h.run(150);
  h.hold_addrs.clear();
  h.fault_ready_p = 0.2;
  const Insn *late = h.send(make_insn(true, {p + 16}));
  wait_record(h, late);
  expect_record(h, g, Outcome::Trap, 13, 0, f, "older gather");
  expect_record(h, sc, Outcome::Flush, 0, 0, 0, "younger scatter");
  const cvtm::FaultRecord *r = h.record(late);
  if (r && r->outcome == Outcome::Flush) {
    expect_bits(h, leaf, kPteD, false, "younger scatter flushed by an older trap");
    h.fault_ready_p = 1.0;
    late = one(h, make_insn(true, {p + 24}));
  }
  expect_record(h, late, Outcome::Complete, 0, 0, 0, "store after the trap record");
  if (TB_HW_AD) expect_bits(h, leaf, kPteD, true, "store after the trap record");
  return finish(h, "review_store_after_trap");
}

}  // namespace

Register r_nc("noncanonical_bare", "non-canonical addresses and bare translation",
              noncanonical_bare);
#if TB_HW_AD
Register r_dg1("dgrant_load_store", "design review 1: load and store on a D-clear page",
               dgrant_load_store);
Register r_dg2("dgrant_lower_lanes", "design review 2: the D grant waits for lower lanes",
               dgrant_lower_lanes);
Register r_swc("store_walk_count", "design review 12: no walk for a store after its D update",
               store_walk_count);
#endif
Register r_ff("fence_forms", "every fence form against a populated TLB", fence_forms);
Register r_ra("reset_alone", "reset alone, with random inputs while in reset", reset_alone);
Register r_rt("reset_traffic", "reset in mid-traffic, then stray responses and traffic",
              reset_traffic);
Register r_rf("reset_first_cycle", "beat, context write and fence in the first cycle",
              reset_first_cycle);
Register r_v1("review_gen_reuse", "second review 1: generation reuse with a leftover walk",
              review_gen_reuse);
#if TB_HW_AD
Register r_v2("review_store_resolving", "second review 2: store joins a resolving load",
              review_store_resolving);
Register r_v3("review_recycled_asid", "second review 3: older generation and a recycled asid",
              review_recycled_asid);
Register r_v4("review_merge_freed", "second review 4: store merges as a waiting entry is freed",
              review_merge_freed);
#endif
Register r_v5("review_noad_merge", "second review 5: load and store merged on a D-clear page",
              review_noad_merge);
#if TB_HW_AD
Register r_v6("review_store_after_trap", "second review 6: younger store after an older trap",
              review_store_after_trap);
#endif

}  // namespace tb
