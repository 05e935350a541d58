#include "tb_directed.h"

namespace tb {

using namespace cvtm;

namespace {

// insns of `per_insn` elements, four pages per beat of eight lanes
std::vector<Insn> resident_stream(Rng &rng, const std::vector<uint64_t> &pages, unsigned total,
                                  unsigned per_insn, unsigned pages_per_beat) {
  std::vector<Insn> out;
  unsigned made = 0;
  while (made < total) {
    Insn in;
    in.size = 3;
    unsigned n = std::min(per_insn, total - made);
    for (unsigned beat = 0; beat * 8 < n; ++beat) {
      std::vector<uint64_t> chosen;
      for (unsigned k = 0; k < pages_per_beat; ++k) chosen.push_back(pages[rng.next() % pages.size()]);
      for (unsigned lane = 0; lane < 8 && beat * 8 + lane < n; ++lane) {
        uint64_t page = chosen[lane % pages_per_beat];
        in.elems.push_back({beat * 8 + lane, page + (rng.next() & 0xff8)});
      }
    }
    made += n;
    out.push_back(in);
  }
  return out;
}

double stream_rate(Harness &h, const std::vector<Insn> &stream, uint64_t *cycles_out = nullptr,
                   uint64_t *elements_out = nullptr) {
  const Insn *first = nullptr;
  uint64_t elements = 0;
  for (const Insn &in : stream) {
    const Insn *p = h.send(in);
    if (!first) first = p;
    elements += in.elems.size();
  }
  h.drain(400000);
  if (!first || !first->started) return 0;
  uint64_t cycles = h.last_result_cycle - first->first_cycle + 1;
  if (cycles_out) *cycles_out = cycles;
  if (elements_out) *elements_out = elements;
  return double(elements) / double(cycles);
}

bool throughput(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "throughput");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  std::vector<uint64_t> pages;
  for (int k = 0; k < 16; ++k) {
    uint64_t va = 0x100000 + uint64_t(k) * 0x1000;
    t.map(s, va, Size4K, 0x20000 + uint64_t(k), kRw);
    pages.push_back(va);
  }
  t.map(s, 0x400000, Size2M, 0x30000ull << 9, kRw);
  std::vector<uint64_t> frames2m;
  for (int k = 0; k < 64; ++k) frames2m.push_back(0x400000 + uint64_t(k) * 0x1000);
  set_context(h, ctx_of(s));

  Insn warm = make_insn(false, pages);
  warm.elems.push_back({16, 0x400000});
  h.send(warm);
  h.drain();

  uint64_t cycles = 0, elements = 0;
  double rate = stream_rate(h, resident_stream(h.rng, pages, 10000, 64, 4), &cycles, &elements);
  std::printf("target resident throughput: %.3f elements/cycle over %llu elements in %llu cycles "
              "(required at least 7.8)\n",
              rate, static_cast<unsigned long long>(elements), static_cast<unsigned long long>(cycles));
  if (rate < 7.8) h.fail("resident throughput below 7.8 elements a cycle");

  double single = stream_rate(h, resident_stream(h.rng, pages, 4000, 8, 4));
  std::printf("figure single-beat instructions: %.3f elements/cycle (no target)\n", single);
  std::vector<Insn> big = resident_stream(h.rng, frames2m, 4000, 64, 8);
  double sp = stream_rate(h, big);
  std::printf("figure 2 MiB page, eight 4 KiB frames a beat: %.3f elements/cycle (no target)\n", sp);
  return finish(h, "throughput");
}

bool miss_overlap(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "miss_overlap");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  const uint64_t region = 0x200000;
  std::vector<uint64_t> vas;
  for (int k = 0; k < 64; ++k) {
    t.map(s, region + uint64_t(k) * 0x1000, Size4K, 0x40000 + uint64_t(k), kRw);
    vas.push_back(region + uint64_t(k) * 0x1000 + 0x40);
  }
  t.map(s, region + 200 * 0x1000, Size4K, 0x40100, kRw);
  set_context(h, ctx_of(s));
  h.lat_min = h.lat_max = 40;
  auto *w = h.send(make_insn(false, {region + 200 * 0x1000}));
  wait_record(h, w);
  h.drain();

  auto *g = h.send(make_insn(false, vas));
  wait_record(h, g);
  expect_record(h, g, Outcome::Complete, 0, 0, 0, "64-page gather");
  uint64_t cycles = h.last_result_cycle - g->first_cycle + 1;
  std::printf("target miss overlap: 64 distinct 4 KiB pages translated in %llu cycles "
              "(required within 400)\n",
              static_cast<unsigned long long>(cycles));
  if (cycles > 400) h.fail("miss overlap above 400 cycles");
  return finish(h, "miss_overlap");
}

bool fence_bound(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "fence_bound");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  set_context(h, ctx_of(s));
  Fence forms[4];
  forms[1].rs2_nz = true;
  forms[1].asid = 1;
  forms[2].rs1_nz = true;
  forms[2].va = 0x100000000ull;
  forms[3].rs1_nz = forms[3].rs2_nz = true;
  forms[3].va = 0x100200000ull;
  forms[3].asid = 1;
  const char *names[] = {"x0, x0", "x0, asid", "va, x0", "va, asid"};
  uint64_t worst = 0;
  for (int r = 0; r < 4; ++r) {
    std::vector<uint64_t> vas;
    for (int k = 0; k < 16; ++k) {
      uint64_t va = 0x100000000ull + uint64_t(r * 16 + k) * 0x200000;
      t.map(s, va, Size4K, 0x50000 + uint64_t(r * 16 + k), kRw);
      vas.push_back(va);
    }
    h.mem_hold = true;
    auto *g = h.send(make_insn(false, vas));
    h.run_until([&] { return h.outstanding() >= 8; }, 1000);
    unsigned walks = h.outstanding();
    uint64_t before = h.fences_done, start = h.cycle;
    h.fence(forms[r]);
    bool acked = h.run_until([&] { return h.fences_done > before; }, 2000);
    uint64_t took = h.fence_ack_cycle - start + 1;
    std::printf("fence %s: acknowledged %s %llu cycles after the request, %u walks outstanding\n",
                names[r], acked ? "in" : "not within", static_cast<unsigned long long>(acked ? took : 2000),
                walks);
    if (!acked) {
      h.fail(std::string("fence ") + names[r] + " never acknowledged with memory withheld");
      took = 2000;
    }
    if (walks < 8) h.fail("fewer than eight walks outstanding before the fence");
    worst = std::max(worst, took);
    h.mem_hold = false;
    wait_record(h, g);
  }
  std::printf("target fence bound: worst %llu cycles (required within 300)\n",
              static_cast<unsigned long long>(worst));
  if (worst > 300) h.fail("fence bound above 300 cycles");
  return finish(h, "fence_bound");
}

bool address_switch(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "address_switch");
  Tables &t = h.tables;
  Space s1 = t.make_space(Mode::Sv39, 1);
  Space s2 = t.make_space(Mode::Sv39, 2);
  Space s3 = t.make_space(Mode::Sv39, 3);
  std::vector<uint64_t> p1, p2;
  for (int k = 0; k < 8; ++k) {
    uint64_t va = 0x100000 + uint64_t(k) * 0x1000;
    t.map(s1, va, Size4K, 0x60000 + uint64_t(k), kRw);
    t.map(s2, va, Size4K, 0x61000 + uint64_t(k), kRw);
    t.map(s3, va, Size4K, 0x62000 + uint64_t(k), kRw);
    p1.push_back(va);
    p2.push_back(va);
  }
  set_context(h, ctx_of(s2));
  h.send(make_insn(false, p2));
  h.drain();
  set_context(h, ctx_of(s1));
  h.send(make_insn(false, p1));
  h.drain();

  auto pair_cost = [&](bool switch_between) {
    auto gathers = resident_stream(h.rng, p1, 128, 64, 4);
    const Insn *a = h.send(gathers[0]);
    h.run_until([&] { return a->started; }, 1000);
    if (switch_between) h.context(ctx_of(s2));
    const Insn *b = h.send(gathers[1]);
    h.drain();
    uint64_t span = b->last_cycle - a->first_cycle + 1;
    if (switch_between) set_context(h, ctx_of(s1));
    return int64_t(span) - 16;
  };
  int64_t base = pair_cost(false);
  int64_t with_switch = pair_cost(true);
  int64_t lost = with_switch - base;
  std::printf("target address-space switch: %lld cycles of lost issue (%lld with the satp write, "
              "%lld without; required at most 4)\n",
              static_cast<long long>(lost), static_cast<long long>(with_switch),
              static_cast<long long>(base));
  if (lost > 4) h.fail("satp write costs more than four cycles of lost issue");

  // a second write waits for the older generation, then lands
  h.mem_hold = true;
  uint64_t va = 0x300000;
  t.map(s1, va, Size4K, 0x63000, kRw);
  t.map(s3, va, Size4K, 0x63003, kRw);
  auto *old = h.send(make_insn(false, {va}));
  h.run_until([&] { return h.outstanding() > 0; }, 500);
  set_context(h, ctx_of(s2), 50);
  h.context(ctx_of(s3));
  h.run(200);
  if (!h.ctx_pending()) h.fail("second context write landed while the older generation was busy");
  h.mem_hold = false;
  wait_record(h, old);
  h.run_until([&] { return !h.ctx_pending(); }, 200);
  if (h.ctx_pending()) h.fail("second context write did not land after the older instruction");
  auto *g = h.send(make_insn(false, {va + 8}));
  wait_record(h, g);
  expect_pa(h, g, 0, 0x63003008, "gather after the delayed context write");
  return finish(h, "address_switch");
}

}  // namespace

Register r_tp("throughput", "resident throughput target and figures", throughput);
Register r_mo("miss_overlap", "miss overlap target", miss_overlap);
Register r_fb("fence_bound", "fence bound target for every form", fence_bound);
Register r_as("address_switch", "address-space switch target and a delayed second write",
              address_switch);

}  // namespace tb
