#include <cinttypes>
#include <cstdio>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "sys_world.h"

namespace lsys {

namespace {

constexpr uint64_t kPage = 4096;

uint64_t page(unsigned n) { return kTargetVa + n * kPage; }

uint8_t pattern(unsigned at) { return uint8_t(0x5a + 7 * at); }

// a page fault on page 3, a PMP hole and three error lines, and pages 16 and up for the fill loads
std::unique_ptr<System> stale_system(uint64_t seed, const std::string &name) {
  auto s = std::make_unique<System>(seed, name);
  std::vector<uint64_t> frames = map_region(*s, kTargetVa, 20);
  s->unmap_page(page(3));
  start(*s);
  uint64_t deny = frames[5] + 0x230;
  s->env.pmp_deny.push_back({deny, deny + 4});
  s->env.error_lines.insert((frames[7] + 0x100) / 64);
  s->env.error_lines.insert((frames[11] + 0x0c0) / 64);
  s->env.error_lines.insert((frames[9] + 0x880) / 64);
  return s;
}

// The fill load has the faulting load's shape on page 16, whose bytes hold a known pattern,
// so every row byte of the slot's data buffer is known. Three small loads move the ring
// round, and the faulting load then takes the fill load's tag.
bool run_case(uint64_t seed, const std::string &name, const lsum::Instr &in) {
  std::unique_ptr<System> s = stale_system(seed, "stale_fill." + name);
  lsum::Operands ops = random_operands(s->rng);
  for (unsigned i = 0; in.indexed() && i < in.evl; ++i) {
    ops.index[(2 * i) / 64][(2 * i) % 64] = uint8_t(i * 68);
    ops.index[(2 * i + 1) / 64][(2 * i + 1) % 64] = uint8_t((i * 68) >> 8);
  }
  lsum::Instr fill = in;
  fill.fof = false;
  fill.base = page(16) + in.base % kPage;
  lsum::Plan fill_plan = lsum::plan(fill, ops, s->env);
  if (fill_plan.fault.valid) s->fail(name + ": the fill load faults");
  for (const lsum::Field &fd : fill_plan.fields) {
    unsigned at = fd.row * 64 + fd.row_byte;
    for (const lsum::Part &pt : fd.parts)
      for (unsigned b = 0; b < pt.bytes; ++b) {
        s->mem.set_byte(pt.pa + b, pattern(at + pt.skip + b));
        s->expect.settle(pt.pa + b, pattern(at + pt.skip + b));
      }
  }

  Insn *first = s->issue(fill, ops);
  for (unsigned n = 0; n < 3; ++n) s->issue(unit(false, 3, 0, 8, page(15) + 0x100 * n), random_operands(s->rng));
  Insn *x = s->issue(in, ops);
  s->drain();

  // every body byte at or above the reported field must keep its old value
  const lsum::Plan &p = x->plan;
  if (!p.fault.valid) s->fail(name + ": the load does not fault");
  if (x->tag != first->tag) s->fail(name + ": the faulting load does not take the fill load's tag");
  unsigned above = 0, written = 0, filled = 0;
  for (const lsum::Field &fd : p.fields) {
    if (fd.k < p.stop_k) continue;
    for (unsigned b = 0; b < in.size(); ++b) {
      unsigned g = fd.row * 64 + fd.row_byte + b;
      ++above;
      if (!x->written[g]) continue;
      ++written;
      if (x->regs[g / 64][g % 64] == pattern(g)) ++filled;
    }
  }
  const lsum::Field *at = p.field(p.stop_k);
  std::printf("case %s: tag %d as the fill load, %s at field %u (row %u byte %u), record %s, %u body bytes at or "
              "above the fault, %u written, %u of them the fill load's\n",
              name.c_str(), x->tag, p.record.outcome == lsum::Trim ? "trim" : "trap", p.stop_k, at ? at->row : 0,
              at ? at->row_byte : 0, x->retired ? x->record.text().c_str() : "none", above, written, filled);
  if (written) s->fail(name + ": bytes at or above the fault were written");
  return s->finish();
}

lsum::Instr load(unsigned eew, unsigned emul, unsigned evl, uint64_t base, unsigned nf, bool fof) {
  lsum::Instr in = unit(false, eew, emul, evl, base, nf);
  in.fof = fof;
  return in;
}

bool stale_fill(uint64_t seed) {
  std::vector<std::pair<std::string, lsum::Instr>> cases;
  for (bool fof : {false, true}) {
    std::string outcome = fof ? "_trim" : "_trap";

    // line path: a page fault at field 288 (row 4 byte 32)
    cases.push_back({"unit" + outcome, load(0, 3, 512, page(3) - 0x120, 1, fof)});

    // segments of four 2-byte fields, PMP deny at segment 24 field 2 (field 98, row 4 byte 48)
    cases.push_back({"segment" + outcome, load(1, 1, 64, page(5) + 0x16c, 4, fof)});

    // response error at field 56 (row 3 byte 32)
    cases.push_back({"unit_error" + outcome, load(2, 3, 128, page(7) + 0x20, 1, fof)});
  }

  // response error on the third line of a 512-byte load (field 128, row 2 byte 0)
  cases.push_back({"unit_error_third_line", unit(false, 0, 3, 512, page(9) + 0x800)});

  // element path: strided, PMP deny at element 20 (row 2 byte 32)
  lsum::Instr st = unit(false, 3, 3, 64, page(5) + 0x230 - 20 * 72);
  st.form = lsum::Form::Strided;
  st.stride = 72;
  cases.push_back({"strided_trap", st});

  // element path: unordered gather, response error at element 40 (row 2 byte 32)
  lsum::Instr ix = unit(false, 2, 2, 64, page(11) + 0xc0 - 40 * 68);
  ix.form = lsum::Form::IdxUnord;
  ix.idx_eew = 1;
  ix.idx_emul = 1;
  cases.push_back({"indexed_error_trap", ix});

  bool ok = true;
  for (const auto &[name, in] : cases) ok = run_case(seed, name, in) && ok;
  return ok;
}

const Register stale_regs[] = {
    {"stale_fill", stale_fill},
};

}  // namespace

}  // namespace lsys
