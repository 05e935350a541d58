#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <numeric>

#include "sys_world.h"

namespace lsys {

cvtm::Context sv39_context(const System &s, uint16_t asid, uint64_t root) {
  (void)s;
  cvtm::Context c;
  c.mode = cvtm::Mode::Sv39;
  c.asid = asid;
  c.root = root;
  c.priv = cvtm::Priv::S;
  return c;
}

// each virtual page gets its own frame, in a shuffled order so that a wrong page number shows
std::vector<uint64_t> map_region(System &s, uint64_t va, unsigned pages, uint64_t flags) {
  static uint64_t next_frame = 0;
  std::vector<uint64_t> frames(pages);
  std::iota(frames.begin(), frames.end(), kFrameBase + next_frame);
  next_frame += pages + 3;
  for (unsigned i = pages; i > 1; --i) std::swap(frames[i - 1], frames[s.rng.next() % i]);
  std::vector<uint64_t> pa;
  for (unsigned i = 0; i < pages; ++i) {
    s.map_page(va + 4096ull * i, frames[i] << 12, flags);
    pa.push_back(frames[i] << 12);
  }
  return pa;
}

void start(System &s, uint16_t asid) {
  s.reset();
  s.context(sv39_context(s, asid, s.root));
  s.refresh_env();
}

lsum::Operands random_operands(Rng &r) {
  lsum::Operands o;
  for (auto &b : o.mask) b = uint8_t(r.next());
  for (auto *g : {&o.data, &o.old})
    for (auto &reg : *g)
      for (auto &b : reg) b = uint8_t(r.next());
  return o;
}

lsum::Instr unit(bool store, unsigned eew, unsigned emul, unsigned evl, uint64_t base, unsigned nf) {
  lsum::Instr in;
  in.form = lsum::Form::Unit;
  in.store = store;
  in.eew = eew;
  in.emul = emul;
  in.evl = evl;
  in.base = base;
  in.nf = nf;
  return in;
}

namespace {

struct Stream {
  std::vector<lsum::Instr> instrs;
  std::vector<lsum::Operands> ops;
  double amount = 0;  // bytes, fields or elements of the whole stream
};

bool report(System &s, const std::string &target, double measured, double required, bool at_least, bool ok) {
  if (measured >= 1e9) {
    std::printf("target %s measured none required %.2f\n", target.c_str(), required);
  } else {
    std::printf("target %s measured %.2f required %.2f\n", target.c_str(), measured, required);
  }
  bool met = at_least ? measured >= required : measured <= required;
  if (!met) s.fail("target " + target + " missed: measured " + std::to_string(measured));
  return s.finish() && ok && met;
}

// a warm-up pass makes every page resident, then the same stream is measured from its
// first acceptance to its last completion record
double run_stream(System &s, const Stream &st) {
  for (int pass = 0; pass < 2; ++pass) {
    std::vector<Insn *> issued;
    for (size_t i = 0; i < st.instrs.size(); ++i) {
      lsum::Operands o = st.ops[i];
      for (auto &reg : o.data)
        for (auto &b : reg) b = uint8_t(s.rng.next());
      issued.push_back(s.issue(st.instrs[i], o));
    }
    if (!s.drain()) return 0;
    if (pass == 0) continue;
    uint64_t first = UINT64_MAX, last = 0;
    for (Insn *x : issued) {
      first = std::min(first, x->accept_cycle);
      last = std::max(last, x->retire_cycle);
    }
    return st.amount / double(last - first + 1);
  }
  return 0;
}

System *make(uint64_t seed, const std::string &name, unsigned pages, unsigned latency) {
  auto *s = new System(seed, name);
  map_region(*s, kTargetVa, pages);
  start(*s);
  s->mem_lat_min = s->mem_lat_max = latency;
  return s;
}

// Slot lifetime in the measured pass, the last count instructions: from acceptance to the
// completion record being taken, and to the next acceptance of the same tag four instructions
// later, as medians.
void lifetime(const System &s, const std::string &name, size_t count) {
  const auto &all = s.insns();
  std::vector<uint64_t> record, reuse;
  for (size_t i = all.size() - count; i + 4 < all.size(); ++i) {
    const Insn &x = *all[i], &next = *all[i + 4];
    if (next.tag != x.tag || !x.retired) continue;
    record.push_back(x.retire_cycle - x.accept_cycle);
    reuse.push_back(next.accept_cycle - x.accept_cycle);
  }
  if (record.empty()) {
    std::printf("figure %s slot lifetime: none measured\n", name.c_str());
    return;
  }
  std::sort(record.begin(), record.end());
  std::sort(reuse.begin(), reuse.end());
  std::printf("figure %s slot lifetime: record taken %" PRIu64 " cycles after acceptance, tag accepted again after %"
              PRIu64 " (medians of %zu instructions of the measured pass)\n",
              name.c_str(), record[record.size() / 2], reuse[reuse.size() / 2], record.size());
}

// unit-stride, LMUL 8, 16 KiB
bool unit_target(uint64_t seed, const std::string &name, bool store, unsigned eew, unsigned offset,
                 double required) {
  std::unique_ptr<System> s(make(seed, name, 6, 6));
  Stream st;
  unsigned evl = 512 >> eew;
  for (unsigned n = 0; n < 32; ++n) {
    st.instrs.push_back(unit(store, eew, 3, evl, kTargetVa + offset + 512ull * n));
    st.ops.push_back(random_operands(s->rng));
  }
  st.amount = 16384;
  double figure = run_stream(*s, st);
  if (!store && offset == 0) lifetime(*s, name, st.instrs.size());
  return report(*s, name, figure, required, true, true);
}

// unit-stride segments over 8,192 fields, NF x EMUL = 8 or 6
bool segment_target(uint64_t seed, const std::string &name, bool store, unsigned nf, unsigned eew) {
  std::unique_ptr<System> s(make(seed, name, 10, 6));
  unsigned emul = nf == 2 ? 2 : nf <= 4 ? 1 : 0;
  unsigned evl = std::min((64u << emul) >> eew, 512u / nf);
  unsigned fields = evl * nf;
  unsigned count = (8192 + fields - 1) / fields;
  uint64_t bytes = uint64_t(fields) << eew;
  Stream st;
  for (unsigned n = 0; n < count; ++n) {
    st.instrs.push_back(unit(store, eew, emul, evl, kTargetVa + bytes * n, nf));
    st.ops.push_back(random_operands(s->rng));
  }
  st.amount = double(count) * fields;
  double figure = run_stream(*s, st);
  return report(*s, name, figure, 7.0, true, true);
}

// strided and indexed, SEW 32, every element in its own line, 20-cycle memory
bool element_target(uint64_t seed, const std::string &name, bool store, lsum::Form form) {
  std::unique_ptr<System> s(make(seed, name, 34, 20));
  Stream st;
  for (unsigned n = 0; n < 16; ++n) {
    lsum::Instr in;
    in.form = form;
    in.store = store;
    in.eew = 2;
    in.emul = 3;
    in.evl = 128;
    in.base = kTargetVa + 8192ull * n;
    in.stride = 64;
    in.idx_eew = 2;
    in.idx_emul = 3;
    lsum::Operands o = random_operands(s->rng);
    std::vector<uint32_t> lines(128);
    std::iota(lines.begin(), lines.end(), 0u);
    for (unsigned i = 128; i > 1; --i) std::swap(lines[i - 1], lines[s->rng.next() % i]);
    for (unsigned i = 0; i < 128; ++i) {
      uint32_t v = lines[i] * 64 + uint32_t(s->rng.range(0, 15)) * 4;
      for (unsigned b = 0; b < 4; ++b) o.index[(4 * i + b) / 64][(4 * i + b) % 64] = uint8_t(v >> (8 * b));
    }
    st.instrs.push_back(in);
    st.ops.push_back(o);
  }
  st.amount = 2048;
  double figure = run_stream(*s, st);
  return report(*s, name, figure, 0.9, true, true);
}

// unordered indexed loads, SEW 64, eight consecutive elements in one line
bool coalesce_target(uint64_t seed, const std::string &name) {
  std::unique_ptr<System> s(make(seed, name, 6, 6));
  Stream st;
  for (unsigned n = 0; n < 32; ++n) {
    lsum::Instr in;
    in.form = lsum::Form::IdxUnord;
    in.eew = 3;
    in.emul = 3;
    in.evl = 64;
    in.idx_eew = 3;
    in.idx_emul = 3;
    in.base = kTargetVa + 512ull * n;
    lsum::Operands o = random_operands(s->rng);
    for (unsigned line = 0; line < 8; ++line) {
      unsigned slot[8] = {0, 1, 2, 3, 4, 5, 6, 7};
      for (unsigned i = 8; i > 1; --i) std::swap(slot[i - 1], slot[s->rng.next() % i]);
      for (unsigned k = 0; k < 8; ++k) {
        unsigned i = line * 8 + k;
        uint64_t v = line * 64 + slot[k] * 8;
        for (unsigned b = 0; b < 8; ++b) o.index[(8 * i + b) / 64][(8 * i + b) % 64] = uint8_t(v >> (8 * b));
      }
    }
    st.instrs.push_back(in);
    st.ops.push_back(o);
  }
  st.amount = 2048;
  double figure = run_stream(*s, st);
  return report(*s, name, figure, 6.0, true, true);
}

// one register, idle unit, after a warm-up access to the same page
bool latency_target(uint64_t seed, const std::string &name, bool store) {
  std::unique_ptr<System> s(make(seed, name, 2, 6));
  lsum::Instr in = unit(store, 3, 0, 8, kTargetVa + 0x440);
  s->issue(in, random_operands(s->rng));
  s->drain();
  s->run(50);
  s->first_store_write = UINT64_MAX;
  Insn *x = s->issue(in, random_operands(s->rng));
  s->drain();
  double figure;
  if (store) {
    figure = x->committed && s->first_store_write != UINT64_MAX ? double(s->first_store_write - x->commit_cycle) : 1e9;
    return report(*s, name, figure, 16, false, true);
  }
  figure = x->first_rfwr_cycle != UINT64_MAX ? double(x->first_rfwr_cycle - x->accept_cycle) : 1e9;
  return report(*s, name, figure, 20 + 6, false, true);
}

const Register unit_regs[] = {
    {"unit_load_e8", [](uint64_t seed) { return unit_target(seed, "unit_load_e8", false, 0, 0, 56); }},
    {"unit_load_e64", [](uint64_t seed) { return unit_target(seed, "unit_load_e64", false, 3, 0, 56); }},
    {"unit_store_e8", [](uint64_t seed) { return unit_target(seed, "unit_store_e8", true, 0, 0, 56); }},
    {"unit_store_e64", [](uint64_t seed) { return unit_target(seed, "unit_store_e64", true, 3, 0, 56); }},
    {"unit_load_e8_mis3", [](uint64_t seed) { return unit_target(seed, "unit_load_e8_mis3", false, 0, 3, 50); }},
    {"unit_load_e64_mis3", [](uint64_t seed) { return unit_target(seed, "unit_load_e64_mis3", false, 3, 3, 50); }},
    {"unit_store_e8_mis3", [](uint64_t seed) { return unit_target(seed, "unit_store_e8_mis3", true, 0, 3, 50); }},
    {"unit_store_e64_mis3", [](uint64_t seed) { return unit_target(seed, "unit_store_e64_mis3", true, 3, 3, 50); }},
};

struct SegmentRegs {
  SegmentRegs() {
    for (bool store : {false, true})
      for (unsigned nf : {2u, 3u, 4u, 8u})
        for (unsigned eew : {0u, 2u}) {
          std::string name = std::string(store ? "seg_store" : "seg_load") + "_nf" + std::to_string(nf) + "_e" +
                             std::to_string(8u << eew);
          registry().push_back({name, [=](uint64_t seed) { return segment_target(seed, name, store, nf, eew); }});
        }
  }
} segment_regs;

const Register element_regs[] = {
    {"strided_load", [](uint64_t seed) { return element_target(seed, "strided_load", false, lsum::Form::Strided); }},
    {"strided_store", [](uint64_t seed) { return element_target(seed, "strided_store", true, lsum::Form::Strided); }},
    {"indexed_unord_load",
     [](uint64_t seed) { return element_target(seed, "indexed_unord_load", false, lsum::Form::IdxUnord); }},
    {"indexed_unord_store",
     [](uint64_t seed) { return element_target(seed, "indexed_unord_store", true, lsum::Form::IdxUnord); }},
    {"indexed_ord_load",
     [](uint64_t seed) { return element_target(seed, "indexed_ord_load", false, lsum::Form::IdxOrd); }},
    {"indexed_ord_store",
     [](uint64_t seed) { return element_target(seed, "indexed_ord_store", true, lsum::Form::IdxOrd); }},
    {"indexed_unord_line_load", [](uint64_t seed) { return coalesce_target(seed, "indexed_unord_line_load"); }},
    {"load_latency", [](uint64_t seed) { return latency_target(seed, "load_latency", false); }},
    {"store_latency", [](uint64_t seed) { return latency_target(seed, "store_latency", true); }},
};

}  // namespace

}  // namespace lsys
