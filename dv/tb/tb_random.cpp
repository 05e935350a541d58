#include "tb_world.h"

namespace tb {

namespace {

struct Knobs {
  double result_ready, fault_ready, mem_req_ready, idle;
  unsigned lat_min, lat_max;
};

const Knobs kKnobs[] = {
    {1.0, 1.0, 1.0, 0.0, 1, 8},   {0.7, 0.6, 0.8, 0.1, 1, 60},
    {0.4, 0.3, 0.6, 0.2, 20, 100}, {0.9, 0.5, 1.0, 0.05, 1, 30},
};

bool random_run(uint64_t seed, unsigned insns, const char *test) {
  Harness h(seed, TB_HW_AD, test);
  World w(h);
  const Knobs &k = kKnobs[seed % 4];
  h.result_ready_p = k.result_ready;
  h.fault_ready_p = k.fault_ready;
  h.mem_req_ready_p = k.mem_req_ready;
  h.elem_idle_p = k.idle;
  h.lat_min = k.lat_min;
  h.lat_max = k.lat_max;
  h.mem_random_order = true;
  h.race_p = 0.3;
  h.race_perm_p = 0.1;

  h.context(w.random_context());
  unsigned sent = 0;
  uint64_t limit = 400000 + uint64_t(insns) * 2000;

  // without sv48 one sv48 context write lands in mid-traffic, and a reset follows it
  unsigned illegal_at = h.model->options().sv48 ? insns : unsigned(h.rng.range(insns / 4, insns / 2));

  while (sent < insns && !h.failed() && h.cycle < limit) {
    if (sent >= illegal_at && !h.ctx_pending()) {
      Context bad = w.random_context();
      bad.mode = Mode::Sv48;
      h.illegal_context(bad, 20000);
      w.space = -1;
      h.context(w.random_context());
      illegal_at = insns;
    }
    if (h.pending_insns() < 2) {
      h.send(w.random_insn());
      ++sent;
      if (h.rng.chance(0.12) && !h.ctx_pending()) h.context(w.random_context());
      if (h.rng.chance(0.04) && !h.fence_busy()) h.fence(w.random_fence());
      if (h.rng.chance(0.04) && !h.fence_busy()) w.remap_and_fence();
    }
    h.tick();
  }
  if (h.cycle >= limit) h.fail("cycle limit reached");
  return finish(h, test);
}

Register random_test("random", "random gathers and scatters, contexts, fences, remaps and races",
                     [](uint64_t seed) { return random_run(seed, 250, "random"); });
Register random_long("random_long", "the random test with four times the instructions",
                     [](uint64_t seed) { return random_run(seed, 1000, "random_long"); });

}  // namespace

}  // namespace tb
