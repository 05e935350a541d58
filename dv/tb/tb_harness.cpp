#include "tb_harness.h"

#include <sys/stat.h>
#include <unistd.h>

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vcvt_tb_top.h"
#include "verilated.h"

namespace tb {

namespace {

// packed struct layouts, lsb of each field
constexpr int kLaneW = 74;
constexpr int kElemLast = 8 * kLaneW;
constexpr int kResLaneW = 130;
constexpr int kResTag = 8 * kResLaneW;

uint64_t get(const uint32_t *w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    v |= uint64_t((w[b >> 5] >> (b & 31)) & 1) << i;
  }
  return v;
}

void put(uint32_t *w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    uint32_t m = 1u << (b & 31);
    if ((v >> i) & 1) {
      w[b >> 5] |= m;
    } else {
      w[b >> 5] &= ~m;
    }
  }
}

template <class W> std::vector<uint32_t> words(const W &w, size_t n) {
  const uint32_t *p = &w[0];
  return std::vector<uint32_t>(p, p + n);
}

std::string hex(uint64_t v) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "0x%" PRIx64, v);
  return buf;
}

// the simulator reports a failed assertion under its scope, which ends in the label
const char *const kModeAssertion = "u_top.u_ctx_fence.ctx_mode_legal_a";

size_t count_of(const std::string &text, const std::string &word) {
  size_t n = 0;
  for (size_t at = text.find(word); at != std::string::npos; at = text.find(word, at + 1)) ++n;
  return n;
}

}  // namespace

std::vector<TestEntry> &registry() {
  static std::vector<TestEntry> r;
  return r;
}

// page tables

Space Tables::make_space(Mode mode, uint16_t asid) {
  Space s;
  s.mode = mode;
  s.asid = asid;
  s.root = new_table();
  return s;
}

uint64_t Tables::pte_addr(const Space &s, uint64_t va, int level, uint64_t nonleaf_flags) {
  int levels = s.mode == Mode::Sv48 ? 4 : 3;
  uint64_t table = s.root;
  for (int i = levels - 1; i > level; --i) {
    uint64_t addr = (table << 12) + ((va >> (12 + 9 * i)) & 0x1ff) * 8;
    uint64_t pte = mem_.read(addr);
    bool nonleaf = (pte & cvtm::kPteV) && !(pte & (cvtm::kPteR | cvtm::kPteX));
    if (!nonleaf) {
      uint64_t t = new_table();
      mem_.write(addr, leaf(t, cvtm::kPteV | nonleaf_flags), cvtm::Writer::Test);
      table = t;
    } else {
      table = (pte >> 10) & cvtm::kPpnMask;
    }
  }
  return (table << 12) + ((va >> (12 + 9 * level)) & 0x1ff) * 8;
}

void Tables::link(const Space &s, uint64_t va, int level, uint64_t table_ppn,
                  uint64_t nonleaf_flags) {
  uint64_t addr = pte_addr(s, va, level, 0);
  mem_.write(addr, leaf(table_ppn, cvtm::kPteV | nonleaf_flags), cvtm::Writer::Test);
}

uint64_t Tables::map(const Space &s, uint64_t va, int size, uint64_t ppn, uint64_t flags,
                     uint64_t nonleaf_flags) {
  int level = size <= cvtm::Size64K ? 0 : size - 1;
  uint64_t addr = pte_addr(s, va, level, nonleaf_flags);
  if (size == cvtm::Size64K) {
    uint64_t base = addr & ~(16ull * 8 - 1);
    uint64_t nppn = (ppn & ~0xfull) | 0x8;
    for (int i = 0; i < 16; ++i)
      mem_.write(base + 8 * i, leaf(nppn, flags | cvtm::kPteN), cvtm::Writer::Test);
    return addr;
  }
  mem_.write(addr, leaf(ppn, flags), cvtm::Writer::Test);
  return addr;
}

// harness

Harness::Harness(uint64_t seed, bool hw_ad, const std::string &test_name)
    : rng(seed * 0x9e3779b97f4a7c15ull + 17), tables(mem, 0x80000000ull), name(test_name) {
  cvtm::Options opt;
  opt.hw_ad = hw_ad;
  opt.asid_width = TB_ASID_WIDTH;
  opt.sv48 = TB_SV48;
  opt.napot = TB_NAPOT;
  model = std::make_unique<cvtm::Model>(mem, opt);
  trace_ = std::getenv("CVT_TB_TRACE") != nullptr;
  keep_going_ = std::getenv("CVT_TB_KEEP_GOING") != nullptr;
  ctxp_ = std::make_unique<VerilatedContext>();
  ctxp_->randReset(2);
  ctxp_->randSeed(int(seed % 1000003) + 1);
  ctxp_->fatalOnError(false);
  dut_ = std::make_unique<Vcvt_tb_top>(ctxp_.get(), "tb");

  // the field offsets below follow cvt_pkg, so a changed struct width stops the run
  auto words_for = [](int bits) { return size_t((bits + 31) / 32) * 4; };
  if (sizeof(dut_->elem_i) != words_for(599) || sizeof(dut_->result_o) != words_for(1042) ||
      sizeof(dut_->fault_o) != words_for(81) || sizeof(dut_->ctx_i) != words_for(68) ||
      sizeof(dut_->fence_i) != words_for(82) || sizeof(dut_->mem_req_o) != words_for(188) ||
      sizeof(dut_->mem_rsp_i) != words_for(68))
    fail("port struct widths differ from the layouts the testbench decodes");
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
  in_reset_ = true;
  for (int i = 0; i < 5; ++i) tick();
  in_reset_ = false;
  first_after_reset_ = true;
}

Harness::~Harness() { dut_->final(); }

Insn *Harness::send(const Insn &insn) {
  all_.push_back(std::make_unique<Insn>(insn));
  Insn *p = all_.back().get();
  insns_q_.push_back(p);
  return p;
}

void Harness::context(const Context &ctx) { ctx_q_.push_back(ctx); }
void Harness::fence(const Fence &f) { fence_q_.push_back(f); }
void Harness::inject_stray_response(unsigned tag) { stray_q_.push_back(tag); }

// the design must flag the write, and only a reset makes it defined again
bool Harness::illegal_context(const Context &ctx, uint64_t max_cycles) {
  size_t violations = model->violations.size();
  uint64_t before = expected_assertions;

  // wait for a ready port, so that no other assertion goes unseen while valid is held
  if (!run_until([&] { return ctx_q_.empty() && dut_->ctx_ready_o; }, max_cycles)) {
    if (!failed()) fail("context port not ready within " + std::to_string(max_cycles) + " cycles");
    return false;
  }
  expected_assertion_ = kModeAssertion;
  capture_start();
  context(ctx);
  bool caught = run_until([&] { return expected_assertions > before; }, max_cycles);
  reset();
  capture_stop();
  expected_assertion_.clear();
  model->violations.resize(violations);
  if (!caught && !failed())
    fail("context " + ctx.str() + " not caught by an assertion within " +
         std::to_string(max_cycles) + " cycles");
  return caught;
}

// the simulator's messages go to a file while an assertion is expected, and are copied out as
// they are read, so that the log keeps them in order
void Harness::capture_start() {
  std::fflush(stdout);
  capture_ = std::tmpfile();
  if (!capture_) {
    fail("no file for the simulator messages");
    return;
  }
  saved_stdout_ = dup(STDOUT_FILENO);
  dup2(fileno(capture_), STDOUT_FILENO);
  capture_read_ = 0;
}

std::string Harness::capture_take() {
  if (!capture_) return "";
  std::fflush(stdout);
  Verilated::runFlushCallbacks();
  struct stat st;
  if (fstat(fileno(capture_), &st) != 0 || st.st_size <= capture_read_) return "";
  std::string text(size_t(st.st_size - capture_read_), '\0');
  ssize_t got = pread(fileno(capture_), &text[0], text.size(), capture_read_);
  text.resize(got > 0 ? size_t(got) : 0);
  capture_read_ += long(text.size());
  if (write(saved_stdout_, text.data(), text.size()) < 0)
    fail("simulator messages not copied to the log");
  return text;
}

void Harness::capture_stop() {
  if (!capture_) return;
  capture_take();
  dup2(saved_stdout_, STDOUT_FILENO);
  close(saved_stdout_);
  std::fclose(capture_);
  capture_ = nullptr;
  saved_stdout_ = -1;
}

void Harness::fail(const std::string &msg) {
  if (errors_.size() < 100) errors_.push_back("cycle " + std::to_string(cycle) + ": " + msg);
}

bool Harness::failed() const {
  if (keep_going_) return false;
  bool violated = !model->violations.empty() && expected_assertion_.empty();
  return !errors_.empty() || !model->errors.empty() || violated;
}

std::vector<std::string> Harness::failures() const {
  std::vector<std::string> v = errors_;
  v.insert(v.end(), model->errors.begin(), model->errors.end());
  v.insert(v.end(), model->violations.begin(), model->violations.end());
  return v;
}

const cvtm::FaultRecord *Harness::record(const Insn *i) const {
  if (!i->model_id) return nullptr;
  const auto *in = model->instance(i->model_id);
  return in && in->closed ? &in->record : nullptr;
}

const cvtm::ResultLane *Harness::element(const Insn *i, unsigned idx) const {
  if (!i->model_id) return nullptr;
  const auto *in = model->instance(i->model_id);
  if (!in) return nullptr;
  auto it = in->elems.find(idx);
  if (it == in->elems.end() || !it->second.answered) return nullptr;
  return &it->second.result;
}

// fence_ack_o comes from a register, so after the clock edge it shows the next cycle's value
bool Harness::fence_ack_due() const { return dut_->fence_ack_o; }

bool Harness::idle() const {
  return insns_q_.empty() && !cur_ && !beat_valid_ && model->open_instances() == 0 &&
         ctx_q_.empty() && fence_q_.empty() && !model->fence_pending() && out_.empty() &&
         !rsp_valid_;
}

int Harness::free_tag() const {
  for (int t = 0; t < 4; ++t) {
    if (tag_owner_[t] < 0 && tag_free_cycle_[t] < cycle) return t;
  }
  return -1;
}

bool Harness::next_beat(cvtm::BeatIn &b) {
  if (!cur_) {
    if (insns_q_.empty()) return false;
    int t = free_tag();
    if (t < 0) return false;
    cur_ = insns_q_.front();
    insns_q_.pop_front();
    cur_->tag = t;
    tag_owner_[t] = 1;
    cur_pos_ = 0;
    cur_empty_sent_ = false;
    beat_first_ = true;
  } else {
    beat_first_ = false;
  }
  b = cvtm::BeatIn();
  b.tag = unsigned(cur_->tag);
  b.store = cur_->store;
  b.fof = cur_->fof;
  b.size = cur_->size;
  for (auto &l : b.lane) {
    l.active = false;
    l.va = rng.next();
    l.idx = unsigned(rng.next() & 0x1ff);
  }
  size_t left = cur_->elems.size() - cur_pos_;
  if (left) {
    unsigned k = cur_->per_beat ? cur_->per_beat : unsigned(rng.range(1, 8));
    k = unsigned(std::min<size_t>(k, left));
    std::vector<int> lanes;
    if (cur_->sparse_lanes) {
      std::vector<int> all = {0, 1, 2, 3, 4, 5, 6, 7};
      for (int i = 7; i > 0; --i) std::swap(all[i], all[rng.next() % (i + 1)]);
      lanes.assign(all.begin(), all.begin() + k);
      std::sort(lanes.begin(), lanes.end());
    } else {
      for (unsigned i = 0; i < k; ++i) lanes.push_back(int(i));
    }
    for (unsigned i = 0; i < k; ++i) {
      auto &l = b.lane[lanes[i]];
      l.active = true;
      l.idx = cur_->elems[cur_pos_].first;
      l.va = cur_->elems[cur_pos_].second;
      ++cur_pos_;
    }
    b.last = cur_pos_ == cur_->elems.size() && !cur_->empty_last;
  } else {
    b.last = true;
  }
  beat_last_ = b.last;
  return true;
}

void Harness::mem_pick() {
  if (!stray_q_.empty()) {
    rsp_ = {stray_q_.front(), rng.next(), false};
    stray_q_.pop_front();
    rsp_stray_ = true;
    rsp_valid_ = true;
    return;
  }
  if (mem_hold) return;
  int best = -1;
  int ready = 0;
  for (size_t i = 0; i < out_.size(); ++i) {
    if (out_[i].due > cycle || hold_addrs.count(out_[i].addr)) continue;
    ++ready;
    if (mem_random_order) {
      if (rng.next() % ready == 0) best = int(i);
    } else if (best < 0 || out_[i].due < out_[best].due) {
      best = int(i);
    }
  }
  if (best < 0) return;
  MemReq &r = out_[best];
  rsp_stray_ = false;
  rsp_valid_ = true;
  rsp_.tag = r.tag;
  rsp_.err = false;
  if (mem.error(r.addr)) {
    rsp_.err = true;
    rsp_.data = rng.next();
    return;
  }
  if (!r.cas) {
    ++mem_reads;
    ++reads_at[r.addr];
    rsp_.data = mem.read(r.addr);
    return;
  }
  ++mem_cas;
  if (race_p > 0 && rng.chance(race_p)) {
    uint64_t old = mem.read(r.addr);
    uint64_t changed = old;
    if (race_perm_p > 0 && rng.chance(race_perm_p) && (old & cvtm::kPteW)) {
      changed = old & ~cvtm::kPteW;
    } else if (!(old & cvtm::kPteA)) {
      changed = old | cvtm::kPteA;
    } else if ((old & cvtm::kPteW) && !(old & cvtm::kPteD)) {
      changed = old | cvtm::kPteD;
    }
    if (changed != old) {
      mem.write(r.addr, changed, cvtm::Writer::Other);
      ++mem_races;
    }
  }
  uint64_t now = mem.read(r.addr);
  bool success = now == r.cmp;
  model->block_cas(r.addr, r.cmp, r.swap, success, cycle);
  if (success) mem.write(r.addr, r.swap, cvtm::Writer::Block);
  rsp_.data = now;
}

void Harness::drive() {
  Vcvt_tb_top &d = *dut_;
  d.rst_ni = in_reset_ ? 0 : 1;

  if (in_reset_) {
    bool r = random_inputs_in_reset;
    d.elem_valid_i = r && rng.chance(0.5);
    d.ctx_valid_i = r && rng.chance(0.5);
    d.fence_valid_i = r && rng.chance(0.5);
    d.mem_rsp_valid_i = r && rng.chance(0.5);
    d.result_ready_i = rng.chance(0.5);
    d.fault_ready_i = rng.chance(0.5);
    d.mem_req_ready_i = rng.chance(0.5);
    for (size_t i = 0; i < sizeof(d.elem_i) / 4; ++i) d.elem_i[i] = uint32_t(rng.next());
    for (size_t i = 0; i < sizeof(d.ctx_i) / 4; ++i) d.ctx_i[i] = 0;
    for (size_t i = 0; i < sizeof(d.fence_i) / 4; ++i) d.fence_i[i] = uint32_t(rng.next());
    for (size_t i = 0; i < sizeof(d.mem_rsp_i) / 4; ++i) d.mem_rsp_i[i] = uint32_t(rng.next());
    return;
  }

  // element beat
  if (!beat_valid_ && !(elem_idle_p > 0 && rng.chance(elem_idle_p)))
    beat_valid_ = next_beat(beat_);
  d.elem_valid_i = beat_valid_;
  if (beat_valid_) {
    uint32_t *w = &d.elem_i[0];
    for (int i = 0; i < 8; ++i) {
      int base = i * kLaneW;
      put(w, base, 9, beat_.lane[i].idx);
      put(w, base + 9, 64, beat_.lane[i].va);
      put(w, base + 73, 1, beat_.lane[i].active);
    }
    put(w, kElemLast, 1, beat_.last);
    put(w, kElemLast + 1, 2, beat_.size);
    put(w, kElemLast + 3, 1, beat_.fof);
    put(w, kElemLast + 4, 1, beat_.store);
    put(w, kElemLast + 5, 2, beat_.tag);
  }

  // context
  d.ctx_valid_i = !ctx_q_.empty();
  if (!ctx_q_.empty()) {
    const Context &c = ctx_q_.front();
    uint32_t *w = &d.ctx_i[0];
    put(w, 0, 1, c.mxr);
    put(w, 1, 1, c.sum);
    put(w, 2, 2, unsigned(c.priv));
    put(w, 4, 44, c.root);
    put(w, 48, 16, c.asid);
    put(w, 64, 4, unsigned(c.mode));
  }

  // fence
  d.fence_valid_i = !fence_q_.empty();
  if (!fence_q_.empty()) {
    const Fence &f = fence_q_.front();
    uint32_t *w = &d.fence_i[0];
    put(w, 0, 16, f.asid);
    put(w, 16, 1, f.rs2_nz);
    put(w, 17, 64, f.va);
    put(w, 81, 1, f.rs1_nz);
  }

  // readies
  result_ready_ = result_ready_p >= 1.0 || rng.chance(result_ready_p);
  fault_ready_ = fault_ready_p >= 1.0 || rng.chance(fault_ready_p);
  mem_req_ready_ = mem_req_ready_p >= 1.0 || rng.chance(mem_req_ready_p);
  d.result_ready_i = result_ready_;
  d.fault_ready_i = fault_ready_;
  d.mem_req_ready_i = mem_req_ready_;

  // memory response
  if (!rsp_valid_) mem_pick();
  d.mem_rsp_valid_i = rsp_valid_;
  if (rsp_valid_) {
    uint32_t *w = &d.mem_rsp_i[0];
    put(w, 0, 1, rsp_.err);
    put(w, 1, 64, rsp_.data);
    put(w, 65, 3, rsp_.tag);
  }
}

void Harness::sample_and_commit() {
  Vcvt_tb_top &d = *dut_;
  if (ctxp_->errorCount() != seen_errors_) {
    int fired = ctxp_->errorCount() - seen_errors_;
    seen_errors_ = ctxp_->errorCount();
    if (expected_assertion_.empty()) {
      fail("assertion failed in the design (see the simulator message above)");
    } else if (count_of(capture_take(), expected_assertion_ + ":") != size_t(fired)) {
      fail("assertion other than " + expected_assertion_ +
           " failed in the design (see the simulator message above)");
    } else {
      expected_assertions += uint64_t(fired);
    }
  }

  bool elem_ready = d.elem_ready_o, result_valid = d.result_valid_o;
  bool fault_valid = d.fault_valid_o, ctx_ready = d.ctx_ready_o;
  bool fence_ready = d.fence_ready_o, fence_ack = d.fence_ack_o;
  fence_ready_seen = fence_ready;
  bool mem_req_valid = d.mem_req_valid_o, mem_rsp_ready = d.mem_rsp_ready_o;

  if (in_reset_) {
    if (elem_ready || result_valid || fault_valid || ctx_ready || fence_ready || fence_ack ||
        mem_req_valid || mem_rsp_ready)
      fail("a valid or ready output is high during reset");
    prev_result_stall_ = prev_fault_stall_ = prev_mem_stall_ = false;
    return;
  }
  if (first_after_reset_) {
    first_after_reset_ = false;
    if (!elem_ready || !ctx_ready || !fence_ready || !mem_rsp_ready)
      fail("an input port is not ready in the first cycle after reset");
  }

  auto res_words = words(d.result_o, sizeof(d.result_o) / 4);
  auto fault_words = words(d.fault_o, sizeof(d.fault_o) / 4);
  auto mem_words = words(d.mem_req_o, sizeof(d.mem_req_o) / 4);
  if (prev_result_stall_ && (!result_valid || res_words != prev_result_))
    fail("result changed or dropped before its transfer");
  if (prev_fault_stall_ && (!fault_valid || fault_words != prev_fault_))
    fail("fault record changed or dropped before its transfer");
  if (prev_mem_stall_ && (!mem_req_valid || mem_words != prev_mem_))
    fail("memory request changed or dropped before its transfer");
  if (result_valid && !prev_result_stall_) result_offer_cycle = cycle;
  prev_result_stall_ = result_valid && !result_ready_;
  prev_fault_stall_ = fault_valid && !fault_ready_;
  prev_mem_stall_ = mem_req_valid && !mem_req_ready_;
  prev_result_ = res_words;
  prev_fault_ = fault_words;
  prev_mem_ = mem_words;

  bool progress = false;
  if (model->fence_pending() && elem_ready) fail("element port ready while a fence is in progress");

  // element beat, ordered before a context write or fence of the same cycle
  if (beat_valid_ && elem_ready) {
    if (trace_) {
      std::printf("%8llu beat tag %u %s%s size %u%s:", (unsigned long long)cycle, beat_.tag,
                  beat_.store ? "store" : "load", beat_.fof ? " fof" : "", beat_.size,
                  beat_.last ? " last" : "");
      for (int i = 0; i < 8; ++i)
        if (beat_.lane[i].active)
          std::printf(" [%d] %u %s", i, beat_.lane[i].idx, hex(beat_.lane[i].va).c_str());
      std::printf("\n");
    }
    uint64_t id = model->beat(beat_, cycle);
    if (beat_first_) {
      cur_->model_id = id;
      cur_->first_cycle = cycle;
      cur_->started = true;
      open_insns_.push_back(cur_);
    }
    if (beat_last_) {
      cur_->sent = true;
      cur_->last_cycle = cycle;
      cur_ = nullptr;
    }
    beat_valid_ = false;
    progress = true;
  }

  if (d.ctx_valid_i && ctx_ready) {
    if (trace_) std::printf("%8llu context %s\n", (unsigned long long)cycle, ctx_q_.front().str().c_str());
    model->context_write(ctx_q_.front(), cycle);
    ctx_q_.pop_front();
    ctx_accept_cycle = cycle;
    ++ctx_writes;
    progress = true;
  }
  if (d.fence_valid_i && fence_ready) {
    if (trace_) std::printf("%8llu fence %s\n", (unsigned long long)cycle, fence_q_.front().str().c_str());
    model->fence_accept(fence_q_.front(), cycle);
    fence_q_.pop_front();
    fence_accept_cycle = cycle;
    progress = true;
  }
  if (fence_ack) {
    if (trace_) std::printf("%8llu fence ack\n", (unsigned long long)cycle);
    model->fence_ack(cycle);
    fence_ack_cycle = cycle;
    ++fences_done;
    progress = true;
  }

  if (trace_ && result_valid && !result_ready_)
    std::printf("%8llu result held by backpressure\n", (unsigned long long)cycle);
  if (result_valid && result_ready_) {
    cvtm::ResultGroup g;
    const uint32_t *w = res_words.data();
    g.tag = unsigned(get(w, kResTag, 2));
    for (int i = 0; i < 8; ++i) {
      int base = i * kResLaneW;
      auto &l = g.lane[i];
      l.psize2 = int(get(w, base, 3));
      l.pa2 = get(w, base + 3, 56);
      l.straddle = get(w, base + 59, 1);
      l.psize = int(get(w, base + 60, 3));
      l.pa = get(w, base + 63, 56);
      l.squash = get(w, base + 119, 1);
      l.idx = unsigned(get(w, base + 120, 9));
      l.valid = get(w, base + 129, 1);
    }
    if (trace_) {
      std::printf("%8llu result tag %u:", (unsigned long long)cycle, g.tag);
      for (int i = 0; i < 8; ++i) {
        const auto &l = g.lane[i];
        if (l.valid)
          std::printf(" [%d] %u %s %s%s", i, l.idx, l.squash ? "squash" : hex(l.pa).c_str(),
                      l.straddle ? "+" : "", l.straddle ? hex(l.pa2).c_str() : "");
      }
      std::printf("\n");
    }
    model->result(g, cycle);
    last_result_cycle = cycle;
    progress = true;
  }

  if (fault_valid && fault_ready_) {
    cvtm::FaultRecord r;
    const uint32_t *w = fault_words.data();
    r.idx = unsigned(get(w, 0, 9));
    r.tval = get(w, 9, 64);
    r.cause = unsigned(get(w, 73, 4));
    r.outcome = cvtm::Outcome(get(w, 77, 2));
    r.tag = unsigned(get(w, 79, 2));
    if (trace_) std::printf("%8llu record %s\n", (unsigned long long)cycle, r.str().c_str());
    model->fault(r, cycle);
    last_record_cycle = cycle;
    if (tag_owner_[r.tag] < 0) fail("fault record for a free tag " + std::to_string(r.tag));
    tag_owner_[r.tag] = -1;
    tag_free_cycle_[r.tag] = cycle;
    for (auto it = open_insns_.begin(); it != open_insns_.end(); ++it) {
      if ((*it)->tag == int(r.tag)) {
        open_insns_.erase(it);
        break;
      }
    }
    progress = true;
  }

  if (mem_req_valid && mem_req_ready_) {
    const uint32_t *w = mem_words.data();
    MemReq r;
    r.swap = get(w, 0, 64);
    r.cmp = get(w, 64, 64);
    r.addr = get(w, 128, 56);
    r.cas = get(w, 184, 1);
    r.tag = unsigned(get(w, 185, 3));
    for (const auto &o : out_) {
      if (o.tag == r.tag) fail("memory request for tag " + std::to_string(r.tag) +
                               " while one is outstanding");
    }
    if (r.addr & 7) fail("unaligned pte address " + hex(r.addr));
    if (trace_)
      std::printf("%8llu mem req tag %u %s %s\n", (unsigned long long)cycle, r.tag,
                  r.cas ? "cas" : "read", hex(r.addr).c_str());
    r.due = cycle + (lat_min == lat_max ? lat_min : rng.range(lat_min, lat_max));
    out_.push_back(r);
    progress = true;
  }

  if (rsp_valid_ && mem_rsp_ready) {
    if (trace_)
      std::printf("%8llu mem rsp tag %u %s%s\n", (unsigned long long)cycle, rsp_.tag,
                  hex(rsp_.data).c_str(), rsp_.err ? " err" : "");
    if (!rsp_stray_) {
      for (auto it = out_.begin(); it != out_.end(); ++it) {
        if (it->tag == rsp_.tag) {
          out_.erase(it);
          break;
        }
      }
    }
    rsp_valid_ = false;
    progress = true;
  }

  if (progress) progress_cycle_ = cycle;
  bool holding = mem_hold || !hold_addrs.empty();
  if (!holding && !idle() && cycle - progress_cycle_ > watchdog) {
    fail("watchdog: no transfer for " + std::to_string(watchdog) + " cycles");
    progress_cycle_ = cycle;
  }
}

void Harness::tick() {
  drive();
  dut_->clk_i = 0;
  dut_->eval();
  sample_and_commit();
  dut_->clk_i = 1;
  dut_->eval();
  ++cycle;
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !failed(); ++i) tick();
}

bool Harness::run_until(const std::function<bool()> &done, uint64_t max_cycles) {
  for (uint64_t i = 0; i < max_cycles; ++i) {
    if (done()) return true;
    if (failed()) return false;
    tick();
  }
  return done();
}

bool Harness::drain(uint64_t max_cycles) {
  mem_hold = false;
  hold_addrs.clear();
  bool ok = run_until([&] { return idle(); }, max_cycles);
  if (!ok && !failed()) fail("did not drain within " + std::to_string(max_cycles) + " cycles");
  return ok;
}

void Harness::reset(unsigned cycles) {
  in_reset_ = true;
  model->reset(cycle);
  out_.clear();
  rsp_valid_ = false;
  stray_q_.clear();
  beat_valid_ = false;
  if (cur_) {
    cur_->sent = true;
    cur_ = nullptr;
  }
  open_insns_.clear();
  ctx_q_.clear();
  fence_q_.clear();
  for (int t = 0; t < 4; ++t) {
    tag_owner_[t] = -1;
    tag_free_cycle_[t] = 0;
  }
  for (unsigned i = 0; i < cycles; ++i) tick();
  in_reset_ = false;
  first_after_reset_ = true;
  progress_cycle_ = cycle;
}

bool finish(Harness &h, const std::string &test) {
  if (!h.failed()) h.drain();
  h.model->finish();
  std::printf("%s: %" PRIu64 " cycles, %" PRIu64 " elements, %" PRIu64 " records, %" PRIu64
              " reads, %" PRIu64 " cas (%" PRIu64 " races), %" PRIu64 " fences, %" PRIu64
              " ptes checked\n",
              test.c_str(), h.cycle, h.model->elements_checked(), h.model->records_checked(),
              h.mem_reads, h.mem_cas, h.mem_races, h.fences_done, h.model->ptes_checked());
  auto f = h.failures();
  if (!f.empty()) std::printf("  %zu failures\n", f.size());
  size_t shown = std::getenv("CVT_TB_KEEP_GOING") ? f.size() : 12;
  for (size_t i = 0; i < f.size() && i < shown; ++i) std::printf("  %s\n", f[i].c_str());
  if (f.size() > shown) std::printf("  ... %zu more\n", f.size() - shown);
  return f.empty();
}

}  // namespace tb
