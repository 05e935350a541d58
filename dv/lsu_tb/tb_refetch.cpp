#include "tb_directed.h"

namespace ltb {

namespace {

using namespace directed;

constexpr unsigned kOperandLatency = 40;

struct RefetchRound {
  uint64_t target = 0;
  bool ordered = false;
  bool kill = true;
  bool kill_older = false;
  unsigned delay = 0;
};

// a gather whose field 7 lands on target, with every other field on clean lines below it
VecOp *faulting_gather(Harness &h, uint64_t target, bool ordered) {
  lsum::Instr g = indexed_instr(false, ordered, 3, 2, 12, target - 0x1000);
  g.emul = 1;
  lsum::Operands ops = h.random_operands(g);
  for (unsigned i = 0; i < g.evl; ++i) set_index(ops, g, i, (i * 0x148) % 0xf00 & ~7ull);
  set_index(ops, g, 7, 0x1000);
  return h.vec(g, ops);
}

bool run_round(Harness &h, const RefetchRound &r, unsigned &landed, unsigned &expected) {
  std::string name = std::string(r.target % 4096 == 0x200 ? "PMP deny" : "response error") +
                     (r.ordered ? ", ordered" : ", unordered") + ", delay " + std::to_string(r.delay);
  VecOp *older = r.kill_older ? h.vec(unit_instr(false, 3, 8, kVa + 0x3000)) : nullptr;
  VecOp *gather = faulting_gather(h, r.target, r.ordered);
  h.knobs.cpl_ready_p = r.kill_older ? 0.0 : 1.0;
  h.hold_dispatch = false;
  if (!wait_for(h, [&] { return gather->accepted; }, 200, "the gather's acceptance")) return false;
  h.hold_dispatch = true;
  if (!r.kill) {
    h.knobs.cpl_ready_p = 1.0;
    return wait_for(h, [&] { return gather->retired; }, 4000, "the gather's completion record");
  }

  // kill while the refetched index register is still on its way
  if (!wait_for(h, [&] { return gather->index_refetches > 0; }, 4000, "the tval refetch (" + name + ")"))
    return false;
  h.run(r.delay);
  h.kill_now(older ? older : gather);
  if (!wait_for(h, [&] { return gather->killed; }, 10, "the kill (" + name + ")")) return false;
  bool waiting = gather->operand_cycle < gather->refetch_cycle;
  if (waiting) ++landed;
  if (r.delay + 1 < kOperandLatency) ++expected;
  h.knobs.cpl_ready_p = 1.0;

  // the next owner of the tag is accepted only after the refetched register is answered
  std::vector<VecOp *> next;
  for (unsigned n = 0; n < 3; ++n) next.push_back(h.vec(unit_instr(false, 2, 16, kVa + 0x4000 + n * 0x100)));
  lsum::Instr ix = indexed_instr(false, r.ordered, 2, 1, 16, kVa + 0x5000);
  lsum::Operands ops = h.random_operands(ix);
  for (unsigned i = 0; i < ix.evl; ++i) set_index(ops, ix, i, i * 0x44);
  next.push_back(h.vec(ix, ops));
  h.hold_dispatch = false;
  if (!wait_for(h, [&] { return next.back()->accepted; }, 2000, "the tag's next instruction")) return false;
  h.hold_dispatch = true;
  VecOp *heir = nullptr;
  for (VecOp *v : next)
    if (v->tag == gather->tag) heir = v;
  if (!heir) {
    h.fail("no instruction took the killed gather's tag (" + name + ")");
  } else {
    if (heir->accept_cycle <= gather->operand_cycle)
      h.fail("tag of the killed gather reused before its refetched index register was answered (" + name + ")");
    if (gather->first_offered && !(gather->rec_sent && gather->rec_cycle < heir->accept_cycle))
      h.fail("tag of the killed gather reused before its translation record (" + name + ")");
  }
  if (waiting && gather->cpl_offered)
    h.fail("killed gather offered a completion record without its refetched index (" + name + ")");
  return wait_for(h, [&] { return h.program_done() && h.idle(); }, 4000, "the round to drain (" + name + ")");
}

}  // namespace

static Register refetch_kill("tval_refetch_kill",
                             "kill of a gather while the index refetch for its tval waits, operand data delayed",
                             [](uint64_t seed) {
  Harness h("tval_refetch_kill", seed);
  map_window(h);
  uint64_t hole = kVa + 6 * 4096 + 0x200;
  uint64_t err = kVa + 14 * 4096 + 0x340;
  h.env.pmp_deny.push_back({pa_of(h, hole), pa_of(h, hole) + 0x10});
  h.env.error_lines.insert(pa_of(h, err) / 64);
  h.knobs.commit_p = 0;
  h.knobs.op_lat_min = h.knobs.op_lat_max = kOperandLatency;

  std::vector<RefetchRound> rounds;
  for (uint64_t target : {hole, err}) {
    for (bool ordered : {false, true}) {
      RefetchRound r;
      r.target = target;
      r.ordered = ordered;
      r.kill = false;
      rounds.push_back(r);
      r.kill = true;
      for (unsigned delay : {0u, 1u, 2u, 3u, 5u, 8u, 13u, 21u, 34u, 37u, 38u, 39u}) {
        r.delay = delay;
        rounds.push_back(r);
      }
      r.kill_older = true;
      for (unsigned delay : {0u, 8u}) {
        r.delay = delay;
        rounds.push_back(r);
      }
    }
  }

  h.hold_dispatch = true;
  h.start();
  unsigned landed = 0, expected = 0, kills = 0;
  for (const RefetchRound &r : rounds) {
    if (!run_round(h, r, landed, expected)) break;
    kills += r.kill;
  }
  std::printf("tval refetch: %u of %u kills landed while the refetched index register was outstanding, "
              "%u were timed to\n",
              landed, kills, expected);
  if (landed != expected && !h.failed()) h.fail("a kill missed the refetch window");
  h.hold_dispatch = false;
  return h.finish();
});

}  // namespace ltb
