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

// straddles

bool straddle_fault(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "straddle_fault");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  t.map(s, 0x10000, Size4K, 0x2000, kRw);
  t.map(s, 0x20000, Size4K, 0x2100, kRw);
  t.map(s, 0x21000, Size4K, 0x2101, kRw);
  t.map(s, 0x3ffffff000ull, Size4K, 0x2200, kRw);
  t.map(s, 0x2f000, Size4K, 0x2400, kRw & ~kPteD);
  t.map(s, 0x30000, Size4K, 0x2401, kRo);
  t.map(s, 0x400000, Size2M, 0x2600, kRw);
  set_context(h, ctx_of(s));

  auto *a = one(h, make_insn(false, {0x10000, 0x10ff8, 0x10ffc, 0x10010}));
  expect_record(h, a, Outcome::Trap, 13, 2, 0x11000, "load straddling into an unmapped page");
  expect_pa(h, a, 0, pa_of(0x2000, 0x10000), "load straddling");
  expect_pa(h, a, 1, pa_of(0x2000, 0x10ff8), "load straddling");

  auto *b = one(h, make_insn(true, {0x20ffe, 0x10ffe}, 2));
  expect_record(h, b, Outcome::Trap, 15, 1, 0x11000, "store straddling into an unmapped page");
  if (auto *l = h.element(b, 0)) {
    if (l->squash || !l->straddle || l->pa != pa_of(0x2100, 0x20ffe) || l->pa2 != 0x2101000)
      h.fail("store straddling two good pages: wrong result");
  }

  auto *c = one(h, make_insn(false, {0x10008, 0x10ffd}, 3, true));
  expect_record(h, c, Outcome::Trim, 13, 1, 0x11000, "fault-only-first straddle at index 1");
  auto *d = one(h, make_insn(false, {0x10ffd}, 3, true));
  expect_record(h, d, Outcome::Trap, 13, 0, 0x11000, "fault-only-first straddle at index 0");

  auto *e = one(h, make_insn(false, {0x3ffffffffcull}));
  expect_record(h, e, Outcome::Trap, 13, 0, 0x4000000000ull, "straddle into non-canonical");
  auto *f = one(h, make_insn(true, {0xfffc}));
  expect_record(h, f, Outcome::Trap, 15, 0, 0xfffc, "first part faults");
  auto *g = one(h, make_insn(false, {0x400ffc, 0x401ffe}));
  expect_record(h, g, Outcome::Complete, 0, 0, 0, "straddle inside a 2 MiB page");
  if (auto *l = h.element(g, 0)) {
    if (!l->straddle || l->psize != Size2M || l->psize2 != Size2M ||
        l->pa2 != (0x2600ull << 12) + 0x1000)
      h.fail("straddle inside a 2 MiB page: wrong second part");
  }
  auto *k = one(h, make_insn(true, {0x2fffc}));
  expect_record(h, k, Outcome::Trap, 15, 0, TB_HW_AD ? 0x30000 : 0x2fffc,
                "store straddling from a clean page into a read-only page");
  return finish(h, "straddle_fault");
}

// fence while a walk waits on an entry the fence removes

bool fence_walk_cache(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "fence_walk_cache");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 5);
  const uint64_t r = 0x200000;
  t.map(s, r + 0x1000, Size4K, 0x3001, kRw);
  t.map(s, r + 0x5000, Size4K, 0x3005, kRw);
  const uint64_t x = 0x80000000ull;
  t.map(s, x + 0x1000, Size4K, 0x3101, kRw);
  t.map(s, x + 0x603000, Size4K, 0x3103, kRw);
  set_context(h, ctx_of(s));
  one(h, make_insn(false, {r + 0x1000, x + 0x1000}));

  // walk takes the level 1 entry from the walk cache and waits on its leaf
  uint64_t t2 = t.new_table();
  t.write((t2 << 12) + 1 * 8, Tables::leaf(0x4001, kRw));
  t.write((t2 << 12) + 5 * 8, Tables::leaf(0x4005, kRw));
  h.hold_addrs = {t.pte_addr(s, r + 0x5000, 0)};
  auto *g1 = h.send(make_insn(false, {r + 0x5000}));
  h.run_until([&] { return h.outstanding() > 0; }, 500);
  t.link(s, r, 1, t2);
  Fence f;
  f.rs2_nz = true;
  f.asid = 5;
  do_fence(h, f, 400);
  h.hold_addrs.clear();
  wait_record(h, g1);
  auto *g2 = one(h, make_insn(false, {r + 0x5000, r + 0x1000}));
  expect_pa(h, g2, 0, 0x4005000, "after the fence, level 1 moved");
  expect_pa(h, g2, 1, 0x4001000, "after the fence, level 1 moved");

  // walk takes the level 2 entry and waits on the level 1 read
  uint64_t l1x = t.pte_addr(s, x + 0x603000, 1);
  h.hold_addrs = {l1x};
  auto *g3 = h.send(make_insn(false, {x + 0x603000}));
  h.run_until([&] { return h.outstanding() > 0; }, 500);
  uint64_t new_l1 = t.new_table(), new_l0 = t.new_table();
  t.write((new_l1 << 12) + 3 * 8, Tables::leaf(new_l0, kPteV));
  t.write((new_l1 << 12) + 0 * 8, Tables::leaf(t.new_table(), kPteV));
  t.write((new_l0 << 12) + 3 * 8, Tables::leaf(0x4103, kRw));
  t.link(s, x, 2, new_l1);
  do_fence(h, f, 400);
  h.hold_addrs.clear();
  wait_record(h, g3);
  auto *g4 = one(h, make_insn(false, {x + 0x603000}));
  expect_pa(h, g4, 0, 0x4103000, "after the fence, level 2 moved");
  return finish(h, "fence_walk_cache");
}

// satp write while an older gather waits on a walk

bool satp_switch_walk(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "satp_switch_walk");
  Tables &t = h.tables;
  Space a = t.make_space(Mode::Sv39, 1);
  Space b = t.make_space(Mode::Sv39, 2);
  const uint64_t p = 0x10000, q = 0x11000;
  t.map(a, p, Size4K, 0x5000, kRw);
  t.map(b, p, Size4K, 0x6000, kRw);
  t.map(b, q, Size4K, 0x6001, kRw);
  set_context(h, ctx_of(a));
  h.hold_addrs = {t.pte_addr(a, p, 0)};
  auto *g1 = h.send(make_insn(false, {p, p + 8}));
  h.run_until([&] { return h.outstanding() > 0; }, 500);
  set_context(h, ctx_of(b), 20);
  auto *g2 = h.send(make_insn(false, {p, q}));
  h.run(200);
  if (h.record(g1)) h.fail("older gather finished while its walk was held");
  h.hold_addrs.clear();
  wait_record(h, g2);
  expect_pa(h, g1, 0, 0x5000000, "older gather under the old satp");
  expect_pa(h, g2, 0, 0x6000000, "younger gather under the new satp");
  expect_pa(h, g2, 1, 0x6001000, "younger gather under the new satp");
  return finish(h, "satp_switch_walk");
}

bool satp_same_asid(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "satp_same_asid");
  Tables &t = h.tables;
  Space a = t.make_space(Mode::Sv39, 1);
  Space b = t.make_space(Mode::Sv39, 1);
  const uint64_t p = 0x10000, p2 = 0x12000;
  t.map(a, p, Size4K, 0x5000, kRw);
  t.map(a, p2, Size4K, 0x5002, kRw);
  t.map(b, p, Size4K, 0x6000, kRw);
  t.map(b, p2, Size4K, 0x6002, kRw);
  set_context(h, ctx_of(a));
  one(h, make_insn(false, {p2}));
  h.hold_addrs = {t.pte_addr(a, p, 0)};
  auto *g1 = h.send(make_insn(false, {p}));
  h.run_until([&] { return h.outstanding() > 0; }, 500);
  set_context(h, ctx_of(b), 20);
  do_fence(h, Fence(), 400);
  h.hold_addrs.clear();
  wait_record(h, g1);
  expect_pa(h, g1, 0, 0x5000000, "older gather, root A");
  auto *g2 = one(h, make_insn(false, {p, p2}));
  expect_pa(h, g2, 0, 0x6000000, "gather after the fence, root B");
  expect_pa(h, g2, 1, 0x6002000, "gather after the fence, root B");
  return finish(h, "satp_same_asid");
}

// element 5 faults before the slower miss of element 2

bool fault_order(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "fault_order");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  std::vector<uint64_t> vas;
  for (int k = 0; k < 8; ++k) {
    uint64_t va = 0x100000 + uint64_t(k) * 0x1000;
    if (k != 5) t.map(s, va, Size4K, 0x7000 + uint64_t(k), kRw);
    vas.push_back(va + 0x10);
  }
  set_context(h, ctx_of(s));
  uint64_t leaf2 = t.pte_addr(s, vas[2], 0);
  h.hold_addrs = {leaf2};
  auto *g = h.send(make_insn(false, vas));
  h.run(400);
  if (h.record(g)) h.fail("record sent before element 2 resolved");
  h.hold_addrs.clear();
  wait_record(h, g);
  expect_record(h, g, Outcome::Trap, 13, 5, vas[5], "element 5 faults first");
  for (unsigned k = 0; k < 5; ++k) expect_pa(h, g, k, pa_of(0x7000 + k, vas[k]), "below the fault");

  // element 2 faults too, later
  t.write(leaf2, 0);
  uint64_t leaf1 = t.pte_addr(s, vas[1], 0);
  t.write(leaf1, Tables::leaf(0x7001, kRw));
  Fence f;
  do_fence(h, f);
  h.hold_addrs = {leaf2};
  auto *g2 = h.send(make_insn(false, vas));
  h.run(400);
  h.hold_addrs.clear();
  wait_record(h, g2);
  expect_record(h, g2, Outcome::Trap, 13, 2, vas[2], "element 2 faults later");
  return finish(h, "fault_order");
}

// global pages survive an asid fence

bool global_asid_fence(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "global_asid_fence");
  Tables &t = h.tables;
  Space s1 = t.make_space(Mode::Sv39, 1);
  Space s2 = t.make_space(Mode::Sv39, 2);
  const uint64_t g = 0x10000, n = 0x11000;
  t.map(s1, g, Size4K, 0x8000, kRw | kPteG);
  t.map(s1, n, Size4K, 0x8001, kRw);
  uint64_t table = (t.pte_addr(s1, g, 0) >> 12);
  t.link(s2, g, 1, table);
  set_context(h, ctx_of(s1));
  one(h, make_insn(false, {g, n}));

  auto reads_for = [&](uint64_t va) {
    uint64_t before = h.mem_reads;
    auto *i = one(h, make_insn(false, {va}));
    expect_record(h, i, Outcome::Complete, 0, 0, 0, "global test gather");
    return h.mem_reads - before;
  };
  Fence f;
  f.rs2_nz = true;
  f.asid = 1;
  do_fence(h, f);
  if (reads_for(g)) h.fail("global page walked again after an asid fence");
  if (!reads_for(n)) h.fail("non-global page survived an asid fence");
  f.rs1_nz = true;
  f.va = g + 0x123;
  do_fence(h, f);
  if (reads_for(g)) h.fail("global page walked again after a va and asid fence");
  f.rs2_nz = false;
  do_fence(h, f);
  if (!reads_for(g)) h.fail("global page survived a va fence");
  set_context(h, ctx_of(s2));
  if (reads_for(g)) h.fail("global page not shared by another asid");
  return finish(h, "global_asid_fence");
}

// permission and pte checks

struct PermCase {
  const char *name;
  Priv priv;
  bool sum, mxr;
  uint64_t flags;
  bool store;
  unsigned cause;
  unsigned cause_noad;
};

void run_case(Harness &h, const Space &s, const PermCase &c, uint64_t va, uint64_t leaf,
              Context &cur) {
  Context want = ctx_of(s, c.priv, c.sum, c.mxr);
  if (want.priv != cur.priv || want.sum != cur.sum || want.mxr != cur.mxr ||
      want.root != cur.root) {
    set_context(h, want);
    cur = want;
  }
  uint64_t before = h.read(leaf);
  auto *in = one(h, make_insn(c.store, {va}));
  unsigned cause = TB_HW_AD ? c.cause : c.cause_noad;
  if (cause) {
    expect_record(h, in, Outcome::Trap, cause, 0, va, c.name);
    if (h.read(leaf) != before) h.fail(std::string(c.name) + ": pte changed by a faulting access");
  } else {
    expect_record(h, in, Outcome::Complete, 0, 0, 0, c.name);
    if (TB_HW_AD && leaf) {
      expect_bits(h, leaf, kPteA, true, c.name);
      expect_bits(h, leaf, kPteD, c.store || (before & kPteD), c.name);
    }
  }
}

bool perm_faults(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "perm_faults");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  Space s48 = t.make_space(Mode::Sv48, 2);
  const uint64_t V = kPteV, R = kPteR, W = kPteW, X = kPteX, U = kPteU, A = kPteA, D = kPteD;
  const uint64_t RW = V | R | W | A | D;
  const PermCase leaf_cases[] = {
      {"U page, S, SUM 0, load", Priv::S, false, false, RW | U, false, 13, 13},
      {"U page, S, SUM 0, store", Priv::S, false, false, RW | U, true, 15, 15},
      {"U page, S, SUM 1, load", Priv::S, true, false, RW | U, false, 0, 0},
      {"U page, S, SUM 1, store", Priv::S, true, false, RW | U, true, 0, 0},
      {"S page, U, load", Priv::U, false, false, RW, false, 13, 13},
      {"S page, U, store", Priv::U, false, false, RW, true, 15, 15},
      {"U page, U, load", Priv::U, false, false, V | R | U | A, false, 0, 0},
      {"U page, U, store", Priv::U, true, false, RW | U, true, 0, 0},
      {"X only, MXR 0, load", Priv::S, false, false, V | X | A, false, 13, 13},
      {"X only, MXR 1, load", Priv::S, false, true, V | X | A, false, 0, 0},
      {"X only, MXR 1, store", Priv::S, false, true, V | X | A | D, true, 15, 15},
      {"X only U page, U, MXR 1, load", Priv::U, false, true, V | X | U | A, false, 0, 0},
      {"R only, store", Priv::S, false, false, V | R | A, true, 15, 15},
      {"R only, load", Priv::S, false, false, V | R | A, false, 0, 0},
      {"W without R, load", Priv::S, false, false, V | W | A | D, false, 13, 13},
      {"W without R, store", Priv::S, false, false, V | W | A | D, true, 15, 15},
      {"A clear, load", Priv::S, false, false, V | R | W, false, 0, 13},
      {"A clear, store", Priv::S, false, false, V | R | W, true, 0, 15},
      {"D clear, store", Priv::S, false, false, V | R | W | A, true, 0, 15},
      {"D clear, load", Priv::S, false, false, V | R | W | A, false, 0, 0},
      {"A clear, denied by U, load", Priv::S, false, false, V | R | W | U, false, 13, 13},
      {"A clear, denied by MXR, load", Priv::S, false, false, V | X, false, 13, 13},
      {"D clear, read only, store", Priv::S, false, false, V | R | A, true, 15, 15},
      {"D clear, U page, SUM 0, store", Priv::S, false, false, V | R | W | U | A, true, 15, 15},
      {"V clear", Priv::S, false, false, R | W | A | D, false, 13, 13},
      {"V clear, store", Priv::S, false, false, R | W | A | D, true, 15, 15},
      {"reserved bit 54", Priv::S, false, false, RW | (1ull << 54), false, 13, 13},
      {"reserved bit 60", Priv::S, false, false, RW | (1ull << 60), true, 15, 15},
      {"pbmt 1", Priv::S, false, false, RW | (1ull << 61), false, 13, 13},
      {"pbmt 2", Priv::S, false, false, RW | (1ull << 62), false, 13, 13},
      {"N on a 4 KiB leaf", Priv::S, false, false, RW | kPteN, false, 13, 13},
      {"non-leaf at level 0", Priv::S, false, false, V, false, 13, 13},
      {"non-leaf at level 0, store", Priv::S, false, false, V, true, 15, 15},
  };
  Context cur;
  cur.priv = Priv::M;
  unsigned i = 0;
  for (const auto &c : leaf_cases) {
    uint64_t va = 0x100000 + uint64_t(i) * 0x1000 + 0x48;
    uint64_t leaf = t.map(s, va, Size4K, 0x9000 + (uint64_t(i) << 4) + 1, c.flags);
    ++i;
    run_case(h, s, c, va, leaf, cur);
  }

  // non-leaf ptes, superpages and access errors
  struct Upper {
    const char *name;
    int kind;
    uint64_t bits;
    bool store;
    unsigned cause;
  };
  const Upper upper[] = {
      {"N on a non-leaf", 0, kPteN, false, 13},      {"D on a non-leaf", 0, D, false, 13},
      {"A on a non-leaf", 0, A, true, 15},           {"U on a non-leaf", 0, U, false, 13},
      {"pbmt on a non-leaf", 0, 1ull << 61, false, 13},
      {"reserved bit on a non-leaf", 0, 1ull << 57, false, 13},
      {"access error on a non-leaf", 1, 0, false, 5},
      {"access error on a non-leaf, store", 1, 0, true, 7},
      {"access error on a leaf", 2, 0, false, 5},    {"access error on a leaf, store", 2, 0, true, 7},
      {"misaligned 2 MiB", 3, 1, false, 13},         {"misaligned 2 MiB, high bit", 3, 0x100, true, 15},
      {"good 2 MiB", 3, 0, true, 0},                 {"N on a 2 MiB leaf", 4, 0, false, 13},
      {"misaligned 1 GiB", 5, 1ull << 9, false, 13}, {"good 1 GiB", 5, 0, false, 0},
      {"good 64 KiB", 6, 0, true, 0},                {"64 KiB, wrong N encoding", 7, 0, false, 13},
  };
  set_context(h, ctx_of(s));
  cur = ctx_of(s);
  unsigned j = 0;
  for (const auto &c : upper) {
    uint64_t region = 0x40000000ull + uint64_t(j) * 0x200000;
    uint64_t va = region + 0x3000 + 0x88;
    uint64_t leaf = 0;
    switch (c.kind) {
      case 0:
      case 1: {
        t.map(s, va, Size4K, 0xa000 + j, RW);
        uint64_t l1 = t.pte_addr(s, va, 1);
        if (c.kind == 0) t.write(l1, h.read(l1) | c.bits);
        if (c.kind == 1) h.mem.set_error(l1, true);
        break;
      }
      case 2:
        leaf = t.map(s, va, Size4K, 0xa000 + j, RW);
        h.mem.set_error(leaf, true);
        leaf = 0;
        break;
      case 3: leaf = t.map(s, region, Size2M, (0xa000ull << 9) | c.bits, RW); break;
      case 4: leaf = t.map(s, region, Size2M, 0xa200ull << 9, RW | kPteN); break;
      case 5:
        va = 0x100000000ull + uint64_t(j) * 0x40000000 + 0x1234568;
        leaf = t.map(s, va, Size1G, (0xa0ull << 18) | c.bits, RW);
        break;
      case 6: leaf = t.map(s, va, Size64K, 0xb000 + (uint64_t(j) << 4), RW); break;
      case 7: {
        leaf = t.map(s, va, Size4K, 0xb000 + (uint64_t(j) << 4) + 0x9, RW | kPteN);
        break;
      }
    }
    unsigned cause = c.cause;
    if (c.kind == 6 && !h.model->options().napot) cause = c.store ? 15 : 13;
    PermCase pc{c.name, Priv::S, false, false, 0, c.store, cause, cause};
    run_case(h, s, pc, va, leaf, cur);
    if (cause == 0) {
      auto *probe = one(h, make_insn(false, {va}));
      const cvtm::ResultLane *l = h.element(probe, 0);
      int want = c.kind == 3 ? Size2M : c.kind == 5 ? Size1G : Size64K;
      if (l && l->psize != want) h.fail(std::string(c.name) + ": page size " + std::to_string(l->psize));
    }
    ++j;
  }

  // sv48 superpages
  if (h.model->options().sv48) {
    set_context(h, ctx_of(s48));
    cur = ctx_of(s48);
    uint64_t va = (1ull << 39) + 0x12345678;
    uint64_t leaf = t.map(s48, va, Size512G, 0x10ull << 27, RW);
    PermCase good{"good 512 GiB", Priv::S, false, false, 0, false, 0, 0};
    run_case(h, s48, good, va, leaf, cur);
    uint64_t va2 = (2ull << 39) + 0x1000;
    uint64_t leaf2 = t.map(s48, va2, Size512G, (0x20ull << 27) | (1ull << 18), RW);
    PermCase bad{"misaligned 512 GiB", Priv::S, false, false, 0, true, 15, 15};
    run_case(h, s48, bad, va2, leaf2, cur);
    uint64_t va3 = 0xffff800000001000ull;
    uint64_t leaf3 = t.map(s48, va3, Size4K, 0xc000, RW);
    PermCase upper_half{"sv48 upper half", Priv::S, false, false, 0, false, 0, 0};
    run_case(h, s48, upper_half, va3, leaf3, cur);
  }
  return finish(h, "perm_faults");
}

}  // namespace

Register r_straddle("straddle_fault", "elements straddling into faulting and good pages",
                    straddle_fault);
Register r_fwc("fence_walk_cache", "asid fence while a walk waits on a removed walk cache entry",
               fence_walk_cache);
Register r_satp("satp_switch_walk", "satp write while an older gather waits on a walk",
                satp_switch_walk);
Register r_same("satp_same_asid", "satp write with one asid and two roots, then a fence",
                satp_same_asid);
Register r_order("fault_order", "element 5 faults before the slower miss of element 2",
                 fault_order);
Register r_global("global_asid_fence", "global pages survive an asid fence", global_asid_fence);
Register r_perm("perm_faults", "every permission and pte check", perm_faults);

}  // namespace tb
