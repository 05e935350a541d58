#include "tb_directed.h"

namespace tb {

using namespace cvtm;

namespace {

// one beat on resident pages into an idle block, timed from its acceptance
bool element_latency(uint64_t seed) {
  Harness h(seed, TB_HW_AD, "element_latency");
  Tables &t = h.tables;
  Space s = t.make_space(Mode::Sv39, 1);
  std::vector<uint64_t> pages;
  for (int k = 0; k < 4; ++k) {
    uint64_t va = 0x100000 + uint64_t(k) * 0x1000;
    t.map(s, va, Size4K, 0x20000 + uint64_t(k), kRw);
    pages.push_back(va);
  }
  set_context(h, ctx_of(s));
  h.send(make_insn(false, pages));
  h.drain();
  h.send(make_insn(true, pages));
  h.drain();

  // one lane, eight lanes on one page, eight lanes on four pages, loads and stores
  std::vector<std::vector<uint64_t>> shapes = {
      {pages[0] + 0x40},
      {pages[1], pages[1] + 8, pages[1] + 16, pages[1] + 24, pages[1] + 32, pages[1] + 40, pages[1] + 48,
       pages[1] + 56},
      {pages[0], pages[1], pages[2], pages[3], pages[0] + 8, pages[1] + 8, pages[2] + 8, pages[3] + 8}};
  uint64_t offer_min = ~0ull, offer_max = 0, take_max = 0, record_max = 0;
  for (bool store : {false, true}) {
    for (const auto &vas : shapes) {
      const Insn *p = h.send(make_insn(store, vas));
      uint64_t before = h.last_result_cycle;
      h.run_until([&] { return p->started && h.last_result_cycle > before; }, 500);
      if (!wait_record(h, p)) break;
      uint64_t offer = h.result_offer_cycle - p->first_cycle;
      uint64_t take = h.last_result_cycle - p->first_cycle;
      uint64_t record = h.last_record_cycle - p->first_cycle;
      std::printf("%s beat, %zu active lanes: group offered %" PRIu64 " and taken %" PRIu64
                  " cycles after the beat, record %" PRIu64 " cycles after the beat\n",
                  store ? "store" : "load", vas.size(), offer, take, record);
      expect_record(h, p, Outcome::Complete, 0, 0, 0, "beat on resident pages");
      offer_min = std::min(offer_min, offer);
      offer_max = std::max(offer_max, offer);
      take_max = std::max(take_max, take);
      record_max = std::max(record_max, record);
      h.drain();
    }
  }
  std::printf("figure element-to-result latency on resident pages: group offered %" PRIu64 " cycles after the "
              "beat's acceptance (%" PRIu64 " to %" PRIu64 " over the beats), taken after %" PRIu64
              ", record after %" PRIu64 " (no target)\n",
              offer_max, offer_min, offer_max, take_max, record_max);
  if (offer_min != offer_max) h.fail("element-to-result latency differs between beats on resident pages");
  return finish(h, "element_latency");
}

}  // namespace

Register r_el("element_latency", "element-to-result latency of a beat on resident pages", element_latency);

}  // namespace tb
