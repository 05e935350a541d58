#include "cvt_model.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <sstream>

namespace cvtm {

namespace {

std::string hex(uint64_t v) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "0x%" PRIx64, v);
  return buf;
}

const char *kind_name(Kind k) {
  switch (k) {
    case Kind::Ok: return "ok";
    case Kind::Page: return "page fault";
    default: return "access fault";
  }
}

std::string cand_str(const Candidate &c) {
  std::ostringstream s;
  s << kind_name(c.kind);
  if (c.kind == Kind::Ok) s << " pa " << hex(c.pa) << " " << size_name(c.size);
  if (!c.bare) s << " leaf " << hex(c.leaf_addr) << "=" << hex(c.pte);
  s << " v[" << c.from << "," << c.until << "]";
  return s.str();
}

}  // namespace

const char *outcome_name(Outcome o) {
  switch (o) {
    case Outcome::Complete: return "complete";
    case Outcome::Trap: return "trap";
    case Outcome::Trim: return "trim";
    default: return "flush";
  }
}

const char *size_name(int size) {
  static const char *names[] = {"4K", "64K", "2M", "1G", "512G", "?5", "?6", "?7"};
  return names[size & 7];
}

std::string Context::str() const {
  static const char *privs[] = {"U", "S", "?", "M"};
  std::ostringstream s;
  s << (mode == Mode::Bare ? "bare" : mode == Mode::Sv39 ? "sv39" : "sv48") << " asid "
    << asid << " root " << hex(root) << " priv " << privs[unsigned(priv) & 3] << " sum "
    << sum << " mxr " << mxr;
  return s.str();
}

std::string Fence::str() const {
  std::ostringstream s;
  s << "sfence.vma " << (rs1_nz ? hex(va) : "x0") << ", "
    << (rs2_nz ? std::to_string(asid) : "x0");
  return s.str();
}

std::string FaultRecord::str() const {
  std::ostringstream s;
  s << "tag " << tag << " " << outcome_name(outcome) << " cause " << cause << " tval "
    << hex(tval) << " idx " << idx;
  return s.str();
}

uint64_t vpn36(uint64_t va) { return (va >> 12) & ((1ull << 36) - 1); }

uint64_t vpn_mask(int size) {
  const uint64_t all = (1ull << 36) - 1;
  switch (size) {
    case Size64K: return all & ~0xfull;
    case Size2M: return all & ~0x1ffull;
    case Size1G: return all & ~((1ull << 18) - 1);
    case Size512G: return all & ~((1ull << 27) - 1);
    default: return all;
  }
}

unsigned elem_bytes(unsigned size_code) { return 1u << (size_code & 3); }

bool straddles(uint64_t va, unsigned size_code) {
  return (va & 0xfff) + elem_bytes(size_code) > 0x1000;
}

uint64_t second_part(uint64_t va) { return (va | 0xfff) + 1; }

unsigned cause_of(Kind kind, bool store) {
  if (kind == Kind::Page) return store ? 15 : 13;
  if (kind == Kind::Access) return store ? 7 : 5;
  return 0;
}

// pte memory

uint64_t PteMemory::read(uint64_t addr) const {
  auto it = history_.find(addr);
  if (it == history_.end() || it->second.empty()) return 0;
  return it->second.back().value;
}

uint64_t PteMemory::read_at(uint64_t addr, uint64_t version) const {
  auto it = history_.find(addr);
  if (it == history_.end()) return 0;
  const auto &h = it->second;
  auto pos = std::upper_bound(h.begin(), h.end(), version,
                              [](uint64_t v, const Entry &e) { return v < e.version; });
  if (pos == h.begin()) return 0;
  return std::prev(pos)->value;
}

uint64_t PteMemory::write(uint64_t addr, uint64_t value, Writer who) {
  ++version_;
  history_[addr].push_back({version_, value, who});
  return version_;
}

uint64_t PteMemory::next_change(uint64_t addr, uint64_t version) const {
  auto it = history_.find(addr);
  if (it == history_.end()) return UINT64_MAX;
  const auto &h = it->second;
  auto pos = std::upper_bound(h.begin(), h.end(), version,
                              [](uint64_t v, const Entry &e) { return v < e.version; });
  return pos == h.end() ? UINT64_MAX : pos->version;
}

bool PteMemory::ever_set(uint64_t addr, uint64_t bits, uint64_t from, uint64_t to) const {
  if ((read_at(addr, from) & bits) == bits) return true;
  auto it = history_.find(addr);
  if (it == history_.end()) return false;
  for (const auto &e : it->second) {
    if (e.version > from && e.version <= to && (e.value & bits) == bits) return true;
  }
  return false;
}

uint64_t PteMemory::last_foreign(uint64_t addr) const {
  auto it = history_.find(addr);
  if (it == history_.end()) return 0;
  for (auto e = it->second.rbegin(); e != it->second.rend(); ++e) {
    if (e->who != Writer::Block) return e->value;
  }
  return 0;
}

void PteMemory::set_error(uint64_t addr, bool on) {
  if (on) {
    errors_.insert(addr & ~7ull);
  } else {
    errors_.erase(addr & ~7ull);
  }
}

void PteMemory::clear() {
  history_.clear();
  errors_.clear();
  version_ = 0;
}

// translation

bool canonical(const Context &ctx, uint64_t va) {
  int bits = ctx.mode == Mode::Sv48 ? 48 : 39;
  int64_t s = int64_t(va << (64 - bits)) >> (64 - bits);
  return uint64_t(s) == va;
}

Walk walk(const PteMemory &mem, const Context &ctx, uint64_t va, uint64_t version,
          const Options &opt) {
  Walk w;
  int levels = ctx.mode == Mode::Sv48 ? 4 : 3;
  uint64_t base = (ctx.root & kPpnMask) << 12;
  for (int i = levels - 1; i >= 0; --i) {
    uint64_t addr = (base + ((va >> (12 + 9 * i)) & 0x1ff) * 8) & kPaMask;
    w.path.push_back(addr);
    w.leaf_addr = addr;
    w.level = i;
    if (mem.error(addr)) {
      w.kind = Kind::Access;
      return w;
    }
    uint64_t pte = mem.read_at(addr, version);
    w.pte = pte;
    if (pte & kPteG) w.global = true;
    bool r = pte & kPteR, wr = pte & kPteW, x = pte & kPteX, n = pte & kPteN;
    if (!(pte & kPteV) || (wr && !r) || (pte & kPteReserved) || (pte & kPtePbmt)) {
      w.kind = Kind::Page;
      return w;
    }
    uint64_t ppn = (pte >> 10) & kPpnMask;
    if (!r && !x) {
      if (i == 0 || n || (pte & (kPteD | kPteA | kPteU))) {
        w.kind = Kind::Page;
        return w;
      }
      base = ppn << 12;
      continue;
    }
    if (n && (!opt.napot || i != 0 || (ppn & 0xf) != 0x8)) {
      w.kind = Kind::Page;
      return w;
    }
    if (i > 0 && (ppn & ((1ull << (9 * i)) - 1))) {
      w.kind = Kind::Page;
      return w;
    }
    w.size = n ? Size64K : i == 0 ? Size4K : i == 1 ? Size2M : i == 2 ? Size1G : Size512G;
    uint64_t low = n ? 0xf : (1ull << (9 * i)) - 1;
    uint64_t pa_ppn = (ppn & ~low) | ((va >> 12) & low);
    w.pa = ((pa_ppn << 12) | (va & 0xfff)) & kPaMask;
    w.kind = Kind::Ok;
    return w;
  }
  w.kind = Kind::Page;
  return w;
}

static bool u_rule(uint64_t pte, const Context &ctx) {
  bool u = pte & kPteU;
  if (ctx.priv == Priv::U) return u;
  return !u || ctx.sum;
}

bool load_check(uint64_t pte, const Context &ctx) {
  bool r = pte & kPteR, x = pte & kPteX;
  return (r || (x && ctx.mxr)) && u_rule(pte, ctx);
}

bool store_check(uint64_t pte, const Context &ctx) {
  return (pte & kPteW) && u_rule(pte, ctx);
}

Kind release_check(const Walk &w, const Context &ctx, bool store, const Options &opt) {
  if (w.kind != Kind::Ok) return w.kind;
  bool pass = store ? store_check(w.pte, ctx) : load_check(w.pte, ctx);
  if (!pass) return Kind::Page;
  if (!opt.hw_ad) {
    if (!(w.pte & kPteA)) return Kind::Page;
    if (store && !(w.pte & kPteD)) return Kind::Page;
  }
  return Kind::Ok;
}

// model

Model::Model(PteMemory &mem, Options opt) : mem_(mem), opt_(opt) {}

// bits above the configured width are ignored at the context and fence ports
uint16_t Model::port_asid(uint16_t asid) const {
  if (opt_.asid_width >= 16) return asid;
  return uint16_t(asid & ((1u << opt_.asid_width) - 1));
}

void Model::error(const std::string &msg) {
  if (errors.size() < 200) errors.push_back(msg);
}

const Model::Instance *Model::instance(uint64_t id) const {
  auto it = instances_.find(id);
  return it == instances_.end() ? nullptr : &it->second;
}

Model::Instance *Model::open_by_tag(unsigned tag) {
  for (uint64_t id : open_) {
    if (instances_[id].tag == tag) return &instances_[id];
  }
  return nullptr;
}

bool Model::legal_context(const Context &ctx) const {
  bool mode = ctx.mode == Mode::Bare || ctx.mode == Mode::Sv39 ||
              (ctx.mode == Mode::Sv48 && opt_.sv48);
  return mode && ctx.priv != Priv(2);
}

uint64_t Model::beat(const BeatIn &b, uint64_t cycle) {
  if (undefined_) return 0;
  if (!building_) {
    if (open_by_tag(b.tag)) error("cycle " + std::to_string(cycle) + ": tag reused while open");
    Instance in;
    in.id = next_id_++;
    in.tag = b.tag;
    in.store = b.store;
    in.fof = b.fof;
    in.size = b.size;
    in.ctx = gen_[cur_];
    in.gen = cur_;
    in.first_cycle = cycle;
    instances_[in.id] = in;
    open_.push_back(in.id);
    building_ = in.id;
  }
  Instance &in = instances_[building_];
  PendingBeat pb;
  pb.inst = in.id;
  pb.tag = in.tag;
  int last_idx = in.elems.empty() ? -1 : int(in.elems.rbegin()->first);
  for (int i = 0; i < 8; ++i) {
    const BeatLane &l = b.lane[i];
    if (!l.active) continue;
    if (int(l.idx) <= last_idx) error("beat with non-increasing element index");
    last_idx = int(l.idx);
    Element e;
    e.idx = l.idx;
    e.va = l.va;
    e.straddle = straddles(l.va, in.size);
    e.va2 = second_part(l.va);
    e.accept_cycle = cycle;
    in.elems[l.idx] = e;
    pb.mask |= 1u << i;
    pb.idx[i] = l.idx;
  }
  beats_.push_back(pb);
  uint64_t id = in.id;
  if (b.last) {
    in.last_seen = true;
    building_ = 0;
  }
  return id;
}

void Model::context_write(const Context &ctx, uint64_t cycle) {
  if (undefined_) return;

  // a protocol violation leaves the block undefined, so nothing is checked until the next reset
  if (!legal_context(ctx)) {
    violations.push_back("cycle " + std::to_string(cycle) + ": context " + ctx.str() +
                         " is a protocol violation in this build");
    undefined_ = true;
    return;
  }

  int other = 1 - cur_;
  for (uint64_t id : open_) {
    if (instances_[id].gen == other) {
      error("cycle " + std::to_string(cycle) +
            ": context write accepted while the non-current generation is active");
      break;
    }
  }
  gen_[other] = ctx;
  gen_[other].asid = port_asid(ctx.asid);
  cur_ = other;
}

void Model::fence_accept(const Fence &f, uint64_t cycle) {
  if (undefined_) return;
  if (fence_open_) error("cycle " + std::to_string(cycle) + ": fence accepted during a fence");
  FenceEvent e;
  e.fence = f;
  e.fence.asid = port_asid(f.asid);
  e.accept_cycle = cycle;
  e.version = mem_.version();
  fences_.push_back(e);
  fence_open_ = true;
}

void Model::fence_ack(uint64_t cycle) {
  if (undefined_) return;
  if (!fence_open_) {
    error("cycle " + std::to_string(cycle) + ": fence acknowledge with no fence in progress");
    return;
  }
  fences_.back().ack_cycle = cycle;
  fence_open_ = false;
}

bool Model::covers(const FenceEvent &f, const Instance &in, uint64_t va,
                   const Candidate &c) const {
  if (f.fence.rs2_nz && (in.ctx.asid != f.fence.asid || c.global)) return false;
  if (f.fence.rs1_nz) {
    int size = c.kind == Kind::Ok ? c.size : Size4K;
    uint64_t m = vpn_mask(size);
    if ((vpn36(f.fence.va) & m) != (vpn36(va) & m)) return false;
  }
  return true;
}

std::vector<Candidate> Model::candidates(const Instance &in, uint64_t va, uint64_t accept_cycle,
                                         uint64_t upto) const {
  std::vector<Candidate> out;
  const Context &ctx = in.ctx;
  if (ctx.bare()) {
    Candidate c;
    c.bare = true;
    c.kind = (va >> 56) ? Kind::Access : Kind::Ok;
    c.pa = va & kPaMask;
    c.until = upto;
    out.push_back(c);
    return out;
  }
  if (!canonical(ctx, va)) {
    Candidate c;
    c.bare = true;
    c.kind = Kind::Page;
    c.until = upto;
    out.push_back(c);
    return out;
  }

  std::vector<const FenceEvent *> fences;
  uint64_t start = 0;
  for (const auto &f : fences_) {
    if (f.ack_cycle >= accept_cycle) continue;
    fences.push_back(&f);
    if (!f.fence.rs1_nz && !f.fence.rs2_nz) start = std::max(start, f.version);
  }

  // A read of one PTE of a 64 KiB NAPOT group may be cached for every page of the group,
  // so the other fifteen PTEs of the group are candidates too while they hold a NAPOT leaf.
  auto scan = [&](uint64_t walk_va, bool sibling) {
    uint64_t v = start;
    for (int guard = 0; guard < 100000; ++guard) {
      Walk w = walk(mem_, ctx, walk_va, v, opt_);
      uint64_t next = UINT64_MAX;
      for (uint64_t a : w.path) next = std::min(next, mem_.next_change(a, v));
      bool usable = !sibling || (w.kind == Kind::Ok && w.size == Size64K);
      Candidate c;
      c.kind = release_check(w, ctx, in.store, opt_);
      c.pa = sibling ? (w.pa & ~0xffffull) | (va & 0xffff) : w.pa;
      c.size = w.size;
      c.global = w.global;
      c.leaf_addr = w.leaf_addr;
      c.pte = w.pte;
      c.from = v;
      c.until = next == UINT64_MAX ? upto : std::min(next - 1, upto);
      c.load_ok = w.kind == Kind::Ok && load_check(w.pte, ctx);
      c.store_ok = w.kind == Kind::Ok && store_check(w.pte, ctx);
      bool legal = usable;
      for (const FenceEvent *f : fences) {
        if (!legal) break;
        if (f->version > c.until && covers(*f, in, va, c)) legal = false;
      }
      if (legal) out.push_back(c);
      if (next == UINT64_MAX || next > upto) break;
      v = next;
    }
  };

  scan(va, false);
  if (opt_.napot) {
    uint64_t own = (va >> 12) & 0xf;
    for (uint64_t k = 0; k < 16; ++k)
      if (k != own) scan((va & ~0xf000ull) | (k << 12), true);
  }
  return out;
}

bool Model::check_part(const Instance &in, const Element &e, uint64_t va, uint64_t pa,
                       int psize, const char *part) {
  auto cands = candidates(in, va, e.accept_cycle, e.answer_version);
  for (const auto &c : cands) {
    if (c.kind != Kind::Ok || c.pa != pa) continue;
    if ((c.bare ? int(Size4K) : c.size) != psize) continue;
    // a napot page may take its A and D from any pte of its group
    uint64_t first = c.leaf_addr, count = 1;
    if (!c.bare && c.size == Size64K) {
      first = c.leaf_addr & ~0x7full;
      count = 16;
    }
    if (opt_.hw_ad && !c.bare) {
      uint64_t bits = kPteA | (in.store ? kPteD : 0);
      bool seen = false;
      for (uint64_t k = 0; k < count && !seen; ++k)
        seen = mem_.ever_set(first + 8 * k, bits, c.from, e.answer_version);
      if (!seen) continue;
    }
    if (in.store && !c.bare)
      for (uint64_t k = 0; k < count; ++k) d_ok_.insert(first + 8 * k);
    return true;
  }
  std::ostringstream s;
  s << "tag " << in.tag << " (" << (in.store ? "store" : "load") << ", " << in.ctx.str()
    << ") element " << e.idx << " va " << hex(e.va) << " " << part << " va " << hex(va)
    << ": got pa " << hex(pa) << " " << size_name(psize) << ", allowed:";
  if (cands.empty()) s << " none";
  for (const auto &c : cands) s << " [" << cand_str(c) << "]";
  if (opt_.hw_ad) s << " (a delivered part also needs A" << (in.store ? " and D" : "")
                    << " set in memory)";
  error(s.str());
  return false;
}

bool Model::check_fault(const Instance &in, const Element &e, const FaultRecord &r) {
  uint64_t upto = mem_.version();
  auto c1 = candidates(in, e.va, e.accept_cycle, upto);
  auto has_fault = [&](const std::vector<Candidate> &cs) {
    for (const auto &c : cs)
      if (c.kind != Kind::Ok && cause_of(c.kind, in.store) == r.cause) return true;
    return false;
  };
  bool ok = false;
  if (r.tval == e.va) {
    ok = has_fault(c1);
  } else if (e.straddle && r.tval == e.va2) {
    bool first_ok = false;
    for (const auto &c : c1) {
      if (c.kind == Kind::Ok) {
        first_ok = true;
        if (in.store && !c.bare && c.store_ok) {
          uint64_t first = c.size == Size64K ? c.leaf_addr & ~0x7full : c.leaf_addr;
          for (uint64_t k = 0; k < (c.size == Size64K ? 16u : 1u); ++k) d_ok_.insert(first + 8 * k);
        }
      }
    }
    auto c2 = candidates(in, e.va2, e.accept_cycle, upto);
    ok = first_ok && has_fault(c2);
  }
  if (!ok) {
    std::ostringstream s;
    s << "tag " << in.tag << " (" << (in.store ? "store" : "load") << ", " << in.ctx.str()
      << ") record " << r.str() << ": element " << e.idx << " va " << hex(e.va)
      << " cannot fault that way; first part allows:";
    for (const auto &c : c1) s << " [" << cand_str(c) << "]";
    if (e.straddle) {
      s << "; second part allows:";
      for (const auto &c : candidates(in, e.va2, e.accept_cycle, upto))
        s << " [" << cand_str(c) << "]";
    }
    error(s.str());
  }
  return ok;
}

void Model::note_leaves(const Instance &in, const Element &e, uint64_t upto, bool lenient) {
  for (int part = 0; part < (e.straddle ? 2 : 1); ++part) {
    for (const auto &c : candidates(in, part ? e.va2 : e.va, e.accept_cycle, upto)) {
      if (c.bare) continue;
      uint64_t first = c.size == Size64K ? c.leaf_addr & ~0x7full : c.leaf_addr;
      uint64_t count = c.size == Size64K ? 16 : 1;
      for (uint64_t k = 0; k < count; ++k) {
        if (c.load_ok) a_ok_.insert(first + 8 * k);
        if (lenient && in.store && c.store_ok) d_ok_.insert(first + 8 * k);
      }
    }
  }
}

void Model::result(const ResultGroup &g, uint64_t cycle) {
  if (undefined_) return;
  unsigned valid = 0;
  for (int i = 0; i < 8; ++i)
    if (g.lane[i].valid) valid |= 1u << i;
  std::string where = "cycle " + std::to_string(cycle) + " result tag " + std::to_string(g.tag);
  if (!valid) {
    if (!open_by_tag(g.tag)) error(where + ": empty group for a tag with no open instruction");
    return;
  }
  while (!beats_.empty() && beats_.front().mask == 0) beats_.pop_front();
  if (beats_.empty()) {
    error(where + ": group with no element outstanding");
    return;
  }
  PendingBeat &pb = beats_.front();
  if (pb.tag != g.tag) {
    error(where + ": expected a group of tag " + std::to_string(pb.tag) +
          " (oldest unanswered beat)");
    return;
  }
  if ((valid & pb.mask) != valid) {
    error(where + ": lane valid bits do not match the beat's unanswered lanes");
    return;
  }
  unsigned rest = pb.mask & ~valid;
  if (rest && 31 - __builtin_clz(valid) > __builtin_ctz(rest))
    error(where + ": group is not a leading run of the beat's lanes");
  Instance &in = instances_[pb.inst];
  for (int i = 0; i < 8; ++i) {
    if (!(valid >> i & 1)) continue;
    const ResultLane &rl = g.lane[i];
    if (rl.idx != pb.idx[i]) {
      error(where + ": lane " + std::to_string(i) + " index " + std::to_string(rl.idx) +
            ", sent " + std::to_string(pb.idx[i]));
      continue;
    }
    Element &e = in.elems[rl.idx];
    if (e.answered) {
      error(where + ": element " + std::to_string(rl.idx) + " answered twice");
      continue;
    }
    e.answered = true;
    e.result = rl;
    e.answer_cycle = cycle;
    e.answer_version = mem_.version();
    ++elements_checked_;
    if (rl.squash) continue;
    if (rl.straddle != e.straddle) {
      error(where + ": element " + std::to_string(e.idx) + " straddle flag " +
            std::to_string(rl.straddle));
      continue;
    }
    if (check_part(in, e, e.va, rl.pa, rl.psize, "first part") && e.straddle)
      check_part(in, e, e.va2, rl.pa2, rl.psize2, "second part");
  }
  pb.mask &= ~valid;
}

void Model::fault(const FaultRecord &r, uint64_t cycle) {
  if (undefined_) return;
  std::string where = "cycle " + std::to_string(cycle) + " record " + r.str();
  if (open_.empty()) {
    error(where + ": no instruction open");
    return;
  }
  Instance &in = instances_[open_.front()];
  if (in.tag != r.tag) {
    error(where + ": oldest open instruction has tag " + std::to_string(in.tag));
    return;
  }
  open_.erase(open_.begin());
  in.closed = true;
  in.record = r;
  in.record_cycle = cycle;
  ++records_checked_;

  if (!in.last_seen) error(where + ": record before the last beat");
  for (const auto &pb : beats_) {
    if (pb.inst == in.id && pb.mask) {
      error(where + ": record before every element was answered");
      break;
    }
  }
  beats_.erase(std::remove_if(beats_.begin(), beats_.end(),
                              [&](const PendingBeat &pb) { return pb.inst == in.id && !pb.mask; }),
               beats_.end());

  bool must_flush = false, may_flush = false;
  uint64_t trap_cycle = 0;
  for (const auto &t : traps_) {
    if (t.inst >= in.id) continue;
    if (in.first_cycle < t.record_cycle) {
      must_flush = true;
      trap_cycle = t.record_cycle;
    }
    if (in.first_cycle == t.record_cycle) may_flush = true;
  }

  std::string name = "tag " + std::to_string(in.tag) + " (" + (in.store ? "store" : "load") +
                     (in.fof ? " fof" : "") + ")";
  uint64_t upto = mem_.version();

  if (must_flush || (may_flush && r.outcome == Outcome::Flush)) {
    // an unexpected trap still opens a window, so later records are judged as the design saw it
    if (r.outcome == Outcome::Trap) traps_.push_back({in.id, cycle});
    if (r.outcome != Outcome::Flush || r.cause || r.tval || r.idx)
      error(where + ": " + name + " (first beat in cycle " + std::to_string(in.first_cycle) +
            ") is younger than a trap whose record was transferred in cycle " +
            std::to_string(trap_cycle) + " and must be flushed");
    for (auto &[idx, e] : in.elems) {
      if (e.answered && !e.result.squash)
        error(where + ": flushed " + name + " returned element " + std::to_string(idx));
      note_leaves(in, e, upto, false);
    }
    return;
  }

  for (auto &[idx, e] : in.elems) note_leaves(in, e, upto, false);

  switch (r.outcome) {
    case Outcome::Complete:
      if (r.cause || r.tval || r.idx) error(where + ": complete record with non-zero fields");
      for (auto &[idx, e] : in.elems) {
        if (e.answered && e.result.squash)
          error(where + ": " + name + " completed but squashed element " +
                std::to_string(idx));
      }
      break;
    case Outcome::Trap:
    case Outcome::Trim: {
      Outcome want = (in.fof && r.idx != 0) ? Outcome::Trim : Outcome::Trap;
      if (r.outcome != want)
        error(where + ": " + name + " fault at index " + std::to_string(r.idx) +
              " must be " + outcome_name(want));
      auto it = in.elems.find(r.idx);
      if (it == in.elems.end()) {
        error(where + ": " + name + " has no active element " + std::to_string(r.idx));
        break;
      }
      for (auto &[idx, e] : in.elems) {
        if (!e.answered) continue;
        if (idx < r.idx && e.result.squash)
          error(where + ": " + name + " squashed element " + std::to_string(idx) +
                " below the fault");
        if (idx >= r.idx && !e.result.squash)
          error(where + ": " + name + " returned element " + std::to_string(idx) +
                " at or above the fault");
      }
      check_fault(in, it->second, r);
      if (r.outcome == Outcome::Trap) traps_.push_back({in.id, cycle});
      break;
    }
    case Outcome::Flush:
      error(where + ": " + name + " flushed with no older trap");
      break;
  }
}

void Model::block_cas(uint64_t addr, uint64_t cmp, uint64_t swap, bool success,
                      uint64_t cycle) {
  if (undefined_) return;
  std::string where = "cycle " + std::to_string(cycle) + " compare-and-swap at " + hex(addr);
  if (!opt_.hw_ad) {
    error(where + ": the block wrote memory without hardware A/D update");
    return;
  }
  const uint64_t ad = kPteA | kPteD;
  if ((swap & ~ad) != (cmp & ~ad) || (swap & cmp) != cmp || swap == cmp)
    error(where + ": swap " + hex(swap) + " is not compare " + hex(cmp) + " with A/D set");
  if ((swap & kPteD) && !(swap & kPteA)) error(where + ": D set without A");
  if (success) cas_.push_back({addr, cmp, swap, cycle});
}

void Model::reset(uint64_t cycle) {
  (void)cycle;
  uint64_t upto = mem_.version();
  for (uint64_t id : open_) {
    Instance &in = instances_[id];
    in.aborted = true;
    for (auto &[idx, e] : in.elems) note_leaves(in, e, upto, true);
  }
  open_.clear();
  beats_.clear();
  building_ = 0;
  traps_.clear();
  gen_[0] = Context();
  gen_[1] = Context();
  cur_ = 0;
  if (fence_open_) fences_.pop_back();
  fence_open_ = false;
  undefined_ = false;
}

void Model::finish() {
  if (undefined_) error("end of run: a protocol violation was never followed by a reset");
  if (!open_.empty())
    error("end of run: " + std::to_string(open_.size()) + " instructions still open");
  if (fence_open_) error("end of run: fence never acknowledged");
  for (const auto &c : cas_) {
    uint64_t set = c.swap & ~c.cmp;
    std::string where = "cycle " + std::to_string(c.cycle) + " pte " + hex(c.addr) + " " +
                        hex(c.cmp) + " -> " + hex(c.swap);
    if ((set & kPteA) && !a_ok_.count(c.addr))
      error(where + ": A set without an element that passes the load check");
    if ((set & kPteD) && !d_ok_.count(c.addr))
      error(where + ": D set without a store that was performed");
  }
  for (const auto &[addr, h] : mem_.history()) {
    ++ptes_checked_;
    uint64_t final_value = mem_.read(addr);
    uint64_t base = mem_.last_foreign(addr);
    uint64_t diff = final_value ^ base;
    if ((diff & ~(kPteA | kPteD)) || (final_value & base) != base)
      error("pte " + hex(addr) + " ends as " + hex(final_value) + ", written as " + hex(base));
  }
}

InsnPrediction Model::predict(const Context &ctx, bool store, bool fof, unsigned size,
                              const std::vector<std::pair<unsigned, uint64_t>> &elems) const {
  InsnPrediction p;
  bool faulted = false;
  for (const auto &[idx, va] : elems) {
    ElementPrediction ep;
    auto part = [&](uint64_t a, uint64_t &pa, int &psize) -> Kind {
      if (ctx.bare()) {
        pa = a & kPaMask;
        psize = Size4K;
        return (a >> 56) ? Kind::Access : Kind::Ok;
      }
      if (!canonical(ctx, a)) return Kind::Page;
      Walk w = walk(mem_, ctx, a, mem_.version(), opt_);
      pa = w.pa;
      psize = w.size;
      return release_check(w, ctx, store, opt_);
    };
    ep.kind = part(va, ep.pa, ep.size);
    ep.tval = va;
    if (ep.kind == Kind::Ok && straddles(va, size)) {
      ep.kind = part(second_part(va), ep.pa2, ep.size2);
      ep.tval = second_part(va);
    }
    if (ep.kind != Kind::Ok && !faulted) {
      faulted = true;
      p.outcome = (fof && idx != 0) ? Outcome::Trim : Outcome::Trap;
      p.cause = cause_of(ep.kind, store);
      p.tval = ep.tval;
      p.idx = idx;
    }
    p.elems.push_back(ep);
  }
  return p;
}

}  // namespace cvtm
