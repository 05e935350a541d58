#pragma once

#include <cinttypes>
#include <cstdio>
#include <functional>
#include <string>

#include "tb.h"

namespace ltb::directed {

constexpr uint64_t kVa = 0x40000000ull;
constexpr uint64_t kPa = 0x80000000ull;

inline void map_window(Harness &h, unsigned pages = 32) {
  for (unsigned n = 0; n < pages; ++n) h.env.map(kVa + n * 4096ull, kPa + ((n * 37u) % 64u) * 4096ull);
}

inline uint64_t pa_of(const Harness &h, uint64_t va) { return h.env.translate(va, false).pa; }

inline lsum::Instr unit_instr(bool store, unsigned eew, unsigned evl, uint64_t base, unsigned emul = 0) {
  lsum::Instr in;
  in.store = store;
  in.eew = eew;
  in.emul = emul;
  in.evl = evl;
  in.base = base;
  return in;
}

inline lsum::Instr indexed_instr(bool store, bool ordered, unsigned eew, unsigned idx_eew, unsigned evl,
                                 uint64_t base) {
  lsum::Instr in = unit_instr(store, eew, evl, base);
  in.form = ordered ? lsum::Form::IdxOrd : lsum::Form::IdxUnord;
  in.idx_eew = idx_eew;
  return in;
}

inline void set_index(lsum::Operands &ops, const lsum::Instr &in, unsigned i, uint64_t v) {
  unsigned s = in.idx_size();
  for (unsigned b = 0; b < s; ++b) ops.index[(i * s + b) / 64][(i * s + b) % 64] = uint8_t(v >> (8 * b));
}

// step until done holds, failing with what when it never does
inline bool wait_for(Harness &h, const std::function<bool()> &done, uint64_t max_cycles, const std::string &what) {
  if (h.run_until(done, max_cycles)) return true;
  if (!h.failed()) h.fail("timed out waiting for " + what);
  return false;
}

}  // namespace ltb::directed
