#include <string>

#include "tb_directed.h"

namespace tb {

using namespace cvtm;

namespace {

const uint64_t kClean = kPteV | kPteR | kPteW | kPteA;

// shared TLB sets: the clean page in 0x00, the blocking page in 0xff, the faulting page in
// 0xf0 and the evicting pages in 0x01 to 0x40
const uint64_t kPage = 0x100000, kBlock = 0x2ff000, kFault = 0x1f0000;
const uint64_t kPagePpn = 0xa100, kBlockPpn = 0xa1ff;
const int kEvicting = 64;

// a vector TLB hit is offered six cycles after its beat
const uint64_t kHitLatency = 6;

struct Bench {
  Harness h;
  Space s;
  Context ctx;
  uint64_t leaf = 0;
  uint64_t block_leaf = 0;
  std::vector<uint64_t> others;

  Bench(uint64_t seed, const std::string &name) : h(seed, TB_HW_AD, name) {
    Tables &t = h.tables;
    s = t.make_space(Mode::Sv39, 1);
    ctx = ctx_of(s);
    leaf = t.map(s, kPage, Size4K, kPagePpn, kClean);
    block_leaf = t.map(s, kBlock, Size4K, kBlockPpn, kRw);
    for (int k = 0; k < kEvicting; ++k) {
      uint64_t va = 0x301000 + uint64_t(k) * 0x1000;
      t.map(s, va, Size4K, 0xa200 + uint64_t(k), kRw);
      others.push_back(va + 0x10);
    }
    set_context(h, ctx);
  }

  uint64_t pa(uint64_t va) const { return (kPagePpn << 12) | (va & 0xfff); }

  // the D-clear copy goes into both TLBs, then out of the vector TLB
  void warm_and_evict() {
    const Insn *g = h.send(make_insn(false, {kPage}));
    wait_record(h, g);
    expect_pa(h, g, 0, pa(kPage), "gather that fills the D-clear copy");
    expect_bits(h, leaf, kPteD, false, "gather that fills the D-clear copy");
    evict();
  }

  void evict() {
    const Insn *e = h.send(make_insn(false, others));
    wait_record(h, e);
    expect_record(h, e, Outcome::Complete, 0, 0, 0, "evicting gather");
  }

  Insn *start(const Insn &in) {
    Insn *p = h.send(in);
    h.run_until([&] { return p->started; }, 500);
    if (!p->started) h.fail("beat not accepted within 500 cycles");
    return p;
  }

  uint64_t answer_cycle(const Insn *i, unsigned idx) const {
    const Model::Instance *in = i->model_id ? h.model->instance(i->model_id) : nullptr;
    if (!in) return 0;
    auto it = in->elems.find(idx);
    return it == in->elems.end() || !it->second.answered ? 0 : it->second.answer_cycle;
  }

  uint64_t leaf_reads() { return h.reads_at[leaf]; }

  // compare-and-swap writes that set D in the page's PTE
  unsigned d_updates() const {
    auto it = h.mem.history().find(leaf);
    if (it == h.mem.history().end()) return 0;
    unsigned count = 0;
    uint64_t before = 0;
    for (const auto &e : it->second) {
      if (e.who == Writer::Block && (e.value & kPteD) && !(before & kPteD)) ++count;
      before = e.value;
    }
    return count;
  }

  void expect_d_once(const std::string &what) {
    expect_bits(h, leaf, kPteD, true, what);
    if (d_updates() != 1)
      h.fail(what + ": D set by " + std::to_string(d_updates()) + " compare-and-swaps");
  }

  void expect_evicted(const Insn *i, const std::string &what) {
    uint64_t answer = answer_cycle(i, i->elems[0].first);
    if (answer && answer - i->first_cycle <= kHitLatency)
      h.fail(what + ": answered as a vector TLB hit, so the page was not evicted");
  }

  // a store after the page left the vector TLB, with the memory requests it made
  uint64_t later_store(uint64_t va, const std::string &what) {
    evict();
    uint64_t before = h.mem_reads + h.mem_cas;
    const Insn *st = h.send(make_insn(true, {va}));
    wait_record(h, st);
    expect_record(h, st, Outcome::Complete, 0, 0, 0, what);
    expect_pa(h, st, 0, pa(va), what);
    expect_evicted(st, what);
    return h.mem_reads + h.mem_cas - before;
  }
};

// a store joins the load's entry around its resolve cycle

bool relookup_join_resolving(uint64_t seed) {
  bool pass = true;
  bool resolve_cycle_seen = false;
  for (int offset = 1; offset <= 12; ++offset) {
    std::string run = "relookup_join_resolving offset " + std::to_string(offset);
    Bench b(seed + uint64_t(offset), "relookup_join_resolving");
    Harness &h = b.h;
    b.warm_and_evict();

    uint64_t reads = b.leaf_reads();
    const Insn *ld = b.start(make_insn(false, {kPage + 8}));
    h.run(uint64_t(offset - 1));
    const Insn *st = h.send(make_insn(true, {kPage + 16}));
    wait_record(h, st);
    expect_record(h, ld, Outcome::Complete, 0, 0, 0, run + ", load");
    expect_pa(h, ld, 0, b.pa(kPage + 8), run + ", load");
    expect_record(h, st, Outcome::Complete, 0, 0, 0, run + ", store");
    expect_pa(h, st, 0, b.pa(kPage + 16), run + ", store");
    b.expect_evicted(ld, run + ", load");
    b.expect_d_once(run);

    // the entry resolves two cycles before its load is offered, the store matches at M
    int64_t at = int64_t(st->first_cycle + 5) - int64_t(b.answer_cycle(ld, 0) - 2);
    if (at == 0) resolve_cycle_seen = true;
    uint64_t walked = b.later_store(kPage + 24, run + ", later store");
    std::printf("%s: store at M %+lld cycles from the resolve cycle, %llu leaf reads, "
                "later store %llu memory requests\n",
                run.c_str(), (long long)at, (unsigned long long)(b.leaf_reads() - reads),
                (unsigned long long)walked);
    if (walked)
      h.fail(run + ": later store walked again (" + std::to_string(walked) +
             " memory requests)");
    pass = finish(h, run) && pass;
  }
  if (!resolve_cycle_seen) {
    std::printf("relookup_join_resolving: no offset put the store at M in the resolve cycle\n");
    pass = false;
  }
  return pass;
}

// a store joins while the entry waits for the head behind a held gather

bool relookup_join_waiting(uint64_t seed) {
  bool pass = true;
  for (int offset = 1; offset <= 6; ++offset) {
    for (int release = 0; release <= 8; release += 4) {
      std::string run = "relookup_join_waiting offset " + std::to_string(offset) + " release " +
                        std::to_string(release);
      Bench b(seed + uint64_t(offset * 16 + release), "relookup_join_waiting");
      Harness &h = b.h;
      b.warm_and_evict();

      uint64_t reads = b.leaf_reads();
      h.hold_addrs = {b.block_leaf};
      const Insn *old = b.start(make_insn(false, {kBlock + 8}));
      const Insn *ld = b.start(make_insn(false, {kPage + 8}));
      h.run(uint64_t(offset - 1));
      const Insn *first = b.start(make_insn(true, {kPage + 16}));
      h.run(40);
      const Insn *second = b.start(make_insn(true, {kPage + 24}));
      h.run(uint64_t(release));
      if (h.outstanding() != 1 || b.answer_cycle(ld, 0))
        h.fail(run + ": the held gather did not keep the load from the head");
      h.hold_addrs.clear();
      wait_record(h, second);

      expect_pa(h, old, 0, (kBlockPpn << 12) | 8, run + ", held gather");
      expect_record(h, ld, Outcome::Complete, 0, 0, 0, run + ", load");
      expect_pa(h, ld, 0, b.pa(kPage + 8), run + ", load");
      expect_record(h, first, Outcome::Complete, 0, 0, 0, run + ", first store");
      expect_pa(h, first, 0, b.pa(kPage + 16), run + ", first store");
      expect_record(h, second, Outcome::Complete, 0, 0, 0, run + ", second store");
      expect_pa(h, second, 0, b.pa(kPage + 24), run + ", second store");
      b.expect_d_once(run);
      uint64_t walked = b.later_store(kPage + 32, run + ", later store");
      std::printf("%s: %llu leaf reads, later store %llu memory requests\n", run.c_str(),
                  (unsigned long long)(b.leaf_reads() - reads), (unsigned long long)walked);
      if (walked)
        h.fail(run + ": later store walked again (" + std::to_string(walked) +
               " memory requests)");
      pass = finish(h, run) && pass;
    }
  }
  return pass;
}

// an older gather traps around the leaf response of the store's walk

struct TrapRace {
  Bench b;
  const Insn *gather = nullptr;
  const Insn *store = nullptr;
  uint64_t fault_leaf = 0;

  TrapRace(uint64_t seed, bool warm) : b(seed, "relookup_trap_race") {
    Harness &h = b.h;
    fault_leaf = h.tables.pte_addr(b.s, kFault, 0);
    if (warm) {
      const Insn *g = h.send(make_insn(false, {kPage}));
      wait_record(h, g);
    }
    h.hold_addrs = {fault_leaf, b.leaf};
    gather = h.send(make_insn(false, {kFault}));
    store = h.send(make_insn(true, {kPage, kPage + 8}));
    h.run(100);
    if (h.outstanding() != 2) h.fail("the two leaf reads are not both held");
    h.hold_addrs = {b.leaf};
  }

  // the trapping element is released in the cycle before its group is offered
  uint64_t release_cycle() const { return b.answer_cycle(gather, 0) - 1; }

  void check(const std::string &run) {
    Harness &h = b.h;
    wait_record(h, store);
    h.drain();
    expect_record(h, gather, Outcome::Trap, 13, 0, kFault, run + ", older gather");
    expect_record(h, store, Outcome::Flush, 0, 0, 0, run + ", flushed store");
    expect_bits(h, b.leaf, kPteD, false, run + ", flushed store");
    if (b.d_updates()) h.fail(run + ": D set for a flushed store");
    const Insn *late = h.send(make_insn(true, {kPage + 16}));
    wait_record(h, late);
    expect_record(h, late, Outcome::Complete, 0, 0, 0, run + ", store after the trap");
    expect_pa(h, late, 0, b.pa(kPage + 16), run + ", store after the trap");
    b.expect_d_once(run + ", store after the trap");
  }
};

bool relookup_trap_race(uint64_t seed) {
  bool pass = true;
  for (int warm = 0; warm < 2; ++warm) {
    std::string kind = warm ? "D-clear copy in both TLBs" : "cold page";
    uint64_t release;
    {
      TrapRace c(seed, warm);
      Harness &h = c.b.h;
      wait_record(h, c.gather);
      release = c.release_cycle();
      h.hold_addrs.clear();
      std::string run = "relookup_trap_race, " + kind + ", leaf after the record";
      c.check(run);
      pass = finish(h, run) && pass;
    }
    for (int delay = -2; delay <= 4; ++delay) {
      std::string run = "relookup_trap_race, " + kind + ", leaf at release " +
                        (delay < 0 ? "" : "+") + std::to_string(delay);
      TrapRace r(seed, warm);
      Harness &h = r.b.h;
      uint64_t target = release + uint64_t(delay);
      if (target < h.cycle) h.fail(run + ": the gather's fault was released before the leaf");
      h.run_until([&] { return h.cycle == target; }, 2000);
      h.hold_addrs.clear();
      uint64_t arrival = h.cycle;
      h.tick();
      if (h.outstanding() != 0)
        h.fail(run + ": leaf response not taken in cycle " + std::to_string(arrival));
      wait_record(h, r.gather);
      if (r.release_cycle() != release)
        h.fail(run + ": trapping element released in cycle " +
               std::to_string(r.release_cycle()) + ", expected " + std::to_string(release));
      std::printf("%s: leaf response in cycle %llu, trapping element released in %llu\n",
                  run.c_str(), (unsigned long long)arrival,
                  (unsigned long long)r.release_cycle());
      r.check(run);
      pass = finish(h, run) && pass;
    }
  }
  return pass;
}

// a context write with the same satp lands around the leaf response of the D-setting walk

bool relookup_context_sum(uint64_t seed) {
  bool pass = true;
  for (int blocked = 0; blocked < 2; ++blocked) {
    for (int shift = -4; shift <= 6; ++shift) {
      std::string run = std::string("relookup_context_sum, ") +
                        (blocked ? "granted after a held gather" : "granted at once") +
                        ", context write at leaf " + (shift < 0 ? "" : "+") +
                        std::to_string(shift);
      Bench b(seed + uint64_t(blocked * 16 + shift + 4), "relookup_context_sum");
      Harness &h = b.h;
      b.warm_and_evict();

      uint64_t reads = b.leaf_reads();
      const Insn *old = nullptr;
      if (blocked) {
        h.hold_addrs = {b.block_leaf};
        old = b.start(make_insn(false, {kBlock + 8}));
      } else {
        h.hold_addrs = {b.leaf};
      }
      const Insn *st = b.start(make_insn(true, {kPage + 16}));

      // without the grant the walk ends with D clear and the entry waits for the head
      if (blocked) {
        h.run_until([&] { return b.leaf_reads() > reads; }, 500);
        if (b.leaf_reads() == reads) h.fail(run + ": the store's first walk read no leaf");
        h.hold_addrs = {b.leaf};
      }
      uint64_t before = b.leaf_reads();
      h.run_until([&] { return h.outstanding() > 0 && h.cycle > st->first_cycle + 20; }, 500);
      if (h.outstanding() != 1) h.fail(run + ": no D-setting walk held at its leaf");

      Context sum = b.ctx;
      sum.sum = true;
      uint64_t leaf_at = 0;
      auto release_leaf = [&] {
        h.hold_addrs.clear();
        leaf_at = h.cycle;
        h.tick();
        if (h.outstanding() != 0)
          h.fail(run + ": leaf response not taken in cycle " + std::to_string(leaf_at));
      };
      if (shift < 0) {
        set_context(h, sum, 200);
        h.run(uint64_t(-shift - 1));
        if (h.outstanding() != 1) h.fail(run + ": the D-setting walk ended early");
        release_leaf();
      } else if (shift == 0) {
        h.context(sum);
        release_leaf();
      } else {
        release_leaf();
        h.run(uint64_t(shift - 1));
        set_context(h, sum, 200);
      }
      if (int64_t(h.ctx_accept_cycle) - int64_t(leaf_at) != shift)
        h.fail(run + ": context write accepted in cycle " + std::to_string(h.ctx_accept_cycle) +
               ", leaf response in " + std::to_string(leaf_at));

      wait_record(h, st);
      if (old) expect_pa(h, old, 0, (kBlockPpn << 12) | 8, run + ", held gather");
      expect_record(h, st, Outcome::Complete, 0, 0, 0, run + ", store");
      expect_pa(h, st, 0, b.pa(kPage + 16), run + ", store");
      b.expect_d_once(run + ", store");

      uint64_t later = b.leaf_reads();
      uint64_t walked = b.later_store(kPage + 24, run + ", later store");
      b.expect_d_once(run + ", later store");
      std::printf("%s: %llu leaf reads before the D-setting walk, later store %llu leaf reads "
                  "and %llu memory requests\n",
                  run.c_str(), (unsigned long long)(before - reads),
                  (unsigned long long)(b.leaf_reads() - later), (unsigned long long)walked);
      pass = finish(h, run) && pass;
    }
  }
  return pass;
}

}  // namespace

#if TB_HW_AD
Register r_rl1("relookup_join_resolving",
               "granted re-lookup: store joins a load's entry around its resolve cycle",
               relookup_join_resolving);
Register r_rl2("relookup_join_waiting",
               "granted re-lookup: store joins an entry waiting for the head",
               relookup_join_waiting);
Register r_rl3("relookup_trap_race",
               "granted re-lookup: older trap around the store walk's leaf response",
               relookup_trap_race);
Register r_rl4("relookup_context_sum",
               "granted re-lookup: context write with the same satp during the D-setting walk",
               relookup_context_sum);
#endif

}  // namespace tb
