#include "tb_directed.h"

namespace tb {

using namespace cvtm;

namespace {

void one_gather(Harness &h, const std::vector<uint64_t> &vas) {
  const Insn *p = h.send(make_insn(false, vas));
  wait_record(h, p);
}

Context bare_s() {
  Context c;
  c.mode = Mode::Bare;
  c.priv = Priv::S;
  return c;
}

// the fault record waits for every result group of its instruction

bool record_after_results(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "record_after_results");
  set_context(h, bare_s());
  for (int hold = 1; hold < 12 && !h.failed(); ++hold) {
    h.result_ready_p = 0.0;
    auto *a = h.send(make_insn(false, {0x1000, 0x2000, 0x3000}));
    h.run(uint64_t(hold) * 4);
    if (h.record(a)) h.fail("fault record transferred while the result group was held");
    h.result_ready_p = 1.0;
    wait_record(h, a);
  }
  return finish(h, "record_after_results");
}

// younger instructions are flushed until the trap record is transferred

bool trap_flush_window(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "trap_flush_window");
  Tables &t = h.tables;
  Space s1 = t.make_space(Mode::Sv39, 1);
  Space s2 = t.make_space(Mode::Sv39, 2);
  t.map(s1, 0x10000, Size4K, 0x1100, kRw);
  t.map(s2, 0x10000, Size4K, 0x1200, kRw);

  // younger beat while the trap record is held by the fault port
  set_context(h, bare_s());
  h.fault_ready_p = 0.0;
  auto *trap = h.send(make_insn(false, {0x0100000000000000ull}));
  h.run(40);
  auto *young = h.send(make_insn(false, {0x1000}));
  h.run(40);
  h.fault_ready_p = 1.0;
  wait_record(h, young);
  expect_record(h, trap, Outcome::Trap, 5, 0, 0x0100000000000000ull, "trapping load");
  expect_record(h, young, Outcome::Flush, 0, 0, 0, "load sent while the trap record was held");

  // younger instruction bound to the other generation, in flight before the release
  set_context(h, ctx_of(s1));
  h.hold_addrs = {t.pte_addr(s1, 0x11000, 0)};
  auto *trap2 = h.send(make_insn(false, {0x11000}));
  h.run_until([&] { return h.outstanding() > 0; }, 200);
  set_context(h, ctx_of(s2), 50);
  auto *young2 = h.send(make_insn(false, {0x10000}));
  h.run(40);
  h.hold_addrs.clear();
  wait_record(h, young2);
  expect_record(h, trap2, Outcome::Trap, 13, 0, 0x11000, "trapping load in the old generation");
  expect_record(h, young2, Outcome::Flush, 0, 0, 0, "load in the new generation");

  // younger instruction with its own fault, found before the older trap
  t.map(s2, 0x15000 + 0x1000, Size4K, 0x1202, kRw);
  for (int variant = 0; variant < 16 && !h.failed(); ++variant) {
    bool young_store = variant & 1, walked = variant & 2, other_gen = variant & 4;
    bool fof = (variant & 8) && !young_store;
    if ((variant & 8) && young_store) continue;
    set_context(h, ctx_of(s1));
    h.hold_addrs = {t.pte_addr(s1, 0x13000, 0)};
    auto *trap3 = h.send(make_insn(false, {0x13000}));
    h.run_until([&] { return h.outstanding() > 0; }, 200);
    if (other_gen) set_context(h, ctx_of(s2), 50);
    uint64_t bad = walked ? 0x15000 : 1ull << 40;
    auto *young3 = h.send(make_insn(young_store, {bad, 0x10000}, 3, fof));
    h.run(60);
    h.hold_addrs.clear();
    wait_record(h, young3);
    expect_record(h, trap3, Outcome::Trap, 13, 0, 0x13000, "slow trapping load");
    expect_record(h, young3, Outcome::Flush, 0, 0, 0, "younger instruction faulting first");
  }

  // younger instruction whose later beats arrive after the record transfer
  for (int variant = 0; variant < 12 && !h.failed(); ++variant) {
    int young_fault = variant % 3;
    bool fof = (variant / 3) & 1;
    uint64_t wait = variant < 6 ? 6 : 20;
    h.drain();
    h.fault_ready_p = 0.0;
    auto *tr = h.send(make_insn(false, {0x14000}));
    h.run(60);
    std::vector<uint64_t> vas(24, 0x10008);
    if (young_fault == 1) vas[0] = 1ull << 40;
    if (young_fault == 2) vas[0] = 0x15000;
    Insn y = make_insn(false, vas, 3, fof);
    y.per_beat = 4;
    h.elem_idle_p = 0.9;
    auto *yg = h.send(y);
    h.run_until([&] { return yg->started; }, 200);
    h.run(wait);
    h.fault_ready_p = 1.0;
    wait_record(h, yg);
    h.elem_idle_p = 0.0;
    expect_record(h, tr, Outcome::Trap, 13, 0, 0x14000, "trapping load");
    expect_record(h, yg, Outcome::Flush, 0, 0, 0,
                  "younger load with beats after the record, held " + std::to_string(wait));
  }

  // trap found early but released late, behind an older slow instruction
  t.map(s1, 0x16000, Size4K, 0x1106, kRo);
  for (int variant = 0; variant < 8 && !h.failed(); ++variant) {
    bool release_fault = variant & 4;
    h.drain();
    set_context(h, ctx_of(s1));
    h.hold_addrs = {t.pte_addr(s1, 0x11000, 0)};
    t.map(s1, 0x11000, Size4K, 0x1101, kRw);
    do_fence(h, Fence());
    auto *slow = h.send(make_insn(false, {0x11000}));
    h.run_until([&] { return h.outstanding() > 0; }, 200);
    uint64_t bad = release_fault ? 0x16008 : 1ull << 40;
    auto *trap4 = h.send(make_insn(release_fault || (variant & 1), {bad}));
    h.run(20);
    if (variant & 2) set_context(h, ctx_of(s2), 50);
    auto *young4 = h.send(make_insn(false, {0x10000, 0x10008}));
    h.run(20);
    h.hold_addrs.clear();
    wait_record(h, young4);
    expect_record(h, slow, Outcome::Complete, 0, 0, 0, "slow load ahead of the trap");
    expect_record(h, trap4, Outcome::Trap, (release_fault || (variant & 1)) ? 15 : 13, 0, bad,
                  "trap found while an older load waits");
    expect_record(h, young4, Outcome::Flush, 0, 0, 0,
                  "younger load sent before the trap was released, variant " + std::to_string(variant));
  }

  // tags of flushed instructions reused while a later trap waits
  for (int variant = 0; variant < 2 && !h.failed(); ++variant) {
    h.drain();
    set_context(h, ctx_of(s1));
    t.map(s1, 0x17000, Size4K, 0x1107, kRw);
    t.map(s1, 0x18000, Size4K, 0x1108, kRw);
    do_fence(h, Fence());
    h.fault_ready_p = 0.0;
    auto *a = h.send(make_insn(false, {1ull << 41}));
    h.run(30);
    h.hold_addrs = {t.pte_addr(s1, 0x17000, 0), t.pte_addr(s1, 0x18000, 0)};
    auto *y1 = h.send(make_insn(false, {0x17000}));
    auto *y2 = h.send(make_insn(false, {0x18000}));
    h.run(30);
    h.fault_ready_p = 1.0;
    h.run_until([&] { return h.record(a) != nullptr; }, 100);
    auto *b = h.send(make_insn(true, {0x16010}));
    h.run(10);
    if (variant) set_context(h, ctx_of(s2), 50);
    h.hold_addrs.clear();
    auto *c = h.send(make_insn(false, {0x10000}));
    auto *d = h.send(make_insn(false, {0x10008, 0x10010}));
    wait_record(h, d);
    expect_record(h, y1, Outcome::Flush, 0, 0, 0, "first younger load");
    expect_record(h, y2, Outcome::Flush, 0, 0, 0, "second younger load");
    expect_record(h, b, Outcome::Trap, 15, 0, 0x16010, "later trapping store");
    expect_record(h, c, Outcome::Flush, 0, 0, 0, "reused tag after the later trap");
    expect_record(h, d, Outcome::Flush, 0, 0, 0, "second reused tag after the later trap");
  }

  // a beat in the cycle before the record transfer
  for (int lead = 1; lead <= 4 && !h.failed(); ++lead) {
    h.drain();
    h.fault_ready_p = 0.0;
    auto *tr = h.send(make_insn(false, {0x12000}));
    h.run(60);
    auto *yg = h.send(make_insn(false, {0x10000}));
    h.run_until([&] { return yg->started; }, 100);
    h.run(uint64_t(lead) - 1);
    h.fault_ready_p = 1.0;
    wait_record(h, yg);
    expect_record(h, tr, Outcome::Trap, 13, 0, 0x12000, "trapping load");
    expect_record(h, yg, Outcome::Flush, 0, 0, 0,
                  "load whose first beat came " + std::to_string(lead) + " cycles before the record");
  }
  return finish(h, "trap_flush_window");
}

// fence accepted in every cycle around a walk's last response and its fill

bool fence_sweep(uint64_t seed) {
  bool pass = true;
  for (int form = 0; form < 3; ++form) {
    for (int offset = 0; offset < 12; ++offset) {
      Harness h(seed + uint64_t(form * 16 + offset), TB_HW_AD, "fence_sweep");
      Tables &t = h.tables;
      Space s = t.make_space(Mode::Sv39, 6);
      const uint64_t p = 0x200000 + 0x7000;
      uint64_t leaf = t.map(s, p, Size4K, 0x3300, kRw);
      t.map(s, 0x200000, Size4K, 0x3301, kRw);
      set_context(h, ctx_of(s));
      one_gather(h, {0x200010});
      h.hold_addrs = {leaf};
      auto *g1 = h.send(make_insn(false, {p + 8}));
      h.run_until([&] { return h.outstanding() > 0; }, 200);
      h.hold_addrs.clear();
      h.tick();
      t.write(leaf, Tables::leaf(0x3400, kRw));
      h.run(uint64_t(offset));
      Fence f;
      if (form == 1) {
        f.rs2_nz = true;
        f.asid = 6;
      } else if (form == 2) {
        f.rs1_nz = true;
        f.va = p;
      }
      do_fence(h, f, 400);
      auto *g2 = h.send(make_insn(false, {p + 16}));
      wait_record(h, g2);
      wait_record(h, g1);
      expect_pa(h, g2, 0, 0x3400010, "gather after the fence, offset " + std::to_string(offset));
      pass = finish(h, "fence_sweep form " + std::to_string(form) + " offset " +
                           std::to_string(offset)) && pass;
    }
  }
  return pass;
}

}  // namespace

Register r_fsw("fence_sweep", "fence in every cycle around a walk's last response and fill",
               fence_sweep);
Register r_rar("record_after_results", "the fault record follows its result groups",
               record_after_results);
Register r_tfw("trap_flush_window", "younger instructions flushed until the trap record moves",
               trap_flush_window);

}  // namespace tb
