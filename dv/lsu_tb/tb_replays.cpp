#include <algorithm>

#include "tb_directed.h"

namespace ltb {

namespace {

using namespace directed;

const uint64_t kGood = kVa + 2 * 4096;
const uint64_t kLoadFault = kVa + 9 * 4096;
const uint64_t kReadOnly = kVa + 17 * 4096;
const uint64_t kHole = kVa + 6 * 4096 + 0x200;

void replay_world(Harness &h) {
  map_window(h);
  h.env.fault_page(kLoadFault, lsum::LoadPage, lsum::StorePage);
  h.env.fault_page(kReadOnly, 0, lsum::StorePage);
  h.env.pmp_deny.push_back({pa_of(h, kHole), pa_of(h, kHole) + 0x10});
  h.knobs.instr_p = 1;
  h.knobs.record_delay_max = 0;
  h.knobs.empty_group_p = 0;
}

lsum::Instr one_field(bool store, uint64_t va) { return unit_instr(store, 3, 1, va); }

lsum::Instr two_lines(bool store, uint64_t va, int64_t stride = 0x100) {
  lsum::Instr in = unit_instr(store, 3, 2, va);
  in.form = lsum::Form::Strided;
  in.stride = uint64_t(stride);
  return in;
}

// cycles in which the memory port took a read or a write, or gave a response
struct PortLog {
  std::vector<uint64_t> reads, writes, responses;
};

void tick(Harness &h, PortLog &log) {
  uint64_t at = h.cycle, reads = h.mem_reads, writes = h.mem_writes, responses = h.mem_responses;
  h.step();
  if (h.mem_reads > reads) log.reads.push_back(at);
  if (h.mem_writes > writes) log.writes.push_back(at);
  if (h.mem_responses > responses) log.responses.push_back(at);
}

bool tick_until(Harness &h, PortLog &log, const std::function<bool()> &done, uint64_t max_cycles,
                const std::string &what) {
  for (uint64_t c = 0; c < max_cycles && !h.failed(); ++c) {
    if (done()) return true;
    tick(h, log);
  }
  if (done()) return true;
  if (!h.failed()) h.fail("timed out waiting for " + what);
  return false;
}

void tick_for(Harness &h, PortLog &log, uint64_t cycles) {
  for (uint64_t c = 0; c < cycles && !h.failed(); ++c) tick(h, log);
}

bool accept_alone(Harness &h, PortLog &log, VecOp *op) {
  h.hold_dispatch = false;
  bool ok = tick_until(h, log, [&] { return op->accepted; }, 200, "acceptance of instruction " + std::to_string(op->id));
  h.hold_dispatch = true;
  return ok;
}

bool drained(Harness &h, PortLog &log) {
  return tick_until(h, log, [&] { return h.program_done() && h.idle(); }, 4000, "the program to drain");
}

// the instruction that took tag of op, among the later ones
VecOp *heir(Harness &h, const VecOp *op) {
  for (const auto &v : h.vec_ops())
    if (v->id > op->id && v->accepted && v->tag == op->tag) return v.get();
  return nullptr;
}

void expect_outcome(Harness &h, const VecOp *op, lsum::Outcome outcome, const char *what) {
  if (!op->retired || op->killed || op->cpl.outcome != outcome)
    h.fail(std::string(what) + ": completion " + (op->retired && !op->killed ? op->cpl.text() : "not taken") +
           ", expected outcome " + std::to_string(unsigned(outcome)));
}

// a load killed with its first beat offered, then a committed load behind it
bool no_beat_hold(uint64_t seed) {
  Harness h("replay_no_beat_hold", seed);
  replay_world(h);
  PortLog log;
  h.knobs.commit_p = 0;
  h.knobs.elem_ready_p = 0;
  h.knobs.xlate_lat_min = h.knobs.xlate_lat_max = 12;
  h.scalar_load(pa_of(h, kGood + 0x40), 8);
  VecOp *killed = h.vec(one_field(false, kLoadFault + 0x100));
  VecOp *young = h.vec(one_field(false, kGood + 0x200));
  h.hold_dispatch = true;
  h.start();

  accept_alone(h, log, killed);
  tick_until(h, log, [&] { return killed->first_offered; }, 200, "the killed load's beat");
  h.kill_now(killed);
  tick_until(h, log, [&] { return killed->killed; }, 10, "the kill");
  h.knobs.commit_p = 1;
  accept_alone(h, log, young);
  tick_until(h, log, [&] { return young->committed; }, 20, "the commit of the younger load");
  h.knobs.elem_ready_p = 1;
  drained(h, log);

  if (!(killed->first_beat && killed->first_beat_cycle > killed->kill_cycle))
    h.fail("the killed load's beat was not taken after the kill");
  if (young->first_offered && young->first_offer_cycle <= killed->rec_cycle)
    h.fail("younger first beat offered before the killed load's record");
  expect_outcome(h, young, lsum::Complete, "younger load");
  return h.finish();
}

// a load denied at field 0 whose field 1 traps in translation, its record held back
bool early_completion(uint64_t seed) {
  Harness h("replay_early_completion", seed);
  replay_world(h);
  PortLog log;
  h.knobs.commit_p = 1;
  h.knobs.hold_records = true;
  VecOp *denied = h.vec(two_lines(false, kHole, int64_t(kLoadFault - kHole + 0x200)));
  VecOp *handler = h.vec(one_field(false, kGood + 0x80));
  h.hold_dispatch = true;
  h.start();

  accept_alone(h, log, denied);
  tick_until(h, log, [&] { return denied->committed && denied->groups_pending == 0 && denied->last_beat; }, 200,
             "the result of the denied load");
  tick_for(h, log, 60);
  if (denied->cpl_offered) h.fail("completion record offered while the translation record is held");
  h.knobs.hold_records = false;
  tick_until(h, log, [&] { return denied->retired; }, 200, "the denied load's completion record");
  if (denied->cpl.outcome != lsum::Trap || denied->cpl.cause != lsum::LoadAccess || denied->cpl.tval != kHole)
    h.fail("the denied load did not trap on field 0's PMP deny: " + denied->cpl.text());

  // the handler's first instruction, committed at once
  accept_alone(h, log, handler);
  drained(h, log);
  if (!handler->committed) h.fail("the handler's load was not committed");
  expect_outcome(h, handler, lsum::Complete, "handler's load");
  return h.finish();
}

// a store that traps in translation, with a load behind it that the core may not commit yet
bool early_commit_vector(uint64_t seed) {
  Harness h("replay_early_commit_vector", seed);
  replay_world(h);
  PortLog log;
  h.knobs.commit_p = 1;
  VecOp *store = h.vec(one_field(true, kReadOnly + 0x40));
  VecOp *load = h.vec(one_field(false, kGood + 0x40));
  h.start();

  drained(h, log);
  if (store->cpl.outcome != lsum::Trap) h.fail("the store did not trap: " + store->cpl.text());
  if (load->committed) h.fail("the load was committed while the older store could still trap");
  if (!load->killed && !(load->retired && load->cpl.outcome == lsum::Flush))
    h.fail("the load behind the trapping store was neither killed nor flushed");
  if (load->killed && load->kill_cycle <= store->retire_cycle) h.fail("the load was killed before the store's trap");
  return h.finish();
}

// a scalar store behind two vector loads, the second on the store's line
bool early_commit_no_trap(uint64_t seed) {
  Harness h("replay_early_commit_no_trap", seed);
  replay_world(h);
  PortLog log;
  h.knobs.commit_p = 1;
  h.knobs.scalar_p = 1;
  uint64_t line = kGood + 0x300;
  VecOp *first = h.vec(one_field(false, kGood + 0x800));
  h.scalar_load(pa_of(h, line + 8), 8);
  VecOp *second = h.vec(one_field(false, line));
  ScalarOp *store = h.scalar_store(pa_of(h, line), 8, h.rng.next());
  h.start();

  uint64_t performed = 0;
  tick_until(h, log, [&] {
    if (store->performed && !performed) performed = h.cycle - 1;
    return h.program_done() && h.idle();
  }, 4000, "the program to drain");
  if (!performed || performed < first->retire_cycle || performed < second->retire_cycle)
    h.fail("the scalar store performed before both vector loads retired");
  expect_outcome(h, second, lsum::Complete, "vector load on the store's line");
  return h.finish();
}

// a load killed with its beat offered, whose result and record come late
bool free_before_record(uint64_t seed) {
  Harness h("replay_free_before_record", seed);
  replay_world(h);
  PortLog log;
  h.knobs.commit_p = 0;
  h.knobs.scalar_p = 0;
  h.knobs.elem_ready_p = 0;
  h.knobs.xlate_lat_min = h.knobs.xlate_lat_max = 20;
  h.knobs.hold_records = true;
  VecOp *killed = h.vec(one_field(false, kGood + 0x100));
  h.scalar_store(pa_of(h, kGood + 0x140), 8, h.rng.next());
  h.scalar_load(pa_of(h, kGood + 0x140), 8);
  h.vec(one_field(true, kGood + 0x140));
  for (unsigned n = 0; n < 3; ++n) h.vec(unit_instr(false, 2, 4, kGood + 0x400 + n * 0x40));
  h.hold_dispatch = true;
  h.start();

  accept_alone(h, log, killed);
  tick_until(h, log, [&] { return killed->first_offered; }, 200, "the killed load's beat");
  h.kill_now(killed);
  tick_until(h, log, [&] { return killed->killed; }, 10, "the kill");
  if (killed->first_beat) h.fail("the killed load's beat was taken before the kill");
  h.knobs.elem_ready_p = 1;
  h.knobs.commit_p = 1;
  h.knobs.scalar_p = 1;
  h.hold_dispatch = false;
  tick_for(h, log, 80);
  if (heir(h, killed)) h.fail("tag of the killed load reused while its translation record was held");
  h.knobs.hold_records = false;
  drained(h, log);

  VecOp *next = heir(h, killed);
  if (!next) {
    h.fail("no later instruction took the killed load's tag");
  } else if (!killed->rec_sent || next->accept_cycle <= killed->rec_cycle) {
    h.fail("tag of the killed load reused before its translation record");
  }
  return h.finish();
}

// a committed store whose write the data cache holds back
bool free_before_write(uint64_t seed) {
  Harness h("replay_free_before_write", seed);
  replay_world(h);
  PortLog log;
  h.knobs.commit_p = 1;
  h.knobs.mem_ready_p = 0;
  VecOp *store = h.vec(unit_instr(true, 3, 8, kGood + 0x600));
  for (unsigned n = 0; n < 4; ++n) h.vec(unit_instr(false, 2, 4, kGood + 0x900 + n * 0x40));
  h.start();

  tick_until(h, log, [&] { return store->rec_sent; }, 400, "the store's translation record");
  for (unsigned c = 0; c < 100 && !h.failed(); ++c) {
    tick(h, log);
    if (!((h.ord_pending_seen >> store->tag) & 1)) h.fail("ordering output of the store low while its write is held");
  }
  if (store->cpl_offered) h.fail("the store's completion record was offered before its write");
  if (heir(h, store)) h.fail("tag of the store reused while its write was held");
  h.knobs.mem_ready_p = 1;
  drained(h, log);

  VecOp *next = heir(h, store);
  if (log.writes.empty()) {
    h.fail("the store never wrote");
  } else {
    if (!store->cpl_offered || store->cpl_offer_cycle <= log.writes.back())
      h.fail("the store's completion record did not follow its write");
    if (!next || next->accept_cycle <= log.writes.back()) h.fail("tag of the store reused before its write");
  }
  expect_outcome(h, store, lsum::Complete, "store");
  return h.finish();
}

// a committed store whose ordering input stays low through its beat, result and record
bool order_drop(uint64_t seed) {
  Harness h("replay_order_drop", seed);
  replay_world(h);
  PortLog log;
  h.knobs.commit_p = 1;
  h.knobs.scalar_p = 0;
  ScalarOp *older = h.scalar_store(pa_of(h, kGood + 0xc00), 8, h.rng.next());
  VecOp *store = h.vec(one_field(true, kGood + 0xa00));
  h.start();

  tick_until(h, log, [&] { return store->committed && store->rec_sent; }, 400, "the store's translation record");
  tick_for(h, log, 100);
  if (store->ord_seen) h.fail("ordering input of the store rose while the older scalar store waited");
  if (!log.writes.empty()) h.fail("the store wrote before its ordering input rose");
  if (store->cpl_offered) h.fail("the store's completion record was offered before its write");
  h.knobs.scalar_p = 1;
  drained(h, log);

  if (!older->performed) h.fail("the older scalar store never performed");
  if (log.writes.empty()) {
    h.fail("the store never wrote");
  } else if (!store->cpl_offered || store->cpl_offer_cycle <= log.writes.back()) {
    h.fail("the store's completion record did not follow its write");
  }
  expect_outcome(h, store, lsum::Complete, "store");
  return h.finish();
}

// kills from the cycle after a trapping load's acceptance, a load accepted in each kill cycle, and the
// killed load's record held for a few cycles after its result
bool kill_sweep(Harness &h, bool hold_beat, const char *exact) {
  replay_world(h);
  PortLog log;
  h.knobs.xlate_lat_min = h.knobs.xlate_lat_max = 1;
  h.hold_dispatch = true;
  h.start();
  unsigned hits = 0, rounds = 0;
  uint64_t closest = ~0ull;
  for (unsigned offset = 1; offset <= 8 && !h.failed(); ++offset) {
    for (unsigned hold : {0u, 3u, 6u}) {
      std::string at = " at offset " + std::to_string(offset) + ", record held " + std::to_string(hold);
      h.knobs.commit_p = 0;
      h.knobs.elem_ready_p = hold_beat ? 0 : 1;
      VecOp *killed = h.vec(one_field(false, kLoadFault + 0x100 + rounds * 8));
      VecOp *young = h.vec(one_field(false, kGood + rounds * 0x40));
      ++rounds;
      if (!accept_alone(h, log, killed)) break;
      tick_for(h, log, offset - 1);
      h.kill_now(killed);
      h.knobs.hold_records = true;
      h.hold_dispatch = false;
      tick(h, log);
      h.hold_dispatch = true;
      h.knobs.elem_ready_p = 1;
      h.knobs.commit_p = 1;
      if (!killed->killed) h.fail("kill did not land" + at);
      if (!young->accepted || young->accept_cycle != killed->kill_cycle)
        h.fail("younger load not accepted in the kill cycle" + at);
      tick_until(h, log, [&] { return !killed->first_offered || (killed->last_beat && !killed->groups_pending); },
                 200, "the killed load's result" + at);
      tick_for(h, log, hold);
      h.knobs.hold_records = false;
      if (!drained(h, log)) break;

      bool offered_at_kill = killed->first_offered && killed->first_offer_cycle == killed->kill_cycle;
      if (hold_beat ? offered_at_kill && killed->first_beat_cycle == killed->kill_cycle + 1
                    : killed->first_beat && killed->first_beat_cycle == killed->kill_cycle)
        ++hits;
      if (killed->first_beat) {
        if (young->first_offer_cycle <= killed->rec_cycle)
          h.fail("younger first beat offered by the killed load's record cycle" + at);
        else
          closest = std::min(closest, young->first_offer_cycle - killed->rec_cycle);
      }
      if (!young->committed) h.fail("younger load not committed" + at);
      expect_outcome(h, young, lsum::Complete, "younger load");
    }
  }
  std::printf("kill sweep: %u of %u kills landed %s, younger first beat at least %" PRIu64
              " cycles after the killed load's record\n",
              hits, rounds, exact, closest);
  if (!hits) h.fail(std::string("no kill landed ") + exact);
  return h.finish();
}

// a two-field store whose first write is checked, then a scalar load of the second line
bool drop_early(uint64_t seed) {
  Harness h("replay_drop_early", seed);
  replay_world(h);
  PortLog log;
  h.knobs.commit_p = 1;
  h.knobs.scalar_p = 1;
  h.knobs.xlate_lat_min = h.knobs.xlate_lat_max = 1;
  VecOp *store = h.vec(two_lines(true, kGood + 0xd00));
  ScalarOp *load = h.scalar_load(pa_of(h, kGood + 0xe00), 8);
  h.start();

  uint64_t performed = 0;
  tick_until(h, log, [&] {
    if (load->performed && !performed) performed = h.cycle - 1;
    return h.program_done() && h.idle();
  }, 4000, "the program to drain");
  if (log.writes.size() != 2) {
    h.fail("the store made " + std::to_string(log.writes.size()) + " writes, expected 2");
  } else if (!performed || performed <= log.writes.back()) {
    h.fail("the scalar load performed no later than the store's last write");
  }
  expect_outcome(h, store, lsum::Complete, "store");
  return h.finish();
}

// a two-field store whose field 0 is PMP-denied and whose field 1 is allowed
bool stage2_no_fault(uint64_t seed) {
  Harness h("replay_stage2_no_fault", seed);
  replay_world(h);
  PortLog log;
  h.knobs.commit_p = 1;
  h.knobs.xlate_lat_min = h.knobs.xlate_lat_max = 1;
  VecOp *store = h.vec(two_lines(true, kHole));
  h.start();

  drained(h, log);
  if (!log.writes.empty()) h.fail("the store wrote above its denied field 0");
  if (store->cpl.outcome != lsum::Trap || store->cpl.cause != lsum::StoreAccess || store->cpl.tval != kHole)
    h.fail("the store did not trap on field 0's PMP deny: " + store->cpl.text());
  return h.finish();
}

// a two-field load killed in the cycles around its first memory request, record taken in the kill cycle
bool free_early(uint64_t seed) {
  Harness h("replay_free_early", seed);
  replay_world(h);
  PortLog log;
  h.knobs.commit_p = 0;
  h.knobs.scalar_p = 1;
  h.knobs.xlate_lat_min = h.knobs.xlate_lat_max = 1;
  h.knobs.mem_lat_min = h.knobs.mem_lat_max = 20;
  h.hold_dispatch = true;
  h.start();
  unsigned hits = 0;
  for (unsigned offset = 0; offset <= 8 && !h.failed(); ++offset) {
    h.knobs.hold_records = true;
    VecOp *load = h.vec(two_lines(false, kGood + 0x40 + offset * 8));
    h.scalar_load(pa_of(h, kGood + 0xf00), 8);
    VecOp *store = h.vec(one_field(true, kGood + 0xf40));
    h.hold_dispatch = false;
    tick_until(h, log, [&] { return store->accepted; }, 200, "the store's acceptance");
    h.hold_dispatch = true;
    tick_until(h, log, [&] { return load->last_beat && load->groups_pending == 0; }, 200, "the load's result");
    size_t reads = log.reads.size(), responses = log.responses.size();
    tick_for(h, log, offset);
    h.kill_now(load);
    h.knobs.hold_records = false;
    tick(h, log);
    if (!load->killed || !store->killed) h.fail("kill at offset " + std::to_string(offset) + " did not land");
    if (load->rec_sent && load->rec_cycle == load->kill_cycle && log.reads.size() > reads &&
        log.reads[reads] == load->kill_cycle)
      ++hits;

    size_t sent = log.reads.size() - reads;

    // three more loads, the third of which takes the killed load's tag
    std::vector<VecOp *> next;
    for (unsigned n = 0; n < 3; ++n) next.push_back(h.vec(unit_instr(false, 2, 4, kGood + 0x400 + n * 0x40)));
    h.hold_dispatch = false;
    if (!drained(h, log)) break;
    h.hold_dispatch = true;
    // responses come back in request order, so the killed load's come first
    VecOp *after = heir(h, load);
    if (load->cpl_offered && load->cpl_offer_cycle > load->kill_cycle)
      h.fail("completion record of the killed load at offset " + std::to_string(offset));
    if (!after) {
      h.fail("no later load took the killed load's tag at offset " + std::to_string(offset));
    } else if (sent && after->accept_cycle <= log.responses.at(responses + sent - 1)) {
      h.fail("tag of the killed load reused before its response at offset " + std::to_string(offset));
    }
  }
  std::printf("free sweep: %u of 9 kills landed with the first request and the record\n", hits);
  if (!hits) h.fail("no kill landed in the cycle of the first request");
  return h.finish();
}

}  // namespace

static Register r1("replay_no_beat_hold", "model counterexample: killed load's held beat traps, younger load committed",
                   no_beat_hold);
static Register r2("replay_early_completion", "model counterexample: PMP trap at field 0 with a held translation record",
                   early_completion);
static Register r3("replay_early_commit_vector", "model counterexample: store traps, the load behind it is killed",
                   early_commit_vector);
static Register r4("replay_early_commit_no_trap", "model counterexample: scalar store behind two vector loads",
                   early_commit_no_trap);
static Register r5("replay_free_before_record", "model counterexample: tag of a killed load with a late record",
                   free_before_record);
static Register r6("replay_free_before_write", "model counterexample: committed store with its write held",
                   free_before_write);
static Register r7("replay_order_drop", "model counterexample: store whose ordering input rises after its record",
                   order_drop);
static Register r8("replay_hold_bypass", "model counterexample: kill in the cycle the trapping beat is taken",
                   [](uint64_t seed) {
  Harness h("replay_hold_bypass", seed);
  return kill_sweep(h, false, "in the cycle the beat was taken");
});
static Register r9("replay_hold_accepted_only", "model counterexample: kill in the cycle the beat is first offered",
                   [](uint64_t seed) {
  Harness h("replay_hold_accepted_only", seed);
  return kill_sweep(h, true, "in the cycle the beat was first offered, taken in the next");
});
static Register r10("replay_drop_early", "model counterexample: scalar load behind a store's last write", drop_early);
static Register r11("replay_stage2_no_fault", "model counterexample: store field above a PMP-denied field",
                    stage2_no_fault);
static Register r12("replay_free_early", "model counterexample: kill as a load's request leaves", free_early);

}  // namespace ltb
