#include <cinttypes>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

#include "tb.h"

namespace ltb {

namespace {

using lsum::Form;
using lsum::Instr;

constexpr uint64_t kVa = 0x50000000ull;
constexpr uint64_t kPa = 0x90000000ull;
constexpr uint64_t kPage = 4096;

uint64_t page(unsigned n) { return kVa + n * kPage; }

uint8_t pattern(unsigned at) { return uint8_t(0x5a + 7 * at); }

void stale_world(Harness &h) {
  for (unsigned n = 0; n < 48; ++n) h.env.map(page(n), kPa + ((n * 5) % 48) * kPage);
  h.env.fault_page(page(3), lsum::LoadPage, lsum::StorePage);
  uint64_t deny = h.env.translate(page(5) + 0x230, false).pa;
  h.env.pmp_deny.push_back({deny, deny + 4});
  h.env.error_lines.insert(h.env.translate(page(7) + 0x100, false).pa / 64);
  h.env.error_lines.insert(h.env.translate(page(11) + 0x0c0, false).pa / 64);
  h.env.error_lines.insert(h.env.translate(page(9), false).pa / 64);
  h.env.error_lines.insert(h.env.translate(page(9) + 0x880, false).pa / 64);
}

Instr unit(unsigned eew, unsigned emul, unsigned evl, uint64_t base, unsigned nf = 1, bool fof = false) {
  Instr in;
  in.eew = eew;
  in.emul = emul;
  in.evl = evl;
  in.base = base;
  in.nf = nf;
  in.fof = fof;
  return in;
}

struct Case {
  std::string name;
  VecOp *fill = nullptr;
  VecOp *load = nullptr;
};

// gather indices 68 bytes apart, so that most elements have a line of their own
lsum::Operands operands(Harness &h, const Instr &in) {
  lsum::Operands ops = h.random_operands(in);
  if (!in.indexed()) return ops;
  for (unsigned i = 0; i < in.evl; ++i) {
    ops.index[(2 * i) / 64][(2 * i) % 64] = uint8_t(i * 68);
    ops.index[(2 * i + 1) / 64][(2 * i + 1) % 64] = uint8_t((i * 68) >> 8);
  }
  return ops;
}

// The fill load has the faulting load's shape, on pages of its own that hold a known pattern,
// so every row byte of the slot's data buffer is known. Three small loads move the ring
// round, and the faulting load then takes the fill load's tag.
Case fill_then(Harness &h, const std::string &name, const Instr &in) {
  Case c;
  c.name = name;
  lsum::Operands ops = operands(h, in);
  Instr fill = in;
  fill.fof = false;
  fill.base = page(16) + in.base % kPage;
  c.fill = h.vec(fill, ops);
  for (const lsum::Field &fd : c.fill->plan.fields) {
    unsigned at = fd.row * 64 + fd.row_byte;
    for (const lsum::Part &pt : fd.parts)
      for (unsigned b = 0; b < pt.bytes; ++b) h.poke(pt.pa + b, pattern(at + pt.skip + b));
  }
  if (c.fill->plan.fault.valid) h.fail(name + ": the fill load faults");
  for (unsigned n = 0; n < 3; ++n) h.vec(unit(3, 0, 8, page(15) + 0x100 * n));
  c.load = h.vec(in, ops);
  return c;
}

// every body byte at or above the reported field must keep its old value
void report(Harness &h, const Case &c) {
  const VecOp &v = *c.load;
  const lsum::Plan &p = v.plan;
  if (!p.fault.valid) {
    h.fail(c.name + ": the load does not fault");
    return;
  }
  if (v.tag != c.fill->tag) h.fail(c.name + ": the faulting load does not take the fill load's tag");
  const lsum::Field *at = p.field(p.fault.k);
  unsigned above = 0, written = 0, filled = 0;
  for (const lsum::Field &fd : p.fields) {
    if (fd.k < p.fault.k) continue;
    for (unsigned b = 0; b < v.in.size(); ++b) {
      unsigned g = fd.row * 64 + fd.row_byte + b;
      ++above;
      if (!v.written[g]) continue;
      ++written;
      if (v.image[g / 64][g % 64] == pattern(g)) ++filled;
    }
  }
  std::printf("case %s: tag %d as the fill load, %s at field %u (row %u byte %u), record %s, %u body bytes at or "
              "above the fault, %u written, %u of them the fill load's\n",
              c.name.c_str(), v.tag, p.record.outcome == lsum::Trim ? "trim" : "trap", p.fault.k, at->row,
              at->row_byte, v.retired ? v.cpl.text().c_str() : "none", above, written, filled);
  if (written) h.fail(c.name + ": bytes at or above the fault were written");
}

// A request sent in or after the cycle the error response is taken must not have its bytes
// written. The lines above the fault are the load's own, so they follow the fault line.
void late_requests(Harness &h, const Case &c) {
  const VecOp &v = *c.load;
  const lsum::Field *fd = v.plan.field(v.plan.fault.k);
  uint64_t fault_line = fd->parts[v.plan.fault.part].pa / 64;
  uint64_t last_line = v.plan.fields.back().parts.back().pa / 64;
  uint64_t taken = UINT64_MAX;
  for (const Harness::MemEvent &m : h.mem_log)
    if (m.response && m.err && m.line == fault_line && m.cycle >= v.accept_cycle) {
      taken = m.cycle;
      break;
    }
  unsigned late = 0, written = 0;
  for (const Harness::MemEvent &m : h.mem_log) {
    if (m.response || m.store || m.line <= fault_line || m.line > last_line) continue;
    if (m.cycle < taken || m.cycle > v.retire_cycle) continue;
    ++late;
    for (const lsum::Field &f : v.plan.fields)
      if (f.parts[0].pa / 64 == m.line && v.written[f.row * 64 + f.row_byte]) ++written;
  }
  std::printf("case %s: error response on line 0x%" PRIx64 " taken in cycle %" PRIu64
              ", %u requests of higher lines sent in or after it, %u fields of them written\n",
              c.name.c_str(), fault_line * 64, taken, late, written);
  if (taken == UINT64_MAX) h.fail(c.name + ": no error response was taken");
  if (late == 0) h.fail(c.name + ": no request of a higher line was sent in or after the error response cycle");
  if (written) h.fail(c.name + ": a line requested after the error response was written");
}

// each case runs on its own, so that one failure does not hide the next
bool run_case(uint64_t seed, const std::string &test, const std::string &name, const Instr &in, bool late) {
  Harness h(test + "." + name, seed);
  stale_world(h);
  if (late) {
    h.knobs.mem_lat_min = h.knobs.mem_lat_max = 1;
    h.knobs.commit_p = 1;
    h.log_memory = true;
  }
  Case c = fill_then(h, name, in);
  bool ok = h.finish();
  if (late) late_requests(h, c);
  report(h, c);
  return ok && h.passed();
}

// every fault lies in the middle of a row
std::vector<std::pair<std::string, Instr>> fill_cases() {
  std::vector<std::pair<std::string, Instr>> cases;
  for (bool fof : {false, true}) {
    std::string outcome = fof ? "_trim" : "_trap";

    // line path: a page fault at field 288 (row 4 byte 32)
    cases.push_back({"unit" + outcome, unit(0, 3, 512, page(3) - 0x120, 1, fof)});

    // segments of four 2-byte fields, PMP deny at segment 24 field 2 (field 98, row 4 byte 48)
    cases.push_back({"segment" + outcome, unit(1, 1, 64, page(5) + 0x16c, 4, fof)});

    // response error at field 56 (row 3 byte 32)
    cases.push_back({"unit_error" + outcome, unit(2, 3, 128, page(7) + 0x20, 1, fof)});
  }

  // element path: strided, PMP deny at element 20 (row 2 byte 32)
  Instr st = unit(3, 3, 64, page(5) + 0x230 - 20 * 72);
  st.form = Form::Strided;
  st.stride = 72;
  cases.push_back({"strided_trap", st});

  // element path: unordered gather, response error at element 40 (row 2 byte 32)
  Instr ix = unit(2, 2, 64, page(11) + 0xc0 - 40 * 68);
  ix.form = Form::IdxUnord;
  ix.idx_eew = 1;
  ix.idx_emul = 1;
  cases.push_back({"indexed_error_trap", ix});
  return cases;
}

}  // namespace

static Register stale_fill("stale_fill", "faults in a slot filled by a known load: every byte above the fault is kept",
                           [](uint64_t seed) {
  bool ok = true;
  for (const auto &[name, in] : fill_cases()) ok = run_case(seed, "stale_fill", name, in, false) && ok;
  return ok;
});

// The first response of a unit-stride load errors one cycle after its request, while the
// load's higher lines are still being requested.
static Register stale_late("stale_late_request", "requests above a response error sent after the error was taken",
                           [](uint64_t seed) {
  bool ok = run_case(seed, "stale_late_request", "first_line", unit(0, 3, 512, page(9)), true);
  return run_case(seed, "stale_late_request", "third_line", unit(0, 3, 512, page(9) + 0x800), true) && ok;
});

}  // namespace ltb
