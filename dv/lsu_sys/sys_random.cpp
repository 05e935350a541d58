#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "sys_world.h"

namespace lsys {

namespace {

constexpr unsigned kPages = 40;
constexpr uint64_t kSuperVa = kRandomVa + (2ull << 20);
constexpr uint64_t kSuperPa = 0x200000000ull;

struct RandomWorld {
  System &s;
  std::vector<uint64_t> frames;
  std::vector<int> kind;  // per page: 0 rw, 1 rw with D clear, 2 read-only, 3 unmapped, 4 user, 5 leaf error
  uint64_t twin_root = 0;

  explicit RandomWorld(System &sys) : s(sys) {}

  uint64_t flags_of(int k) const {
    switch (k) {
      case 1: return kRw & ~cvtm::kPteD;
      case 2: return kRo;
      case 4: return kRw | cvtm::kPteU;
      default: return kRw;
    }
  }

  void set_page(unsigned i, int k) {
    uint64_t va = kRandomVa + 4096ull * i;
    uint64_t leaf = s.tables.pte_addr(s.root, va, 0);
    s.ptes.set_error(leaf, false);
    if (k == 3) {
      s.unmap_page(va);
    } else {
      s.map_page(va, frames[i] << 12, flags_of(k));
      if (k == 5) s.ptes.set_error(leaf, true);
    }
    kind[i] = k;
  }

  int random_kind() {
    unsigned p = unsigned(s.rng.range(0, 99));
    return p < 62 ? 0 : p < 74 ? 1 : p < 82 ? 2 : p < 89 ? 3 : p < 95 ? 4 : 5;
  }

  void build() {
    for (unsigned i = 0; i < kPages; ++i) frames.push_back(kFrameBase + 0x4000 + i * 3 + s.rng.range(0, 2));
    for (unsigned i = kPages; i > 1; --i) std::swap(frames[i - 1], frames[s.rng.next() % i]);
    kind.assign(kPages, 0);
    for (unsigned i = 0; i < kPages; ++i) set_page(i, i % 8 == 0 ? 0 : random_kind());

    // a second address space over the same leaf table, so both translate alike
    twin_root = s.tables.new_table();
    uint64_t leaf_table = s.tables.pte_addr(s.root, kRandomVa, 0) >> 12;
    s.tables.link(twin_root, kRandomVa, leaf_table);

    // a 2 MiB page beside the region, in both spaces
    uint64_t super = (kSuperPa >> 2) | kRw;
    s.tables.write(s.tables.pte_addr(s.root, kSuperVa, 1), super);
    s.tables.write(s.tables.pte_addr(twin_root, kSuperVa, 1), super);
    for (unsigned i = 0; i < 512; ++i) s.leaf_of[(kSuperVa >> 12) + i] = 0;

    // pmp holes and erroring lines in pages that stay mapped
    s.env.pmp_deny.push_back({(frames[8] << 12) + 0x100, (frames[8] << 12) + 0x128});
    s.env.pmp_deny.push_back({(frames[16] << 12) + 0x7c0, (frames[16] << 12) + 0x800});
    s.env.error_lines.insert(((frames[24] << 12) + 0x340) / 64);
    s.env.error_lines.insert(((frames[32] << 12) + 0xfc0) / 64);
  }

  // changed pages take effect after a fence that covers them
  // both address spaces use the changed leaves, so each fence covers every ASID
  void remap() {
    bool by_page = s.rng.chance(0.5);
    for (int n = 0; n < 3; ++n) {
      unsigned i = unsigned(s.rng.range(0, kPages - 1));
      if (i % 8 == 0) continue;
      if (s.rng.chance(0.5)) frames[i] = kFrameBase + 0x8000 + s.rng.range(0, 0x3fff);
      set_page(i, random_kind());
      if (by_page) {
        cvtm::Fence f;
        f.rs1_nz = true;
        f.va = kRandomVa + 4096ull * i + s.rng.range(0, 4095);
        s.fence(f);
      }
    }
    if (!by_page) s.fence(cvtm::Fence());
  }
};

lsum::Instr random_instr(Rng &r, lsum::Operands &o) {
  lsum::Instr in;
  unsigned pick = unsigned(r.range(0, 99));
  in.form = pick < 40 ? lsum::Form::Unit : pick < 60 ? lsum::Form::Strided : pick < 80 ? lsum::Form::IdxUnord
                                                                                       : lsum::Form::IdxOrd;
  in.store = r.chance(0.4);
  in.eew = unsigned(r.range(0, 3));
  in.nf = r.chance(0.6) ? 1 : unsigned(r.range(2, 8));
  unsigned max_emul = in.nf == 1 ? 3 : in.nf == 2 ? 2 : in.nf <= 4 ? 1 : 0;
  in.emul = unsigned(r.range(0, max_emul));
  if (in.indexed()) {
    in.idx_eew = unsigned(r.range(0, 3));
    in.idx_emul = unsigned(r.range(0, 3));
  }
  unsigned evl_max = std::min((64u << in.emul) >> in.eew, 512u / in.nf);
  if (in.indexed()) evl_max = std::min(evl_max, (64u << in.idx_emul) >> in.idx_eew);
  in.evl = r.chance(0.04) ? 0 : r.chance(0.3) ? unsigned(r.range(1, std::min(8u, evl_max))) : unsigned(r.range(1, evl_max));
  in.vstart = r.chance(0.85) ? 0 : unsigned(r.range(0, in.evl + 2));
  in.masked = r.chance(0.3);
  in.fof = !in.store && in.form == lsum::Form::Unit && r.chance(0.25);

  // whole-register and mask forms
  if (in.form == lsum::Form::Unit && r.chance(0.12)) {
    in.nf = 1;
    in.masked = false;
    in.fof = false;
    in.vstart = 0;
    if (r.chance(0.5)) {
      in.emul = unsigned(r.range(0, 3));
      if (in.store) in.eew = 0;
      in.evl = (64u << in.emul) >> in.eew;
    } else {
      in.eew = 0;
      in.emul = 0;
      in.evl = unsigned(r.range(1, 64));
    }
  }

  unsigned s = 1u << in.eew;
  in.base = kRandomVa + r.range(0, kPages * 4096 - 1);
  if (r.chance(0.7)) in.base &= ~uint64_t(s - 1);
  if (r.chance(0.03)) in.base = uint64_t(0) - r.range(1, 80);

  static const int64_t strides[] = {0, 8, 64, -64, 72, 4096, -4100, 24};
  if (in.form == lsum::Form::Strided)
    in.stride = r.chance(0.5) ? uint64_t(strides[r.next() % 8]) : uint64_t(int64_t(r.range(0, 600)) - 300);

  for (auto &b : o.mask) b = r.chance(0.1) ? 0xff : uint8_t(r.next());
  for (auto *g : {&o.data, &o.old})
    for (auto &reg : *g)
      for (auto &b : reg) b = uint8_t(r.next());
  unsigned si = 1u << in.idx_eew;
  uint64_t idx_max = si >= 4 ? 6 * 4096 : si == 2 ? 0xffff : 0xff;
  for (unsigned i = 0; i < 512 / si; ++i) {
    uint64_t v = r.range(0, std::min<uint64_t>(idx_max, 6 * 4096));
    if (r.chance(0.7)) v &= ~uint64_t(s - 1);
    if (si == 8 && r.chance(0.01)) v = uint64_t(0) - r.range(1, 64);
    for (unsigned b = 0; b < si; ++b) o.index[(i * si + b) / 64][(i * si + b) % 64] = uint8_t(v >> (8 * b));
  }
  if (in.indexed()) in.base = kRandomVa + r.range(0, (kPages - 7) * 4096);

  // fault-only-first loads that start shortly before a page boundary, to be trimmed there
  if (in.fof && r.chance(0.6)) in.base = kRandomVa + 4096 * r.range(1, kPages - 1) - s * r.range(1, 24);
  if (r.chance(0.1)) in.base = kSuperVa + ((in.base - kRandomVa) * 8) % 0x200000;
  return in;
}

bool random_test(uint64_t seed, const std::string &name, bool pressure) {
  System s(seed, name);
  RandomWorld w(s);
  w.build();
  start(s);
  cvtm::Context home = s.ctx, twin = s.ctx;
  twin.asid = 2;
  twin.root = w.twin_root;

  s.commit_mode = System::Commit::Safe;
  s.commit_delay_max = 3;
  s.mem_lat_min = 1;
  s.mem_lat_max = pressure ? 40 : 12;
  s.mem_any_order = true;
  s.walk_lat_min = 1;
  s.walk_lat_max = 30;
  s.clear_delay_max = 4;
  if (pressure) {
    s.mem_req_ready_p = 0.7;
    s.mem_rsp_valid_p = 0.7;
    s.rfwr_ready_p = 0.6;
    s.cpl_ready_p = 0.6;
    s.opreq_ready_p = 0.7;
    s.opdata_valid_p = 0.6;
    s.walk_ready_p = 0.7;
    s.instr_gap_p = 0.2;
  }

  for (int batch = 0; batch < 25 && !s.stuck(); ++batch) {
    for (int n = 0; n < 40; ++n) {
      lsum::Operands o;
      lsum::Instr in = random_instr(s.rng, o);
      s.issue(in, o);
    }
    while (!s.idle() && !s.stuck()) {
      if (s.rng.chance(0.002)) {
        std::vector<Insn *> open;
        for (const auto &x : s.insns())
          if (x->accepted && !x->retired && !x->killed && !x->committed && x->accept_cycle < s.cycle)
            open.push_back(x.get());
        if (!open.empty()) s.kill(open[s.rng.next() % open.size()]);
      }
      if (s.rng.chance(0.002)) s.context(s.ctx.asid == home.asid ? twin : home, false);
      if (s.rng.chance(0.002)) {
        cvtm::Fence f;
        f.rs1_nz = s.rng.chance(0.5);
        f.va = kRandomVa + s.rng.range(0, kPages * 4096 - 1);
        f.rs2_nz = s.rng.chance(0.5);
        f.asid = s.rng.chance(0.5) ? home.asid : twin.asid;
        s.fence(f);
      }
      s.tick();
      if (s.cycle > 2000000) {
        s.fail("random run did not finish in 2000000 cycles");
        break;
      }
    }
    w.remap();
    s.drain();
    s.refresh_env();
  }
  return s.finish();
}

// a reset of the whole system in mid-traffic, then more traffic on the same tables
bool reset_test(uint64_t seed, const std::string &name) {
  System s(seed, name);
  RandomWorld w(s);
  w.build();
  start(s);
  s.commit_mode = System::Commit::Safe;
  s.mem_lat_min = 1;
  s.mem_lat_max = 20;
  s.mem_any_order = true;
  s.walk_lat_min = 1;
  s.walk_lat_max = 20;
  for (int round = 0; round < 3 && !s.stuck(); ++round) {
    for (int n = 0; n < 30; ++n) {
      lsum::Operands o;
      lsum::Instr in = random_instr(s.rng, o);
      s.issue(in, o);
    }
    s.run(s.rng.range(100, 600));
    s.reset_in_traffic(unsigned(s.rng.range(1, 6)));
  }
  s.drain();
  return s.finish();
}

struct RandomRegs {
  RandomRegs() {
    registry().push_back({"reset_in_traffic", [](uint64_t seed) { return reset_test(seed, "reset_in_traffic"); }});
    registry().push_back({"random", [](uint64_t seed) { return random_test(seed, "random", false); }});
    registry().push_back({"random_pressure", [](uint64_t seed) { return random_test(seed, "random_pressure", true); }});
  }
} random_regs;

}  // namespace

}  // namespace lsys
