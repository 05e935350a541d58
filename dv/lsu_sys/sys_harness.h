#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "cvt_model.h"
#include "lsu_model.h"
#include "lsu_rules.h"

class Vlsu_sys_top;
class VerilatedContext;

namespace lsys {

class Rng {
 public:
  explicit Rng(uint64_t seed) : gen_(seed) {}
  uint64_t next() { return gen_(); }
  uint64_t range(uint64_t lo, uint64_t hi) { return lo + next() % (hi - lo + 1); }
  bool chance(double p) { return p > 0 && std::uniform_real_distribution<double>(0, 1)(gen_) < p; }

 private:
  std::mt19937_64 gen_;
};

// physical memory behind both the data cache and the walker
class PhysMem {
 public:
  explicit PhysMem(uint64_t salt) : init_(salt) {}
  uint8_t byte(uint64_t pa) const;
  void set_byte(uint64_t pa, uint8_t v);
  uint64_t read64(uint64_t pa) const;
  void write64(uint64_t pa, uint64_t v);

 private:
  using Frame = std::array<uint8_t, 4096>;
  Frame &frame(uint64_t pa);
  lsum::Memory init_;
  std::unordered_map<uint64_t, Frame> frames_;
};

// sv39 tables, written to physical memory and mirrored for the translation model
class Tables {
 public:
  Tables(PhysMem &mem, cvtm::PteMemory &mirror, uint64_t base) : mem_(mem), mirror_(mirror), next_(base >> 12) {}

  uint64_t new_table();
  uint64_t pte_addr(uint64_t root, uint64_t va, int level);
  void link(uint64_t root, uint64_t va, uint64_t table);
  uint64_t map(uint64_t root, uint64_t va, uint64_t ppn, uint64_t flags);
  void write(uint64_t addr, uint64_t pte);
  bool is_table(uint64_t pa) const { return frames_.count(pa >> 12) != 0; }

 private:
  PhysMem &mem_;
  cvtm::PteMemory &mirror_;
  uint64_t next_;
  std::set<uint64_t> frames_;
};

constexpr uint64_t kRw = cvtm::kPteV | cvtm::kPteR | cvtm::kPteW | cvtm::kPteA | cvtm::kPteD;
constexpr uint64_t kRo = cvtm::kPteV | cvtm::kPteR | cvtm::kPteA;

// one instruction of the core's program
struct Insn {
  uint64_t id = 0;
  lsum::Instr in;
  lsum::Operands ops;
  lsum::Plan plan;
  int tag = -1;
  bool accepted = false;
  uint64_t accept_cycle = 0;
  bool committed = false;
  uint64_t commit_cycle = UINT64_MAX;
  unsigned commit_delay = 0;
  bool kill_planned = false;
  bool killed = false;
  uint64_t kill_cycle = UINT64_MAX;
  bool discarded = false;
  bool dropped = false;  // in flight at a reset
  bool retired = false;
  uint64_t retire_cycle = 0;
  uint64_t cpl_offer_cycle = UINT64_MAX;
  lsum::Record record;
  lsum::Group regs{};
  std::array<bool, lsum::kGroupBytes> written{};
  uint8_t rows_written = 0;
  std::array<uint64_t, lsum::kGroupRegs> row_offer{};  // first offer of each row's write
  uint64_t error_cycle = UINT64_MAX;  // the error response of the faulting part taken
  std::array<uint64_t, lsum::kGroupRegs> row_response{};  // last response taken with a part of each row
  std::vector<lsum::Expect> expect_bytes;  // kept for a load out of the program, whose writes may still arrive
  uint8_t data_rows_requested = 0;
  bool mask_requested = false;
  uint64_t first_rfwr_cycle = UINT64_MAX;
  uint64_t clear_cycle = 0;
  uint64_t clear_seen = UINT64_MAX;
  bool elem_seen = false;
};

class System {
 public:
  System(uint64_t seed, const std::string &name);
  ~System();

  Rng rng;
  PhysMem mem;
  cvtm::PteMemory ptes;
  Tables tables;
  cvtm::Options xlate_opt;
  cvtm::Context ctx;
  lsum::Env env;
  lsum::Memory expect;
  uint64_t cycle = 0;
  std::string name;

  // knobs
  enum class Commit { Next, Safe };
  Commit commit_mode = Commit::Next;
  unsigned commit_delay_max = 0;
  unsigned mem_lat_min = 6, mem_lat_max = 6;
  bool mem_any_order = false;
  double mem_req_ready_p = 1.0;
  double mem_rsp_valid_p = 1.0;
  double rfwr_ready_p = 1.0;
  double cpl_ready_p = 1.0;
  double opreq_ready_p = 1.0;
  double opdata_valid_p = 1.0;
  unsigned op_latency = 3;
  unsigned walk_lat_min = 6, walk_lat_max = 6;
  double walk_ready_p = 1.0;
  unsigned clear_delay_max = 0;
  double instr_gap_p = 0.0;
  uint64_t watchdog = 20000;

  // page map of the data regions
  std::map<uint64_t, uint64_t> leaf_of;  // virtual page to leaf pte address
  std::map<uint64_t, uint64_t> d_watch;  // leaf pte with D clear when mapped, to its virtual page
  std::set<uint64_t> d_required, d_allowed;  // virtual pages, from performed stores
  uint64_t root = 0;
  void map_page(uint64_t va, uint64_t pa, uint64_t flags);
  void unmap_page(uint64_t va);
  void refresh_env();

  // core side
  Insn *issue(const lsum::Instr &in, const lsum::Operands &ops);
  void context(const cvtm::Context &c, bool wait = true);
  void fence(const cvtm::Fence &f);
  void kill(Insn *victim);
  void reset(unsigned cycles = 4);
  void reset_in_traffic(unsigned cycles = 4);

  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()> &done, uint64_t max_cycles);
  bool drain(uint64_t max_cycles = 400000);
  bool idle() const;
  bool queue_empty() const { return pending_.empty(); }
  unsigned in_flight() const;

  void fail(const std::string &msg);
  bool failed() const { return !errors_.empty(); }
  bool stuck() const { return stuck_; }
  bool finish();

  // observations
  const std::deque<std::unique_ptr<Insn>> &insns() const { return all_; }
  uint64_t first_store_write = UINT64_MAX;
  uint64_t fence_acks = 0;
  uint64_t ctx_writes = 0;
  uint64_t walk_reads = 0, walk_cas = 0;
  uint64_t mem_loads = 0, mem_stores = 0;
  uint64_t kills = 0, traps = 0, trims = 0, flushes = 0, checked = 0, discards = 0;
  uint64_t pmp_denies = 0, rsp_errors = 0;
  uint64_t beats = 0;

 private:
  struct OpReq {
    Insn *insn;
    unsigned kind, vreg;
    uint64_t due;
  };
  struct Load {
    bool busy = false;
    std::array<uint8_t, 64> data{};
    bool err = false;
    uint64_t due = 0;
    uint64_t line = 0;
    uint64_t be = 0;
  };
  struct WalkReq {
    unsigned tag;
    uint64_t data;
    bool err;
    uint64_t due;
  };

  void drive();
  void sample();
  void accept(Insn *x, unsigned tag);
  void retire(Insn *x, const lsum::Record &r);
  void do_kill(Insn *victim);
  void process();
  void check_insn(Insn *x);
  unsigned check_row(Insn *x, const lsum::Expect *e, unsigned row, bool complete, std::string &first);
  void check_discarded(Insn *x);
  Insn *pick_commit();
  Insn *holder(unsigned tag, const char *port);
  std::string what(const Insn *x) const;

  std::unique_ptr<VerilatedContext> ctxp_;
  std::unique_ptr<Vlsu_sys_top> dut_;
  std::vector<std::string> errors_;
  int seen_errors_ = 0;
  bool stuck_ = false;
  bool in_reset_ = true;
  bool first_after_reset_ = false;
  bool trace_ = false;

  uint64_t next_id_ = 1;
  std::deque<std::unique_ptr<Insn>> all_;
  std::deque<Insn *> pending_;
  std::deque<Insn *> order_;  // accepted, in program order, not yet checked
  std::vector<Insn *> flight_;  // accepted and not retired or killed
  Insn *holder_[4] = {nullptr, nullptr, nullptr, nullptr};
  unsigned next_tag_ = 0;
  bool wait_ctx_ = false;

  // driven this cycle
  bool instr_valid_ = false;
  bool commit_valid_ = false;
  Insn *commit_insn_ = nullptr;
  bool kill_valid_ = false;
  Insn *kill_insn_ = nullptr;
  Insn *kill_request_ = nullptr;
  Insn *trap_kill_after_ = nullptr;
  bool cpl_ready_ = true, opreq_ready_ = true, rfwr_ready_ = true, mem_req_ready_ = true, walk_ready_ = true;
  uint8_t ord_clear_ = 0;

  std::deque<OpReq> opreqs_;
  bool opdata_valid_ = false;
  Load loads_[32];
  unsigned loads_out_ = 0;
  bool rsp_valid_ = false;
  unsigned rsp_lid_ = 0;
  bool pmp_pending_ = false;
  bool pmp_answer_ = false;
  uint64_t pmp_pa_ = 0;
  unsigned pmp_count_ = 0;
  bool pmp_store_ = false;
  std::deque<cvtm::Context> ctx_q_;
  std::deque<cvtm::Fence> fence_q_;
  bool fence_open_ = false;
  std::vector<WalkReq> walks_;
  bool walk_rsp_valid_ = false;
  WalkReq walk_rsp_{};
  std::set<uint64_t> stored_;  // bytes written at the data cache port
  uint64_t progress_ = 0;

  // stability under back-pressure
  bool cpl_stall_ = false, rfwr_stall_ = false, mem_stall_ = false, opreq_stall_ = false;
  uint64_t rfwr_since_ = 0;
  uint64_t cpl_sig_ = 0, rfwr_sig_ = 0, mem_sig_ = 0, opreq_sig_ = 0;

  lsum::PortRules rules_;
};

// tests
using TestFn = std::function<bool(uint64_t seed)>;
struct TestEntry {
  std::string name;
  TestFn fn;
};
std::vector<TestEntry> &registry();
struct Register {
  Register(const std::string &name, TestFn fn) { registry().push_back({name, fn}); }
};

std::string hex(uint64_t v);
bool replay_file(const std::string &path);

}  // namespace lsys
