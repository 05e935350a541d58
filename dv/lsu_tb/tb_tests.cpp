#include <cinttypes>
#include <cstdio>
#include <functional>
#include <string>

#include "tb.h"

namespace ltb {

namespace {

using lsum::Form;
using lsum::Instr;

constexpr uint64_t kVa = 0x40000000ull;
constexpr uint64_t kPa = 0x80000000ull;
constexpr unsigned kPages = 32;

// virtual window of 32 pages on scattered physical pages
void world(Harness &h, unsigned pages = kPages) {
  for (unsigned n = 0; n < pages; ++n) h.env.map(kVa + n * 4096ull, kPa + ((n * 37u) % 64u) * 4096ull);
}

uint64_t pa_of(const Harness &h, uint64_t va) { return h.env.translate(va, false).pa; }

// faults, PMP holes, error lines and D-clear pages inside the window
void hazards(Harness &h) {
  h.env.fault_page(kVa + 9 * 4096, lsum::LoadPage, lsum::StorePage);
  h.env.fault_page(kVa + 17 * 4096, 0, lsum::StorePage);
  h.env.fault_page(kVa + 25 * 4096, lsum::LoadAccess, lsum::StoreAccess);
  h.env.pages[lsum::vpn(kVa + 4 * 4096)].dirty = false;
  h.env.pages[lsum::vpn(kVa + 12 * 4096)].dirty = false;
  h.env.pmp_deny.push_back({pa_of(h, kVa + 6 * 4096 + 0x200), pa_of(h, kVa + 6 * 4096 + 0x210)});
  h.env.pmp_deny.push_back({pa_of(h, kVa + 21 * 4096 + 0x7f0), pa_of(h, kVa + 21 * 4096 + 0x7f1)});
  h.env.pmp_deny.push_back({pa_of(h, kVa + 22 * 4096 + 0x400), pa_of(h, kVa + 22 * 4096 + 0x402)});
  h.env.error_lines.insert(pa_of(h, kVa + 14 * 4096 + 0x340) / 64);
  h.env.error_lines.insert(pa_of(h, kVa + 29 * 4096 + 0xfc0) / 64);
}

void busy_ports(Harness &h) {
  Knobs &k = h.knobs;
  k.instr_p = 0.7;
  k.commit_p = 0.5;
  k.cpl_ready_p = 0.7;
  k.elem_ready_p = 0.7;
  k.elem_stall_max = 6;
  k.xlate_lat_min = 1;
  k.xlate_lat_max = 12;
  k.miss_p = 0.05;
  k.record_delay_max = 4;
  k.mem_ready_p = 0.7;
  k.mem_lat_min = 1;
  k.mem_lat_max = 40;
  k.mem_out_of_order = true;
  k.opreq_ready_p = 0.7;
  k.op_lat_min = 3;
  k.op_lat_max = 9;
  k.rfwr_ready_p = 0.6;
}

// Chaco-VTLB offers the result group of a beat on resident pages six cycles after taking it
constexpr unsigned kResidentLatency = 6;

void ideal_ports(Harness &h, unsigned mem_lat) {
  Knobs &k = h.knobs;
  k.instr_p = 1;
  k.commit_p = 1;
  k.eager_commit = true;
  k.scalar_p = 1;
  k.xlate_lat_min = k.xlate_lat_max = kResidentLatency;
  k.record_delay_max = 0;
  k.empty_group_p = 0;
  k.mem_lat_min = k.mem_lat_max = mem_lat;
  k.op_lat_min = k.op_lat_max = 3;
}

Instr unit(bool store, unsigned eew, unsigned evl, uint64_t base, unsigned emul = 3) {
  Instr in;
  in.store = store;
  in.eew = eew;
  in.emul = emul;
  in.evl = evl;
  in.base = base;
  return in;
}

Instr strided(bool store, unsigned eew, unsigned evl, uint64_t base, int64_t stride, unsigned emul = 3) {
  Instr in = unit(store, eew, evl, base, emul);
  in.form = Form::Strided;
  in.stride = uint64_t(stride);
  return in;
}

Instr indexed(bool store, bool ordered, unsigned eew, unsigned idx_eew, unsigned evl, uint64_t base, unsigned emul,
              unsigned idx_emul) {
  Instr in = unit(store, eew, evl, base, emul);
  in.form = ordered ? Form::IdxOrd : Form::IdxUnord;
  in.idx_eew = idx_eew;
  in.idx_emul = idx_emul;
  return in;
}

// widen the register groups until evl fits, then cut evl
Instr fit(Instr in) {
  auto room = [](const Instr &i) {
    unsigned m = std::min((64u << i.emul) / i.size(), 512u / i.nf);
    if (i.indexed()) m = std::min(m, (64u << i.idx_emul) / i.idx_size());
    return m;
  };
  while (in.evl > room(in) && in.emul < 3 && (in.nf << (in.emul + 1)) <= 8 &&
         (64u << in.emul) / in.size() < in.evl)
    ++in.emul;
  while (in.indexed() && in.evl > room(in) && in.idx_emul < 3) ++in.idx_emul;
  in.evl = std::min(in.evl, room(in));
  return in;
}

VecOp *add(Harness &h, const Instr &in) { return h.vec(fit(in)); }
VecOp *add(Harness &h, const Instr &in, const lsum::Operands &ops) { return h.vec(fit(in), ops); }

unsigned vlmax(const Instr &in) {
  unsigned m = std::min((64u << in.emul) / in.size(), 512u / in.nf);
  if (in.indexed()) m = std::min(m, (64u << in.idx_emul) / in.idx_size());
  return m;
}

void set_index(lsum::Operands &ops, const Instr &in, unsigned i, uint64_t v) {
  unsigned s = in.idx_size();
  for (unsigned b = 0; b < s; ++b) ops.index[(i * s + b) / 64][(i * s + b) % 64] = uint8_t(v >> (8 * b));
}

// indices that keep every field inside span bytes above the base
lsum::Operands index_ops(Harness &h, const Instr &in, uint64_t span, uint64_t align = 1) {
  lsum::Operands ops = h.random_operands(in);
  uint64_t room = span - in.nf * in.size();
  uint64_t cap = in.idx_eew == 0 ? 256 : in.idx_eew == 1 ? 65536 : room;
  cap = std::min(cap, room);
  for (unsigned i = 0; i < in.evl; ++i) set_index(ops, in, i, (h.rng.next() % cap) / align * align);
  return ops;
}

VecOp *pair(Harness &h, Instr in, const lsum::Operands &ops) {
  in.store = true;
  VecOp *st = add(h, in, ops);
  in.store = false;
  add(h, in, ops);
  return st;
}

bool done(Harness &h) { return h.finish(); }

// random programs

struct Mix {
  bool faults = true;
  double scalar = 0.25;
  unsigned ops = 60;
};

Instr random_instr(Harness &h, const Mix &mix) {
  Rng &r = h.rng;
  Instr in;
  unsigned f = unsigned(r.range(0, 9));
  in.form = f < 4 ? Form::Unit : f < 6 ? Form::Strided : f < 8 ? Form::IdxUnord : Form::IdxOrd;
  in.store = r.chance(0.4);
  in.nf = r.chance(0.7) ? 1 : unsigned(r.range(2, 8));
  in.eew = unsigned(r.range(0, 3));
  unsigned max_emul = in.nf == 1 ? 3 : in.nf == 2 ? 2 : in.nf <= 4 ? 1 : 0;
  in.emul = unsigned(r.range(0, max_emul));
  if (in.indexed()) {
    in.idx_eew = unsigned(r.range(0, 3));
    in.idx_emul = unsigned(r.range(0, 3));
  }
  unsigned m = vlmax(in);
  in.evl = r.chance(0.05) ? 0 : unsigned(r.chance(0.5) ? r.range(m / 2, m) : r.range(1, m));
  in.vstart = r.chance(0.85) ? 0 : unsigned(std::min<uint64_t>(511, r.range(0, in.evl + 2)));
  in.masked = r.chance(0.3);
  in.fof = in.form == Form::Unit && !in.store && r.chance(0.15);

  uint64_t window = uint64_t(mix.faults ? kPages : kPages) * 4096;
  uint64_t foot = uint64_t(in.evl) * in.nf * in.size();
  uint64_t off = r.range(0, window - std::min<uint64_t>(window - 64, foot + 64));
  if (r.chance(0.5)) off &= ~uint64_t(in.size() - 1);
  in.base = kVa + off;
  if (in.form == Form::Strided) {
    int64_t seg = int64_t(in.nf * in.size());
    int64_t pick[] = {seg, -seg, 0, int64_t(r.range(0, 600)) - 300, 4096 + seg, 64, -64 - seg};
    int64_t stride = pick[r.next() % 7];
    uint64_t reach = uint64_t(std::llabs(stride)) * in.evl + uint64_t(seg);
    if (reach > window / 2) stride = seg;
    in.stride = uint64_t(stride);
    in.base = kVa + window / 2 + r.range(0, 256) - (stride < 0 ? 0 : uint64_t(stride) * in.evl / 2);
  }
  if (in.indexed()) in.base = kVa + r.range(0, 1024);
  return in;
}

void random_program(Harness &h, const Mix &mix) {
  for (unsigned n = 0; n < mix.ops; ++n) {
    if (h.rng.chance(mix.scalar)) {
      uint64_t va = kVa + (h.rng.range(0, kPages * 4096 - 8) & ~7ull);
      if (!h.env.translate(va, false).ok) continue;
      uint64_t pa = pa_of(h, va);
      if (h.rng.chance(0.5)) {
        h.scalar_store(pa, 8, h.rng.next());
      } else {
        h.scalar_load(pa, 8);
      }
      continue;
    }
    Instr in = random_instr(h, mix);
    if (in.indexed()) {
      h.vec(in, index_ops(h, in, kPages * 4096 - 2048, h.rng.chance(0.5) ? in.size() : 1));
    } else {
      h.vec(in);
    }
  }
}

double rate(const Harness &h, uint64_t amount) {
  uint64_t cycles = h.stats.last_retire - h.stats.first_accept + 1;
  return double(amount) / double(cycles);
}

bool figure(const char *what, double got, double target) {
  std::printf("figure %s %.2f (target %.2f, measured with the testbench translation model)\n", what, got, target);
  return got >= target;
}

// one target run on ideal ports, where build returns the amount moved
bool rate_run(uint64_t seed, const std::string &tag, unsigned mem_lat, double target,
              const std::function<uint64_t(Harness &)> &build) {
  Harness h(tag, seed);
  world(h);
  ideal_ports(h, mem_lat);
  uint64_t amount = build(h);
  bool ok = h.finish();
  return figure(tag.c_str(), rate(h, amount), target) && ok;
}

}  // namespace

// forms

static Register unit_stride("unit_stride", "unit-stride loads and stores, EEW 8 to 64, aligned, misaligned, across pages",
                            [](uint64_t seed) {
  Harness h("unit_stride", seed);
  world(h);
  busy_ports(h);
  uint64_t at = kVa + 0x1000;
  for (unsigned eew = 0; eew < 4; ++eew) {
    for (uint64_t mis : {0ull, 3ull, 0xffdull}) {
      Instr in = unit(true, eew, 512 >> eew, at + mis);
      pair(h, in, h.random_operands(in));
      in = unit(false, eew, (512 >> eew) - 5, at + mis + 0x800, 2 + (eew > 0));
      in.evl = std::min(in.evl, vlmax(in));
      add(h, in);
      at += 0x1800;
    }
  }
  return done(h);
});

static Register strided_forms("strided", "strided loads and stores: positive, negative, zero and page-sized strides",
                              [](uint64_t seed) {
  Harness h("strided", seed);
  world(h);
  busy_ports(h);
  for (unsigned eew = 0; eew < 4; ++eew) {
    int64_t s = 1 << eew;
    for (int64_t stride : {s, 3 * s, -5 * s, int64_t(0), int64_t(4096 + s), int64_t(-4096 + 7)}) {
      uint64_t base = kVa + 16 * 4096 + 0x123 - (stride < 0 ? 0 : 0x800);
      Instr in = strided(true, eew, 6, base, stride, 0);
      pair(h, in, h.random_operands(in));
    }
  }
  return done(h);
});

static void indexed_test(Harness &h, bool ordered) {
  world(h);
  busy_ports(h);
  for (unsigned eew = 0; eew < 4; ++eew) {
    for (unsigned idx_eew = 0; idx_eew < 4; ++idx_eew) {
      Instr in = indexed(true, ordered, eew, idx_eew, 0, kVa + 0x2000, 1, 1);
      in.evl = std::min(24u, vlmax(in));
      lsum::Operands ops = index_ops(h, in, 0x3000, 1);
      // repeated indices, and high index bits that sign extension would get wrong
      set_index(ops, in, 3, 0x40);
      set_index(ops, in, 4, 0x40);
      if (idx_eew < 3) set_index(ops, in, 5, (0x80ull << (8 * idx_eew)) - 1);
      if (idx_eew == 3) {
        in.base = kVa + 0x3000 + (1ull << 63);
        for (unsigned i = 0; i < in.evl; ++i) set_index(ops, in, i, (1ull << 63) + (h.rng.next() % 0x2000));
      }
      pair(h, in, ops);
    }
  }
}

static Register indexed_unordered("indexed_unordered", "unordered gathers and scatters, every index and data width",
                                  [](uint64_t seed) {
  Harness h("indexed_unordered", seed);
  indexed_test(h, false);
  return done(h);
});

static Register indexed_ordered("indexed_ordered", "ordered gathers and scatters, duplicate indices in field order",
                                [](uint64_t seed) {
  Harness h("indexed_ordered", seed);
  indexed_test(h, true);
  return done(h);
});

static Register segments("segments", "segment forms of unit-stride, strided and indexed, NF 2 to 8", [](uint64_t seed) {
  Harness h("segments", seed);
  world(h);
  busy_ports(h);
  for (unsigned nf = 2; nf <= 8; ++nf) {
    unsigned emul = nf == 2 ? 2 : nf <= 4 ? 1 : 0;
    unsigned eew = nf % 4;
    Instr in = unit(true, eew, 0, kVa + 0x3000 + nf * 5, emul);
    in.nf = nf;
    in.evl = vlmax(in);
    pair(h, in, h.random_operands(in));

    Instr st = strided(true, eew, std::min(20u, vlmax(in)), kVa + 0x9100, -int64_t(nf * in.size()) - 8, emul);
    st.nf = nf;
    pair(h, st, h.random_operands(st));

    Instr ix = indexed(true, nf % 2, eew, nf % 4, 0, kVa + 0xa000, emul, 2);
    ix.nf = nf;
    ix.evl = std::min(30u, vlmax(ix));
    pair(h, ix, index_ops(h, ix, 0x2000, 1));
  }
  return done(h);
});

static Register fof("fault_only_first", "fault-only-first loads, plain and segment: trim above segment 0, trap at 0",
                    [](uint64_t seed) {
  Harness h("fault_only_first", seed);
  world(h);
  hazards(h);
  busy_ports(h);
  uint64_t edge = kVa + 9 * 4096;
  for (unsigned nf : {1u, 3u, 8u}) {
    for (uint64_t back : {0ull, 8ull, 40ull, 200ull, 4ull}) {
      Instr in = unit(false, 3, 0, edge - back, nf == 1 ? 3 : 0);
      in.nf = nf;
      in.fof = true;
      in.evl = vlmax(in);
      add(h, in);
    }
    Instr in = unit(false, 2, 0, edge - 64, nf == 8 ? 0 : 1);
    in.nf = nf;
    in.fof = true;
    in.masked = true;
    in.evl = vlmax(in);
    lsum::Operands ops = h.random_operands(in);
    ops.mask[0] &= 0xfe;
    add(h, in, ops);
  }
  // an error line and a PMP hole trim as well
  Instr in = unit(false, 0, 512, kVa + 14 * 4096 + 0x200);
  in.fof = true;
  add(h, in);
  in.base = kVa + 6 * 4096 + 0x100;
  add(h, in);
  return done(h);
});

static Register whole_register("whole_register", "whole-register loads and stores of 1, 2, 4 and 8 registers",
                               [](uint64_t seed) {
  Harness h("whole_register", seed);
  world(h);
  busy_ports(h);
  for (unsigned emul = 0; emul < 4; ++emul) {
    Instr st = unit(true, 0, 64u << emul, kVa + 0x5000 + emul * 0x40 + 8, emul);
    add(h, st);
    for (unsigned eew = 0; eew < 4; ++eew) add(h, unit(false, eew, (64u << emul) >> eew, st.base, emul));
  }
  return done(h);
});

static Register mask_forms("mask_load_store", "mask loads and stores, evl = ceil(vl / 8)", [](uint64_t seed) {
  Harness h("mask_load_store", seed);
  world(h);
  busy_ports(h);
  for (unsigned vl : {1u, 7u, 8u, 100u, 511u, 512u}) {
    Instr in = unit(true, 0, (vl + 7) / 8, kVa + 0x7000 + vl, 0);
    pair(h, in, h.random_operands(in));
  }
  return done(h);
});

static Register masks_vstart("masks_vstart", "masks, vstart, evl 0, vstart at or above evl, every segment masked off",
                             [](uint64_t seed) {
  Harness h("masks_vstart", seed);
  world(h);
  busy_ports(h);
  for (Form form : {Form::Unit, Form::Strided, Form::IdxUnord, Form::IdxOrd}) {
    for (bool store : {true, false}) {
      for (unsigned variant = 0; variant < 5; ++variant) {
        Instr in = unit(store, 1, 64, kVa + 0x6000 + variant * 0x200, 1);
        in.form = form;
        in.stride = 6;
        in.idx_eew = 1;
        in.idx_emul = 1;
        lsum::Operands ops = in.indexed() ? index_ops(h, in, 0x3000, 2) : h.random_operands(in);
        if (variant == 0) in.evl = 0;
        if (variant == 1) in.vstart = 64;
        if (variant == 2) {
          in.masked = true;
          ops.mask.fill(0);
        }
        if (variant == 3) {
          in.masked = true;
          in.vstart = 13;
        }
        if (variant == 4) in.vstart = 200;
        add(h, in, ops);
      }
    }
  }
  return done(h);
});

static Register faults_translation("fault_translation", "page and access faults of every form, second parts included",
                                   [](uint64_t seed) {
  Harness h("fault_translation", seed);
  world(h);
  hazards(h);
  busy_ports(h);
  for (bool store : {false, true}) {
    add(h, unit(store, 3, 64, kVa + 9 * 4096 - 0x104, 3));
    add(h, unit(store, 3, 64, kVa + 17 * 4096 - 0x44, 3));
    add(h, unit(store, 2, 64, kVa + 25 * 4096 - 2, 3));
    add(h, strided(store, 3, 16, kVa + 9 * 4096 - 0x3000 - 3, 0x400, 1));
    Instr ix = indexed(store, store, 1, 1, 32, kVa + 8 * 4096, 1, 1);
    lsum::Operands ops = index_ops(h, ix, 0x2000, 1);
    set_index(ops, ix, 20, 0x1fff);
    add(h, ix, ops);
    Instr seg = unit(store, 2, 40, kVa + 9 * 4096 - 20 * 12 + 4, 0);
    seg.nf = 3;
    add(h, seg);
  }
  return done(h);
});

static Register faults_pmp("fault_pmp", "PMP denies on every form, first and second parts", [](uint64_t seed) {
  Harness h("fault_pmp", seed);
  world(h);
  hazards(h);
  busy_ports(h);
  uint64_t hole = kVa + 6 * 4096 + 0x200;
  uint64_t split = kVa + 21 * 4096 + 0x7f0;
  for (bool store : {false, true}) {
    add(h, unit(store, 0, 512, hole - 0x100, 3));
    add(h, unit(store, 3, 32, split - 0x7c, 2));
    add(h, strided(store, 2, 16, hole - 5 * 20, 20, 0));
    Instr ix = indexed(store, !store, 3, 1, 16, split - 0x400, 1, 0);
    lsum::Operands ops = index_ops(h, ix, 0x3f8, 1);
    set_index(ops, ix, 9, 0x3fc);
    add(h, ix, ops);
    Instr seg = strided(store, 1, 8, hole - 0x40, 0x10, 0);
    seg.nf = 4;
    add(h, seg);
    add(h, unit(store, 3, 16, kVa + 22 * 4096 + 0x400 - 0x44, 1));
    add(h, strided(store, 2, 8, kVa + 22 * 4096 + 0x400 - 0x2 - 3 * 0x30, 0x30, 0));
  }
  return done(h);
});

static Register faults_response("fault_response", "load response errors on every form", [](uint64_t seed) {
  Harness h("fault_response", seed);
  world(h);
  hazards(h);
  busy_ports(h);
  uint64_t line = kVa + 14 * 4096 + 0x340;
  add(h, unit(false, 0, 512, line - 0x100, 3));
  add(h, unit(false, 3, 16, line - 4 - 64, 1));
  add(h, strided(false, 3, 12, line - 6 * 16 - 2, 16, 0));
  Instr ix = indexed(false, false, 2, 0, 32, line - 0x80, 1, 0);
  add(h, ix, index_ops(h, ix, 0x100, 4));
  ix.form = Form::IdxOrd;
  add(h, ix, index_ops(h, ix, 0x100, 4));
  Instr seg = unit(false, 2, 30, line - 8 * 12 - 4, 0);
  seg.nf = 4;
  add(h, seg);
  return done(h);
});

static Register faults_wrap("fault_wrap", "fields that wrap past the top of the address space", [](uint64_t seed) {
  Harness h("fault_wrap", seed);
  world(h);
  busy_ports(h);
  h.env.map(0xffffffffffffe000ull, kPa + 70 * 4096ull, 2);
  for (bool store : {false, true}) {
    add(h, unit(store, 2, 16, 0xffffffffffffffd2ull, 0));
    add(h, strided(store, 3, 8, 0xffffffffffffffc0ull, 13, 0));
    Instr ix = indexed(store, store, 1, 3, 8, 0xfffffffffffff000ull, 0, 0);
    lsum::Operands ops = index_ops(h, ix, 0xf00, 2);
    set_index(ops, ix, 5, 0xfff);
    add(h, ix, ops);
  }
  return done(h);
});

static Register scalar_order("scalar_ordering", "scalar stores before vector accesses and scalar loads after vector stores",
                             [](uint64_t seed) {
  Harness h("scalar_ordering", seed);
  world(h);
  busy_ports(h);
  h.knobs.scalar_p = 0.2;
  for (unsigned n = 0; n < 12; ++n) {
    uint64_t va = kVa + 0x4000 + n * 0x48;
    h.scalar_store(pa_of(h, va), 8, h.rng.next());
    add(h, unit(false, 0, 64, va - 8, 0));
    add(h, unit(true, 3, 8, va, 0));
    h.scalar_load(pa_of(h, va + 8), 8);
    h.scalar_store(pa_of(h, va + 16), 8, h.rng.next());
  }
  return done(h);
});

// review findings

static Register l1("l1_killed_gather_flush", "kill of a gather whose slow walk traps, then a committed store and a load",
                   [](uint64_t seed) {
  Harness h("l1_killed_gather_flush", seed);
  world(h);
  hazards(h);
  h.knobs.xlate_lat_min = 30;
  h.knobs.xlate_lat_max = 60;
  Instr g = indexed(false, false, 3, 0, 8, kVa + 9 * 4096 - 0x80, 0, 0);
  lsum::Operands ops = index_ops(h, g, 0x78, 8);
  set_index(ops, g, 4, 0x80);
  VecOp *gather = add(h, g, ops);
  add(h, unit(true, 3, 16, kVa + 0x3000, 0));
  add(h, unit(false, 3, 16, kVa + 0x3000, 0));
  h.knobs.commit_p = 0;
  h.start();
  h.run_until([&] { return gather->accepted || h.failed(); }, 200);
  h.hold_dispatch = true;
  h.run_until([&] { return gather->first_beat || h.failed(); }, 2000);
  h.kill_now(gather);
  h.run_until([&] { return gather->killed || h.failed(); }, 100);
  if (!gather->killed) h.fail("the gather was not killed");
  h.knobs.commit_p = 1;
  h.hold_dispatch = false;
  return done(h);
});

static Register l1b("l1_pmp_trap_before_record", "load traps on a PMP deny, a later field walks slowly into a fault",
                    [](uint64_t seed) {
  Harness h("l1_pmp_trap_before_record", seed);
  world(h);
  hazards(h);
  h.knobs.miss_p = 0.3;
  h.knobs.miss_lat = 80;
  VecOp *ld = add(h, strided(false, 3, 20, kVa + 6 * 4096 + 0x200 - 3 * 0x400, 0x400, 1));
  add(h, unit(true, 3, 8, kVa + 0x3000, 0));
  add(h, unit(false, 3, 8, kVa + 0x3000, 0));
  h.knobs.commit_p = 1;
  h.start();
  h.run_until([&] { return ld->accepted || h.failed(); }, 200);

  // the store is the handler's first instruction, sent once the trap is taken
  h.hold_dispatch = true;
  h.run_until([&] { return ld->retired || h.failed(); }, 3000);
  if (ld->cpl.outcome != lsum::Trap) h.fail("the load did not trap");
  h.hold_dispatch = false;
  return done(h);
});

static Register l2a("l2_kill_unsent", "a store waiting for commit and three loads behind it are killed before any beat",
                    [](uint64_t seed) {
  Harness h("l2_kill_unsent", seed);
  world(h);
  h.knobs.commit_p = 0;
  VecOp *st = add(h, unit(true, 3, 64, kVa + 0x1000, 3));
  for (int n = 0; n < 3; ++n) add(h, unit(false, 3, 64, kVa + 0x2000 + n * 0x200, 3));
  for (int n = 0; n < 6; ++n) add(h, unit(n % 2, 2, 32, kVa + 0x5000 + n * 0x100, 1));
  h.hold_dispatch = true;
  h.start();
  h.hold_dispatch = false;
  h.run_until([&] { return h.vec_ops()[3]->accepted || h.failed(); }, 500);
  h.hold_dispatch = true;
  h.run(5);
  h.kill_now(st);
  h.run(2);
  if (!st->killed) h.fail("the store was not killed");
  h.hold_dispatch = false;
  h.knobs.commit_p = 0.6;
  return done(h);
});

static Register l2b("l2_kill_held_beat", "kill while a beat is held by a stalled element port", [](uint64_t seed) {
  Harness h("l2_kill_held_beat", seed);
  world(h);
  VecOp *ld = add(h, unit(false, 0, 512, kVa + 0x1003, 3));
  add(h, unit(false, 3, 64, kVa + 0x4000, 3));
  h.hold_dispatch = true;
  h.knobs.commit_p = 0;
  h.start();
  h.hold_dispatch = false;
  h.run_until([&] { return ld->first_offered || h.failed(); }, 500);
  h.knobs.elem_ready_p = 0;
  h.run(3);
  h.hold_dispatch = true;
  h.kill_now(ld);
  h.run(6);
  if (!ld->killed) h.fail("the load was not killed");
  h.knobs.elem_ready_p = 1;
  h.knobs.commit_p = 0.6;
  h.hold_dispatch = false;
  for (int n = 0; n < 4; ++n) add(h, unit(n % 2, 3, 64, kVa + 0x6000, 3));
  return done(h);
});

static Register l2d("l2_kill_between_beats", "kill in the cycle a middle beat of a gather is taken", [](uint64_t seed) {
  Harness h("l2_kill_between_beats", seed);
  world(h);
  Instr g = indexed(false, false, 3, 3, 64, kVa + 0x1000, 3, 3);
  lsum::Operands ops = h.random_operands(g);
  for (unsigned i = 0; i < 64; ++i) set_index(ops, g, i, i * 192);
  VecOp *gather = h.vec(g, ops);
  h.vec(unit(false, 3, 64, kVa + 0x6000, 3));
  h.knobs.commit_p = 0;
  h.start();
  h.run_until([&] { return gather->accepted || h.failed(); }, 200);
  h.hold_dispatch = true;
  h.run_until([&] { return gather->sent_pos >= 16 || h.failed(); }, 2000);
  h.kill_now(gather);
  h.run(2);
  if (!gather->killed) h.fail("the gather was not killed");
  h.knobs.commit_p = 0.6;
  h.hold_dispatch = false;
  return done(h);
});

static Register l2c("l2_no_active_field", "evl 0, vstart at or above evl and fully masked loads and stores",
                    [](uint64_t seed) {
  Harness h("l2_no_active_field", seed);
  world(h);
  busy_ports(h);
  for (Form form : {Form::Unit, Form::Strided, Form::IdxOrd}) {
    for (bool store : {false, true}) {
      Instr in = unit(store, 2, 0, kVa + 0x2000, 1);
      in.form = form;
      in.stride = 4;
      add(h, in);
      in.evl = 20;
      in.vstart = 20;
      add(h, in);
      in.vstart = 0;
      in.masked = true;
      lsum::Operands ops = h.random_operands(in);
      ops.mask.fill(0);
      for (unsigned i = 0; i < 20; ++i) set_index(ops, in, i, i * 4);
      add(h, in, ops);
    }
  }
  return done(h);
});

static Register l3("l3_tag_reuse_in_flight", "kills with operand data in flight and held register writes, early faults",
                   [](uint64_t seed) {
  Harness h("l3_tag_reuse_in_flight", seed);
  world(h);
  hazards(h);
  busy_ports(h);
  h.knobs.op_lat_min = 10;
  h.knobs.op_lat_max = 30;
  h.knobs.rfwr_ready_p = 0.1;
  h.knobs.kill_p = 0.02;
  h.knobs.mem_lat_max = 90;
  for (int n = 0; n < 30; ++n) {
    Instr g = indexed(n % 3 == 0, false, 3, 3, 64, kVa + 14 * 4096 + 0x300, 3, 3);
    add(h, g, index_ops(h, g, 0x800, 8));
    Instr m = unit(false, 1, 200, kVa + 0x1000 + n * 0x40, 2);
    m.masked = true;
    add(h, m);
  }
  return done(h);
});

static Register l4("l4_late_responses", "response error and PMP deny mid-gather with late responses, and a trim",
                   [](uint64_t seed) {
  Harness h("l4_late_responses", seed);
  world(h);
  hazards(h);
  h.knobs.mem_lat_min = 1;
  h.knobs.mem_lat_max = 120;
  h.knobs.mem_out_of_order = true;
  h.knobs.rfwr_ready_p = 0.5;
  uint64_t err = kVa + 14 * 4096 + 0x340;
  uint64_t hole = kVa + 6 * 4096 + 0x200;
  for (uint64_t target : {err, hole}) {
    Instr g = indexed(false, false, 3, 1, 31, target - 10 * 64, 3, 1);
    lsum::Operands ops = h.random_operands(g);
    for (unsigned i = 0; i < 31; ++i) set_index(ops, g, i, i * 64);
    add(h, g, ops);
    g.form = Form::IdxOrd;
    add(h, g, ops);
  }
  Instr t = unit(false, 3, 64, err - 12 * 8, 3);
  t.fof = true;
  add(h, t);
  return done(h);
});

// Rows of loads with a response error, counted after the run. An early row was first
// offered after the error response with a byte above the error written, which only a row
// whose responses all came before the error may do. A late row holds a field above the
// error and took a response in or after the error cycle, so its bytes there must be kept.
struct ErrorRows {
  unsigned loads = 0;
  unsigned early = 0;
  unsigned late = 0;
};

static void count_error_rows(const VecOp &v, ErrorRows &n) {
  const lsum::Plan &p = v.plan;
  if (v.killed || v.dropped || v.xflushed) return;
  if (p.fault.source != lsum::Source::Response || v.error_cycle == UINT64_MAX) return;
  ++n.loads;
  for (unsigned r = 0; r < lsum::kGroupRegs; ++r) {
    bool above = false, written = false;
    for (const lsum::Field &fd : p.fields) {
      if (fd.row != r || fd.k < p.stop_k) continue;
      above = true;
      for (unsigned b = 0; b < v.in.size(); ++b) written = written || v.written[r * 64 + fd.row_byte + b];
    }
    n.early += written && v.row_writes[r] && v.row_offer[r] > v.error_cycle;
    n.late += above && v.row_response[r] >= v.error_cycle;
  }
}

static Register error_rows("response_error_rows",
                           "gathers and strided segment loads with a late error line, rows answered before and after it",
                           [](uint64_t seed) {
  bool ok = true;
  ErrorRows n;
  const unsigned runs = 32;
  for (unsigned run = 0; run < runs; ++run) {
    Harness h("response_error_rows", seed * runs + run);
    world(h);

    // the error line comes back 12 to 47 cycles after the others, into a slow register port
    h.knobs.mem_lat_min = h.knobs.mem_lat_max = 10;
    h.knobs.mem_error_delay = 12 + 5 * (run / 4);
    h.knobs.rfwr_ready_p = 0.1;
    VecOp *load = nullptr;
    uint64_t base = kVa + 0x2000 + (run % 8) * 0x800 + 8 * (run % 6);
    if (run % 4 == 3) {
      // segments of three bytes, 128 bytes apart, each starting two bytes below a line, so
      // the third field of segment 3 is alone on the error line
      base = kVa + 0x6000 + (run % 8) * 0x400 + 0x3e;
      Instr in = strided(false, 0, 6, base, 0x80, 0);
      in.nf = 3;
      h.env.error_lines.insert(pa_of(h, base + 3 * 0x80 + 2) / 64);
      load = add(h, in);
    } else {
      // a gather of one field a line with the error on field 2, 9 or 20
      Instr in = indexed(false, false, 3, 1, 32, base, 2, 1);
      lsum::Operands ops_in = h.random_operands(in);
      for (unsigned i = 0; i < in.evl; ++i) set_index(ops_in, in, i, i * 64);
      const unsigned error_field[] = {2, 9, 20};
      h.env.error_lines.insert(pa_of(h, base + error_field[run % 4] * 64) / 64);
      load = add(h, in, ops_in);
    }
    ok = done(h) && ok;
    count_error_rows(*load, n);
  }
  std::printf("response_error_rows: %u loads with a response error, %u rows written above it after the error, "
              "%u rows answered in or after it\n",
              n.loads, n.early, n.late);
  return ok && n.early > 0 && n.late > 0;
});

static Register rows("rows_before_record", "every row of multi-row loads written before the completion record",
                     [](uint64_t seed) {
  Harness h("rows_before_record", seed);
  world(h);
  busy_ports(h);
  for (unsigned n = 0; n < 12; ++n) {
    Instr g = indexed(false, true, 0, 0, 125, kVa + 0x200, 2, 1);
    add(h, g, index_ops(h, g, 0x100, 1));
    Instr s = indexed(false, false, 1, 1, 1, kVa + 0x3e0, 0, 2);
    s.nf = 5;
    add(h, s, index_ops(h, s, 0x100, 1));
  }
  return done(h);
});

// Bytes of fields at or above the reported fault still hold the register's old value.
static bool old_bytes_kept(Harness &h, const std::vector<VecOp *> &ops) {
  bool ok = true;
  for (VecOp *v : ops) {
    if (v->killed || v->dropped || v->xflushed) continue;
    if (!v->plan.fault.valid) {
      std::printf("instruction %u: no fault planned\n", v->id);
      ok = false;
      continue;
    }
    unsigned bad = 0;
    for (const lsum::Field &fd : v->plan.fields) {
      if (fd.k < v->plan.stop_k) continue;
      for (unsigned b = 0; b < v->in.size(); ++b) {
        unsigned at = fd.row * lsum::kRegBytes + fd.row_byte + b;
        bad += v->image[at / 64][at % 64] != v->ops.old[at / 64][at % 64];
      }
    }
    if (bad) {
      std::printf("instruction %u (%s): %u bytes at or above field %u changed\n", v->id, v->in.text().c_str(), bad,
                  v->plan.stop_k);
      ok = false;
    }
  }
  (void)h;
  return ok;
}

static Register l15("l15_fault_keeps_old_bytes",
                    "loads whose upper page faults, over buffer rows of earlier loads, and loads flushed behind them",
                    [](uint64_t seed) {
  bool ok = true;
  uint64_t flushes = 0;
  for (unsigned n = 0; n < 8; ++n) {
    Harness h("l15_fault_keeps_old_bytes", seed * 8 + n);
    world(h);
    hazards(h);
    h.knobs.rfwr_ready_p = 0.7;
    h.knobs.commit_p = 0.1;
    h.knobs.op_lat_min = h.knobs.op_lat_max = 16;
    h.knobs.record_delay_max = 40;
    for (unsigned p = 0; p < 4; ++p) add(h, unit(false, 3, 64, kVa + 0x2000 + p * 0x200, 3));
    Instr in = unit(false, n % 4, 0, kVa + 9 * 4096 - 0x100 - 0x40 * (n / 4) - 3 * (n % 2), 3);
    in.evl = vlmax(in);
    VecOp *cut = add(h, in);
    Instr late = unit(false, 3, 64, kVa + 0x5000, 3);
    late.masked = true;
    VecOp *behind = add(h, late);
    ok = done(h) && ok;
    ok = old_bytes_kept(h, {cut}) && ok;
    flushes += behind->xflushed;
  }
  std::printf("l15_fault_keeps_old_bytes: %" PRIu64 " loads flushed behind a faulting one\n", flushes);
  return ok && flushes > 0;
});

static Register l5("l5_coalesced_gather", "gathers of one line with permuted, repeated and masked indices",
                   [](uint64_t seed) {
  Harness h("l5_coalesced_gather", seed);
  world(h);
  const uint64_t perm[] = {12, 0, 4, 8, 28, 16, 20, 24};
  for (unsigned variant = 0; variant < 4; ++variant) {
    for (bool store : {true, false}) {
      Instr g = indexed(store, false, 2, 0, 32, kVa + 0x2040 + variant * 0x100, 0, 0);
      g.masked = variant == 3;
      lsum::Operands ops = h.random_operands(g);
      for (unsigned i = 0; i < 32; ++i) {
        uint64_t v = perm[i % 8] + 32 * ((i / 8) % 2);
        if (variant == 1) v = perm[(i * 3) % 8];
        if (variant == 2) v = (i % 3) * 4;
        set_index(ops, g, i, v);
      }
      add(h, g, ops);
    }
  }
  return done(h);
});

static Register l6("l6_segment_unpack_rate", "segment loads and stores, NF 2, 3, 4 and 8, EEW 8 and 32: fields a cycle",
                   [](uint64_t seed) {
  bool ok = true;
  for (unsigned nf : {2u, 3u, 4u, 8u}) {
    for (unsigned eew : {0u, 2u}) {
      for (bool store : {false, true}) {
        std::string tag = "segment_nf" + std::to_string(nf) + "_eew" + std::to_string(8 << eew) +
                          (store ? "_store" : "_load");
        ok = rate_run(seed, tag, 6, 7.0, [&](Harness &h) {
          uint64_t fields = 0;
          for (unsigned n = 0; fields < 8192; ++n) {
            Instr in = unit(store, eew, 0, kVa + 0x1000 + (n % 8) * 0x400, nf == 2 ? 2 : nf <= 4 ? 1 : 0);
            in.nf = nf;
            in.evl = vlmax(in);
            h.vec(in);
            fields += in.evl * nf;
          }
          return fields;
        }) && ok;
      }
    }
  }
  return ok;
});

static Register l7("l7_store_then_scalar_load", "vector store, then scalar loads and stores on the same line",
                   [](uint64_t seed) {
  Harness h("l7_store_then_scalar_load", seed);
  world(h);
  busy_ports(h);
  h.knobs.scalar_p = 1;
  for (unsigned n = 0; n < 16; ++n) {
    uint64_t va = kVa + 0x8000 + n * 0x100;
    add(h, unit(true, 3, 32, va, 2));
    h.scalar_load(pa_of(h, va + 8 * (n % 32)), 8);
    h.scalar_store(pa_of(h, va + 0x10), 8, h.rng.next());
    add(h, unit(false, 3, 32, va, 2));
  }
  return done(h);
});

static Register l8a("l8_wrap_dclear_above", "scatter with a wrapping field and a D-clear page above it",
                    [](uint64_t seed) {
  Harness h("l8_wrap_dclear_above", seed);
  world(h);
  h.env.map(0xfffffffffffff000ull, kPa + 80 * 4096ull, 1);
  h.env.pages[lsum::vpn(kVa + 3 * 4096)].dirty = false;
  Instr s = indexed(true, false, 3, 3, 8, 0xfffffffffffff000ull, 0, 0);
  lsum::Operands ops = h.random_operands(s);
  for (unsigned i = 0; i < 8; ++i) set_index(ops, s, i, 0x100 * i);
  set_index(ops, s, 3, 0xffc);
  set_index(ops, s, 4, kVa + 3 * 4096 + 0x1000);
  add(h, s, ops);
  return done(h);
});

static Register l8b("l8_segment_store_fault", "stores faulting inside a segment, D of every page compared",
                    [](uint64_t seed) {
  Harness h("l8_segment_store_fault", seed);
  world(h);
  hazards(h);
  h.env.pages[lsum::vpn(kVa + 16 * 4096)].dirty = false;
  h.env.pages[lsum::vpn(kVa + 22 * 4096)].dirty = false;
  Instr s = unit(true, 2, 40, kVa + 17 * 4096 - 5 * 16 - 8, 0);
  s.nf = 4;
  add(h, s);
  Instr p = strided(true, 3, 6, kVa + 21 * 4096 + 0x7f0 - 8 - 2 * 0x400, 0x400, 0);
  p.nf = 4;
  add(h, p);
  add(h, unit(true, 3, 64, kVa + 22 * 4096 - 0x100, 3));
  return done(h);
});

static Register l9("l9_gather_index64_rate", "coalesced gather with 64-bit indices: elements a cycle",
                   [](uint64_t seed) {
  return rate_run(seed, "coalesced_gather", 6, 6.0, [](Harness &h) {
    for (unsigned n = 0; n < 32; ++n) {
      Instr g = indexed(false, false, 3, 3, 64, kVa + 0x1000 + n * 0x200, 3, 3);
      lsum::Operands ops = h.random_operands(g);
      for (unsigned i = 0; i < 64; ++i) set_index(ops, g, i, (i / 8) * 64 + (i % 8) * 8);
      h.vec(g, ops);
    }
    return uint64_t(32 * 64);
  });
});

static bool unit_rate(uint64_t seed, uint64_t misalign, double target, const char *name) {
  bool ok = true;
  for (unsigned eew : {0u, 3u}) {
    for (bool store : {false, true}) {
      std::string tag = std::string(name) + "_eew" + std::to_string(8 << eew) + (store ? "_store" : "_load");
      ok = rate_run(seed, tag, 6, target, [&](Harness &h) {
        for (unsigned n = 0; n < 32; ++n) h.vec(unit(store, eew, 512 >> eew, kVa + 0x1000 + n * 512 + misalign, 3));
        return uint64_t(32 * 512);
      }) && ok;
    }
  }
  return ok;
}

static Register l10a("l10_unit_rate_aligned", "unit-stride loads and stores over 16 KiB, line-aligned: bytes a cycle",
                     [](uint64_t seed) { return unit_rate(seed, 0, 56.0, "l10_unit_rate_aligned"); });

static Register l10b("l10_unit_rate_misaligned", "the same with the base misaligned by 3 bytes",
                     [](uint64_t seed) { return unit_rate(seed, 3, 50.0, "l10_unit_rate_misaligned"); });

static Register l11("l11_tval_refetch", "PMP deny and response error on strided and indexed fields and second parts",
                    [](uint64_t seed) {
  Harness h("l11_tval_refetch", seed);
  world(h);
  hazards(h);
  busy_ports(h);
  uint64_t hole = kVa + 6 * 4096 + 0x200;
  uint64_t split = kVa + 21 * 4096 + 0x7f0;
  uint64_t err = kVa + 14 * 4096 + 0x340;
  for (uint64_t target : {hole, split - 4, err, err - 3}) {
    for (bool store : {false, true}) {
      if (target == err && store) continue;
      add(h, strided(store, 3, 10, target - 7 * 0x48, 0x48, 0));
      Instr ix = indexed(store, store, 3, 2, 12, target - 0x1000, 0, 0);
      lsum::Operands ops = index_ops(h, ix, 0xf00, 8);
      set_index(ops, ix, 7, 0x1000);
      add(h, ix, ops);
    }
  }
  return done(h);
});

static Register l12("l12_reset_mid_traffic", "reset in mid-traffic, then an instruction in the first cycle after it",
                    [](uint64_t seed) {
  Harness h("l12_reset_mid_traffic", seed);
  world(h);
  busy_ports(h);
  Mix mix;
  mix.faults = false;
  mix.ops = 40;
  random_program(h, mix);
  h.start();
  h.run(300 + h.rng.range(0, 200));
  h.knobs.instr_p = 1;
  h.reset(3);
  unsigned first = h.release_cycle;
  VecOp *next = nullptr;
  for (auto &v : h.vec_ops())
    if (!v->accepted && !next) next = v.get();
  h.run(1);
  if (next && !(next->accepted && next->accept_cycle == first))
    h.fail("no instruction accepted in the first cycle after reset");
  h.knobs.instr_p = 0.7;
  random_program(h, mix);
  return done(h);
});

static bool element_rate(uint64_t seed, const char *name, bool stores) {
  bool ok = true;
  for (bool store : {false, true}) {
    if (store && !stores) continue;
    for (Form form : {Form::Strided, Form::IdxUnord, Form::IdxOrd}) {
      static const char *forms[] = {"", "_strided", "_unordered", "_ordered"};
      std::string tag = std::string(name) + forms[unsigned(form)] + (store ? "_store" : "_load");
      ok = rate_run(seed, tag, 20, 0.9, [&](Harness &h) {
        for (unsigned n = 0; n < 32; ++n) {
          if (form == Form::Strided) {
            h.vec(strided(store, 3, 64, kVa + 0x1000 + n * 8, 128, 3));
            continue;
          }
          Instr g = indexed(store, form == Form::IdxOrd, 3, 3, 64, kVa + 0x1000, 3, 3);
          lsum::Operands ops = h.random_operands(g);
          for (unsigned i = 0; i < 64; ++i) set_index(ops, g, i, i * 192 + n * 8);
          h.vec(g, ops);
        }
        return uint64_t(32 * 64);
      }) && ok;
    }
  }
  return ok;
}

static Register l13("l13_strided_rate_20", "strided and indexed loads, one line each, 20-cycle memory: elements a cycle",
                    [](uint64_t seed) { return element_rate(seed, "element_load_rate", false); });

static Register l14("l14_element_rate_lmul8", "strided and indexed loads and stores at LMUL 8: elements a cycle",
                    [](uint64_t seed) { return element_rate(seed, "element_rate", true); });

// latency targets

static Register latency("latency_idle", "idle unit: first register write and first memory write", [](uint64_t seed) {
  Harness h("latency_idle", seed);
  world(h);
  ideal_ports(h, 6);
  VecOp *ld = add(h, unit(false, 3, 8, kVa + 0x1000, 0));
  h.start();
  h.run_until([&] { return ld->retired || h.failed(); }, 2000);
  uint64_t load_lat = h.stats.first_write - ld->accept_cycle;
  VecOp *st = add(h, unit(true, 3, 8, kVa + 0x2000, 0));
  h.run_until([&] { return st->retired || h.failed(); }, 2000);
  uint64_t store_lat = h.stats.first_mem_store - st->commit_cycle;
  bool ok = h.finish();
  std::printf("figure load_latency %" PRIu64 " cycles (target at most 26, 6-cycle memory)\n", load_lat);
  std::printf("figure store_latency %" PRIu64 " cycles (target at most 16)\n", store_lat);
  return ok && load_lat <= 26 && store_lat <= 16;
});

// random traffic

static bool random_run(uint64_t seed, const char *name, double kill_p, unsigned resets, bool faults,
                       bool eager = false, unsigned ops = 300) {
  Harness h(name, seed);
  world(h);
  if (faults) hazards(h);
  busy_ports(h);
  h.knobs.kill_p = kill_p;
  h.knobs.eager_commit = eager;
  if (kill_p > 0) h.knobs.commit_p = 0.2;
  Mix mix;
  mix.faults = faults;
  mix.ops = ops;
  random_program(h, mix);
  h.start();
  for (unsigned r = 0; r < resets && !h.failed(); ++r) {
    h.run(h.rng.range(500, 4000));
    h.reset(unsigned(h.rng.range(1, 6)));
    random_program(h, mix);
  }
  return done(h);
}

static Register random_clean("random", "random programs of every form with back-pressure at every port",
                             [](uint64_t seed) { return random_run(seed, "random", 0, 0, false); });

static Register random_faults("random_faults", "random programs over faulting pages, PMP holes and error lines",
                              [](uint64_t seed) { return random_run(seed, "random_faults", 0, 0, true); });

static Register random_eager("random_eager", "random programs over faults with every instruction committed at once",
                             [](uint64_t seed) { return random_run(seed, "random_eager", 0, 0, true, true); });

static Register random_kill("random_kill", "random programs with kills, traps and faults",
                            [](uint64_t seed) { return random_run(seed, "random_kill", 0.02, 0, true); });

static Register random_reset("random_reset", "random programs with resets under traffic",
                             [](uint64_t seed) { return random_run(seed, "random_reset", 0.005, 4, true); });

static Register random_long("random_long", "long random programs with faults, kills and eager commits",
                            [](uint64_t seed) { return random_run(seed, "random_long", 0.003, 0, true, seed % 2, 3000); });

}  // namespace ltb
