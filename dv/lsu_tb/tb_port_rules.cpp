#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "tb_directed.h"

namespace ltb {

namespace {

using namespace directed;

// vle16.v at LMUL 8: 256 fields of 2 bytes, 32 to a line
constexpr unsigned kLines = 8;

lsum::Instr lmul8_load(uint64_t base) { return unit_instr(false, 1, 256, base, 3); }

std::string fields_in(const VecOp &v, uint64_t line) {
  unsigned low = ~0u, high = 0;
  for (const lsum::Field &fd : v.plan.fields)
    for (const lsum::Part &pt : fd.parts)
      if (pt.pa / 64 == line) {
        low = std::min(low, fd.k);
        high = std::max(high, fd.k);
      }
  if (low > high) return "no field";
  return "fields " + std::to_string(low) + " to " + std::to_string(high);
}

// requests above the error line first offered after the error response was taken
struct ErrorCut {
  uint64_t error_cycle = UINT64_MAX;
  unsigned late = 0;
  uint64_t latest = 0;
};

ErrorCut error_cut(const Harness &h, uint64_t error_line, uint64_t last_line) {
  ErrorCut c;
  for (const Harness::MemEvent &m : h.mem_log)
    if (m.response && m.err && m.line == error_line) {
      c.error_cycle = m.cycle;
      break;
    }
  for (const Harness::MemEvent &m : h.mem_log) {
    if (m.response || m.store || m.line <= error_line || m.line > last_line || m.offered <= c.error_cycle) continue;
    ++c.late;
    c.latest = std::max(c.latest, m.offered - c.error_cycle);
  }
  return c;
}

void timeline(const Harness &h, const VecOp &v, uint64_t first_line) {
  for (const Harness::MemEvent &m : h.mem_log) {
    unsigned n = unsigned(m.line - first_line);
    if (m.response) {
      std::printf("cycle %" PRIu64 ": response of line %u (lid %u)%s\n", m.cycle, n, m.lid, m.err ? " with err" : "");
    } else {
      std::printf("cycle %" PRIu64 ": request of line %u (%s, lid %u) taken, first offered in cycle %" PRIu64 "\n",
                  m.cycle, n, fields_in(v, m.line).c_str(), m.lid, m.offered);
    }
  }
}

// One load whose line error_index answers with an error. The load must send no request above
// the error that is first offered after the error response.
bool error_run(Harness &h, uint64_t base, unsigned error_index, bool show) {
  map_window(h);
  uint64_t first = pa_of(h, base) / 64;
  uint64_t error_line = first + error_index;
  h.env.error_lines.insert(error_line);
  h.log_memory = true;
  VecOp *load = h.vec(lmul8_load(base));
  bool ok = h.finish();
  if (show) timeline(h, *load, first);

  ErrorCut c = error_cut(h, error_line, first + kLines - 1);
  std::printf("%s: error on line %u (%s) taken in cycle %" PRIu64 ", %u requests above it first offered later, "
              "the latest %" PRIu64 " cycles after it, record %s\n",
              h.name.c_str(), error_index, fields_in(*load, error_line).c_str(), c.error_cycle, c.late, c.latest,
              load->retired ? load->cpl.text().c_str() : "none");
  if (c.error_cycle == UINT64_MAX) {
    std::printf("%s: no error response was taken\n", h.name.c_str());
    return false;
  }
  return ok && c.late == 0;
}

// A store with no active field, whose translation and completion records can both be taken
// while most of its source rows are still unrequested. Four loads follow, so that the fourth
// gets the store's tag.
struct StoreCase {
  std::string name;
  unsigned nf = 6;
  unsigned evl = 2;
  unsigned vstart = 0;
  bool masked = true;
};

bool store_run(uint64_t seed, const std::string &test, const StoreCase &c) {
  Harness h(test + "." + c.name, seed);
  map_window(h);
  h.knobs.commit_p = 1;
  h.knobs.opreq_ready_p = 0.15;
  lsum::Instr in = unit_instr(true, 0, c.evl, kVa + 0x3000);
  in.nf = c.nf;
  in.vstart = c.vstart;
  in.masked = c.masked;
  lsum::Operands ops = h.random_operands(in);
  if (c.masked) ops.mask.fill(0);
  VecOp *store = h.vec(in, ops);
  std::vector<VecOp *> loads;
  for (unsigned n = 0; n < 4; ++n) {
    lsum::Instr ld = unit_instr(false, 3, 8, kVa + 0x4000 + n * 0x100);
    ld.masked = true;
    loads.push_back(h.vec(ld));
  }
  bool ok = h.finish();

  std::string rows;
  unsigned asked = 0;
  for (unsigned r = 0; r < in.rows(); ++r) {
    if (!((store->data_asked >> r) & 1)) continue;
    ++asked;
    rows += (rows.empty() ? "" : ", ") + std::to_string(r) + " in cycle " + std::to_string(store->data_cycle[r]);
  }
  const VecOp *heir = loads.back();
  std::printf("%s: last beat taken in cycle %" PRIu64 ", translation record in cycle %" PRIu64
              ", completion record offered in cycle %" PRIu64 " and taken in cycle %" PRIu64
              ", %u of %u rows requested (%s), last operand data in cycle %" PRIu64
              ", tag %d next given in cycle %" PRIu64 "\n",
              h.name.c_str(), store->first_beat_cycle, store->rec_cycle, store->cpl_offer_cycle, store->retire_cycle,
              asked, in.rows(), rows.empty() ? "none" : rows.c_str(), store->operand_cycle, heir->tag,
              heir->accept_cycle);
  if (asked != in.rows()) ok = false;
  if (heir->tag != store->tag || heir->accept_cycle <= store->operand_cycle) ok = false;
  return ok;
}

bool store_cases(uint64_t seed, const std::string &test, const std::vector<StoreCase> &cases) {
  bool ok = true;
  for (const StoreCase &c : cases) ok = store_run(seed, test, c) && ok;
  return ok;
}

std::vector<StoreCase> each_nf(const StoreCase &shape) {
  std::vector<StoreCase> cases;
  for (unsigned nf = 4; nf <= 8; ++nf) {
    StoreCase c = shape;
    c.nf = nf;
    c.name = "nf" + std::to_string(nf);
    cases.push_back(c);
  }
  return cases;
}

// A store ahead of the load keeps requests queued behind its writes, and the memory port takes
// no request from the take of the error line's request until four cycles after its error
// response, so that the load's higher lines wait in the block when the error arrives. The
// kill lands on the younger load or on the faulting load, after the error response or
// before it.
enum class QueueKill { None, Younger, Load, LoadEarly };

struct QueueCase {
  unsigned error_index = 1;
  QueueKill kill = QueueKill::None;
  unsigned delay = 0;
};

bool queue_run(Harness &h, const QueueCase &q) {
  map_window(h);
  h.knobs.mem_ready_p = 0.4;
  h.knobs.mem_lat_min = 1;
  h.knobs.mem_lat_max = 6;
  h.knobs.mem_out_of_order = true;
  uint64_t base = kVa + 0x2000;
  uint64_t first = pa_of(h, base) / 64;
  uint64_t error_line = first + q.error_index;
  h.env.error_lines.insert(error_line);
  h.log_memory = true;
  VecOp *store = h.vec(unit_instr(true, 3, 32, kVa + 0x6000, 2));
  VecOp *load = h.vec(lmul8_load(base));
  VecOp *younger = h.vec(unit_instr(false, 3, 32, kVa + 0x5000, 2));

  // only the store is committed, so that either load can be killed
  h.knobs.commit_p = 1;
  h.start();
  auto logged = [&](bool response) {
    for (const Harness::MemEvent &m : h.mem_log)
      if (!m.store && m.response == response && m.line == error_line) return true;
    return false;
  };
  bool ok = wait_for(h, [&] { return store->committed; }, 500, "the store's commit");
  h.knobs.commit_p = 0;
  ok = ok && wait_for(h, [&] { return logged(false); }, 4000, "the error line's request");
  h.knobs.mem_ready_p = 0;
  if (q.kill == QueueKill::LoadEarly) h.kill_now(load);
  ok = ok && wait_for(h, [&] { return logged(true); }, 200, "the error response");
  h.run(q.delay);
  if (q.kill == QueueKill::Younger) h.kill_now(younger);
  if (q.kill == QueueKill::Load) h.kill_now(load);
  h.run(4);
  h.knobs.mem_ready_p = 0.4;
  h.knobs.commit_p = 1;
  ok = h.finish() && ok;

  ErrorCut c = error_cut(h, error_line, first + kLines - 1);
  std::set<uint64_t> sent;
  for (const Harness::MemEvent &m : h.mem_log)
    if (!m.response && !m.store && m.line > error_line && m.line < first + kLines) sent.insert(m.line);
  auto kill_text = [](const VecOp *v) {
    return v->killed ? "killed in cycle " + std::to_string(v->kill_cycle) : std::string("not killed");
  };
  std::printf("%s: error on line %u taken in cycle %" PRIu64 ", %zu of the %u lines above it requested, %u first "
              "offered later, load %s, younger load %s, record %s\n",
              h.name.c_str(), q.error_index, c.error_cycle, sent.size(), kLines - 1 - q.error_index, c.late,
              kill_text(load).c_str(), kill_text(younger).c_str(), load->retired ? load->cpl.text().c_str() : "none");
  if (c.error_cycle == UINT64_MAX) h.fail("no error response was taken");
  return ok && c.late == 0 && h.passed();
}

// A gather of 64 fields with 64-bit indices (8 index registers) whose field 0 is PMP-denied,
// with operand data 20 cycles after each request, so that the smaller configurations take the
// record before the whole index group is requested. With wrap set, four loads follow once the
// trap is taken, and the fourth gets the gather's tag.
constexpr unsigned kIndexLatency = 20;

bool gather_run(uint64_t seed, const std::string &test, bool wrap) {
  Harness h(test, seed);
  map_window(h);
  lsum::Instr g = indexed_instr(false, false, 3, 3, 64, kVa + 0x3000);
  g.emul = 3;
  g.idx_emul = 3;
  lsum::Operands ops = h.random_operands(g);
  for (unsigned i = 0; i < g.evl; ++i) set_index(ops, g, i, i * 8);
  uint64_t denied = pa_of(h, g.base);
  h.env.pmp_deny.push_back({denied, denied + 8});
  h.knobs.op_lat_min = h.knobs.op_lat_max = kIndexLatency;
  VecOp *gather = h.vec(g, ops);
  std::vector<VecOp *> loads;
  for (unsigned n = 0; wrap && n < 4; ++n) loads.push_back(h.vec(unit_instr(false, 3, 8, kVa + 0x4000 + n * 0x100)));

  h.start();
  bool ok = wait_for(h, [&] { return gather->accepted; }, 200, "the gather's acceptance");
  h.hold_dispatch = true;
  ok = ok && wait_for(h, [&] { return gather->retired; }, 4000, "the gather's completion record");
  h.hold_dispatch = false;
  ok = h.finish() && ok;

  unsigned before = 0, after = 0;
  for (unsigned r = 0; r < gather->index_next && r < lsum::kGroupRegs; ++r)
    ++(gather->index_cycle[r] < gather->retire_cycle ? before : after);
  lsum::Record want{lsum::Trap, lsum::LoadAccess, g.base, 0};
  std::printf("%s: completion record %s taken in cycle %" PRIu64 ", index registers requested %u before it and %u "
              "after it, %u refetched, last operand data in cycle %" PRIu64,
              h.name.c_str(), gather->retired ? gather->cpl.text().c_str() : "none", gather->retire_cycle, before, after,
              gather->index_refetches, gather->operand_cycle);
  if (!wrap) {
    std::printf("\n");
  } else {
    const VecOp *heir = loads.back();
    std::printf(", tag %d next given in cycle %" PRIu64 "\n", heir->tag, heir->accept_cycle);
    if (heir->tag != gather->tag) h.fail("the fourth load did not get the gather's tag");
    if (gather->index_next != 8) h.fail("the gather's tag was given again before its index group was requested");
    if (heir->accept_cycle <= gather->operand_cycle)
      h.fail("the gather's tag was given again before its last operand data was answered");
  }
  if (!(gather->plan.record == want))
    h.fail("the model gives " + gather->plan.record.text() + ", the specification " + want.text());
  if (!(gather->cpl == want)) h.fail("completion " + gather->cpl.text() + ", expected " + want.text());
  return ok && h.passed();
}

}  // namespace

static Register cut("resp_error_cut_lmul8",
                    "vle16.v at LMUL 8, memory always ready with 1-cycle loads, the fourth line answered with an error",
                    [](uint64_t seed) {
  Harness h("resp_error_cut_lmul8", seed);
  h.knobs.mem_lat_min = h.knobs.mem_lat_max = 1;
  return error_run(h, kVa + 0x2000, 3, true);
});

static Register cut_pressure("resp_error_cut_backpressure",
                             "the same load with memory back-pressure and 1 to 6 cycle loads in any order, the "
                             "error on each of lines 1 to 6",
                             [](uint64_t seed) {
  bool ok = true;
  for (unsigned run = 0; run < 12; ++run) {
    Harness h("resp_error_cut_backpressure." + std::to_string(run), seed * 12 + run);
    h.knobs.mem_ready_p = 0.5;
    h.knobs.mem_lat_min = 1;
    h.knobs.mem_lat_max = 6;
    h.knobs.mem_out_of_order = true;
    ok = error_run(h, kVa + 0x2000 + (run % 4) * 0x200, 1 + run % 6, false) && ok;
  }
  return ok;
});

static Register queue_stall("error_queue_stall",
                            "the error load of resp_error_cut_backpressure behind a store, with the memory port "
                            "stalled across its error response and kills of the load or a younger one",
                            [](uint64_t seed) {
  bool ok = true;
  const QueueKill kills[] = {QueueKill::None, QueueKill::Younger, QueueKill::Load, QueueKill::LoadEarly};
  for (unsigned run = 0; run < 20; ++run) {
    Harness h("error_queue_stall." + std::to_string(run), seed * 20 + run);
    QueueCase q;
    q.error_index = 1 + run % 5;
    q.kill = kills[run % 4];
    q.delay = run / 4 % 3;
    ok = queue_run(h, q) && ok;
  }
  return ok;
});

static Register after_record("index_after_record",
                             "gather with 8 index registers that traps at field 0 on a PMP deny, with operand data "
                             "20 cycles after each request, and no instruction after it",
                             [](uint64_t seed) { return gather_run(seed, "index_after_record", false); });

static Register after_record_wrap("index_after_record_wrap",
                                  "the gather of index_after_record, then four loads once its trap is taken, so that "
                                  "the fourth gets its tag",
                                  [](uint64_t seed) { return gather_run(seed, "index_after_record_wrap", true); });

static Register rows("store_rows_after_record",
                     "masked segment store, NF 6, EEW 8, evl 2, v0 zero, operand port ready in 15% of cycles",
                     [](uint64_t seed) {
  StoreCase c;
  c.name = "nf6";
  return store_cases(seed, "store_rows_after_record", {c});
});

static Register rows_nf("store_rows_nf4_to_8", "the masked store of store_rows_after_record with NF 4 to 8",
                        [](uint64_t seed) { return store_cases(seed, "store_rows_nf4_to_8", each_nf(StoreCase())); });

static Register rows_evl0("store_rows_evl0", "unmasked segment stores with evl 0, NF 4 to 8", [](uint64_t seed) {
  StoreCase c;
  c.evl = 0;
  c.masked = false;
  return store_cases(seed, "store_rows_evl0", each_nf(c));
});

static Register rows_vstart("store_rows_vstart_at_evl", "unmasked segment stores with vstart at evl 2, NF 4 to 8",
                            [](uint64_t seed) {
  StoreCase c;
  c.vstart = 2;
  c.masked = false;
  return store_cases(seed, "store_rows_vstart_at_evl", each_nf(c));
});

}  // namespace ltb
