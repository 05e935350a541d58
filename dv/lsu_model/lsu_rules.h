#pragma once

#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "lsu_model.h"

namespace lsum {

// printf into a string
inline std::string format(const char *fmt, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, fmt);
  std::vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  return buf;
}

// Memory port and operand port rules of the load-store unit, checked on the transfers that a
// testbench sees at the block's ports. The checker follows the tags itself and keeps what it
// needs of each instruction's plan.
class PortRules {
 public:
  std::function<void(const std::string &)> fail;
  std::function<void(const std::string &)> note;

  // core side
  void accept(uint64_t cycle, unsigned tag, const Plan &plan, const std::string &name);
  void kill(uint64_t cycle, unsigned tag);
  void completion_offered(uint64_t cycle, unsigned tag);
  void reset();
  void finish();

  // faults as the block learns of them
  void translation_fault(uint64_t cycle, unsigned tag, unsigned k);
  void pmp_denied(uint64_t cycle, uint64_t pa, unsigned count, bool store);

  // memory port: a request in the cycle it is first offered and in the cycle it is taken
  void memory_offer(uint64_t cycle, bool store, uint64_t line, uint64_t be);
  void memory_taken(bool store, unsigned lid);
  void memory_response(uint64_t cycle, unsigned lid, bool err);

  // operand port
  void operand_offer(uint64_t cycle, unsigned tag, unsigned kind, unsigned vreg);
  void operand_taken(unsigned tag, unsigned kind, unsigned vreg);
  void operand_answered();

  unsigned late_requests() const { return late_requests_; }
  bool owing() const;

 private:
  struct Reported {
    unsigned k = 0;
    uint64_t cycle = 0;
    Source source = Source::None;
  };
  struct PartRef {
    unsigned k = 0;
    uint64_t bytes = 0;
    unsigned id = 0;
  };
  struct Slot {
    std::string name;
    Instr instr;
    OperandNeeds needs;
    uint64_t order = 0;
    uint64_t accept_cycle = 0;
    bool killed = false;
    uint64_t kill_cycle = 0;
    bool completed = false;
    uint64_t completion_cycle = 0;
    std::vector<Reported> faults;

    // parts of translated fields by line, in field order
    std::unordered_map<uint64_t, std::vector<PartRef>> parts;
    std::vector<bool> requested;

    bool mask_taken = false;
    unsigned rows_asked = 0;
    unsigned index_asked = 0;
    unsigned outstanding = 0;
    bool operand_offered = false;
  };
  struct Fit {
    std::shared_ptr<Slot> slot;
    bool whole = false;
    unsigned low = 0;
    unsigned high = 0;
    std::vector<unsigned> taken;
    const Reported *broken = nullptr;
  };
  struct Load {
    std::shared_ptr<Slot> slot;
    unsigned low = 0;
  };

  Fit fit(const std::shared_ptr<Slot> &s, uint64_t line, uint64_t be, bool unrequested) const;
  const Reported *broken(const Slot &s, unsigned high, uint64_t cycle) const;
  std::string missing(const Slot &s) const;
  void report(const std::string &msg);
  static uint64_t range_bytes(uint64_t pa, unsigned count);
  static const char *source_name(Source s);
  static std::string span(unsigned have, unsigned need, const char *what);

  std::array<std::shared_ptr<Slot>, 4> holder_;
  std::deque<std::shared_ptr<Slot>> answers_;
  std::array<Load, 32> loads_;
  Fit offer_;
  uint64_t order_ = 0;
  unsigned late_requests_ = 0;
};

inline uint64_t PortRules::range_bytes(uint64_t pa, unsigned count) {
  uint64_t ones = count >= 64 ? ~0ull : (1ull << count) - 1;
  return ones << (pa % kLineBytes);
}

inline const char *PortRules::source_name(Source s) {
  switch (s) {
    case Source::Wrap: return "wrapping field";
    case Source::Translation: return "translation fault";
    case Source::Pmp: return "PMP deny";
    case Source::Response: return "response error";
    default: return "fault";
  }
}

inline std::string PortRules::span(unsigned have, unsigned need, const char *what) {
  return format("requested %u of its %u %s", have, need, what);
}

inline void PortRules::report(const std::string &msg) {
  if (fail) fail(msg);
}

// core side

// A wrapping field is counted as reported at acceptance. Neither it nor any later field is
// sent to translation, so no byte at or above it ever has a physical address of its own.
inline void PortRules::accept(uint64_t cycle, unsigned tag, const Plan &plan, const std::string &name) {
  tag &= 3;
  if (const std::shared_ptr<Slot> &old = holder_[tag]) {
    if (old->outstanding)
      report(format("tag %u given to %s in cycle %" PRIu64 " while %u operand registers of %s are outstanding", tag,
                  name.c_str(), cycle, old->outstanding, old->name.c_str()));
    if (old->operand_offered)
      report(format("tag %u given to %s in cycle %" PRIu64 " while an operand request of %s is offered", tag,
                  name.c_str(), cycle, old->name.c_str()));
    std::string left = old->killed ? "" : missing(*old);
    if (!left.empty())
      report(format("tag %u given to %s in cycle %" PRIu64 " after %s %s", tag, name.c_str(), cycle, old->name.c_str(),
                  left.c_str()));
  }

  auto s = std::make_shared<Slot>();
  s->name = name;
  s->instr = plan.instr;
  s->needs = operand_needs(plan.instr);
  s->order = order_++;
  s->accept_cycle = cycle;
  for (const Field &fd : plan.fields) {
    if (fd.wraps) {
      if (s->faults.empty() || s->faults.front().source != Source::Wrap)
        s->faults.push_back({fd.k, cycle, Source::Wrap});
      continue;
    }
    if (!fd.translated) continue;
    for (const Part &pt : fd.parts) {
      s->parts[pt.pa / kLineBytes].push_back({fd.k, range_bytes(pt.pa, pt.bytes), unsigned(s->requested.size())});
      s->requested.push_back(false);
    }
  }
  holder_[tag] = s;
}

inline void PortRules::kill(uint64_t cycle, unsigned tag) {
  Slot *s = holder_[tag & 3].get();
  if (!s || s->killed) return;
  s->killed = true;
  s->kill_cycle = cycle;
}

inline void PortRules::completion_offered(uint64_t cycle, unsigned tag) {
  Slot *s = holder_[tag & 3].get();
  if (!s || s->completed) return;
  s->completed = true;
  s->completion_cycle = cycle;
}

inline void PortRules::reset() {
  for (auto &h : holder_) h.reset();
  answers_.clear();
  for (Load &l : loads_) l = Load();
  offer_ = Fit();
}

// An instruction owes its operand requests only until its tag is given again, so one whose
// completion record was offered and whose tag the run never gives again may end owing some.
inline void PortRules::finish() {
  for (const auto &s : holder_) {
    if (!s || s->killed) continue;
    std::string left = missing(*s);
    if (left.empty()) continue;
    if (!s->completed) {
      report(format("%s ended having %s", s->name.c_str(), left.c_str()));
    } else if (note) {
      note(format("%s ended after its completion record having %s, and its tag was not given again", s->name.c_str(),
                left.c_str()));
    }
  }
}

// some instruction that was not killed still owes an operand request
inline bool PortRules::owing() const {
  for (const auto &s : holder_)
    if (s && !s->killed && !missing(*s).empty()) return true;
  return false;
}

inline std::string PortRules::missing(const Slot &s) const {
  std::vector<std::string> gaps;
  if (s.needs.mask && !s.mask_taken) gaps.push_back("requested no mask");
  unsigned rows = unsigned(__builtin_popcount(s.rows_asked));
  unsigned index = unsigned(__builtin_popcount(s.index_asked));
  if (rows < s.needs.data_rows) gaps.push_back(span(rows, s.needs.data_rows, "store data rows"));
  if (index < s.needs.index_regs) gaps.push_back(span(index, s.needs.index_regs, "index registers"));
  std::string list;
  for (const std::string &g : gaps) list += (list.empty() ? "" : ", ") + g;
  return list;
}

// faults

inline void PortRules::translation_fault(uint64_t cycle, unsigned tag, unsigned k) {
  if (Slot *s = holder_[tag & 3].get()) s->faults.push_back({k, cycle, Source::Translation});
}

// A deny reports a fault when the range checked is one part alone, as in a request of one part
// or the part-by-part check after a denied request of several. The PMP port carries no tag, so
// the check is charged to the oldest instruction that still has that part to send, and
// another instruction with the same part learns of its fault from its own check.
inline void PortRules::pmp_denied(uint64_t cycle, uint64_t pa, unsigned count, bool store) {
  uint64_t bytes = range_bytes(pa, count);
  Slot *oldest = nullptr;
  unsigned k = 0;
  for (const auto &s : holder_) {
    if (!s || s->instr.store != store || (s->killed && s->kill_cycle < cycle)) continue;
    if (oldest && oldest->order < s->order) continue;
    auto it = s->parts.find(pa / kLineBytes);
    if (it == s->parts.end()) continue;
    for (const PartRef &p : it->second) {
      if (p.bytes != bytes || s->requested[p.id] || broken(*s, p.k, cycle)) continue;
      oldest = s.get();
      k = p.k;
      break;
    }
  }
  if (oldest) oldest->faults.push_back({k, cycle, Source::Pmp});
}

// memory port

// The parts of one instruction that make up a request's bytes, each taken for a byte that no
// lower part covers, so that duplicate indices count for the lowest field.
inline PortRules::Fit PortRules::fit(const std::shared_ptr<Slot> &s, uint64_t line, uint64_t be,
                                     bool unrequested) const {
  Fit f;
  f.slot = s;
  auto it = s->parts.find(line);
  if (it == s->parts.end()) return f;
  uint64_t covered = 0;
  for (const PartRef &p : it->second) {
    if ((p.bytes & ~be) || !(p.bytes & ~covered)) continue;
    if (unrequested && s->requested[p.id]) continue;
    if (f.taken.empty()) f.low = p.k;
    f.high = p.k;
    covered |= p.bytes;
    f.taken.push_back(p.id);
  }
  f.whole = be != 0 && covered == be;
  return f;
}

// A response error reported in the cycle a request is first offered may lie below it. Every
// other fault must have been reported in an earlier cycle to forbid the request.
inline const PortRules::Reported *PortRules::broken(const Slot &s, unsigned high, uint64_t cycle) const {
  const Reported *lowest = nullptr;
  for (const Reported &r : s.faults) {
    bool before = r.cycle < cycle || (r.cycle == cycle && r.source != Source::Response);
    if (before && r.k <= high && (!lowest || r.k < lowest->k)) lowest = &r;
  }
  return lowest;
}

// Requests carry no tag, so each is matched to an instruction by its bytes. Candidates go in
// program order, first over parts not yet requested, and a match that keeps the rule wins, so
// that two instructions reading the same bytes never raise a false failure.
inline void PortRules::memory_offer(uint64_t cycle, bool store, uint64_t line, uint64_t be) {
  offer_ = Fit();
  std::vector<std::shared_ptr<Slot>> live;
  for (const auto &s : holder_) {
    if (!s || s->instr.store != store || s->accept_cycle >= cycle) continue;
    if ((s->killed && s->kill_cycle < cycle) || (s->completed && s->completion_cycle < cycle)) continue;
    live.push_back(s);
  }
  std::sort(live.begin(), live.end(), [](const auto &a, const auto &b) { return a->order < b->order; });

  Fit chosen, first_broken;
  for (bool unrequested : {true, false}) {
    for (const auto &s : live) {
      Fit f = fit(s, line, be, unrequested);
      if (!f.whole) continue;
      f.broken = broken(*s, f.high, cycle);
      if (!f.broken) {
        chosen = f;
        break;
      }
      if (!first_broken.slot) first_broken = f;
    }
    if (chosen.slot) break;
  }
  if (!chosen.slot) chosen = first_broken;
  if (!chosen.slot) return;

  if (chosen.broken) {
    ++late_requests_;
    const Reported &r = *chosen.broken;
    report(format("memory %s of line 0x%" PRIx64 " first offered in cycle %" PRIu64
                " carries fields %u to %u of %s, at or above the %s at field %u reported in cycle %" PRIu64,
                store ? "write" : "read", line * kLineBytes, cycle, chosen.low, chosen.high, chosen.slot->name.c_str(),
                source_name(r.source), r.k, r.cycle));
  }
  for (unsigned id : chosen.taken) chosen.slot->requested[id] = true;
  offer_ = chosen;
}

inline void PortRules::memory_taken(bool store, unsigned lid) {
  if (!store) loads_[lid % loads_.size()] = {offer_.slot, offer_.low};
  offer_ = Fit();
}

inline void PortRules::memory_response(uint64_t cycle, unsigned lid, bool err) {
  Load &l = loads_[lid % loads_.size()];
  if (err && l.slot) l.slot->faults.push_back({l.low, cycle, Source::Response});
  l = Load();
}

// operand port

// An index register asked for again forms the tval of a fault, so some fault of the
// instruction must have been reported by then. The second request may come at any time after
// that, also before the first pass over the index group has ended.
inline void PortRules::operand_offer(uint64_t cycle, unsigned tag, unsigned kind, unsigned vreg) {
  Slot *s = holder_[tag & 3].get();
  if (!s) return;
  s->operand_offered = true;
  if (kind != 1 || vreg >= 8 || !((s->index_asked >> vreg) & 1)) return;
  bool faulted = false;
  for (const Reported &r : s->faults) faulted = faulted || r.cycle <= cycle;
  if (!faulted)
    report(format("index register %u of %s requested again in cycle %" PRIu64 " with no fault of it reported", vreg,
                s->name.c_str(), cycle));
}

// Each group is asked for in increasing register order, and a row or register that is out of
// order is named with the lowest one still missing.
inline void PortRules::operand_taken(unsigned tag, unsigned kind, unsigned vreg) {
  std::shared_ptr<Slot> s = holder_[tag & 3];
  if (!s) return;
  s->operand_offered = false;
  auto in_order = [&](unsigned &asked, unsigned count, const char *what, bool again_allowed) {
    if (vreg >= count) return;
    unsigned lower = ~asked & ((1u << vreg) - 1);
    if ((asked >> vreg) & 1) {
      if (!again_allowed) report(format("%s %u of %s requested twice", what, vreg, s->name.c_str()));
    } else if (lower) {
      report(format("%s %u of %s requested before %s %u", what, vreg, s->name.c_str(), what,
                  unsigned(__builtin_ctz(lower))));
    }
    asked |= 1u << vreg;
  };
  if (kind == 0) {
    if (s->mask_taken) report(format("mask of %s requested twice", s->name.c_str()));
    s->mask_taken = true;
  } else if (kind == 1) {
    in_order(s->index_asked, s->needs.index_regs, "index register", true);
  } else if (kind == 2) {
    in_order(s->rows_asked, s->needs.data_rows, "store data row", false);
  }
  ++s->outstanding;
  answers_.push_back(s);
}

inline void PortRules::operand_answered() {
  if (answers_.empty()) return;
  --answers_.front()->outstanding;
  answers_.pop_front();
}

}  // namespace lsum
