#pragma once

#include <cinttypes>
#include <cstdio>

#include "tb_world.h"

namespace tb {

// small helpers shared by the directed tests and the target tests
inline Insn make_insn(bool store, const std::vector<uint64_t> &vas, unsigned size = 3,
                      bool fof = false) {
  Insn in;
  in.store = store;
  in.fof = fof;
  in.size = size;
  for (unsigned i = 0; i < vas.size(); ++i) in.elems.push_back({i, vas[i]});
  return in;
}

inline Context ctx_of(const Space &s, Priv priv = Priv::S, bool sum = false, bool mxr = false) {
  Context c;
  c.mode = s.mode;
  c.asid = s.asid;
  c.root = s.root;
  c.priv = priv;
  c.sum = sum;
  c.mxr = mxr;
  return c;
}

inline bool set_context(Harness &h, const Context &c, uint64_t max_cycles = 2000) {
  uint64_t before = h.ctx_writes;
  h.context(c);
  bool ok = h.run_until([&] { return h.ctx_writes > before; }, max_cycles);
  if (!ok) h.fail("context write not accepted within " + std::to_string(max_cycles) + " cycles");
  return ok;
}

inline bool do_fence(Harness &h, const Fence &f, uint64_t max_cycles = 2000) {
  uint64_t before = h.fences_done;
  h.fence(f);
  bool ok = h.run_until([&] { return h.fences_done > before; }, max_cycles);
  if (!ok) h.fail("fence not acknowledged within " + std::to_string(max_cycles) + " cycles");
  return ok;
}

inline bool wait_record(Harness &h, const Insn *i, uint64_t max_cycles = 20000) {
  bool ok = h.run_until([&] { return h.record(i) != nullptr; }, max_cycles);
  if (!ok && !h.failed()) h.fail("no fault record within " + std::to_string(max_cycles));
  return ok;
}

inline std::string hexs(uint64_t v) {
  char b[32];
  std::snprintf(b, sizeof b, "0x%" PRIx64, v);
  return b;
}

inline void expect_record(Harness &h, const Insn *i, cvtm::Outcome outcome, unsigned cause = 0,
                          unsigned idx = 0, uint64_t tval = 0, const std::string &what = "") {
  const cvtm::FaultRecord *r = h.record(i);
  if (!r) {
    h.fail(what + ": no record");
    return;
  }
  if (r->outcome != outcome || r->cause != cause || r->idx != idx || r->tval != tval) {
    cvtm::FaultRecord want;
    want.tag = r->tag;
    want.outcome = outcome;
    want.cause = cause;
    want.idx = idx;
    want.tval = tval;
    h.fail(what + ": record " + r->str() + ", expected " + want.str());
  }
}

inline void expect_pa(Harness &h, const Insn *i, unsigned idx, uint64_t pa,
                      const std::string &what) {
  const cvtm::ResultLane *l = h.element(i, idx);
  if (!l) {
    h.fail(what + ": element " + std::to_string(idx) + " not answered");
  } else if (l->squash || l->pa != pa) {
    h.fail(what + ": element " + std::to_string(idx) + (l->squash ? " squashed" : " pa " + hexs(l->pa)) +
           ", expected pa " + hexs(pa));
  }
}

inline void expect_bits(Harness &h, uint64_t addr, uint64_t bits, bool set,
                        const std::string &what) {
  uint64_t v = h.read(addr);
  if (((v & bits) == bits) != set)
    h.fail(what + ": pte " + hexs(addr) + " = " + hexs(v) + (set ? ", expected " : ", expected no ") +
           hexs(bits));
}

}  // namespace tb
