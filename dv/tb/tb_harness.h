#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "cvt_model.h"

#ifndef TB_ASID_WIDTH
#define TB_ASID_WIDTH 16
#endif
#ifndef TB_SV48
#define TB_SV48 1
#endif
#ifndef TB_NAPOT
#define TB_NAPOT 1
#endif

class Vcvt_tb_top;
class VerilatedContext;

namespace tb {

using cvtm::Context;
using cvtm::Fence;
using cvtm::Mode;
using cvtm::Priv;

class Rng {
 public:
  explicit Rng(uint64_t seed) : gen_(seed) {}
  uint64_t next() { return gen_(); }
  uint64_t range(uint64_t lo, uint64_t hi) { return lo + next() % (hi - lo + 1); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(gen_) < p; }
  template <class T> const T &pick(const std::vector<T> &v) { return v[next() % v.size()]; }

 private:
  std::mt19937_64 gen_;
};

// one instruction as the address generator sends it
struct Insn {
  bool store = false;
  bool fof = false;
  unsigned size = 3;
  std::vector<std::pair<unsigned, uint64_t>> elems;
  unsigned per_beat = 8;
  bool sparse_lanes = false;
  bool empty_last = false;

  uint64_t model_id = 0;
  int tag = -1;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  bool started = false;
  bool sent = false;
};

// page tables of one address space
struct Space {
  Mode mode = Mode::Sv39;
  uint16_t asid = 0;
  uint64_t root = 0;
};

struct Page {
  uint64_t va = 0;
  int size = cvtm::Size4K;
  uint64_t leaf_addr = 0;
  bool global = false;
  bool good = true;
  int space = 0;
};

class Tables {
 public:
  Tables(cvtm::PteMemory &mem, uint64_t table_base) : mem_(mem), next_(table_base >> 12) {}

  uint64_t new_table() { return next_++; }
  Space make_space(Mode mode, uint16_t asid);
  uint64_t pte_addr(const Space &s, uint64_t va, int level, uint64_t nonleaf_flags = 0);
  uint64_t map(const Space &s, uint64_t va, int size, uint64_t ppn, uint64_t flags,
               uint64_t nonleaf_flags = 0);
  void link(const Space &s, uint64_t va, int level, uint64_t table_ppn,
            uint64_t nonleaf_flags = 0);
  void write(uint64_t addr, uint64_t value) { mem_.write(addr, value, cvtm::Writer::Test); }
  static uint64_t leaf(uint64_t ppn, uint64_t flags) { return (ppn << 10) | flags; }

 private:
  cvtm::PteMemory &mem_;
  uint64_t next_;
};

constexpr uint64_t kRw = cvtm::kPteV | cvtm::kPteR | cvtm::kPteW | cvtm::kPteA | cvtm::kPteD;
constexpr uint64_t kRo = cvtm::kPteV | cvtm::kPteR | cvtm::kPteA;

class Harness {
 public:
  Harness(uint64_t seed, bool hw_ad, const std::string &name);
  ~Harness();

  cvtm::PteMemory mem;
  std::unique_ptr<cvtm::Model> model;
  Rng rng;
  Tables tables;
  uint64_t cycle = 0;
  std::string name;

  // knobs
  double result_ready_p = 1.0;
  double fault_ready_p = 1.0;
  double mem_req_ready_p = 1.0;
  double elem_idle_p = 0.0;
  unsigned lat_min = 1;
  unsigned lat_max = 1;
  bool mem_random_order = false;
  bool mem_hold = false;
  std::set<uint64_t> hold_addrs;
  double race_p = 0.0;
  double race_perm_p = 0.0;
  uint64_t watchdog = 20000;
  bool random_inputs_in_reset = false;

  // drivers
  Insn *send(const Insn &insn);
  void context(const Context &ctx);
  void fence(const Fence &f);
  void inject_stray_response(unsigned tag);
  bool illegal_context(const Context &ctx, uint64_t max_cycles = 2000);

  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()> &done, uint64_t max_cycles);
  bool drain(uint64_t max_cycles = 200000);
  void reset(unsigned cycles = 4);
  bool idle() const;

  // observations
  bool failed() const;
  void fail(const std::string &msg);
  std::vector<std::string> failures() const;
  uint64_t fence_ack_cycle = 0;
  uint64_t fence_accept_cycle = 0;
  bool fence_ready_seen = false;
  bool fence_ack_due() const;
  uint64_t ctx_accept_cycle = 0;
  uint64_t ctx_writes = 0;
  uint64_t mem_reads = 0;
  uint64_t mem_cas = 0;
  uint64_t mem_races = 0;
  std::map<uint64_t, uint64_t> reads_at;
  uint64_t fences_done = 0;
  uint64_t last_result_cycle = 0;
  uint64_t result_offer_cycle = 0;
  uint64_t last_record_cycle = 0;
  uint64_t expected_assertions = 0;
  unsigned outstanding() const { return unsigned(out_.size()); }
  unsigned pending_insns() const { return unsigned(insns_q_.size()) + (cur_ ? 1 : 0); }
  bool ctx_pending() const { return !ctx_q_.empty(); }
  bool fence_busy() const { return !fence_q_.empty() || model->fence_pending(); }
  const std::deque<std::unique_ptr<Insn>> &insns() const { return all_; }
  const cvtm::FaultRecord *record(const Insn *i) const;
  const cvtm::ResultLane *element(const Insn *i, unsigned idx) const;

  // pte helpers for tests
  uint64_t read(uint64_t addr) const { return mem.read(addr); }

 private:
  struct MemReq {
    unsigned tag;
    bool cas;
    uint64_t addr, cmp, swap;
    uint64_t due;
  };
  struct MemRsp {
    unsigned tag;
    uint64_t data;
    bool err;
  };

  void drive();
  void sample_and_commit();
  void capture_start();
  std::string capture_take();
  void capture_stop();
  void mem_pick();
  bool next_beat(cvtm::BeatIn &beat);
  int free_tag() const;

  std::unique_ptr<VerilatedContext> ctxp_;
  std::unique_ptr<Vcvt_tb_top> dut_;
  std::vector<std::string> errors_;

  std::deque<std::unique_ptr<Insn>> all_;
  std::deque<Insn *> insns_q_;
  Insn *cur_ = nullptr;
  size_t cur_pos_ = 0;
  bool cur_empty_sent_ = false;
  bool beat_valid_ = false;
  cvtm::BeatIn beat_;
  bool beat_first_ = false;
  bool beat_last_ = false;
  int tag_owner_[4] = {-1, -1, -1, -1};
  uint64_t tag_free_cycle_[4] = {0, 0, 0, 0};
  std::vector<Insn *> by_tag_[4];
  std::deque<Insn *> open_insns_;

  std::deque<Context> ctx_q_;
  std::deque<Fence> fence_q_;

  std::vector<MemReq> out_;
  bool rsp_valid_ = false;
  MemRsp rsp_;
  bool rsp_stray_ = false;
  std::deque<unsigned> stray_q_;

  bool in_reset_ = true;
  std::string expected_assertion_;
  bool trace_ = false;
  bool keep_going_ = false;
  int seen_errors_ = 0;
  int saved_stdout_ = -1;
  std::FILE *capture_ = nullptr;
  long capture_read_ = 0;
  bool first_after_reset_ = false;
  uint64_t progress_cycle_ = 0;
  bool result_ready_ = true, fault_ready_ = true, mem_req_ready_ = true;

  // stability of outputs under backpressure
  bool prev_result_stall_ = false, prev_fault_stall_ = false, prev_mem_stall_ = false;
  std::vector<uint32_t> prev_result_, prev_fault_, prev_mem_;
};

// tests
using TestFn = std::function<bool(uint64_t seed)>;
struct TestEntry {
  std::string name;
  TestFn fn;
  std::string about;
};
std::vector<TestEntry> &registry();
struct Register {
  Register(const std::string &name, const std::string &about, TestFn fn) {
    registry().push_back({name, fn, about});
  }
};

bool finish(Harness &h, const std::string &test);
bool replay_file(const std::string &path, bool hw_ad, uint64_t seed);

}  // namespace tb
