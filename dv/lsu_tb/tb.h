#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <unordered_set>
#include <string>
#include <unordered_map>
#include <vector>

#include "lsu_model.h"
#include "lsu_rules.h"

class Vlsu_tb_top;
class VerilatedContext;

namespace ltb {

class Rng {
 public:
  explicit Rng(uint64_t seed) : gen_(seed) {}
  uint64_t next() { return gen_(); }
  uint64_t range(uint64_t lo, uint64_t hi) { return lo + next() % (hi - lo + 1); }
  bool chance(double p) { return p >= 1.0 || (p > 0.0 && std::uniform_real_distribution<double>(0, 1)(gen_) < p); }

 private:
  std::mt19937_64 gen_;
};

struct Knobs {
  // core
  double instr_p = 0.8;
  double commit_p = 0.6;
  bool eager_commit = false;  // commit in the cycle after acceptance, as the targets do
  double kill_p = 0.0;
  double scalar_p = 0.5;
  double cpl_ready_p = 1.0;

  // translation
  double elem_ready_p = 1.0;
  unsigned elem_stall_max = 0;
  unsigned xlate_lat_min = 2;
  unsigned xlate_lat_max = 8;
  double miss_p = 0.0;
  unsigned miss_lat = 40;
  unsigned record_delay_max = 2;
  bool hold_records = false;  // no new fault record is offered while set
  double empty_group_p = 0.5;

  // data cache and PMP
  double mem_ready_p = 1.0;
  unsigned mem_lat_min = 6;
  unsigned mem_lat_max = 6;
  bool mem_out_of_order = false;
  unsigned mem_error_delay = 0;  // added to the latency of an error line

  // operand and register file ports
  double opreq_ready_p = 1.0;
  unsigned op_lat_min = 3;
  unsigned op_lat_max = 3;
  double rfwr_ready_p = 1.0;

  uint64_t watchdog = 4000;
  uint64_t max_cycles = 300000;
};

struct ScalarOp {
  bool store = false;
  uint64_t pa = 0;
  unsigned size = 8;
  uint64_t data = 0;
  bool dispatched = false;
  bool performed = false;
  bool squashed = false;
  uint64_t ready_cycle = 0;
  uint64_t dispatch_cycle = 0;
  std::vector<uint8_t> read;
};

struct VecOp {
  unsigned id = 0;
  lsum::Instr in;
  lsum::Operands ops;
  lsum::Plan plan;
  std::array<bool, lsum::kGroupBytes> body{};
  std::unordered_set<uint64_t> read_bytes;

  // core side
  bool accepted = false;
  int tag = -1;
  uint64_t accept_cycle = 0;
  bool committed = false;
  uint64_t commit_cycle = 0;
  bool killed = false;
  uint64_t kill_cycle = 0;
  bool dropped = false;  // lost to a reset
  bool unchecked = false;
  bool retired = false;
  uint64_t retire_cycle = 0;
  bool cpl_offered = false;
  uint64_t cpl_offer_cycle = 0;
  lsum::Record cpl;
  bool hold_done = false;
  bool ord_seen = false;
  uint64_t ord_seen_cycle = 0;
  bool evaluated = false;

  // register writes
  lsum::Group image{};
  std::array<bool, lsum::kGroupBytes> written{};
  std::array<unsigned, lsum::kGroupRegs> row_writes{};
  std::array<uint64_t, lsum::kGroupRegs> row_offer{};  // first offer of each row's write
  uint64_t error_cycle = UINT64_MAX;  // the error response of the faulting part taken
  std::array<uint64_t, lsum::kGroupRegs> row_response{};  // last response taken with a part of each row
  std::vector<lsum::Expect> expect;  // kept for a killed load, whose writes may still arrive

  // operand requests
  bool mask_asked = false;
  unsigned data_asked = 0;
  std::array<uint64_t, lsum::kGroupRegs> data_cycle{};  // transfer of each store data row request
  unsigned index_next = 0;
  std::array<uint64_t, lsum::kGroupRegs> index_cycle{};  // first transfer of each index register request
  unsigned index_refetches = 0;
  uint64_t refetch_cycle = 0;
  uint64_t operand_cycle = 0;

  // translation side
  bool first_offered = false;
  uint64_t first_offer_cycle = 0;
  bool first_beat = false;
  uint64_t first_beat_cycle = 0;
  bool last_beat = false;
  int last_idx = -1;
  unsigned sent_pos = 0;
  bool xfault = false;
  unsigned xk = 0;
  uint8_t xcause = 0;
  uint64_t xtval = 0;
  bool xflushed = false;
  VecOp *flushed_by = nullptr;
  unsigned groups_pending = 0;
  uint64_t last_group_cycle = 0;
  bool rec_sent = false;
  uint64_t rec_cycle = 0;
  std::set<uint64_t> dirtied;

  bool in_flight() const { return accepted && !retired && !killed && !dropped; }
};

struct Op {
  VecOp *vec = nullptr;
  ScalarOp *scalar = nullptr;
};

struct Stats {
  uint64_t first_accept = 0;
  uint64_t last_retire = 0;
  uint64_t fields = 0;
  uint64_t bytes = 0;
  uint64_t first_write = 0;
  uint64_t first_mem_store = 0;
};

class Harness {
 public:
  Harness(const std::string &name, uint64_t seed);
  ~Harness();

  lsum::Env env;  // translation, PMP and error lines as the testbench answers them
  Knobs knobs;
  Rng rng;
  std::string name;
  uint64_t cycle = 0;
  Stats stats;

  // program
  VecOp *vec(const lsum::Instr &in, const lsum::Operands &ops);
  VecOp *vec(const lsum::Instr &in);
  ScalarOp *scalar_store(uint64_t pa, unsigned size, uint64_t data);
  ScalarOp *scalar_load(uint64_t pa, unsigned size);
  lsum::Operands random_operands(const lsum::Instr &in);

  // running
  void start(unsigned reset_cycles = 5);
  void step();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()> &done, uint64_t max_cycles);
  bool finish();
  void reset(unsigned cycles);
  bool program_done() const;
  bool idle() const;
  void kill_now(VecOp *op);
  bool sample_ready_first_cycle = false;
  bool hold_dispatch = false;
  uint64_t release_cycle = 0;

  void fail(const std::string &msg);
  void fail_data(const std::string &msg);
  void fail_rule(const std::string &msg);
  bool failed() const { return !errors_.empty(); }
  bool passed() const { return errors_.empty() && data_errors_.empty() && rule_errors_.empty(); }
  uint64_t memory(uint64_t pa) const;
  void poke(uint64_t pa, uint8_t v);
  const std::vector<std::unique_ptr<VecOp>> &vec_ops() const { return vecs_; }
  unsigned load_ids() const { return load_ids_; }

  // outputs seen in the last cycle
  bool instr_ready_seen = false;
  unsigned ord_pending_seen = 0;
  uint64_t mem_writes = 0;
  uint64_t mem_reads = 0;
  uint64_t mem_responses = 0;
  uint64_t kills = 0;
  uint64_t flushes = 0;

  // memory requests and load responses taken, and PMP answers, while log_memory is set
  struct MemEvent {
    uint64_t cycle = 0;
    bool response = false;
    bool store = false;
    bool err = false;
    uint64_t line = 0;
    uint64_t be = 0;
    unsigned lid = 0;
    uint64_t offered = 0;  // first offer of a request
  };
  struct PmpEvent {
    uint64_t cycle = 0;  // the answer
    uint64_t pa = 0;
    unsigned count = 0;
    bool store = false;
    bool denied = false;
  };
  bool log_memory = false;
  std::vector<MemEvent> mem_log;
  std::vector<PmpEvent> pmp_log;

 private:
  struct Sample;
  struct Group {
    VecOp *op = nullptr;
    bool lane_valid[8] = {};
    unsigned idx[8] = {};
    uint64_t va[8] = {};
    bool squash[8] = {};
    uint64_t pa[8] = {};
    bool straddle[8] = {};
    uint64_t pa2[8] = {};
    uint64_t due = 0;
    bool final = false;
  };
  struct Load {
    unsigned lid = 0;
    uint64_t line = 0;
    std::array<uint8_t, 64> data{};
    uint64_t be = 0;
    bool err = false;
    uint64_t due = 0;
    const VecOp *op = nullptr;  // the one load that owns every enabled byte, if there is one
  };
  struct OpData {
    VecOp *op = nullptr;
    unsigned kind = 0;
    unsigned vreg = 0;
    uint64_t due = 0;
  };

  void drive();
  void drive_idle();
  void sample(Sample &s);
  void update(const Sample &s);
  void check_reset_outputs(const Sample &s);
  void check_stable(const Sample &s);

  void core_decide();
  void core_scalar();
  void dispatch_scalars();
  void check_ready_paths();
  bool commit_allowed(const VecOp *op) const;
  bool settled(const VecOp *older, uint64_t entered, bool same_cycle) const;
  void apply_kill(VecOp *op);
  void squash_after(size_t pos);

  void beat(const Sample &s);
  void finalize(Group &g);
  void open_window(VecOp *trap);
  void mem_request(const Sample &s, bool fresh);
  void register_write(const Sample &s);
  void completion_offer(const Sample &s);
  void completion(const Sample &s);
  void operand_request(const Sample &s);

  void advance_model();
  void dump() const;
  void cover(const std::string &point) { ++covers_[point]; }
  void trace(const std::string &line) const;
  void evaluate(VecOp &v);
  void note_write(VecOp &v, const Sample &s);
  void check_loaded(VecOp &v, bool complete);
  unsigned check_row(VecOp &v, const lsum::Expect *e, unsigned row, bool complete);
  void evaluate_scalar(ScalarOp &o);
  size_t position(const VecOp *op) const;

  std::unique_ptr<VerilatedContext> ctxp_;
  std::unique_ptr<Vlsu_tb_top> dut_;
  std::vector<std::string> errors_;
  std::vector<std::string> data_errors_;
  std::vector<std::string> rule_errors_;
  bool in_reset_ = true;
  bool started_ = false;
  bool trace_ = false;

  std::vector<Op> program_;
  std::vector<std::unique_ptr<VecOp>> vecs_;
  std::vector<std::unique_ptr<ScalarOp>> scalars_;
  std::unordered_map<const VecOp *, size_t> pos_;
  size_t dispatch_ = 0;
  size_t eval_ = 0;
  lsum::Memory model_mem_;
  std::unordered_map<uint64_t, uint8_t> mem_;

  // core state
  VecOp *offer_ = nullptr;
  unsigned next_tag_ = 0;
  VecOp *owner_[4] = {};
  bool commit_now_ = false;
  unsigned commit_tag_ = 0;
  VecOp *commit_op_ = nullptr;
  bool kill_now_ = false;
  unsigned kill_tag_ = 0;
  VecOp *kill_op_ = nullptr;
  VecOp *forced_kill_ = nullptr;
  std::deque<VecOp *> trap_kills_;
  unsigned ord_clear_ = 0;
  uint64_t last_kill_cycle_ = 0;
  bool any_kill_ = false;

  // translation
  VecOp *xcur_ = nullptr;
  VecOp *xlast_on_tag_[4] = {};
  std::deque<VecOp *> xorder_;
  std::deque<Group> groups_;
  uint64_t group_due_ = 0;
  bool window_open_ = false;
  VecOp *window_trap_ = nullptr;
  bool result_valid_ = false;
  bool fault_valid_ = false;
  uint64_t record_ready_at_ = 0;
  VecOp *record_op_ = nullptr;
  unsigned elem_stall_ = 0;

  // data cache and PMP
  unsigned load_ids_ = 0;
  std::vector<Load> loads_;
  bool rsp_valid_ = false;
  Load rsp_;
  bool pmp_pending_ = false;
  bool pmp_deny_next_ = false;
  uint64_t pmp_pa_ = 0;
  unsigned pmp_count_ = 0;
  bool pmp_store_ = false;
  bool mem_req_prev_valid_ = false;
  bool mem_req_prev_taken_ = true;

  // operands
  std::deque<OpData> opq_;
  uint64_t op_due_ = 0;
  uint64_t operand_moved_ = 0;  // last operand request or data transfer

  // offers of the block, for stability and kill checks
  struct Held {
    bool valid = false;
    uint64_t since = 0;
    std::vector<uint32_t> payload;
  };
  Held held_cpl_, held_opreq_, held_rfwr_, held_elem_, held_mem_;
  uint64_t progress_ = 0;
  std::map<std::string, uint64_t> covers_;
  lsum::PortRules rules_;
};

const std::vector<std::string> &cover_points();

// tests
using TestFn = std::function<bool(uint64_t seed)>;
struct TestEntry {
  std::string name;
  std::string about;
  TestFn fn;
};
std::vector<TestEntry> &registry();
struct Register {
  Register(const std::string &name, const std::string &about, TestFn fn) {
    registry().push_back({name, about, std::move(fn)});
  }
};

}  // namespace ltb
