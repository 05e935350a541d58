#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vcvt_page_walker_tb.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef TB_SV48
#define TB_SV48 1
#endif
#ifndef TB_NAPOT
#define TB_NAPOT 1
#endif
#ifndef TB_HW_AD
#define TB_HW_AD 1
#endif

namespace {

constexpr bool kSv48 = TB_SV48;
constexpr bool kNapot = TB_NAPOT;
constexpr bool kHwAd = TB_HW_AD;
constexpr int kSlots = 8;
constexpr int kTrks = 16;

// pte fields
constexpr uint64_t kV = 1u << 0;
constexpr uint64_t kR = 1u << 1;
constexpr uint64_t kW = 1u << 2;
constexpr uint64_t kX = 1u << 3;
constexpr uint64_t kU = 1u << 4;
constexpr uint64_t kG = 1u << 5;
constexpr uint64_t kA = 1u << 6;
constexpr uint64_t kD = 1u << 7;
constexpr uint64_t kN = 1ull << 63;
constexpr uint64_t kPpnMask = (1ull << 44) - 1;

constexpr int kModeSv39 = 8;
constexpr int kModeSv48 = 9;
constexpr int kPrivU = 0;
constexpr int kPrivS = 1;

enum Kind { kOk = 0, kPageFault = 1, kAccessFault = 2 };
enum Size { kSize4K = 0, kSize64K = 1, kSize2M = 2, kSize1G = 3, kSize512G = 4 };

uint64_t pte_ppn(uint64_t pte) { return (pte >> 10) & kPpnMask; }
uint64_t make_pte(uint64_t ppn, uint64_t flags) { return ((ppn & kPpnMask) << 10) | flags; }
uint64_t vpn_index(uint64_t vpn, int level) { return (vpn >> (9 * level)) & 511; }

// sv39 addresses keep bits 35:27 of the vpn equal to bit 26
uint64_t sv39_vpn(uint64_t vpn27) {
  vpn27 &= (1ull << 27) - 1;
  return (vpn27 >> 26) ? (vpn27 | (((1ull << 9) - 1) << 27)) : vpn27;
}

int size_bits(int size) {
  switch (size) {
    case kSize64K: return 4;
    case kSize2M: return 9;
    case kSize1G: return 18;
    case kSize512G: return 27;
    default: return 0;
  }
}

uint64_t frame_of(uint64_t ppn, int size, uint64_t vpn) {
  uint64_t mask = (1ull << size_bits(size)) - 1;
  return (ppn & ~mask) | (vpn & mask);
}

struct Ctx {
  int mode = kModeSv39;
  uint16_t asid = 0;
  uint64_t root = 0;
  int priv = kPrivS;
  bool sum = false;
  bool mxr = false;
  int levels() const { return (kSv48 && mode == kModeSv48) ? 4 : 3; }
};

struct Result {
  int kind = kOk;
  uint64_t frame = 0;
  int size = 0;
  int flags = 0;  // r w x u g a d, r in bit 6
};

struct RefWalk {
  Result res;
  uint64_t leaf_addr = 0;
  int reads = 0;
  int updates = 0;
};

struct Memory {
  std::map<uint64_t, uint64_t> words;
  std::set<uint64_t> err;
  uint64_t get(uint64_t addr) const {
    auto it = words.find(addr);
    return it == words.end() ? 0 : it->second;
  }
  void set(uint64_t addr, uint64_t value) { words[addr] = value; }
};

// translation as the privileged specification defines it, with the a/d rules of this unit
RefWalk reference_walk(Memory &mem, uint64_t vpn, const Ctx &ctx, bool grant, bool apply) {
  RefWalk out;
  uint64_t table = ctx.root;
  bool global = false;
  for (int level = ctx.levels() - 1; level >= 0; --level) {
    uint64_t addr = table * 4096 + vpn_index(vpn, level) * 8;
    out.reads++;
    out.leaf_addr = addr;
    if (mem.err.count(addr)) {
      out.res.kind = kAccessFault;
      return out;
    }
    uint64_t pte = mem.get(addr);
    bool v = pte & kV, r = pte & kR, w = pte & kW, x = pte & kX, u = pte & kU;
    bool g = pte & kG, a = pte & kA, d = pte & kD, n = pte & kN;
    uint64_t reserved = (pte >> 54) & 0x7f;
    uint64_t pbmt = (pte >> 61) & 3;
    if (!v || (w && !r) || reserved || pbmt || (n && !kNapot)) {
      out.res.kind = kPageFault;
      return out;
    }
    if (!r && !x) {
      if (d || a || u || n || level == 0) {
        out.res.kind = kPageFault;
        return out;
      }
      global |= g;
      table = pte_ppn(pte);
      continue;
    }
    uint64_t ppn = pte_ppn(pte);
    if (level > 0 && (ppn & ((1ull << (9 * level)) - 1))) {
      out.res.kind = kPageFault;
      return out;
    }
    if (n && (level != 0 || (ppn & 15) != 8)) {
      out.res.kind = kPageFault;
      return out;
    }
    if (kHwAd) {
      bool user_ok = ctx.priv == kPrivU ? u : (!u || ctx.sum);
      bool load_ok = (r || (x && ctx.mxr)) && user_ok;
      bool store_ok = w && user_ok;
      bool set_d = grant && store_ok && !d;
      bool set_a = load_ok && !a;
      if (set_a || set_d) {
        pte |= kA;
        if (set_d) pte |= kD;
        a = true;
        d = pte & kD;
        out.updates++;
        if (apply) mem.set(addr, pte);
      }
    }
    global |= g;
    out.res.kind = kOk;
    out.res.size = level == 0 ? (n ? kSize64K : kSize4K) : level + 1;
    out.res.frame = frame_of(ppn, out.res.size, vpn);
    out.res.flags = (r << 6) | (w << 5) | (x << 4) | (u << 3) | (global << 2) | (a << 1) | d;
    return out;
  }
  out.res.kind = kPageFault;
  return out;
}

std::string coverage_prefix = "coverage";

struct Walk {
  int trk = 0;
  uint64_t vpn = 0;
  int gen = 0;
  bool granted = false;
  RefWalk ref;
  uint64_t start = 0;
};

struct Request {
  int trk;
  uint64_t vpn;
  int gen;
};

struct MemOp {
  int tag;
  uint64_t data;
  bool err;
  uint64_t due;
};

class Bench {
 public:
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vcvt_page_walker_tb> dut;
  std::mt19937_64 rng;
  std::string name;
  uint64_t cycle = 0;
  int errors = 0;

  // environment
  int latency_min = 1;
  int latency_max = 1;
  double mem_ready_rate = 1.0;
  double rsp_ready_rate = 1.0;
  bool in_order = true;
  bool hold_all = false;
  std::set<int> held_tags;

  // memory side
  Memory dut_mem;
  Memory ref_mem;
  std::map<uint64_t, uint64_t> race;
  std::vector<MemOp> inflight;
  bool outstanding[kSlots] = {};
  uint64_t reads = 0;
  uint64_t cas_ops = 0;
  uint64_t cas_lost = 0;
  int max_outstanding = 0;

  // walks
  std::deque<Request> requests;
  bool active[kTrks] = {};
  Walk walks[kTrks];
  std::set<uint64_t> tainted;
  bool have_result[kTrks] = {};
  Result last_result[kTrks];
  uint64_t results = 0;
  uint64_t killed = 0;
  uint64_t last_result_cycle = 0;
  uint64_t first_request_cycle = 0;

  // contexts and controls
  Ctx gen_ctx[2];
  bool tlb_ok[2] = {true, true};
  bool fill_ok[2] = {true, true};
  bool grant_valid = false;
  int grant_trk = 0;
  uint32_t kill_next = 0;
  bool mark_next = false;
  bool mark_asid_valid = false;
  uint16_t mark_asid = 0;
  bool mark_va_valid = false;
  uint64_t mark_vpn = 0;
  uint64_t marks = 0;

  // turnaround
  bool measure_turnaround = false;
  int64_t last_rsp_cycle[kSlots];
  int max_turnaround = 0;

  // stray responses
  int stray_tag = -1;
  uint64_t strays = 0;

  // port history
  bool req_hold = false;
  uint64_t held_req[5] = {};
  bool rsp_hold = false;
  uint64_t held_rsp[5] = {};

  uint64_t next_table = 0x400;

  Bench(const std::string &test_name, uint64_t seed) : rng(seed), name(test_name) {
    context = std::make_unique<VerilatedContext>();
    context->randReset(2);
    context->randSeed(static_cast<int>(seed & 0x7fffffff));
    dut = std::make_unique<Vcvt_page_walker_tb>(context.get());
    for (auto &c : last_rsp_cycle) c = -1;
    gen_ctx[0].mode = kSv48 ? kModeSv48 : kModeSv39;
    gen_ctx[0].asid = 5;
    gen_ctx[0].root = alloc_table();
    gen_ctx[1].mode = kModeSv39;
    gen_ctx[1].asid = 9;
    gen_ctx[1].root = alloc_table();
    reset(4);
  }

  ~Bench() {
    dut->final();
#if VM_COVERAGE
    // each bench has its own context, so each writes its own counts
    std::string file = coverage_prefix + "_" + name + ".dat";
    context->coveragep()->write(file.c_str());
#endif
  }

  void error(const char *format, ...) {
    va_list args;
    va_start(args, format);
    std::fprintf(stderr, "[%s] cycle %llu: ", name.c_str(), static_cast<unsigned long long>(cycle));
    std::vfprintf(stderr, format, args);
    std::fprintf(stderr, "\n");
    va_end(args);
    errors++;
  }

  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }
  uint64_t random(uint64_t lo, uint64_t hi) { return std::uniform_int_distribution<uint64_t>(lo, hi)(rng); }

  uint64_t alloc_table() { return next_table++; }

  void write(uint64_t addr, uint64_t value) {
    dut_mem.set(addr, value);
    ref_mem.set(addr, value);
  }
  void set_err(uint64_t addr) {
    dut_mem.err.insert(addr);
    ref_mem.err.insert(addr);
  }

  // page tables: returns the leaf address, or 0 when the path is taken by another mapping
  uint64_t map(int gen, uint64_t vpn, int level, uint64_t ppn, uint64_t flags,
               uint64_t pointer_flags = 0, bool napot = false) {
    const Ctx &ctx = gen_ctx[gen];
    uint64_t table = ctx.root;
    for (int i = ctx.levels() - 1; i > level; --i) {
      uint64_t addr = table * 4096 + vpn_index(vpn, i) * 8;
      uint64_t pte = ref_mem.get(addr);
      if (pte == 0) {
        pte = make_pte(alloc_table(), kV | pointer_flags);
        write(addr, pte);
      } else if ((pte & ~(kPpnMask << 10)) & ~(kV | kG) || !(pte & kV)) {
        return 0;
      }
      table = pte_ppn(pte);
    }
    uint64_t addr = table * 4096 + vpn_index(vpn, level) * 8;
    if (napot) {
      uint64_t base = table * 4096 + (vpn_index(vpn, 0) & ~15ull) * 8;
      for (int k = 0; k < 16; ++k)
        if (ref_mem.get(base + 8 * k) != 0) return 0;
      for (int k = 0; k < 16; ++k) write(base + 8 * k, make_pte((ppn & ~15ull) | 8, flags | kN));
      return addr;
    }
    if (ref_mem.get(addr) != 0) return 0;
    write(addr, make_pte(ppn, flags));
    return addr;
  }

  uint64_t pte_address(int gen, uint64_t vpn, int level) {
    const Ctx &ctx = gen_ctx[gen];
    uint64_t table = ctx.root;
    for (int i = ctx.levels() - 1; i > level; --i)
      table = pte_ppn(ref_mem.get(table * 4096 + vpn_index(vpn, i) * 8));
    return table * 4096 + vpn_index(vpn, level) * 8;
  }

  void reset(int cycles) {
    // give the asynchronous reset an edge, also at time zero
    dut->rst_ni = 1;
    dut->eval();
    dut->rst_ni = 0;
    dut->eval();
    for (int i = 0; i < cycles; ++i) step();
    dut->rst_ni = 1;
    req_hold = false;
    rsp_hold = false;
  }

  void drive_inputs() {
    dut->req_valid_i = !requests.empty() && dut->rst_ni;
    if (!requests.empty()) {
      dut->req_trk_i = requests.front().trk;
      dut->req_vpn_i = requests.front().vpn;
      dut->req_gen_i = requests.front().gen;
    }
    dut->rsp_ready_i = chance(rsp_ready_rate);
    dut->kill_i = kill_next;
    dut->grant_valid_i = grant_valid;
    dut->grant_trk_i = grant_trk;
    dut->ctx0_mode_i = gen_ctx[0].mode;
    dut->ctx0_asid_i = gen_ctx[0].asid;
    dut->ctx0_root_i = gen_ctx[0].root;
    dut->ctx0_priv_i = gen_ctx[0].priv;
    dut->ctx0_sum_i = gen_ctx[0].sum;
    dut->ctx0_mxr_i = gen_ctx[0].mxr;
    dut->ctx1_mode_i = gen_ctx[1].mode;
    dut->ctx1_asid_i = gen_ctx[1].asid;
    dut->ctx1_root_i = gen_ctx[1].root;
    dut->ctx1_priv_i = gen_ctx[1].priv;
    dut->ctx1_sum_i = gen_ctx[1].sum;
    dut->ctx1_mxr_i = gen_ctx[1].mxr;
    dut->gen_tlb_ok_i = tlb_ok[0] | (tlb_ok[1] << 1);
    dut->gen_fill_ok_i = fill_ok[0] | (fill_ok[1] << 1);
    dut->fence_mark_i = mark_next;
    dut->fence_asid_valid_i = mark_asid_valid;
    dut->fence_asid_i = mark_asid;
    dut->fence_va_valid_i = mark_va_valid;
    dut->fence_vpn_i = mark_vpn;
    dut->mem_req_ready_i = chance(mem_ready_rate);

    // one response a cycle, the oldest or any that is due
    dut->mem_rsp_valid_i = 0;
    pick = -1;
    if (stray_tag >= 0) {
      dut->mem_rsp_valid_i = 1;
      dut->mem_rsp_tag_i = stray_tag;
      dut->mem_rsp_data_i = 0x123456789abcdefull;
      dut->mem_rsp_err_i = 0;
      return;
    }
    std::vector<int> due;
    for (size_t i = 0; i < inflight.size(); ++i) {
      const MemOp &op = inflight[i];
      if (op.due <= cycle && !hold_all && !held_tags.count(op.tag)) due.push_back(static_cast<int>(i));
    }
    if (!due.empty()) {
      pick = in_order ? due.front() : due[random(0, due.size() - 1)];
      dut->mem_rsp_valid_i = 1;
      dut->mem_rsp_tag_i = inflight[pick].tag;
      dut->mem_rsp_data_i = inflight[pick].data;
      dut->mem_rsp_err_i = inflight[pick].err;
    }
  }

  int pick = -1;

  void sample_outputs() {
    bool in_reset = !dut->rst_ni;
    if (in_reset) {
      if (dut->req_ready_o || dut->rsp_valid_o || dut->mem_req_valid_o || dut->mem_rsp_ready_o)
        error("ready or valid output high during reset");
      return;
    }

    if (mark_next && (dut->req_ready_o || dut->mem_rsp_ready_o))
      error("walk start or memory response allowed in the mark cycle");

    // held walk result
    if (rsp_hold) {
      bool dropped = (kill_next >> held_rsp[0]) & 1;
      uint64_t now[5] = {dut->rsp_trk_o, dut->rsp_kind_o, dut->rsp_ppn_o, dut->rsp_psize_o, dut->rsp_flags_o};
      if (!dropped && !dut->rsp_valid_o) error("walk result withdrawn before ready");
      for (int i = 0; i < 5; ++i)
        if (now[i] != held_rsp[i]) error("walk result changed before ready");
    }

    // held memory request
    if (req_hold) {
      uint64_t now[5] = {dut->mem_req_tag_o, dut->mem_req_cas_o, dut->mem_req_addr_o, dut->mem_req_cmp_o,
                         dut->mem_req_swap_o};
      if (!dut->mem_req_valid_o) error("memory request withdrawn before ready");
      for (int i = 0; i < 5; ++i)
        if (now[i] != held_req[i]) error("memory request changed before ready");
    }

    // walk request
    if (dut->req_valid_i && dut->req_ready_o) {
      Request r = requests.front();
      requests.pop_front();
      if (active[r.trk]) error("testbench sent a second walk for trk %d", r.trk);
      Walk &w = walks[r.trk];
      w.trk = r.trk;
      w.vpn = r.vpn;
      w.gen = r.gen;
      w.granted = grant_valid && grant_trk == r.trk;
      w.ref = reference_walk(ref_mem, r.vpn, gen_ctx[r.gen], w.granted, true);
      w.start = cycle;
      active[r.trk] = true;
      if (first_request_cycle == 0) first_request_cycle = cycle;
    }

    // walk result
    if (dut->rsp_valid_o && dut->rsp_ready_i) {
      int trk = dut->rsp_trk_o;
      Result got;
      got.kind = dut->rsp_kind_o;
      got.size = dut->rsp_psize_o;
      got.flags = dut->rsp_flags_o;
      if ((kill_next >> trk) & 1) error("result delivered for trk %d in its kill cycle", trk);
      if (!active[trk]) {
        error("result for trk %d with no walk", trk);
      } else {
        const Walk &w = walks[trk];
        got.frame = frame_of(dut->rsp_ppn_o, got.size, w.vpn);
        const Result &exp = w.ref.res;
        bool match = got.kind == exp.kind && !dut->rsp_bare_o;
        if (match && exp.kind == kOk)
          match = got.size == exp.size && got.flags == exp.flags && got.frame == exp.frame;
        if (!match)
          error("trk %d vpn %09llx: got kind %d size %d flags %02x frame %011llx, expected kind %d size %d flags %02x "
                "frame %011llx",
                trk, static_cast<unsigned long long>(w.vpn), got.kind, got.size, got.flags,
                static_cast<unsigned long long>(got.frame), exp.kind, exp.size, exp.flags,
                static_cast<unsigned long long>(exp.frame));
        active[trk] = false;
        have_result[trk] = true;
        last_result[trk] = got;
        results++;
        last_result_cycle = cycle;
      }
    }
    rsp_hold = dut->rsp_valid_o && !dut->rsp_ready_i;
    if (rsp_hold) {
      uint64_t now[5] = {dut->rsp_trk_o, dut->rsp_kind_o, dut->rsp_ppn_o, dut->rsp_psize_o, dut->rsp_flags_o};
      for (int i = 0; i < 5; ++i) held_rsp[i] = now[i];
    }

    // kills, after a request accepted in the same cycle
    for (int trk = 0; trk < kTrks; ++trk) {
      if (((kill_next >> trk) & 1) && active[trk]) {
        active[trk] = false;
        killed++;
        if (walks[trk].ref.res.kind == kOk) tainted.insert(walks[trk].ref.leaf_addr);
      }
    }

    // memory request
    if (dut->mem_req_valid_o && dut->mem_req_ready_i) {
      int tag = dut->mem_req_tag_o;
      uint64_t addr = dut->mem_req_addr_o;
      if (tag >= kSlots || outstanding[tag]) error("request on tag %d with a request outstanding", tag);
      if (addr & 7) error("unaligned pte address %llx", static_cast<unsigned long long>(addr));
      if (measure_turnaround && last_rsp_cycle[tag] >= 0) {
        int gap = static_cast<int>(cycle - last_rsp_cycle[tag]);
        if (gap > max_turnaround) max_turnaround = gap;
      }
      last_rsp_cycle[tag] = -1;
      MemOp op{tag, 0, false, cycle + random(latency_min, latency_max)};
      if (dut_mem.err.count(addr)) {
        op.err = true;
      } else if (dut->mem_req_cas_o) {
        uint64_t cmp = dut->mem_req_cmp_o, swap = dut->mem_req_swap_o;
        if (!kHwAd) error("compare-and-swap without the a/d build option");
        if ((swap & ~cmp) & ~(kA | kD)) error("compare-and-swap changes more than A and D");
        if (!(swap & kA)) error("compare-and-swap without A");
        cas_ops++;
        op.data = dut_mem.get(addr);
        if (op.data == cmp)
          dut_mem.set(addr, swap);
        else
          cas_lost++;
      } else {
        reads++;
        op.data = dut_mem.get(addr);
        auto it = race.find(addr);
        if (it != race.end()) {
          dut_mem.set(addr, it->second);
          race.erase(it);
        }
      }
      outstanding[tag] = true;
      inflight.push_back(op);
      int count = 0;
      for (bool o : outstanding) count += o;
      if (count > max_outstanding) max_outstanding = count;
    }
    req_hold = dut->mem_req_valid_o && !dut->mem_req_ready_i;
    if (req_hold) {
      uint64_t now[5] = {dut->mem_req_tag_o, dut->mem_req_cas_o, dut->mem_req_addr_o, dut->mem_req_cmp_o,
                         dut->mem_req_swap_o};
      for (int i = 0; i < 5; ++i) held_req[i] = now[i];
    }

    // memory response
    if (dut->mem_rsp_valid_i && dut->mem_rsp_ready_o) {
      if (stray_tag >= 0) {
        strays++;
      } else if (pick >= 0) {
        int tag = inflight[pick].tag;
        outstanding[tag] = false;
        last_rsp_cycle[tag] = static_cast<int64_t>(cycle);
        inflight.erase(inflight.begin() + pick);
      }
    }
  }

  void step() {
    dut->clk_i = 0;
    drive_inputs();
    dut->eval();
    sample_outputs();
    if (mark_next) marks++;
    kill_next = 0;
    mark_next = false;
    stray_tag = -1;
    dut->clk_i = 1;
    dut->eval();
    context->timeInc(1);
    cycle++;
    if (context->gotError() || context->gotFinish()) {
      error("simulation stopped by an assertion");
      std::exit(1);
    }
  }

  bool busy() const {
    if (!requests.empty() || !inflight.empty()) return true;
    for (bool a : active)
      if (a) return true;
    return false;
  }

  void drain(uint64_t limit = 20000) {
    uint64_t end = cycle + limit;
    while (busy() && cycle < end) step();
    if (busy()) error("walks did not finish within %llu cycles", static_cast<unsigned long long>(limit));
    for (int i = 0; i < 4; ++i) step();
  }

  void kill(uint32_t mask) { kill_next |= mask; }

  void fence(bool asid_valid, uint16_t asid, bool va_valid, uint64_t vpn, uint32_t kill_mask) {
    mark_next = true;
    mark_asid_valid = asid_valid;
    mark_asid = asid;
    mark_va_valid = va_valid;
    mark_vpn = vpn;
    kill_next |= kill_mask;
  }

  // the mask the tracker would send with a fence
  uint32_t fence_kills(bool asid_valid, uint16_t asid) const {
    uint32_t mask = 0;
    for (int trk = 0; trk < kTrks; ++trk)
      if (active[trk] && (!asid_valid || gen_ctx[walks[trk].gen].asid == asid)) mask |= 1u << trk;
    return mask;
  }

  Result walk(int trk, uint64_t vpn, int gen, uint64_t *walk_reads = nullptr, uint64_t *walk_cas = nullptr) {
    uint64_t reads_before = reads, cas_before = cas_ops;
    have_result[trk] = false;
    requests.push_back({trk, vpn, gen});
    drain();
    if (!have_result[trk]) error("no result for trk %d vpn %09llx", trk, static_cast<unsigned long long>(vpn));
    if (walk_reads) *walk_reads = reads - reads_before;
    if (walk_cas) *walk_cas = cas_ops - cas_before;
    return last_result[trk];
  }

  void expect_reads(int trk, uint64_t vpn, int gen, uint64_t expected, const char *what) {
    uint64_t n = 0;
    walk(trk, vpn, gen, &n);
    if (n != expected)
      error("%s: vpn %09llx took %llu reads, expected %llu", what, static_cast<unsigned long long>(vpn),
            static_cast<unsigned long long>(n), static_cast<unsigned long long>(expected));
  }

  // memory must match the model, except a/d on leaves of abandoned walks
  void compare_memory() {
    // a racing write whose leaf no walk read still lands
    for (auto &kv : race) dut_mem.set(kv.first, kv.second);
    race.clear();
    for (uint64_t addr : tainted) {
      uint64_t d = dut_mem.get(addr), r = ref_mem.get(addr);
      if ((d ^ r) & ~(kA | kD)) error("abandoned leaf %llx differs beyond A/D", static_cast<unsigned long long>(addr));
      if ((d & ~r) & (kA | kD)) error("abandoned leaf %llx has A/D the model never set", static_cast<unsigned long long>(addr));
      ref_mem.set(addr, d);
    }
    tainted.clear();
    std::set<uint64_t> addrs;
    for (auto &kv : dut_mem.words) addrs.insert(kv.first);
    for (auto &kv : ref_mem.words) addrs.insert(kv.first);
    for (uint64_t addr : addrs) {
      if (dut_mem.get(addr) != ref_mem.get(addr))
        error("memory %llx: %016llx, model %016llx", static_cast<unsigned long long>(addr),
              static_cast<unsigned long long>(dut_mem.get(addr)), static_cast<unsigned long long>(ref_mem.get(addr)));
    }
  }
};

int total_errors = 0;

void finish(Bench &b) {
  b.compare_memory();
  std::printf("%-22s %s  cycles %6llu walks %5llu reads %6llu cas %4llu lost %3llu killed %3llu marks %3llu\n",
              b.name.c_str(), b.errors ? "FAIL" : "pass", static_cast<unsigned long long>(b.cycle),
              static_cast<unsigned long long>(b.results), static_cast<unsigned long long>(b.reads),
              static_cast<unsigned long long>(b.cas_ops), static_cast<unsigned long long>(b.cas_lost),
              static_cast<unsigned long long>(b.killed), static_cast<unsigned long long>(b.marks));
  total_errors += b.errors;
}

uint64_t data_ppn(Bench &b, int level) {
  uint64_t ppn = b.random(0x10000, (1ull << 40) - 1);
  return ppn & ~((1ull << (9 * level)) - 1);
}

uint64_t vpn_for(Bench &b, int gen, uint64_t raw) {
  return b.gen_ctx[gen].levels() == 4 ? (raw & ((1ull << 36) - 1)) : sv39_vpn(raw);
}

// every page size in both modes, with random permissions and a/d
void test_page_sizes(uint64_t seed) {
  Bench b("page_sizes", seed);
  for (int gen = 0; gen < 2; ++gen) {
    int levels = b.gen_ctx[gen].levels();
    for (int level = 0; level < levels; ++level) {
      for (int napot = 0; napot <= (level == 0 && kNapot ? 1 : 0); ++napot) {
        for (int k = 0; k < 12; ++k) {
          uint64_t vpn = vpn_for(b, gen, b.random(0, (1ull << 36) - 1));
          uint64_t flags = kV | (b.chance(0.5) ? kA : 0) | (b.chance(0.3) ? kD : 0) | (b.chance(0.3) ? kG : 0);
          switch (b.random(0, 3)) {
            case 0: flags |= kR; break;
            case 1: flags |= kR | kW; break;
            case 2: flags |= kX; break;
            default: flags |= kR | kW | kX; break;
          }
          if (b.chance(0.3)) flags |= kU;
          uint64_t leaf = b.map(gen, vpn, level, data_ppn(b, napot ? 0 : level), flags, b.chance(0.2) ? kG : 0,
                                napot != 0);
          if (!leaf) continue;
          uint64_t offset = b.random(0, (1ull << (napot ? 4 : 9 * level)) - 1);
          b.walk(k % kTrks, vpn ^ offset, gen);
        }
      }
    }
  }
  finish(b);
}

// every fault encoding at every level where it applies
void test_faults(uint64_t seed) {
  Bench b("faults", seed);
  int trk = 0;
  auto next_trk = [&]() { return trk = (trk + 1) % kTrks; };
  for (int gen = 0; gen < 2; ++gen) {
    int levels = b.gen_ctx[gen].levels();
    // flush first, so an earlier walk's cached pointer does not hide a changed one
    auto expect_kind = [&](uint64_t vpn, int kind, const char *what, int level) {
      b.fence(false, 0, false, 0, 0);
      b.step();
      Result r = b.walk(next_trk(), vpn, gen);
      if (r.kind != kind) b.error("%s at level %d: kind %d, expected %d", what, level, r.kind, kind);
    };
    // leaf encodings
    for (int level = 0; level < levels; ++level) {
      struct Case {
        const char *what;
        uint64_t set;
        uint64_t clear;
        int kind;
      };
      std::vector<Case> cases = {
          {"valid clear", 0, kV, kPageFault},
          {"write without read", kW, kR | kX, kPageFault},
          {"write execute without read", kW | kX, kR, kPageFault},
          {"pbmt 61", 1ull << 61, 0, kPageFault},
          {"pbmt 62", 1ull << 62, 0, kPageFault},
          {"n above level 0", kN, 0, level == 0 ? -1 : kPageFault},
      };
      for (int bit = 54; bit <= 60; ++bit) cases.push_back({"reserved bit", 1ull << bit, 0, kPageFault});
      for (const Case &c : cases) {
        if (c.kind < 0) continue;
        uint64_t vpn = vpn_for(b, gen, b.random(0, (1ull << 36) - 1));
        uint64_t flags = (kV | kR | kW | kA | kD | c.set) & ~c.clear;
        if (!b.map(gen, vpn, level, data_ppn(b, level), flags)) continue;
        expect_kind(vpn, c.kind, c.what, level);
      }
      if (level > 0) {
        for (int bit : {0, 9 * level - 1}) {
          uint64_t vpn = vpn_for(b, gen, b.random(0, (1ull << 36) - 1));
          if (!b.map(gen, vpn, level, data_ppn(b, level) | (1ull << bit), kV | kR | kA)) continue;
          expect_kind(vpn, kPageFault, "misaligned superpage", level);
        }
      }
    }
    // napot encodings at level 0
    for (uint64_t low : {0ull, 1ull, 4ull, 9ull, 12ull, 8ull}) {
      uint64_t vpn = vpn_for(b, gen, b.random(0, (1ull << 36) - 1));
      uint64_t leaf = b.map(gen, vpn, 0, 0, kV | kR | kA);
      if (!leaf) continue;
      b.write(leaf, make_pte(data_ppn(b, 1) | low, kV | kR | kA | kN));
      expect_kind(vpn, (low == 8 && kNapot) ? kOk : kPageFault, "napot encoding", 0);
    }
    // pointer encodings
    for (int level = 1; level < levels; ++level) {
      for (uint64_t bad : {kA, kD, kU, kN, uint64_t{1} << 61, uint64_t{1} << 57, kW}) {
        uint64_t vpn = vpn_for(b, gen, b.random(0, (1ull << 36) - 1));
        if (!b.map(gen, vpn, 0, data_ppn(b, 0), kV | kR | kA)) continue;
        uint64_t addr = b.pte_address(gen, vpn, level);
        uint64_t good = b.ref_mem.get(addr);
        b.write(addr, good | bad);
        expect_kind(vpn, kPageFault, "pointer encoding", level);
        b.write(addr, good);
      }
      uint64_t vpn = vpn_for(b, gen, b.random(0, (1ull << 36) - 1));
      if (b.map(gen, vpn, 0, data_ppn(b, 0), kV | kR | kA)) {
        uint64_t addr = b.pte_address(gen, vpn, level);
        uint64_t good = b.ref_mem.get(addr);
        b.write(addr, good & ~kV);
        expect_kind(vpn, kPageFault, "pointer valid clear", level);
        b.write(addr, good);
      }
    }
    // pointer at level 0
    {
      uint64_t vpn = vpn_for(b, gen, b.random(0, (1ull << 36) - 1));
      if (b.map(gen, vpn, 0, b.alloc_table(), kV)) expect_kind(vpn, kPageFault, "pointer at level 0", 0);
    }
    // access errors
    for (int level = 0; level < levels; ++level) {
      uint64_t vpn = vpn_for(b, gen, b.random(0, (1ull << 36) - 1));
      if (!b.map(gen, vpn, 0, data_ppn(b, 0), kV | kR | kA)) continue;
      uint64_t addr = b.pte_address(gen, vpn, level);
      b.set_err(addr);
      expect_kind(vpn, kAccessFault, "access error", level);
      b.dut_mem.err.erase(addr);
      b.ref_mem.err.erase(addr);
    }
  }
  finish(b);
}

// a/d updates, permissions before the update, grants and lost races
void test_access_dirty(uint64_t seed) {
  Bench b("access_dirty", seed);
  const int gen = 0;
  int trk = 0;
  auto fresh = [&](int level, uint64_t flags, uint64_t *leaf) {
    for (;;) {
      uint64_t vpn = vpn_for(b, gen, b.random(0, (1ull << 36) - 1));
      *leaf = b.map(gen, vpn, level, data_ppn(b, level), flags);
      if (*leaf) return vpn;
    }
  };
  struct Case {
    const char *what;
    uint64_t flags;
    int priv;
    bool sum;
    bool mxr;
    bool grant;
    uint64_t want;  // a/d after the walk with the update built
  };
  const Case cases[] = {
      {"load sets A", kV | kR, kPrivS, false, false, false, kA},
      {"store grant sets A and D", kV | kR | kW, kPrivS, false, false, true, kA | kD},
      {"grant sets D on accessed", kV | kR | kW | kA, kPrivS, false, false, true, kA | kD},
      {"no grant leaves D", kV | kR | kW | kA, kPrivS, false, false, false, kA},
      {"grant without W", kV | kR | kA, kPrivS, false, false, true, kA},
      {"grant without W sets A", kV | kR, kPrivS, false, false, true, kA},
      {"user page without SUM", kV | kR | kW | kU, kPrivS, false, false, true, 0},
      {"user page with SUM", kV | kR | kW | kU, kPrivS, true, false, true, kA | kD},
      {"user mode on supervisor page", kV | kR | kW, kPrivU, false, false, true, 0},
      {"user mode on user page", kV | kR | kU, kPrivU, false, false, false, kA},
      {"execute only without MXR", kV | kX, kPrivS, false, false, false, 0},
      {"execute only with MXR", kV | kX, kPrivS, false, true, false, kA},
      {"already accessed and dirty", kV | kR | kW | kA | kD, kPrivS, false, false, true, kA | kD},
  };
  for (int level = 0; level < b.gen_ctx[gen].levels(); ++level) {
    for (const Case &c : cases) {
      b.gen_ctx[gen].priv = c.priv;
      b.gen_ctx[gen].sum = c.sum;
      b.gen_ctx[gen].mxr = c.mxr;
      trk = (trk + 1) % kTrks;
      b.grant_valid = c.grant || b.chance(0.5);
      b.grant_trk = c.grant ? trk : (trk + 1) % kTrks;
      uint64_t leaf;
      uint64_t vpn = fresh(level, c.flags, &leaf);
      uint64_t cas = 0;
      b.walk(trk, vpn, gen, nullptr, &cas);
      uint64_t ad = b.dut_mem.get(leaf) & (kA | kD);
      uint64_t want = kHwAd ? (c.want | (c.flags & (kA | kD))) : (c.flags & (kA | kD));
      uint64_t want_cas = want != (c.flags & (kA | kD)) ? 1 : 0;
      if (ad != want || cas != want_cas)
        b.error("%s at level %d: A/D %llx after %llu CAS, expected %llx after %llu", c.what, level,
                static_cast<unsigned long long>(ad), static_cast<unsigned long long>(cas),
                static_cast<unsigned long long>(want), static_cast<unsigned long long>(want_cas));
    }
  }
  b.gen_ctx[gen].priv = kPrivS;
  b.gen_ctx[gen].sum = false;
  b.gen_ctx[gen].mxr = false;

  // lost races: the value seen by the compare-and-swap differs from the value read
  if (kHwAd) {
    struct Race {
      const char *what;
      uint64_t before;
      bool grant;
      int variant;
      uint64_t cas;
    };
    const Race races[] = {
        {"A set elsewhere", kV | kR | kW, false, 0, 1},
        {"new frame", kV | kR | kW, false, 1, 2},
        {"invalidated", kV | kR | kW, false, 2, 1},
        {"write revoked before D", kV | kR | kW | kA, true, 3, 1},
        {"D set elsewhere", kV | kR | kW | kA, true, 4, 1},
        {"becomes a pointer", kV | kR, false, 5, 1},
        {"user page appears", kV | kR, false, 6, 1},
    };
    for (int level = 0; level < b.gen_ctx[gen].levels(); ++level) {
      for (const Race &r : races) {
        if (r.variant == 5 && level == 0) continue;
        trk = (trk + 1) % kTrks;
        b.grant_valid = r.grant;
        b.grant_trk = trk;
        uint64_t leaf;
        uint64_t vpn = fresh(level, r.before, &leaf);
        uint64_t v0 = b.ref_mem.get(leaf), v1 = v0;
        switch (r.variant) {
          case 0: v1 = v0 | kA; break;
          case 1: v1 = make_pte(data_ppn(b, level), r.before); break;
          case 2: v1 = v0 & ~kV; break;
          case 3: v1 = v0 & ~kW; break;
          case 4: v1 = v0 | kD; break;
          case 5: {
            uint64_t table = b.alloc_table();
            v1 = make_pte(table, kV);
            uint64_t below = table * 4096 + vpn_index(vpn, level - 1) * 8;
            b.write(below, make_pte(data_ppn(b, level - 1), kV | kR | kA));
            break;
          }
          default: v1 = v0 | kU; break;
        }
        b.ref_mem.set(leaf, v1);
        b.race[leaf] = v1;
        uint64_t cas = 0;
        b.walk(trk, vpn, gen, nullptr, &cas);
        if (cas != r.cas)
          b.error("race '%s' at level %d: %llu CAS, expected %llu", r.what, level, static_cast<unsigned long long>(cas),
                  static_cast<unsigned long long>(r.cas));
        if (!b.race.empty()) b.error("race '%s' at level %d never read", r.what, level);
      }
    }
  }
  b.grant_valid = false;
  finish(b);
}

// walk cache hits at each level, fills, context checks and every fence form
void test_walk_cache(uint64_t seed) {
  const int gen = 0;
  const int top = kSv48 ? 3 : 2;
  const int levels = top + 1;
  // va at each sharing distance from the first one
  auto setup = [&](Bench &b, uint64_t *va, uint64_t root_flags) {
    uint64_t base = vpn_for(b, gen, 0x0123456789ull & ((1ull << 36) - 1));
    va[0] = base;
    va[1] = base ^ 0x5;               // same 2 MiB
    va[2] = base ^ (0x3ull << 9);     // same 1 GiB
    va[3] = vpn_for(b, gen, base ^ (0x3ull << 18));  // same 512 GiB or top entry
    va[4] = vpn_for(b, gen, kSv48 ? base ^ (0x7ull << 27) : base ^ (0x1full << 18));  // elsewhere
    for (int i = 0; i < 5; ++i) b.map(gen, va[i], 0, data_ppn(b, 0), kV | kR | kA, i == 0 ? root_flags : 0);
  };
  {
    Bench b("walk_cache_levels", seed);
    uint64_t va[5];
    setup(b, va, 0);
    b.expect_reads(0, va[0], gen, levels, "cold walk");
    b.expect_reads(1, va[1], gen, 1, "hit at level 1");
    b.expect_reads(2, va[2], gen, 2, "hit at level 2");
    if (kSv48) b.expect_reads(3, va[3], gen, 3, "hit at level 3");
    b.expect_reads(4, va[4], gen, kSv48 ? 4 : 3, "miss");
    b.tlb_ok[gen] = false;
    b.expect_reads(5, va[1], gen, levels, "lookup without tlb_ok");
    b.tlb_ok[gen] = true;
    b.gen_ctx[1] = b.gen_ctx[0];
    b.gen_ctx[1].asid = 6;
    b.expect_reads(6, va[1], 1, levels, "other asid");
    b.expect_reads(6, va[1], 1, 1, "other asid after its own fill");
    finish(b);
  }
  if (kSv48) {
    // one asid in both modes shares no entry, even where the prefixes agree
    Bench b("walk_cache_mode", seed + 3);
    uint64_t vpn = 0xa1234;
    b.gen_ctx[1].asid = b.gen_ctx[0].asid;
    b.map(0, vpn, 0, data_ppn(b, 0), kV | kR | kA);
    b.map(1, vpn ^ 1, 0, data_ppn(b, 0), kV | kR | kA);
    b.expect_reads(0, vpn, 0, 4, "sv48 cold walk");
    b.expect_reads(1, vpn ^ 1, 1, 3, "sv39 walk beside sv48 entries");
    b.expect_reads(2, vpn ^ 2, 0, 1, "sv48 walk beside sv39 entries");
    finish(b);
  }
  {
    Bench b("walk_cache_no_fill", seed + 1);
    uint64_t va[5];
    setup(b, va, 0);
    b.fill_ok[gen] = false;
    b.expect_reads(0, va[0], gen, levels, "cold walk");
    b.expect_reads(1, va[1], gen, levels, "after a walk without fill_ok");
    b.fill_ok[gen] = true;
    b.expect_reads(1, va[1], gen, levels, "first walk with fill_ok");
    b.expect_reads(2, va[0], gen, 1, "after the fill");
    finish(b);
  }
  {
    Bench b("walk_cache_global", seed + 2);
    uint64_t va[5];
    setup(b, va, kG);
    b.expect_reads(0, va[0], gen, levels, "cold walk");
    b.gen_ctx[1] = b.gen_ctx[0];
    b.gen_ctx[1].asid = 6;
    b.expect_reads(1, va[1], 1, 1, "global entry for another asid");
    b.fence(true, 5, false, 0, 0);
    b.step();
    b.expect_reads(2, va[1], gen, 1, "global entry after an asid fence");
    b.fence(false, 0, false, 0, 0);
    b.step();
    b.expect_reads(3, va[1], gen, levels, "global entry after a flush");
    finish(b);
  }
  struct Form {
    const char *what;
    bool asid_valid;
    uint16_t asid;
    int va;  // -1: no address
    uint64_t global;
    uint64_t reads_va1;
    int probe;
    uint64_t reads_probe;
  };
  const Form forms[] = {
      {"flush all", false, 0, -1, 0, static_cast<uint64_t>(levels), -1, 0},
      {"asid", true, 5, -1, 0, static_cast<uint64_t>(levels), -1, 0},
      {"other asid", true, 6, -1, 0, 1, -1, 0},
      {"asid on a global path", true, 5, -1, kG, 1, -1, 0},
      {"va", false, 0, 1, 0, static_cast<uint64_t>(levels), -1, 0},
      {"va elsewhere", false, 0, 4, 0, 1, 2, 2},
      {"va of another 2 MiB", false, 0, 2, 0, 1, 2, static_cast<uint64_t>(levels)},
      {"va on a global path", false, 0, 1, kG, static_cast<uint64_t>(levels), -1, 0},
      {"va and asid", true, 5, 1, 0, static_cast<uint64_t>(levels), -1, 0},
      {"va and other asid", true, 6, 1, 0, 1, -1, 0},
      {"va and asid on a global path", true, 5, 1, kG, 1, -1, 0},
  };
  int n = 0;
  for (const Form &f : forms) {
    Bench b(std::string("fence_") + std::to_string(n++), seed + 10 + n);
    uint64_t va[5];
    setup(b, va, f.global);
    b.expect_reads(0, va[0], gen, levels, "cold walk");
    b.expect_reads(1, va[1], gen, 1, "warm walk");
    b.fence(f.asid_valid, f.asid, f.va >= 0, f.va >= 0 ? va[f.va] : 0, 0);
    b.step();
    b.expect_reads(2, va[1], gen, f.reads_va1, f.what);
    if (f.probe >= 0) {
      Bench c(std::string("fence_probe_") + std::to_string(n), seed + 40 + n);
      uint64_t vb[5];
      setup(c, vb, f.global);
      c.expect_reads(0, vb[0], gen, levels, "cold walk");
      c.fence(f.asid_valid, f.asid, f.va >= 0, f.va >= 0 ? vb[f.va] : 0, 0);
      c.step();
      c.expect_reads(2, vb[f.probe], gen, f.reads_probe, f.what);
      finish(c);
    }
    finish(b);
  }
}

// kills at every cycle of a walk, stale slots, and a new walk on a killed entry
void test_kill(uint64_t seed) {
  {
    Bench b("kill_sweep", seed);
    b.latency_min = b.latency_max = 6;
    std::vector<uint64_t> vpns;
    for (int i = 0; i < 6; ++i) {
      uint64_t vpn = vpn_for(b, 0, b.random(0, (1ull << 36) - 1));
      if (b.map(0, vpn, 0, data_ppn(b, 0), kV | kR | kW)) vpns.push_back(vpn);
    }
    for (int offset = 0; offset < 70; ++offset) {
      b.fence(false, 0, false, 0, 0);
      b.step();
      b.rsp_ready_rate = (offset % 3 == 0) ? 0.2 : 1.0;
      b.mem_ready_rate = (offset % 4 == 1) ? 0.3 : 1.0;
      int trk = offset % kTrks;
      uint64_t vpn = vpns[offset % vpns.size()];
      b.requests.push_back({trk, vpn, 0});
      for (int i = 0; i < offset && b.busy(); ++i) b.step();
      if (offset % 2) {
        b.fence(true, 5, false, 0, b.fence_kills(true, 5) | (1u << trk));
      } else {
        b.kill(1u << trk);
      }
      b.step();
      b.drain();
    }
    // every slot must be free again
    b.rsp_ready_rate = 1.0;
    b.mem_ready_rate = 1.0;
    b.hold_all = true;
    b.max_outstanding = 0;
    for (int i = 0; i < kSlots; ++i) b.requests.push_back({i, vpns[i % vpns.size()], 0});
    for (int i = 0; i < 40; ++i) b.step();
    if (b.max_outstanding != kSlots) b.error("only %d slots in use after the kill sweep", b.max_outstanding);
    b.hold_all = false;
    b.drain();
    finish(b);
  }
  {
    Bench b("kill_outstanding", seed + 1);
    uint64_t first = 0, second = 0;
    while (!first) {
      first = vpn_for(b, 0, b.random(0, (1ull << 36) - 1));
      if (!b.map(0, first, 0, data_ppn(b, 0), kV | kR | kA)) first = 0;
    }
    while (!second) {
      second = vpn_for(b, 0, b.random(0, (1ull << 36) - 1));
      if (!b.map(0, second, 1, data_ppn(b, 1), kV | kR | kA)) second = 0;
    }
    // the first walk's read stays outstanding over the kill and a new walk of the same entry
    b.hold_all = true;
    b.requests.push_back({3, first, 0});
    for (int i = 0; i < 8; ++i) b.step();
    b.kill(1u << 3);
    b.step();
    b.hold_all = false;
    int held = -1;
    for (int t = 0; t < kSlots; ++t)
      if (b.outstanding[t]) held = t;
    if (held < 0) b.error("no read outstanding for the killed walk");
    b.held_tags.insert(held);
    b.requests.push_back({3, second, 0});
    uint64_t before = b.results;
    for (int i = 0; i < 200; ++i) b.step();
    if (b.results != before + 1) b.error("new walk on a killed entry did not finish alone");
    // the stale walk now gets its pointer, which must not reach the walk cache
    b.fence(false, 0, false, 0, 0);
    b.step();
    b.held_tags.clear();
    b.drain();
    if (b.results != before + 1) b.error("stale walk delivered a result");
    uint64_t reads = 0;
    b.walk(4, first ^ 1, 0, &reads);
    if (reads != static_cast<uint64_t>(b.gen_ctx[0].levels()))
      b.error("stale walk filled the walk cache (%llu reads)", static_cast<unsigned long long>(reads));
    finish(b);
  }
  if (kHwAd) {
    Bench b("kill_during_cas", seed + 2);
    b.latency_min = b.latency_max = 10;
    int found = 0;
    for (int k = 0; k < 20; ++k) {
      uint64_t vpn = vpn_for(b, 0, b.random(0, (1ull << 36) - 1));
      if (!b.map(0, vpn, 0, data_ppn(b, 0), kV | kR | kW)) continue;
      int trk = k % kTrks;
      b.requests.push_back({trk, vpn, 0});
      uint64_t cas = b.cas_ops;
      for (int i = 0; i < 400 && b.cas_ops == cas && b.busy(); ++i) b.step();
      if (b.cas_ops != cas && b.active[trk]) {
        found++;
        b.kill(1u << trk);
        b.step();
      }
      b.drain();
    }
    if (!found) b.error("no kill landed while a compare-and-swap was outstanding");
    finish(b);
  }
}

// responses with no request outstanding
void test_stray(uint64_t seed) {
  Bench b("stray_responses", seed);
  b.latency_min = 3;
  b.latency_max = 30;
  b.in_order = false;
  std::vector<uint64_t> vpns;
  while (vpns.size() < 40) {
    uint64_t vpn = vpn_for(b, 0, b.random(0, (1ull << 36) - 1));
    if (b.map(0, vpn, static_cast<int>(b.random(0, 1)), data_ppn(b, 1), kV | kR | kA)) vpns.push_back(vpn);
  }
  size_t next = 0;
  while (next < vpns.size() || b.busy()) {
    if (next < vpns.size() && b.requests.empty()) {
      int trk = static_cast<int>(next % kTrks);
      if (!b.active[trk]) b.requests.push_back({trk, vpns[next++], 0});
    }
    std::vector<int> idle;
    for (int t = 0; t < kSlots; ++t)
      if (!b.outstanding[t] && !(b.dut->mem_req_valid_o && b.dut->mem_req_tag_o == t)) idle.push_back(t);
    if (!idle.empty() && b.chance(0.3)) b.stray_tag = idle[b.random(0, idle.size() - 1)];
    b.step();
    if (b.cycle > 50000) {
      b.error("stray test did not finish");
      break;
    }
  }
  if (!b.strays) b.error("no stray response was offered");
  finish(b);
}

// 64 leaf reads at a fixed 40-cycle latency with the upper levels cached
void test_turnaround(uint64_t seed) {
  Bench b("turnaround", seed);
  b.latency_min = b.latency_max = 40;
  uint64_t base = vpn_for(b, 0, 0x0a5a5a00ull);
  base &= ~511ull;
  for (int i = 0; i < 65; ++i) b.map(0, base + i, 0, data_ppn(b, 0), kV | kR | kA);
  b.walk(0, base + 64, 0);
  b.first_request_cycle = 0;
  b.measure_turnaround = true;
  for (auto &c : b.last_rsp_cycle) c = -1;
  for (int i = 0; i < 64; ++i) b.requests.push_back({i % kTrks, base + i, 0});
  // the tracker keeps one walk per entry, so only entries without a walk are offered
  std::deque<Request> waiting(b.requests.begin(), b.requests.end());
  b.requests.clear();
  uint64_t start = b.cycle;
  while ((!waiting.empty() || b.busy()) && b.cycle < start + 5000) {
    if (b.requests.empty() && !waiting.empty() && !b.active[waiting.front().trk]) {
      b.requests.push_back(waiting.front());
      waiting.pop_front();
    }
    b.step();
  }
  uint64_t cycles = b.last_result_cycle - start + 1;
  std::printf("turnaround: 64 walks in %llu cycles, longest response-to-request gap %d cycles\n",
              static_cast<unsigned long long>(cycles), b.max_turnaround);
  if (b.max_turnaround > 4) b.error("response-to-request gap of %d cycles", b.max_turnaround);
  if (cycles > 380) b.error("64 walks took %llu cycles", static_cast<unsigned long long>(cycles));
  b.drain();
  finish(b);
}

// random tables, eight walks at once, random latency and order, backpressure, races, kills and fences
void test_random(uint64_t seed, int phase_kind) {
  static const char *names[] = {"random_plain", "random_grant", "random_kill", "random_reset"};
  Bench b(names[phase_kind], seed);
  b.in_order = false;
  b.latency_min = 1;
  b.latency_max = 60;
  b.mem_ready_rate = 0.75;
  b.rsp_ready_rate = 0.8;
  b.gen_ctx[0].sum = b.gen_ctx[1].sum = true;

  // gen 0 uses the low half of the top level and gen 1 the high half, so global pointers never cross
  std::vector<uint64_t> mapped[2];
  std::map<uint64_t, int> leaf_level;
  for (int gen = 0; gen < 2; ++gen) {
    int levels = b.gen_ctx[gen].levels();
    uint64_t tops[2], mids[3], lows[3];
    for (auto &t : tops) t = b.random(0, 255) + (gen ? 256 : 0);
    for (auto &m : mids) m = b.random(0, 511);
    for (auto &l : lows) l = b.random(0, 511);
    for (int k = 0; k < 150; ++k) {
      uint64_t vpn = (tops[b.random(0, 1)] << (9 * (levels - 1)));
      if (levels == 4) vpn |= mids[b.random(0, 2)] << 18;
      vpn |= lows[b.random(0, 2)] << 9;
      if (levels == 4 || b.chance(0.5)) vpn |= b.random(0, 2) << 18;
      vpn |= b.random(0, 511);
      vpn = vpn_for(b, gen, vpn);
      int level = static_cast<int>(b.random(0, 9));
      level = level < 6 ? 0 : level < 8 ? 1 : level < 9 ? 2 : levels - 1;
      bool napot = level == 0 && kNapot && b.chance(0.2);
      uint64_t flags = kV | (b.chance(0.5) ? kA : 0) | (b.chance(0.3) ? kD : 0) | (b.chance(0.2) ? kG : 0) |
                       (b.chance(0.2) ? kU : 0);
      flags |= b.chance(0.7) ? (kR | kW) : b.chance(0.5) ? kR : kX;
      uint64_t pointer = b.chance(0.1) ? kG : 0;
      if (b.chance(0.01)) pointer |= kA;
      uint64_t ppn = data_ppn(b, napot ? 0 : level);
      bool clean = !(pointer & kA);
      if (b.chance(0.1)) {
        clean = false;
        static const uint64_t bad[] = {1ull << 55, 1ull << 61, kN, 0};
        flags |= bad[b.random(0, 3)];
        if (!(flags & kN) && level > 0 && b.chance(0.5)) ppn |= 1;
      }
      uint64_t leaf = b.map(gen, vpn, level, ppn, flags, pointer, napot);
      if (!leaf) continue;
      mapped[gen].push_back(vpn);
      leaf_level[leaf] = level;
      if (b.chance(0.02)) {
        b.set_err(leaf);
        clean = false;
      }
      // a race needs a leaf that passes every check and is due for a compare-and-swap
      if (phase_kind == 1 && kHwAd && clean && !napot && !(flags & kA) && (flags & kR) && b.chance(0.3)) {
        uint64_t v0 = b.ref_mem.get(leaf);
        uint64_t v1 = b.chance(0.5) ? (v0 | kA) : make_pte(data_ppn(b, level), flags & 0xff);
        b.ref_mem.set(leaf, v1);
        b.race[leaf] = v1;
      }
    }
  }

  if (phase_kind == 1) {
    b.grant_valid = true;
    b.grant_trk = 5;
  }
  int target = 2500;
  int sent = 0;
  std::map<uint64_t, int> leaf_busy;
  std::map<uint64_t, bool> leaf_granted;
  std::vector<std::pair<int, uint64_t>> leaf_of(kTrks, {0, 0});
  bool queued[kTrks] = {};
  bool reset_done = false;
  while ((sent < target || b.busy()) && b.cycle < 400000) {
    for (int trk = 0; trk < kTrks; ++trk) {
      if (queued[trk] && !b.active[trk]) {
        bool still_queued = false;
        for (auto &r : b.requests) still_queued |= r.trk == trk;
        if (!still_queued) {
          queued[trk] = false;
          if (leaf_of[trk].second && --leaf_busy[leaf_of[trk].second] == 0) leaf_busy.erase(leaf_of[trk].second);
          leaf_of[trk] = {0, 0};
        }
      }
    }
    if (sent < target && b.requests.size() < 2 && b.chance(0.6)) {
      int trk = static_cast<int>(b.random(0, kTrks - 1));
      if (!queued[trk] && !b.active[trk]) {
        int gen = static_cast<int>(b.random(0, 1));
        uint64_t vpn;
        if (b.chance(0.85) && !mapped[gen].empty()) {
          vpn = mapped[gen][b.random(0, mapped[gen].size() - 1)] ^ b.random(0, 15);
          vpn = vpn_for(b, gen, vpn);
        } else {
          vpn = vpn_for(b, gen, mapped[gen].empty() ? 0 : mapped[gen][0] ^ (b.random(1, 511) << 9));
        }
        bool granted = b.grant_valid && b.grant_trk == trk;
        Memory scratch = b.ref_mem;
        RefWalk dry = reference_walk(scratch, vpn, b.gen_ctx[gen], granted, false);
        uint64_t leaf = dry.res.kind == kOk ? dry.leaf_addr : 0;
        bool conflict = leaf && leaf_busy.count(leaf) && (granted || leaf_granted[leaf]);
        if (!conflict) {
          b.requests.push_back({trk, vpn, gen});
          queued[trk] = true;
          sent++;
          if (leaf) {
            leaf_busy[leaf]++;
            leaf_granted[leaf] = granted;
            leaf_of[trk] = {gen, leaf};
          }
        }
      }
    }
    if (phase_kind == 2 && b.chance(0.01)) {
      for (int trk = 0; trk < kTrks; ++trk)
        if (b.active[trk] && b.chance(0.3)) b.kill(1u << trk);
    }
    if (b.chance(0.004)) {
      bool asid_valid = b.chance(0.5);
      uint16_t asid = phase_kind == 2 ? b.gen_ctx[b.random(0, 1)].asid : 77;
      bool va_valid = b.chance(0.5);
      uint64_t vpn = mapped[0].empty() ? 0 : mapped[0][b.random(0, mapped[0].size() - 1)];
      if (phase_kind != 2) asid_valid = true;
      b.fence(asid_valid, asid, va_valid, vpn, b.fence_kills(asid_valid, asid));
    }
    if (b.chance(0.01)) b.tlb_ok[b.random(0, 1)] = b.chance(0.8);
    if (b.chance(0.01)) b.fill_ok[b.random(0, 1)] = b.chance(0.8);
    if (phase_kind == 3 && !reset_done && sent > target / 2 && b.inflight.size() >= 4) {
      // reset with reads outstanding, whose responses then arrive as strays
      reset_done = true;
      for (int trk = 0; trk < kTrks; ++trk) {
        if (b.active[trk] && b.walks[trk].ref.res.kind == kOk) b.tainted.insert(b.walks[trk].ref.leaf_addr);
        b.active[trk] = false;
      }
      b.requests.clear();
      std::vector<MemOp> late = b.inflight;
      b.inflight.clear();
      for (bool &o : b.outstanding) o = false;
      b.reset(3);
      for (const MemOp &op : late) {
        b.stray_tag = op.tag;
        b.step();
      }
      for (bool &q : queued) q = false;
      leaf_busy.clear();
      for (auto &l : leaf_of) l = {0, 0};
    }
    b.step();
  }
  if (sent < target) b.error("only %d of %d walks sent", sent, target);
  b.drain();
  if (b.max_outstanding != kSlots) b.error("at most %d walks were outstanding at once", b.max_outstanding);
  finish(b);
}

// an access in the first cycle after reset
void test_first_cycle(uint64_t seed) {
  Bench b("first_cycle", seed);
  uint64_t vpn = vpn_for(b, 0, 0x1234567ull);
  b.map(0, vpn, 0, data_ppn(b, 0), kV | kR | kA);
  b.requests.push_back({1, vpn, 0});
  b.dut->rst_ni = 0;
  b.step();
  b.dut->rst_ni = 1;
  b.dut->clk_i = 0;
  b.drive_inputs();
  b.dut->eval();
  if (!b.dut->req_ready_o || !b.dut->mem_rsp_ready_o) b.error("not ready in the first cycle after reset");
  b.step();
  if (b.requests.size()) b.error("walk not accepted in the first cycle after reset");
  b.drain();
  if (!b.have_result[1]) b.error("no result after reset");
  finish(b);
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;

  for (int i = 1; i < argc; ++i) {
    std::string arg(argv[i]);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (arg.rfind("+coverage=", 0) == 0) coverage_prefix = arg.substr(10);
  }
  std::printf("page walker testbench: sv48 %d napot %d hw_ad %d seed %llu\n", kSv48, kNapot, kHwAd,
              static_cast<unsigned long long>(seed));
  test_first_cycle(seed);
  test_page_sizes(seed + 100);
  test_faults(seed + 200);
  test_access_dirty(seed + 300);
  test_walk_cache(seed + 400);
  test_kill(seed + 500);
  test_stray(seed + 600);
  test_turnaround(seed + 700);
  for (int kind = 0; kind < 4; ++kind) test_random(seed + 800 + kind, kind);
  std::printf("%s: %d errors\n", total_errors ? "FAILED" : "PASSED", total_errors);
  return total_errors ? 1 : 0;
}
