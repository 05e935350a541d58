#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

namespace cvtm {

// pte bits
constexpr uint64_t kPteV = 1ull << 0;
constexpr uint64_t kPteR = 1ull << 1;
constexpr uint64_t kPteW = 1ull << 2;
constexpr uint64_t kPteX = 1ull << 3;
constexpr uint64_t kPteU = 1ull << 4;
constexpr uint64_t kPteG = 1ull << 5;
constexpr uint64_t kPteA = 1ull << 6;
constexpr uint64_t kPteD = 1ull << 7;
constexpr uint64_t kPteN = 1ull << 63;
constexpr uint64_t kPteReserved = 0x7full << 54;
constexpr uint64_t kPtePbmt = 3ull << 61;
constexpr uint64_t kPpnMask = (1ull << 44) - 1;
constexpr uint64_t kPaMask = (1ull << 56) - 1;

enum class Mode : uint8_t { Bare = 0, Sv39 = 8, Sv48 = 9 };
enum class Priv : uint8_t { U = 0, S = 1, M = 3 };
enum class Kind : uint8_t { Ok, Page, Access };
enum class Outcome : uint8_t { Complete = 0, Trap = 1, Trim = 2, Flush = 3 };
enum class Writer : uint8_t { Test, Block, Other };

enum PageSize : uint8_t { Size4K = 0, Size64K = 1, Size2M = 2, Size1G = 3, Size512G = 4 };

const char *outcome_name(Outcome o);
const char *size_name(int size);

struct Options {
  bool sv48 = true;
  bool napot = true;
  bool hw_ad = true;
  unsigned asid_width = 16;
};

struct Context {
  Mode mode = Mode::Bare;
  uint16_t asid = 0;
  uint64_t root = 0;
  Priv priv = Priv::M;
  bool sum = false;
  bool mxr = false;

  bool bare() const { return mode == Mode::Bare || priv == Priv::M; }
  std::string str() const;
};

struct Fence {
  bool rs1_nz = false;
  uint64_t va = 0;
  bool rs2_nz = false;
  uint16_t asid = 0;

  std::string str() const;
};

uint64_t vpn36(uint64_t va);
uint64_t vpn_mask(int size);
unsigned elem_bytes(unsigned size_code);
bool straddles(uint64_t va, unsigned size_code);
uint64_t second_part(uint64_t va);
unsigned cause_of(Kind kind, bool store);

// versioned sparse pte memory
class PteMemory {
 public:
  struct Entry {
    uint64_t version;
    uint64_t value;
    Writer who;
  };

  uint64_t version() const { return version_; }
  uint64_t read(uint64_t addr) const;
  uint64_t read_at(uint64_t addr, uint64_t version) const;
  uint64_t write(uint64_t addr, uint64_t value, Writer who);
  uint64_t next_change(uint64_t addr, uint64_t version) const;
  bool ever_set(uint64_t addr, uint64_t bits, uint64_t from, uint64_t to) const;
  uint64_t last_foreign(uint64_t addr) const;

  void set_error(uint64_t addr, bool on);
  bool error(uint64_t addr) const { return errors_.count(addr & ~7ull) != 0; }

  const std::unordered_map<uint64_t, std::vector<Entry>> &history() const { return history_; }
  void clear();

 private:
  uint64_t version_ = 0;
  std::unordered_map<uint64_t, std::vector<Entry>> history_;
  std::set<uint64_t> errors_;
};

// one walk of one part at one memory version
struct Walk {
  Kind kind = Kind::Ok;
  uint64_t pte = 0;
  uint64_t leaf_addr = 0;
  int level = 0;
  int size = Size4K;
  bool global = false;
  uint64_t pa = 0;
  std::vector<uint64_t> path;
};

Walk walk(const PteMemory &mem, const Context &ctx, uint64_t va, uint64_t version,
          const Options &opt);
bool canonical(const Context &ctx, uint64_t va);
bool load_check(uint64_t pte, const Context &ctx);
bool store_check(uint64_t pte, const Context &ctx);
Kind release_check(const Walk &w, const Context &ctx, bool store, const Options &opt);

// one translation a part may legally receive
struct Candidate {
  Kind kind = Kind::Ok;
  uint64_t pa = 0;
  int size = Size4K;
  bool global = false;
  bool bare = false;
  uint64_t leaf_addr = 0;
  uint64_t pte = 0;
  uint64_t from = 0;
  uint64_t until = 0;
  bool load_ok = false;
  bool store_ok = false;
};

struct FenceEvent {
  Fence fence;
  uint64_t accept_cycle = 0;
  uint64_t version = 0;
  uint64_t ack_cycle = UINT64_MAX;
};

// static prediction of one instruction at the latest memory version
struct ElementPrediction {
  Kind kind = Kind::Ok;
  uint64_t tval = 0;
  uint64_t pa = 0;
  uint64_t pa2 = 0;
  int size = 0;
  int size2 = 0;
};

struct InsnPrediction {
  Outcome outcome = Outcome::Complete;
  unsigned cause = 0;
  uint64_t tval = 0;
  unsigned idx = 0;
  std::vector<ElementPrediction> elems;
};

struct BeatLane {
  bool active = false;
  uint64_t va = 0;
  unsigned idx = 0;
};

struct BeatIn {
  unsigned tag = 0;
  bool store = false;
  bool fof = false;
  unsigned size = 0;
  bool last = false;
  BeatLane lane[8];
};

struct ResultLane {
  bool valid = false;
  unsigned idx = 0;
  bool squash = false;
  uint64_t pa = 0;
  int psize = 0;
  bool straddle = false;
  uint64_t pa2 = 0;
  int psize2 = 0;
};

struct ResultGroup {
  unsigned tag = 0;
  ResultLane lane[8];
};

struct FaultRecord {
  unsigned tag = 0;
  Outcome outcome = Outcome::Complete;
  unsigned cause = 0;
  uint64_t tval = 0;
  unsigned idx = 0;
  std::string str() const;
};

// transaction-level model and checker of the whole block
class Model {
 public:
  struct Element {
    unsigned idx = 0;
    uint64_t va = 0;
    bool straddle = false;
    uint64_t va2 = 0;
    uint64_t accept_cycle = 0;
    bool answered = false;
    ResultLane result;
    uint64_t answer_cycle = 0;
    uint64_t answer_version = 0;
  };

  struct Instance {
    uint64_t id = 0;
    unsigned tag = 0;
    bool store = false;
    bool fof = false;
    unsigned size = 0;
    Context ctx;
    int gen = 0;
    uint64_t first_cycle = 0;
    bool last_seen = false;
    bool closed = false;
    bool aborted = false;
    FaultRecord record;
    uint64_t record_cycle = 0;
    std::map<unsigned, Element> elems;
  };

  Model(PteMemory &mem, Options opt);

  const Options &options() const { return opt_; }
  const Context &current_context() const { return gen_[cur_]; }
  uint16_t port_asid(uint16_t asid) const;
  bool legal_context(const Context &ctx) const;

  // port events in cycle order, a beat before a context write or fence of its cycle
  uint64_t beat(const BeatIn &b, uint64_t cycle);
  void context_write(const Context &ctx, uint64_t cycle);
  void fence_accept(const Fence &f, uint64_t cycle);
  void fence_ack(uint64_t cycle);
  void result(const ResultGroup &g, uint64_t cycle);
  void fault(const FaultRecord &r, uint64_t cycle);
  void block_cas(uint64_t addr, uint64_t cmp, uint64_t swap, bool success, uint64_t cycle);
  void reset(uint64_t cycle);

  // end of run checks
  void finish();

  InsnPrediction predict(const Context &ctx, bool store, bool fof, unsigned size,
                         const std::vector<std::pair<unsigned, uint64_t>> &elems) const;

  const Instance *instance(uint64_t id) const;
  size_t open_instances() const { return open_.size(); }
  bool fence_pending() const { return fence_open_; }
  uint64_t elements_checked() const { return elements_checked_; }
  uint64_t records_checked() const { return records_checked_; }
  uint64_t ptes_checked() const { return ptes_checked_; }

  std::vector<std::string> errors;
  std::vector<std::string> violations;
  void error(const std::string &msg);

 private:
  struct PendingBeat {
    uint64_t inst = 0;
    unsigned tag = 0;
    unsigned mask = 0;
    unsigned idx[8] = {};
  };

  std::vector<Candidate> candidates(const Instance &in, uint64_t va, uint64_t accept_cycle,
                                    uint64_t upto) const;
  bool covers(const FenceEvent &f, const Instance &in, uint64_t va, const Candidate &c) const;
  bool check_part(const Instance &in, const Element &e, uint64_t va, uint64_t pa, int psize,
                  const char *part);
  bool check_fault(const Instance &in, const Element &e, const FaultRecord &r);
  void note_leaves(const Instance &in, const Element &e, uint64_t upto, bool lenient);
  Instance *open_by_tag(unsigned tag);

  PteMemory &mem_;
  Options opt_;
  Context gen_[2];
  int cur_ = 0;
  std::vector<FenceEvent> fences_;
  bool fence_open_ = false;
  bool undefined_ = false;

  uint64_t next_id_ = 1;
  std::map<uint64_t, Instance> instances_;
  std::vector<uint64_t> open_;
  uint64_t building_ = 0;
  std::deque<PendingBeat> beats_;

  struct TrapWindow {
    uint64_t inst;
    uint64_t record_cycle;
  };
  std::vector<TrapWindow> traps_;

  std::set<uint64_t> a_ok_;
  std::set<uint64_t> d_ok_;
  struct CasEvent {
    uint64_t addr, cmp, swap, cycle;
  };
  std::vector<CasEvent> cas_;

  uint64_t elements_checked_ = 0;
  uint64_t records_checked_ = 0;
  uint64_t ptes_checked_ = 0;
};

}  // namespace cvtm
