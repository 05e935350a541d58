#include "tb_directed.h"

namespace tb {

using namespace cvtm;

namespace {

const Insn *one(Harness &h, const Insn &in, uint64_t max_cycles = 20000) {
  const Insn *p = h.send(in);
  wait_record(h, p, max_cycles);
  return p;
}

#if !TB_SV48
// sv48 context writes in a build without sv48

bool sv48_context(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "sv48_context");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  t.map(s, 0x10000, Size4K, 0x1234, kRw);
  uint64_t held = t.map(s, 0x11000, Size4K, 0x1235, kRw);
  t.map(s, 0x40000000, Size1G, 0x40ull << 18, kRw);

  // idle block, then a gather waiting on a walk, each at S and at M
  for (int variant = 0; variant < 4 && !h.failed(); ++variant) {
    bool busy = variant & 1;
    Context bad = ctx_of(s, (variant & 2) ? Priv::M : Priv::S);
    bad.mode = Mode::Sv48;
    set_context(h, ctx_of(s));
    if (busy) {
      h.hold_addrs = {held};
      h.send(make_insn(false, {0x11008, 0x10008}));
      h.run_until([&] { return h.outstanding() > 0; }, 500);
    }
    h.illegal_context(bad);
    h.hold_addrs.clear();

    set_context(h, ctx_of(s));
    auto *g = one(h, make_insn(false, {0x10010, 0x11010, 0x40123458}));
    expect_record(h, g, Outcome::Complete, 0, 0, 0, "gather after the reset");
    expect_pa(h, g, 0, 0x1234010, "4 KiB page after the reset");
    expect_pa(h, g, 1, 0x1235010, "held page after the reset");
    expect_pa(h, g, 2, 0x1000123458ull, "1 GiB page after the reset");
  }

  // addresses that only sv48 would take are not canonical
  auto *n = one(h, make_insn(false, {0x10000, 1ull << 39}));
  expect_record(h, n, Outcome::Trap, 13, 1, 1ull << 39, "bit 39 set under sv39");
  auto *u = one(h, make_insn(true, {0xffff800000001000ull}));
  expect_record(h, u, Outcome::Trap, 15, 0, 0xffff800000001000ull, "sv48 upper half under sv39");
  return finish(h, "sv48_context");
}

Register r_sv48("sv48_context", "sv48 context writes are caught, then reset and sv39 traffic",
                sv48_context);
#endif

#if !TB_NAPOT
// every n bit is reserved in a build without napot

bool napot_reserved(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "napot_reserved");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  const uint64_t below = 0x1ff000, napot = 0x200000, clean = 0x210000;
  const uint64_t big = 0x400000, under_n = 0x801000;
  t.map(s, below, Size4K, 0x6000, kRw);
  uint64_t leaf = t.map(s, napot, Size64K, 0x5000, kRw);
  uint64_t clean_leaf = t.map(s, clean, Size64K, 0x5100, kPteV | kPteR | kPteW);
  t.map(s, big, Size2M, 0x7000ull << 9, kRw | kPteN);
  t.map(s, under_n, Size4K, 0x6100, kRw);
  uint64_t nonleaf = t.pte_addr(s, under_n, 1);
  t.write(nonleaf, h.read(nonleaf) | kPteN);
  std::vector<uint64_t> group;
  for (uint64_t base : {leaf & ~0x7full, clean_leaf & ~0x7full})
    for (int k = 0; k < 16; ++k) group.push_back(base + 8 * uint64_t(k));
  std::vector<uint64_t> before;
  for (uint64_t a : group) before.push_back(h.read(a));
  set_context(h, ctx_of(s));

  // the 64 KiB encoding
  auto *a = one(h, make_insn(false, {napot + 0x10}));
  expect_record(h, a, Outcome::Trap, 13, 0, napot + 0x10, "load, 64 KiB encoding");
  auto *b = one(h, make_insn(true, {below + 0x8, napot + 0xf008}));
  expect_record(h, b, Outcome::Trap, 15, 1, napot + 0xf008, "store, 64 KiB encoding");
  expect_pa(h, b, 0, 0x6000008, "store below the n page");
  auto *c = one(h, make_insn(false, {below + 0x10, napot + 0x3000}, 3, true));
  expect_record(h, c, Outcome::Trim, 13, 1, napot + 0x3000, "fault-only-first load trims");
  auto *d = one(h, make_insn(true, {napot - 4}));
  expect_record(h, d, Outcome::Trap, 15, 0, napot, "store straddling into the n page");
  auto *e = one(h, make_insn(false, {napot + 0x20}));
  expect_record(h, e, Outcome::Trap, 13, 0, napot + 0x20, "load again after the fault");

  // A and D clear, so a valid 64 KiB page would be updated
  auto *f = one(h, make_insn(false, {clean + 0x8}));
  expect_record(h, f, Outcome::Trap, 13, 0, clean + 0x8, "load, clean 64 KiB encoding");
  auto *g = one(h, make_insn(true, {clean + 0x5008}));
  expect_record(h, g, Outcome::Trap, 15, 0, clean + 0x5008, "store, clean 64 KiB encoding");

  // n on a superpage leaf and on a non-leaf
  auto *k = one(h, make_insn(false, {big + 0x1234}));
  expect_record(h, k, Outcome::Trap, 13, 0, big + 0x1234, "n on a 2 MiB leaf");
  auto *m = one(h, make_insn(true, {under_n + 0x40}));
  expect_record(h, m, Outcome::Trap, 15, 0, under_n + 0x40, "n on a non-leaf");

  for (size_t i = 0; i < group.size(); ++i)
    if (h.read(group[i]) != before[i]) h.fail("pte " + hexs(group[i]) + " of a faulting n page changed");
  return finish(h, "napot_reserved");
}

Register r_napot("napot_reserved", "every n bit is a reserved encoding", napot_reserved);
#endif

}  // namespace

}  // namespace tb
