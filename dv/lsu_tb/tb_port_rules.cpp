#include <algorithm>
#include <cinttypes>
#include <cstdio>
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
    if (m.response || m.line <= error_line || m.line > last_line || m.offered <= c.error_cycle) continue;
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
