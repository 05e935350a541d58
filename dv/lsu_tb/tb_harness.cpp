#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <type_traits>

#include "Vlsu_tb_top.h"
#include "tb.h"
#include "verilated.h"

namespace ltb {

using lsum::Expect;
using lsum::format;
using lsum::Outcome;
using lsum::Record;

namespace {

constexpr unsigned kIdxW = 9;
constexpr unsigned kPaW = 56;
constexpr unsigned kPsW = 3;
constexpr uint64_t kOwedWait = 100;

uint64_t low(unsigned width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

template <class T> uint64_t get(const T &v, unsigned lsb, unsigned width) {
  if constexpr (std::is_integral_v<T>) {
    return (uint64_t(v) >> lsb) & low(width);
  } else {
    uint64_t r = 0;
    for (unsigned i = 0; i < width; ++i) {
      unsigned b = lsb + i;
      r |= uint64_t((v[b / 32] >> (b % 32)) & 1) << i;
    }
    return r;
  }
}

template <class T> void put(T &v, unsigned lsb, unsigned width, uint64_t x) {
  if constexpr (std::is_integral_v<T>) {
    using U = std::remove_reference_t<T>;
    uint64_t m = low(width) << lsb;
    v = U((uint64_t(v) & ~m) | ((x << lsb) & m));
  } else {
    for (unsigned i = 0; i < width; ++i) {
      unsigned b = lsb + i;
      uint32_t m = 1u << (b % 32);
      if ((x >> i) & 1) {
        v[b / 32] |= m;
      } else {
        v[b / 32] &= ~m;
      }
    }
  }
}

template <class T> std::array<uint8_t, 64> bytes_of(const T &v) {
  std::array<uint8_t, 64> r{};
  for (unsigned j = 0; j < 64; ++j) r[j] = uint8_t(v[j / 4] >> (8 * (j % 4)));
  return r;
}

template <class T> void set_bytes(T &v, const std::array<uint8_t, 64> &b) {
  for (unsigned w = 0; w < 16; ++w)
    v[w] = uint32_t(b[4 * w]) | uint32_t(b[4 * w + 1]) << 8 | uint32_t(b[4 * w + 2]) << 16 |
           uint32_t(b[4 * w + 3]) << 24;
}

}  // namespace

const std::vector<std::string> &cover_points() {
  static const std::vector<std::string> points = {
      "unit_load", "unit_store", "strided_load", "strided_store", "indexed_unordered_load", "indexed_unordered_store",
      "indexed_ordered_load", "indexed_ordered_store", "segment_load", "segment_store", "fof_trim", "fof_trap",
      "fault_translation", "fault_pmp_first_part", "fault_pmp_second_part", "fault_response", "fault_wrap",
      "outcome_flush", "kill_before_beat", "kill_after_beat", "kill_held_beat", "trap_kill", "commit_and_kill",
      "group_split", "empty_last_beat", "straddle_result", "response_out_of_order", "loads_outstanding_16",
      "memory_backpressure", "ordering_wait", "hold_rule_wait", "reset_in_traffic", "first_cycle_instruction",
      "register_backpressure", "completion_backpressure", "operand_backpressure", "partial_row_write"};
  return points;
}

std::vector<TestEntry> &registry() {
  static std::vector<TestEntry> r;
  return r;
}

struct Harness::Sample {
  bool instr_ready = false;
  unsigned instr_tag = 0;
  bool cpl_valid = false, cpl_ready = false;
  unsigned cpl_tag = 0, cpl_outcome = 0, cpl_cause = 0, cpl_idx = 0;
  uint64_t cpl_tval = 0;
  bool opreq_valid = false, opreq_ready = false;
  unsigned opreq_tag = 0, opreq_kind = 0, opreq_vreg = 0;
  bool opdata_ready = false;
  bool rfwr_valid = false, rfwr_ready = false;
  unsigned rfwr_tag = 0, rfwr_vreg = 0;
  std::array<uint8_t, 64> rfwr_data{};
  uint64_t rfwr_be = 0;
  bool elem_valid = false, elem_ready = false;
  unsigned elem_tag = 0, elem_size = 0;
  bool elem_store = false, elem_fof = false, elem_last = false;
  bool lane_active[8] = {};
  uint64_t lane_va[8] = {};
  unsigned lane_idx[8] = {};
  bool result_ready = false, fault_ready = false;
  bool mem_req_valid = false, mem_req_ready = false, mem_store = false;
  uint64_t mem_line = 0, mem_be = 0;
  std::array<uint8_t, 64> mem_data{};
  unsigned mem_lid = 0;
  bool mem_rsp_ready = false;
  bool pmp_valid = false, pmp_store = false;
  uint64_t pmp_pa = 0;
  unsigned pmp_count = 0;
  unsigned ord_pending = 0;
};

// set-up

Harness::Harness(const std::string &test_name, uint64_t seed)
    : rng(seed * 0x9e3779b97f4a7c15ull + 5), name(test_name), model_mem_(seed) {
  ctxp_ = std::make_unique<VerilatedContext>();
  ctxp_->randReset(2);
  ctxp_->randSeed(int(seed % 1000003) + 1);
  ctxp_->fatalOnError(false);
  trace_ = std::getenv("LSU_TB_TRACE") != nullptr;
  rules_.fail = [this](const std::string &msg) { fail_rule(msg); };
  rules_.note = [this](const std::string &msg) { std::printf("%s: %s\n", name.c_str(), msg.c_str()); };
  dut_ = std::make_unique<Vlsu_tb_top>(ctxp_.get(), "tb");
  if (sizeof(dut_->result_pa_i) != 8 * kPaW / 8 || sizeof(dut_->elem_idx_o) != 12)
    fail("port widths differ from the ones the testbench packs");
  // the reset must fall to reach flops that start from random values
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();

  load_ids_ = dut_->cfg_load_ids_o;
  std::printf("config load_ids %u index_regs %u rsp_lines %u coalesce %u\n", load_ids_, dut_->cfg_index_regs_o,
              dut_->cfg_rsp_lines_o, dut_->cfg_coalesce_o);
}

Harness::~Harness() { dut_->final(); }

void Harness::fail(const std::string &msg) {
  if (errors_.size() + data_errors_.size() + rule_errors_.size() < 20)
    std::printf("cycle %" PRIu64 ": %s\n", cycle, msg.c_str());
  errors_.push_back(msg);
}

// A wrong register byte does not stop the run, because the harness keeps its own copy of
// each destination group, and the run still reaches the cover points behind it.
void Harness::fail_data(const std::string &msg) {
  if (errors_.size() + data_errors_.size() + rule_errors_.size() < 20)
    std::printf("cycle %" PRIu64 ": %s\n", cycle, msg.c_str());
  data_errors_.push_back(msg);
}

// A broken memory or operand port rule does not stop the run either, because the port rules
// keep their own state, and the rest of the run shows how far the fault reaches.
void Harness::fail_rule(const std::string &msg) {
  if (errors_.size() + data_errors_.size() + rule_errors_.size() < 20)
    std::printf("cycle %" PRIu64 ": %s\n", cycle, msg.c_str());
  rule_errors_.push_back(msg);
}

uint64_t Harness::memory(uint64_t pa) const {
  auto it = mem_.find(pa);
  return it == mem_.end() ? model_mem_.initial(pa) : it->second;
}

void Harness::poke(uint64_t pa, uint8_t v) {
  mem_[pa] = v;
  model_mem_.settle(pa, v);
}

lsum::Operands Harness::random_operands(const lsum::Instr &in) {
  lsum::Operands ops;
  for (auto &b : ops.mask) b = uint8_t(rng.next());
  for (auto &r : ops.data)
    for (auto &b : r) b = uint8_t(rng.next());
  for (auto &r : ops.old)
    for (auto &b : r) b = uint8_t(rng.next());
  for (auto &r : ops.index)
    for (auto &b : r) b = uint8_t(rng.next());
  (void)in;
  return ops;
}

VecOp *Harness::vec(const lsum::Instr &in) { return vec(in, random_operands(in)); }

VecOp *Harness::vec(const lsum::Instr &in, const lsum::Operands &ops) {
  std::string why;
  if (!in.legal(&why)) fail("test builds an illegal instruction: " + why + ": " + in.text());
  auto v = std::make_unique<VecOp>();
  v->id = unsigned(vecs_.size());
  v->in = in;
  v->ops = ops;
  v->plan = lsum::plan(in, ops, env);
  v->image = ops.old;
  for (const lsum::Field &fd : v->plan.fields) {
    for (unsigned b = 0; b < in.size(); ++b) v->body[fd.row * lsum::kRegBytes + fd.row_byte + b] = true;
    if (in.store || !fd.translated) continue;
    for (const lsum::Part &pt : fd.parts)
      for (unsigned b = 0; b < pt.bytes; ++b) v->read_bytes.insert(pt.pa + b);
  }
  VecOp *p = v.get();
  pos_[p] = program_.size();
  program_.push_back({p, nullptr});
  vecs_.push_back(std::move(v));
  return p;
}

ScalarOp *Harness::scalar_store(uint64_t pa, unsigned size, uint64_t data) {
  auto s = std::make_unique<ScalarOp>();
  s->store = true;
  s->pa = pa;
  s->size = size;
  s->data = data;
  ScalarOp *p = s.get();
  program_.push_back({nullptr, p});
  scalars_.push_back(std::move(s));
  return p;
}

ScalarOp *Harness::scalar_load(uint64_t pa, unsigned size) {
  auto s = std::make_unique<ScalarOp>();
  s->pa = pa;
  s->size = size;
  ScalarOp *p = s.get();
  program_.push_back({nullptr, p});
  scalars_.push_back(std::move(s));
  return p;
}

size_t Harness::position(const VecOp *op) const { return pos_.at(op); }

// clocking

void Harness::start(unsigned reset_cycles) {
  started_ = true;
  reset(reset_cycles);
}

void Harness::reset(unsigned cycles) {
  // every transfer in flight is lost, the memory keeps the stores it accepted
  for (auto &v : vecs_) {
    if (v->accepted && !v->retired && !v->killed) {
      v->dropped = true;
      if (started_ && cycle > 0) cover("reset_in_traffic");
    }

    // the translation unit is reset too, so the record of a killed instruction never comes
    if (v->killed && !v->rec_sent) v->dropped = true;
  }
  for (size_t p = 0; p < dispatch_; ++p) {
    ScalarOp *s = program_[p].scalar;
    if (s && !s->performed) s->squashed = true;
  }
  bool lost = false;
  for (size_t p = 0; p < dispatch_; ++p) {
    VecOp *v = program_[p].vec;
    if (!v) continue;
    if (v->dropped) lost = true;
    if (lost && (v->retired || v->killed)) v->unchecked = true;
  }
  lost = false;
  for (size_t p = 0; p < dispatch_; ++p) {
    if (program_[p].vec && program_[p].vec->dropped) lost = true;
    if (lost && program_[p].scalar) program_[p].scalar->squashed = true;
  }
  offer_ = nullptr;
  next_tag_ = 0;
  for (auto &o : owner_) o = nullptr;
  for (auto &o : xlast_on_tag_) o = nullptr;
  trap_kills_.clear();
  forced_kill_ = nullptr;
  xcur_ = nullptr;
  xorder_.clear();
  groups_.clear();
  group_due_ = 0;
  window_open_ = false;
  window_trap_ = nullptr;
  result_valid_ = fault_valid_ = false;
  record_op_ = nullptr;
  loads_.clear();
  rsp_valid_ = false;
  pmp_pending_ = false;
  opq_.clear();
  op_due_ = 0;
  held_cpl_ = held_opreq_ = held_rfwr_ = held_elem_ = held_mem_ = Held();
  mem_req_prev_valid_ = false;
  rules_.reset();

  trace(format("reset for %u cycles", cycles));
  in_reset_ = true;
  for (unsigned c = 0; c < cycles; ++c) step();
  in_reset_ = false;
  dispatch_scalars();
  advance_model();
  for (const auto &kv : mem_) model_mem_.settle(kv.first, kv.second);
  for (const auto &kv : model_mem_.touched())
    if (!mem_.count(kv.first)) model_mem_.settle(kv.first, model_mem_.initial(kv.first));
  sample_ready_first_cycle = true;
  release_cycle = cycle;
  progress_ = cycle;
}

// every ready output must hold when the valid input of its port flips
void Harness::check_ready_paths() {
  auto *d = dut_.get();
  uint8_t before[5] = {d->instr_ready_o, d->opdata_ready_o, d->result_ready_o, d->fault_ready_o, d->mem_rsp_ready_o};
  d->instr_valid_i ^= 1;
  d->opdata_valid_i ^= 1;
  d->result_valid_i ^= 1;
  d->fault_valid_i ^= 1;
  d->mem_rsp_valid_i ^= 1;
  d->eval();
  uint8_t after[5] = {d->instr_ready_o, d->opdata_ready_o, d->result_ready_o, d->fault_ready_o, d->mem_rsp_ready_o};
  static const char *names[5] = {"instruction", "operand data", "result", "fault", "memory response"};
  for (int i = 0; i < 5; ++i)
    if (before[i] != after[i]) fail(format("%s ready depends on its valid input", names[i]));
  d->instr_valid_i ^= 1;
  d->opdata_valid_i ^= 1;
  d->result_valid_i ^= 1;
  d->fault_valid_i ^= 1;
  d->mem_rsp_valid_i ^= 1;
  d->eval();
}

void Harness::step() {
  drive();
  dut_->clk_i = 0;
  dut_->eval();
  if (!in_reset_ && (cycle & 7) == 0) check_ready_paths();
  Sample s;
  sample(s);
  dut_->clk_i = 1;
  dut_->eval();
  if (ctxp_->errorCount() != 0) {
    fail(format("assertion failed in the design (%d so far)", ctxp_->errorCount()));
    ctxp_->errorCount(0);
  }
  update(s);
  dut_->clk_i = 0;
  dut_->eval();
  ++cycle;
  if (!in_reset_ && (!idle() || offer_) && cycle - progress_ > knobs.watchdog) {
    fail(format("no transfer at any port for %" PRIu64 " cycles", knobs.watchdog));
    dump();
    progress_ = cycle;
  }
}

void Harness::run(uint64_t cycles) {
  for (uint64_t c = 0; c < cycles && !failed(); ++c) step();
}

bool Harness::run_until(const std::function<bool()> &done, uint64_t max_cycles) {
  for (uint64_t c = 0; c < max_cycles; ++c) {
    if (done()) return true;
    if (failed()) return false;
    step();
  }
  return done();
}

bool Harness::program_done() const { return dispatch_ == program_.size() && eval_ == program_.size(); }

bool Harness::idle() const {
  for (const VecOp *v : owner_)
    if (v && v->in_flight()) return false;
  return groups_.empty() && xorder_.empty() && loads_.empty() && !rsp_valid_ && opq_.empty() && !held_cpl_.valid &&
         !held_elem_.valid && !held_mem_.valid && !held_rfwr_.valid && !held_opreq_.valid;
}

bool Harness::finish() {
  if (!started_) start();
  if (!run_until([&] { return program_done() && idle(); }, knobs.max_cycles) && !failed()) {
    size_t ev = eval_;
    fail(format("program did not drain: %zu of %zu operations checked, %zu dispatched", ev, program_.size(),
                dispatch_));
    dump();
  }

  // A retired instruction can request the operands it owes until its tag is given again, which
  // the end of a run never does. The run goes on while such requests keep coming, so that they
  // are checked, and the port rules accept the ones never made.
  run_until([&] { return !rules_.owing() || (idle() && cycle > operand_moved_ + kOwedWait); }, knobs.max_cycles);
  run(20);
  rules_.finish();

  // memory as a whole
  unsigned bad = 0;
  for (const auto &kv : mem_) {
    std::vector<uint8_t> ok = model_mem_.values(kv.first);
    if (std::find(ok.begin(), ok.end(), kv.second) == ok.end() && bad++ < 8)
      fail(format("memory 0x%" PRIx64 " holds 0x%02x, model 0x%02x", kv.first, kv.second, ok.front()));
  }
  for (const auto &kv : model_mem_.touched()) {
    if (mem_.count(kv.first)) continue;
    uint8_t v = model_mem_.initial(kv.first);
    if (std::find(kv.second.begin(), kv.second.end(), v) == kv.second.end() && bad++ < 8)
      fail(format("memory 0x%" PRIx64 " never written, model 0x%02x", kv.first, kv.second.front()));
  }
  if (bad) fail(format("%u memory bytes differ from the model", bad));

  for (const std::string &p : cover_points()) std::printf("cover %s %" PRIu64 "\n", p.c_str(), covers_[p]);
  std::printf("%s: %" PRIu64 " cycles, %zu vector and %zu scalar operations, %" PRIu64 " line writes, %" PRIu64
              " line reads, %" PRIu64 " kills, %" PRIu64 " flushed\n",
              name.c_str(), cycle, vecs_.size(), scalars_.size(), mem_writes, mem_reads, kills, flushes);
  if (!data_errors_.empty()) std::printf("%s: %zu register write checks failed\n", name.c_str(), data_errors_.size());
  if (!rule_errors_.empty()) std::printf("%s: %zu port rule checks failed\n", name.c_str(), rule_errors_.size());
  return passed();
}

void Harness::trace(const std::string &line) const {
  if (trace_) std::printf("%8" PRIu64 " %s\n", cycle, line.c_str());
}

void Harness::dump() const {
  for (const auto &v : vecs_) {
    if (!v->accepted || v->evaluated || v->dropped) continue;
    std::printf("  instruction %u tag %d %s: committed %d killed %d first beat %d last beat %d sent %u of %zu "
                "groups pending %u record %d completion offered %d retired %d\n",
                v->id, v->tag, v->in.text().c_str(), v->committed, v->killed, v->first_beat, v->last_beat, v->sent_pos,
                v->plan.sent.size(), v->groups_pending, v->rec_sent, v->cpl_offered, v->retired);
  }
  std::printf("  %zu result groups and %zu records queued, %zu loads and %zu operand reads outstanding, "
              "offer %s, dispatch %zu, checked %zu of %zu\n",
              groups_.size(), xorder_.size(), loads_.size() + rsp_valid_, opq_.size(),
              offer_ ? std::to_string(offer_->id).c_str() : "none", dispatch_, eval_, program_.size());
}

// inputs

void Harness::drive_idle() {
  auto *d = dut_.get();
  d->instr_valid_i = 0;
  d->commit_valid_i = 0;
  d->kill_valid_i = 0;
  d->cpl_ready_i = 0;
  d->opreq_ready_i = 0;
  d->opdata_valid_i = 0;
  d->rfwr_ready_i = 0;
  d->elem_ready_i = 0;
  d->result_valid_i = 0;
  d->fault_valid_i = 0;
  d->mem_req_ready_i = 0;
  d->mem_rsp_valid_i = 0;
  d->pmp_deny_i = rng.next() & 1;
  d->ord_clear_i = rng.next() & 15;
}

void Harness::drive() {
  auto *d = dut_.get();
  d->rst_ni = !in_reset_;
  if (in_reset_) {
    drive_idle();
    return;
  }
  core_decide();

  // instruction
  d->instr_valid_i = offer_ != nullptr;
  if (offer_) {
    const lsum::Instr &in = offer_->in;
    d->instr_form_i = unsigned(in.form);
    d->instr_store_i = in.store;
    d->instr_fof_i = in.fof;
    d->instr_nf_i = in.nf - 1;
    d->instr_eew_i = in.eew;
    d->instr_idx_eew_i = in.idx_eew;
    d->instr_emul_i = in.emul;
    d->instr_idx_emul_i = in.idx_emul;
    d->instr_masked_i = in.masked;
    d->instr_evl_i = in.evl;
    d->instr_vstart_i = in.vstart;
    d->instr_base_i = in.base;
    d->instr_stride_i = in.stride;
  }
  d->commit_valid_i = commit_now_;
  d->commit_tag_i = commit_tag_;
  d->kill_valid_i = kill_now_;
  d->kill_tag_i = kill_tag_;
  d->ord_clear_i = ord_clear_;
  d->cpl_ready_i = rng.chance(knobs.cpl_ready_p);

  // operand port
  d->opreq_ready_i = rng.chance(knobs.opreq_ready_p);
  d->opdata_valid_i = !opq_.empty() && opq_.front().due <= cycle;
  if (d->opdata_valid_i) {
    const OpData &o = opq_.front();
    std::array<uint8_t, 64> r{};
    if (o.kind == 0) {
      r = o.op->ops.mask;
    } else if (o.kind == 1 && o.vreg < 8) {
      r = o.op->ops.index[o.vreg];
    } else if (o.kind == 2 && o.vreg < 8) {
      r = o.op->ops.data[o.vreg];
    }
    set_bytes(d->opdata_i, r);
  }
  d->rfwr_ready_i = rng.chance(knobs.rfwr_ready_p);

  // element port, with stalls that stand for fences and full trackers
  if (elem_stall_ > 0) {
    --elem_stall_;
    d->elem_ready_i = 0;
  } else {
    d->elem_ready_i = rng.chance(knobs.elem_ready_p);
    if (!d->elem_ready_i && knobs.elem_stall_max) elem_stall_ = unsigned(rng.range(0, knobs.elem_stall_max));
  }

  // result port
  result_valid_ = !groups_.empty() && groups_.front().due <= cycle;
  d->result_valid_i = result_valid_;
  if (result_valid_) {
    Group &g = groups_.front();
    if (!g.final) finalize(g);
    d->result_tag_i = g.op->tag;
    d->result_lane_valid_i = 0;
    d->result_squash_i = 0;
    d->result_straddle_i = 0;
    d->result_psize_i = 0;
    d->result_psize2_i = 0;
    for (unsigned i = 0; i < 8; ++i) {
      put(d->result_lane_valid_i, i, 1, g.lane_valid[i]);
      put(d->result_idx_i, i * kIdxW, kIdxW, g.lane_valid[i] ? g.idx[i] : 0);
      put(d->result_squash_i, i, 1, g.squash[i]);
      put(d->result_pa_i, i * kPaW, kPaW, g.pa[i]);
      put(d->result_straddle_i, i, 1, g.straddle[i]);
      put(d->result_pa2_i, i * kPaW, kPaW, g.pa2[i]);
    }
  }

  // fault port
  bool offered = fault_valid_ && record_op_;
  fault_valid_ = false;
  if (!xorder_.empty()) {
    VecOp *op = xorder_.front();
    if (op->last_beat && op->groups_pending == 0 && op->last_group_cycle < cycle) {
      if (record_op_ != op) {
        record_op_ = op;
        record_ready_at_ = cycle + rng.range(0, knobs.record_delay_max);
      }
      fault_valid_ = cycle >= record_ready_at_ && (offered || !knobs.hold_records);
    }
  }
  d->fault_valid_i = fault_valid_;
  if (fault_valid_) {
    VecOp *op = record_op_;
    Outcome outcome = lsum::Complete;
    unsigned cause = 0, idx = 0;
    uint64_t tval = 0;
    if (op->xflushed) {
      outcome = lsum::Flush;
    } else if (op->xfault) {
      outcome = op->in.fof && op->xk != 0 ? lsum::Trim : lsum::Trap;
      cause = op->xcause;
      tval = op->xtval;
      idx = op->xk;
    }
    d->fault_tag_i = op->tag;
    d->fault_outcome_i = outcome;
    d->fault_cause_i = cause;
    d->fault_tval_i = tval;
    d->fault_idx_i = idx;
  }

  // data cache
  d->mem_req_ready_i = rng.chance(knobs.mem_ready_p);
  if (!rsp_valid_) {
    std::vector<size_t> due;
    for (size_t i = 0; i < loads_.size(); ++i)
      if (loads_[i].due <= cycle) due.push_back(i);
    if (!due.empty()) {
      size_t pick = knobs.mem_out_of_order ? due[rng.next() % due.size()] : due.front();
      if (pick != 0) cover("response_out_of_order");
      rsp_ = loads_[pick];
      loads_.erase(loads_.begin() + long(pick));
      rsp_valid_ = true;
      std::array<uint8_t, 64> data{};
      for (unsigned j = 0; j < 64; ++j)
        data[j] = !rsp_.err && ((rsp_.be >> j) & 1) ? rsp_.data[j] : uint8_t(rng.next());
      rsp_.data = data;
    }
  }
  d->mem_rsp_valid_i = rsp_valid_;
  if (rsp_valid_) {
    d->mem_rsp_lid_i = rsp_.lid;
    d->mem_rsp_err_i = rsp_.err;
    set_bytes(d->mem_rsp_data_i, rsp_.data);
  }

  // pmp answers the check of the previous cycle
  d->pmp_deny_i = pmp_pending_ ? pmp_deny_next_ : (rng.next() & 1);
}

// outputs

void Harness::sample(Sample &s) {
  auto *d = dut_.get();
  s.instr_ready = d->instr_ready_o;
  s.instr_tag = d->instr_tag_o;
  s.cpl_valid = d->cpl_valid_o;
  s.cpl_ready = d->cpl_ready_i;
  s.cpl_tag = d->cpl_tag_o;
  s.cpl_outcome = d->cpl_outcome_o;
  s.cpl_cause = d->cpl_cause_o;
  s.cpl_tval = d->cpl_tval_o;
  s.cpl_idx = d->cpl_idx_o;
  s.opreq_valid = d->opreq_valid_o;
  s.opreq_ready = d->opreq_ready_i;
  s.opreq_tag = d->opreq_tag_o;
  s.opreq_kind = d->opreq_kind_o;
  s.opreq_vreg = d->opreq_vreg_o;
  s.opdata_ready = d->opdata_ready_o;
  s.rfwr_valid = d->rfwr_valid_o;
  s.rfwr_ready = d->rfwr_ready_i;
  s.rfwr_tag = d->rfwr_tag_o;
  s.rfwr_vreg = d->rfwr_vreg_o;
  s.rfwr_data = bytes_of(d->rfwr_data_o);
  s.rfwr_be = d->rfwr_be_o;
  s.elem_valid = d->elem_valid_o;
  s.elem_ready = d->elem_ready_i;
  s.elem_tag = d->elem_tag_o;
  s.elem_store = d->elem_store_o;
  s.elem_fof = d->elem_fof_o;
  s.elem_size = d->elem_size_o;
  s.elem_last = d->elem_last_o;
  for (unsigned i = 0; i < 8; ++i) {
    s.lane_active[i] = (d->elem_active_o >> i) & 1;
    s.lane_va[i] = get(d->elem_va_o, i * 64, 64);
    s.lane_idx[i] = unsigned(get(d->elem_idx_o, i * kIdxW, kIdxW));
  }
  s.result_ready = d->result_ready_o;
  s.fault_ready = d->fault_ready_o;
  s.mem_req_valid = d->mem_req_valid_o;
  s.mem_req_ready = d->mem_req_ready_i;
  s.mem_store = d->mem_req_store_o;
  s.mem_line = d->mem_req_line_o;
  s.mem_be = d->mem_req_be_o;
  s.mem_data = bytes_of(d->mem_req_data_o);
  s.mem_lid = d->mem_req_lid_o;
  s.mem_rsp_ready = d->mem_rsp_ready_o;
  s.pmp_valid = d->pmp_valid_o;
  s.pmp_pa = d->pmp_pa_o;
  s.pmp_count = d->pmp_count_o;
  s.pmp_store = d->pmp_store_o;
  s.ord_pending = d->ord_pending_o;
}

void Harness::check_reset_outputs(const Sample &s) {
  if (s.instr_ready || s.cpl_valid || s.opreq_valid || s.opdata_ready || s.rfwr_valid || s.elem_valid ||
      s.result_ready || s.fault_ready || s.mem_req_valid || s.mem_rsp_ready || s.pmp_valid || s.ord_pending)
    fail("a valid, ready or ordering output is high in reset");
}

void Harness::check_stable(const Sample &s) {
  auto hold = [&](Held &h, bool valid, bool ready, std::vector<uint32_t> payload, const char *port) {
    if (h.valid) {
      if (!valid) {
        fail(format("%s valid dropped before its transfer", port));
      } else if (payload != h.payload) {
        fail(format("%s payload changed before its transfer", port));
      }
    }
    bool fresh = valid && !h.valid;
    if (fresh) h.since = cycle;
    h.valid = valid && !ready;
    h.payload = std::move(payload);
  };
  std::vector<uint32_t> p;

  p = {s.cpl_tag, s.cpl_outcome, s.cpl_cause, uint32_t(s.cpl_tval), uint32_t(s.cpl_tval >> 32), s.cpl_idx};
  hold(held_cpl_, s.cpl_valid, s.cpl_ready, p, "completion");
  p = {s.opreq_tag, s.opreq_kind, s.opreq_vreg};
  hold(held_opreq_, s.opreq_valid, s.opreq_ready, p, "operand request");
  p = {s.rfwr_tag, s.rfwr_vreg, uint32_t(s.rfwr_be), uint32_t(s.rfwr_be >> 32)};
  for (uint8_t b : s.rfwr_data) p.push_back(b);
  hold(held_rfwr_, s.rfwr_valid, s.rfwr_ready, p, "register write");
  p = {s.elem_tag, s.elem_store, s.elem_fof, s.elem_size, s.elem_last};
  for (unsigned i = 0; i < 8; ++i) {
    p.push_back(s.lane_active[i]);
    if (s.lane_active[i]) {
      p.push_back(uint32_t(s.lane_va[i]));
      p.push_back(uint32_t(s.lane_va[i] >> 32));
      p.push_back(s.lane_idx[i]);
    }
  }
  hold(held_elem_, s.elem_valid, s.elem_ready, p, "element");
  p = {s.mem_store, uint32_t(s.mem_line), uint32_t(s.mem_line >> 32), uint32_t(s.mem_be), uint32_t(s.mem_be >> 32),
       s.mem_store ? 0u : s.mem_lid};
  if (s.mem_store)
    for (unsigned j = 0; j < 64; ++j)
      if ((s.mem_be >> j) & 1) p.push_back(s.mem_data[j]);
  hold(held_mem_, s.mem_req_valid, s.mem_req_ready, p, "memory request");
}

// core

// an older instruction is settled once it retired without a trap, or its trap was taken before
// the younger one entered, because the younger one then belongs to the handler
bool Harness::settled(const VecOp *older, uint64_t entered, bool same_cycle) const {
  if (older->killed || older->dropped) return true;
  if (!older->retired) return false;
  if (older->cpl.outcome == lsum::Trap) return same_cycle ? entered >= older->retire_cycle : entered > older->retire_cycle;
  return true;
}

// operations before the first unchecked one are settled, so the scans start there
bool Harness::commit_allowed(const VecOp *op) const {
  size_t at = position(op);
  for (size_t p = eval_; p < at; ++p) {
    const Op &o = program_[p];
    if (o.vec) {
      if (!settled(o.vec, op->accept_cycle, false)) return false;
    } else if (!o.scalar->store && !o.scalar->performed && !o.scalar->squashed) {
      return false;
    }
  }
  return true;
}

void Harness::core_decide() {
  commit_now_ = kill_now_ = false;
  commit_op_ = kill_op_ = nullptr;

  // kills: a taken trap first, then one asked for by the test, then a random one
  VecOp *kill = nullptr;
  while (!kill && !trap_kills_.empty()) {
    size_t at = position(trap_kills_.front());
    trap_kills_.pop_front();
    for (size_t p = at + 1; p < program_.size() && !kill; ++p) {
      VecOp *v = program_[p].vec;
      if (v && v->in_flight() && v->accept_cycle < cycle && !v->committed) kill = v;
    }
  }
  if (!kill && forced_kill_) {
    if (forced_kill_->in_flight() && forced_kill_->accept_cycle < cycle && !forced_kill_->committed)
      kill = forced_kill_;
    forced_kill_ = nullptr;
  }
  if (!kill && knobs.kill_p > 0 && rng.chance(knobs.kill_p)) {
    std::vector<VecOp *> cand;
    for (VecOp *v : owner_)
      if (v && v->in_flight() && !v->committed && v->accept_cycle < cycle) cand.push_back(v);
    std::sort(cand.begin(), cand.end(), [&](VecOp *a, VecOp *b) { return position(a) < position(b); });
    // half of the kills spare the oldest, so a commit can meet a kill
    if (cand.size() > 1 && rng.chance(0.5)) cand.erase(cand.begin());
    if (!cand.empty()) kill = cand[rng.next() % cand.size()];
  }
  if (kill) {
    kill_now_ = true;
    kill_tag_ = unsigned(kill->tag);
    kill_op_ = kill;
  }

  // commit of the oldest uncommitted instruction
  VecOp *oldest = nullptr;
  for (VecOp *v : owner_)
    if (v && v->in_flight() && !v->committed && (!oldest || position(v) < position(oldest))) oldest = v;
  if (oldest && oldest != kill && oldest->accept_cycle < cycle && !oldest->cpl_offered && rng.chance(knobs.commit_p) &&
      (knobs.eager_commit || commit_allowed(oldest))) {
    commit_now_ = true;
    commit_tag_ = unsigned(oldest->tag);
    commit_op_ = oldest;
  }

  // dispatch
  if (!offer_ && !hold_dispatch && dispatch_ < program_.size() && program_[dispatch_].vec && rng.chance(knobs.instr_p))
    offer_ = program_[dispatch_].vec;

  // ordering inputs
  size_t store_open = program_.size();
  for (size_t p = eval_; p < program_.size(); ++p) {
    const ScalarOp *s = program_[p].scalar;
    if (s && s->store && !s->performed && !s->squashed) {
      store_open = p;
      break;
    }
  }
  ord_clear_ = unsigned(rng.next() & 15);
  for (unsigned t = 0; t < 4; ++t) {
    VecOp *v = owner_[t];
    if (v && v->in_flight()) {
      bool clear = store_open > position(v);
      ord_clear_ = (ord_clear_ & ~(1u << t)) | (unsigned(clear) << t);
    }
  }
  if (offer_ && !(owner_[next_tag_] && owner_[next_tag_]->in_flight())) {
    bool clear = store_open > position(offer_);
    ord_clear_ = (ord_clear_ & ~(1u << next_tag_)) | (unsigned(clear) << next_tag_);
  }
}

void Harness::squash_after(size_t at) {
  for (size_t p = at + 1; p < dispatch_; ++p) {
    ScalarOp *s = program_[p].scalar;
    if (s && !s->squashed) {
      if (s->store && s->performed) fail("a scalar store younger than a killed instruction was performed");
      s->squashed = true;
    }
  }
}

void Harness::apply_kill(VecOp *op) {
  ++kills;
  any_kill_ = true;
  last_kill_cycle_ = cycle;
  size_t at = position(op);
  for (size_t p = at; p < program_.size(); ++p) {
    VecOp *v = program_[p].vec;
    if (v && v->in_flight() && v->accept_cycle < cycle) {
      v->killed = true;
      v->kill_cycle = cycle;
      rules_.kill(cycle, unsigned(v->tag));
      cover(v->first_offered ? "kill_after_beat" : "kill_before_beat");
      if (held_elem_.valid && owner_[dut_->elem_tag_o] == v) cover("kill_held_beat");
    }
  }
  squash_after(at);
}

void Harness::kill_now(VecOp *op) { forced_kill_ = op; }

void Harness::dispatch_scalars() {
  while (dispatch_ < program_.size() && program_[dispatch_].scalar) {
    ScalarOp *s = program_[dispatch_].scalar;
    s->dispatched = true;
    s->dispatch_cycle = cycle;
    s->ready_cycle = cycle + rng.range(0, 6);
    ++dispatch_;
  }
}

void Harness::core_scalar() {
  dispatch_scalars();
  bool older_store_open = false;
  for (size_t p = eval_; p < dispatch_; ++p) {
    const Op &o = program_[p];
    if (o.vec) continue;
    ScalarOp *s = o.scalar;
    if (s->performed || s->squashed) continue;
    bool go = cycle >= s->ready_cycle && !older_store_open && rng.chance(knobs.scalar_p);
    for (size_t q = eval_; go && q < p; ++q) {
      const VecOp *v = program_[q].vec;
      if (!v || v->killed || v->dropped) continue;
      if (s->store) {
        go = settled(v, s->dispatch_cycle, true);
      } else if (v->in.store) {
        go = v->accepted && v->hold_done;
      }
    }
    if (go) {
      if (!s->store && cycle > s->ready_cycle + 4) cover("hold_rule_wait");
      s->performed = true;
      for (unsigned b = 0; b < s->size; ++b) {
        if (s->store) {
          mem_[s->pa + b] = uint8_t(s->data >> (8 * b));
        } else {
          s->read.push_back(uint8_t(memory(s->pa + b)));
        }
      }
    }
    if (s->store && !s->performed) older_store_open = true;
  }
}

// state after the clock edge

void Harness::update(const Sample &s) {
  if (in_reset_) {
    check_reset_outputs(s);
    return;
  }
  if (sample_ready_first_cycle) {
    sample_ready_first_cycle = false;
    if (!s.instr_ready || s.instr_tag != 0) fail("instruction port not ready with tag 0 in the first cycle after reset");
    if (offer_) cover("first_cycle_instruction");
  }
  instr_ready_seen = s.instr_ready;
  ord_pending_seen = s.ord_pending;
  check_stable(s);
  bool moved = false;

  // instruction
  if (offer_ && s.instr_ready) {
    if (s.instr_tag != next_tag_) fail(format("instruction got tag %u, ring order gives %u", s.instr_tag, next_tag_));
    trace(format("accept %u tag %u: %s", offer_->id, s.instr_tag, offer_->in.text().c_str()));
    offer_->accepted = true;
    offer_->tag = int(s.instr_tag);
    offer_->accept_cycle = cycle;
    owner_[s.instr_tag] = offer_;
    rules_.accept(cycle, s.instr_tag, offer_->plan, format("instruction %u (%s)", offer_->id, offer_->in.text().c_str()));
    if ((ord_clear_ >> s.instr_tag) & 1) {
      offer_->ord_seen = true;
      offer_->ord_seen_cycle = cycle;
    }
    next_tag_ = (s.instr_tag + 1) % 4;
    if (!stats.first_accept) stats.first_accept = cycle;
    offer_ = nullptr;
    ++dispatch_;
    moved = true;
  }
  if (commit_now_) {
    trace(format("commit %u tag %u", commit_op_->id, commit_tag_));
    commit_op_->committed = true;
    commit_op_->commit_cycle = cycle;
  }
  if (kill_now_) {
    trace(format("kill %u tag %u", kill_op_->id, kill_tag_));
    if (commit_now_) cover("commit_and_kill");
    if (!trap_kills_.empty() || kill_op_->retired) cover("trap_kill");
    apply_kill(kill_op_);
  }
  for (unsigned t = 0; t < 4; ++t) {
    VecOp *v = owner_[t];
    if (!v || !v->in_flight() || v->accept_cycle >= cycle) continue;
    bool pending = (s.ord_pending >> t) & 1;
    if (!v->in.store && pending) fail(format("ordering output high for load tag %u", t));
    if (v->in.store && v->accept_cycle + 1 == cycle && !pending)
      fail(format("ordering output of store tag %u did not rise after acceptance", t));
    if (v->in.store && !pending && v->accept_cycle + 1 < cycle) v->hold_done = true;
    if (((ord_clear_ >> t) & 1) && !v->ord_seen) {
      if (v->accept_cycle + 1 < cycle) cover("ordering_wait");
      v->ord_seen = true;
      v->ord_seen_cycle = cycle;
    }
  }

  // translation element port
  if (s.elem_valid) {
    VecOp *op = owner_[s.elem_tag];
    bool fresh = held_elem_.since == cycle;
    if (!op) {
      fail(format("beat with tag %u, which no instruction holds", s.elem_tag));
    } else {
      if (fresh && op->cpl_offered) fail(format("beat of instruction %u after its completion record", op->id));
      if (!op->first_offered && !xcur_) {
        op->first_offered = true;
        op->first_offer_cycle = cycle;
        if (op->killed && op->kill_cycle < cycle) fail(format("killed instruction %u offers its first beat", op->id));
        for (auto &k : vecs_) {
          if (k->killed && !k->dropped && k->first_offered && k->kill_cycle < cycle && k.get() != op &&
              !(k->rec_sent && k->rec_cycle < cycle))
            fail(format("first beat of instruction %u before the record of killed instruction %u", op->id, k->id));
        }
      }
      if (fresh && op->killed && op->kill_cycle < cycle && op->first_offer_cycle < cycle) {
        bool empty = true;
        for (bool a : s.lane_active) empty = empty && !a;
        if (!empty || !s.elem_last) fail(format("killed instruction %u offers a beat other than an empty last", op->id));
      }
    }
    if (s.elem_ready && op) {
      beat(s);
      moved = true;
    }
  }

  // translation result and record
  if (result_valid_ && s.result_ready) {
    Group &g = groups_.front();
    std::string lanes;
    for (unsigned i = 0; i < 8; ++i)
      if (g.lane_valid[i]) lanes += format(" %u%s", g.idx[i], g.squash[i] ? "x" : "");
    trace(format("result tag %d:%s", g.op->tag, lanes.c_str()));
    g.op->groups_pending--;
    g.op->last_group_cycle = cycle;
    groups_.pop_front();
    moved = true;
  }
  if (fault_valid_ && s.fault_ready) {
    VecOp *op = record_op_;
    trace(format("record %u tag %d%s%s", op->id, op->tag, op->xflushed ? " flush" : "",
                 op->xfault ? format(" fault at %u", op->xk).c_str() : ""));
    op->rec_sent = true;
    op->rec_cycle = cycle;
    if (op->xfault && !op->xflushed) rules_.translation_fault(cycle, unsigned(op->tag), op->xk);
    xorder_.pop_front();
    record_op_ = nullptr;
    if (window_open_ && window_trap_ == op) window_open_ = false;
    moved = true;
  }

  // operands
  if (s.opreq_valid) {
    VecOp *op = owner_[s.opreq_tag];
    if (held_opreq_.since == cycle && op && op->killed && op->kill_cycle < cycle)
      fail(format("operand request of killed instruction %u", op->id));
    if (held_opreq_.since == cycle) rules_.operand_offer(cycle, s.opreq_tag, s.opreq_kind, s.opreq_vreg);
    if (s.opreq_ready) {
      rules_.operand_taken(s.opreq_tag, s.opreq_kind, s.opreq_vreg);
      operand_request(s);
      operand_moved_ = cycle;
      moved = true;
    }
  }
  if (dut_->opdata_valid_i && s.opdata_ready) {
    opq_.front().op->operand_cycle = cycle;
    opq_.pop_front();
    rules_.operand_answered();
    operand_moved_ = cycle;
    moved = true;
  }

  // register file
  if (s.rfwr_valid && !s.rfwr_ready) cover("register_backpressure");
  if (s.cpl_valid && !s.cpl_ready) cover("completion_backpressure");
  if (dut_->opdata_valid_i && !s.opdata_ready) cover("operand_backpressure");
  if (s.rfwr_valid && s.rfwr_ready && s.rfwr_be != ~0ull) cover("partial_row_write");
  if (s.rfwr_valid && s.rfwr_ready) {
    register_write(s);
    moved = true;
  }

  // completion
  if (s.cpl_valid) completion_offer(s);
  if (s.cpl_valid && s.cpl_ready) {
    completion(s);
    moved = true;
  }

  // data cache, with the PMP answer of this cycle first
  if (pmp_pending_ && pmp_deny_next_) rules_.pmp_denied(cycle, pmp_pa_, pmp_count_, pmp_store_);
  if (pmp_pending_ && log_memory) pmp_log.push_back({cycle, pmp_pa_, pmp_count_, pmp_store_, pmp_deny_next_});
  if (s.mem_req_valid) {
    bool fresh = held_mem_.since == cycle;
    if (fresh) rules_.memory_offer(cycle, s.mem_store, s.mem_line, s.mem_be);
    if (s.mem_req_ready) {
      rules_.memory_taken(s.mem_store, s.mem_lid);
      mem_request(s, fresh);
      if (log_memory)
        mem_log.push_back({cycle, false, s.mem_store, false, s.mem_line, s.mem_be, s.mem_lid, held_mem_.since});
      moved = true;
    } else if (fresh) {
      mem_request(s, true);
    }
    if (!s.mem_req_ready) cover("memory_backpressure");
  }
  if (rsp_valid_ && s.mem_rsp_ready) {
    trace(format("response lid %u%s", rsp_.lid, rsp_.err ? " error" : ""));
    if (log_memory) mem_log.push_back({cycle, true, false, rsp_.err, rsp_.line, rsp_.be, rsp_.lid, cycle});

    // the cycle in which a load learns of its reported response error, and of each row's
    // responses. A line that two loads read alike counts for both.
    for (VecOp *v : owner_) {
      if (!v || v->in.store || v->cpl_offered) continue;
      unsigned rows = lsum::response_rows(v->plan, rsp_.line, rsp_.be);
      for (unsigned r = 0; r < lsum::kGroupRegs; ++r)
        if ((rows >> r) & 1) v->row_response[r] = cycle;
      if (!rsp_.err || v->plan.fault.source != lsum::Source::Response) continue;
      uint64_t pa = v->plan.field(v->plan.fault.k)->parts[v->plan.fault.part].pa;
      if (pa / 64 == rsp_.line && ((rsp_.be >> (pa % 64)) & 1)) v->error_cycle = cycle;
    }
    rules_.memory_response(cycle, rsp_.lid, rsp_.err);
    rsp_valid_ = false;
    ++mem_responses;
    moved = true;
  }

  // pmp
  pmp_pending_ = s.pmp_valid;
  if (s.pmp_valid) {
    if (s.pmp_count < 1 || s.pmp_count > 64 || (s.pmp_pa % 64) + s.pmp_count > 64)
      fail(format("PMP check of %u bytes at 0x%" PRIx64 " leaves one line", s.pmp_count, s.pmp_pa));
    pmp_deny_next_ = env.denied(s.pmp_pa, s.pmp_count);
    pmp_pa_ = s.pmp_pa;
    pmp_count_ = s.pmp_count;
    pmp_store_ = s.pmp_store;
    trace(format("pmp %" PRIx64 " + %u%s", s.pmp_pa, s.pmp_count, pmp_deny_next_ ? " denied" : ""));
  }

  if (moved) progress_ = cycle;
  core_scalar();
  advance_model();
}

// translation model

void Harness::beat(const Sample &s) {
  VecOp *op = owner_[s.elem_tag];
  if (trace_) {
    std::string lanes;
    for (unsigned i = 0; i < 8; ++i)
      if (s.lane_active[i]) lanes += format(" %u@%" PRIx64, s.lane_idx[i], s.lane_va[i]);
    trace(format("beat tag %u%s:%s", s.elem_tag, s.elem_last ? " last" : "", lanes.c_str()));
  }
  if (!xcur_) {
    if (op->first_beat) fail(format("instruction %u sends a second first beat", op->id));
    VecOp *prev = xlast_on_tag_[s.elem_tag];
    if (prev && prev != op && !(prev->rec_sent && prev->rec_cycle < cycle))
      fail(format("tag %u reused by a first beat before the record of its last instruction", s.elem_tag));
    xlast_on_tag_[s.elem_tag] = op;
    op->first_beat = true;
    op->first_beat_cycle = cycle;
    xorder_.push_back(op);
    xcur_ = op;
    if (window_open_) {
      op->xflushed = true;
      op->flushed_by = window_trap_;
    }
    if (op->in.store && !(op->committed && op->commit_cycle < cycle))
      fail(format("store %u sends a beat before its commit", op->id));
  } else if (xcur_ != op) {
    fail(format("beat of instruction %u inside instruction %u", op->id, xcur_->id));
    return;
  }
  if (s.elem_store != op->in.store || s.elem_fof != op->in.fof || s.elem_size != op->in.eew)
    fail(format("beat of instruction %u carries the wrong store, fof or size", op->id));

  std::vector<unsigned> lanes;
  for (unsigned i = 0; i < 8; ++i) {
    if (!s.lane_active[i]) continue;
    unsigned k = s.lane_idx[i];
    uint64_t va = s.lane_va[i];
    if (int(k) <= op->last_idx) fail(format("instruction %u sends field %u after field %d", op->id, k, op->last_idx));
    op->last_idx = int(k);
    if (va + op->in.size() - 1 < va) fail(format("instruction %u sends wrapping field %u", op->id, k));
    if (op->sent_pos >= op->plan.sent.size() || op->plan.sent[op->sent_pos] != k) {
      fail(format("instruction %u sends field %u, the model expects %s", op->id, k,
                  op->sent_pos < op->plan.sent.size() ? std::to_string(op->plan.sent[op->sent_pos]).c_str()
                                                       : "no further field"));
    } else {
      const lsum::Field *fd = op->plan.field(k);
      if (fd->va != va) fail(format("field %u of instruction %u sent at 0x%" PRIx64 ", expected 0x%" PRIx64, k, op->id, va, fd->va));
      op->sent_pos++;
    }
    lanes.push_back(i);
  }

  // groups of at most four 4 KiB pages, in lane order
  auto make_group = [&]() {
    Group g;
    g.op = op;
    unsigned lat = unsigned(rng.range(knobs.xlate_lat_min, knobs.xlate_lat_max));
    if (rng.chance(knobs.miss_p)) lat += knobs.miss_lat;
    g.due = std::max(group_due_, cycle + std::max(1u, lat));
    group_due_ = g.due;
    return g;
  };
  std::set<uint64_t> pages;
  Group g = make_group();
  bool any = false;
  for (unsigned i : lanes) {
    uint64_t va = s.lane_va[i];
    std::set<uint64_t> mine = {lsum::vpn(va), lsum::vpn(va + op->in.size() - 1)};
    std::set<uint64_t> both = pages;
    both.insert(mine.begin(), mine.end());
    if (both.size() > 4) {
      cover("group_split");
      groups_.push_back(g);
      op->groups_pending++;
      g = make_group();
      pages.clear();
      both = mine;
    }
    pages = both;
    g.lane_valid[i] = true;
    g.idx[i] = s.lane_idx[i];
    g.va[i] = va;
    any = true;
  }
  if (any || (s.elem_last && rng.chance(knobs.empty_group_p))) {
    groups_.push_back(g);
    op->groups_pending++;
  }
  if (s.elem_last) {
    if (lanes.empty()) cover("empty_last_beat");
    op->last_beat = true;
    xcur_ = nullptr;
  }
}

void Harness::open_window(VecOp *trap) {
  window_open_ = true;
  window_trap_ = trap;
  bool younger = false;
  for (VecOp *v : xorder_) {
    if (v == trap) {
      younger = true;
      continue;
    }
    if (younger && !v->rec_sent && !v->xflushed) {
      v->xflushed = true;
      v->flushed_by = trap;
    }
  }
}

void Harness::finalize(Group &g) {
  g.final = true;
  VecOp *op = g.op;
  bool store = op->in.store;
  unsigned size = op->in.size();
  auto set_dirty = [&](uint64_t page) {
    auto it = env.pages.find(page);
    if (it != env.pages.end() && !it->second.dirty) {
      it->second.dirty = true;
      op->dirtied.insert(page);
    }
  };
  for (unsigned i = 0; i < 8; ++i) {
    if (!g.lane_valid[i]) continue;
    if (op->xflushed || op->xfault) {
      g.squash[i] = true;
      continue;
    }
    uint64_t va = g.va[i];
    bool straddle = (va % lsum::kPageBytes) + size > lsum::kPageBytes;
    uint64_t va2 = (va | 0xfff) + 1;
    lsum::Env::Xlate x1 = env.translate(va, store);
    lsum::Env::Xlate x2 = straddle ? env.translate(va2, store) : x1;
    if (!x1.ok || !x2.ok) {
      g.squash[i] = true;
      op->xfault = true;
      op->xk = g.idx[i];
      op->xcause = !x1.ok ? x1.cause : x2.cause;
      op->xtval = !x1.ok ? va : va2;
      if (store && x1.ok) set_dirty(lsum::vpn(va));
      if (!op->in.fof || op->xk == 0) open_window(op);
      continue;
    }
    g.pa[i] = x1.pa;
    g.straddle[i] = straddle;
    g.pa2[i] = straddle ? x2.pa : 0;
    if (straddle) cover("straddle_result");
    if (store) {
      set_dirty(lsum::vpn(va));
      if (straddle) set_dirty(lsum::vpn(va2));
    }
  }
}

// operand, register file, completion and memory ports

void Harness::operand_request(const Sample &s) {
  VecOp *op = owner_[s.opreq_tag];
  trace(format("operand request tag %u kind %u register %u", s.opreq_tag, s.opreq_kind, s.opreq_vreg));
  if (!op) {
    fail(format("operand request with tag %u, which no instruction holds", s.opreq_tag));
    return;
  }
  const lsum::Instr &in = op->in;
  switch (s.opreq_kind) {
    case 0:
      if (!in.masked) fail(format("mask request of unmasked instruction %u", op->id));
      if (op->mask_asked) fail(format("second mask request of instruction %u", op->id));
      if (s.opreq_vreg != 0) fail(format("mask request names register %u", s.opreq_vreg));
      op->mask_asked = true;
      break;
    case 1:
      if (!in.indexed()) fail(format("index request of instruction %u, which is not indexed", op->id));
      if (s.opreq_vreg >= (1u << in.idx_emul)) fail(format("index request of register %u of instruction %u", s.opreq_vreg, op->id));
      if (s.opreq_vreg == op->index_next) {
        if (s.opreq_vreg < lsum::kGroupRegs) op->index_cycle[s.opreq_vreg] = cycle;
        op->index_next++;
      } else if (s.opreq_vreg > op->index_next) {
        fail(format("index register %u of instruction %u requested out of order", s.opreq_vreg, op->id));
      } else {
        op->index_refetches++;
        op->refetch_cycle = cycle;
      }
      break;
    case 2:
      if (!in.store) fail(format("store data request of load %u", op->id));
      if (s.opreq_vreg >= in.rows()) fail(format("store data request of row %u of instruction %u", s.opreq_vreg, op->id));
      if ((op->data_asked >> s.opreq_vreg) & 1) fail(format("second request of row %u of instruction %u", s.opreq_vreg, op->id));
      op->data_asked |= 1u << s.opreq_vreg;
      if (s.opreq_vreg < lsum::kGroupRegs) op->data_cycle[s.opreq_vreg] = cycle;
      break;
    default:
      fail(format("operand request of kind %u", s.opreq_kind));
  }
  OpData o;
  o.op = op;
  o.kind = s.opreq_kind;
  o.vreg = s.opreq_vreg;
  o.due = std::max(op_due_, cycle + rng.range(knobs.op_lat_min, knobs.op_lat_max));
  op_due_ = o.due;
  opq_.push_back(o);
}

void Harness::register_write(const Sample &s) {
  VecOp *op = owner_[s.rfwr_tag];
  trace(format("register write tag %u row %u be %016" PRIx64, s.rfwr_tag, s.rfwr_vreg, s.rfwr_be));
  if (!op) {
    fail(format("register write with tag %u, which no instruction holds", s.rfwr_tag));
    return;
  }
  if (op->killed) {
    if (held_rfwr_.since > op->kill_cycle)
      fail(format("register write of instruction %u offered after its kill", op->id));
    note_write(*op, s);
    if (!op->expect.empty()) check_row(*op, op->expect.data(), s.rfwr_vreg % lsum::kGroupRegs, false);
    return;
  }
  if (op->xflushed) {
    note_write(*op, s);
    return;
  }
  if (op->cpl_offered) fail(format("register write of instruction %u after its completion record", op->id));
  if (op->in.store) fail(format("register write of store %u", op->id));
  unsigned row = s.rfwr_vreg;
  if (row >= op->in.rows()) {
    fail(format("register write of row %u of instruction %u, which has %u rows", row, op->id, op->in.rows()));
    return;
  }
  if (++op->row_writes[row] > 1) fail(format("row %u of instruction %u written twice", row, op->id));
  bool body = false;
  for (unsigned b = 0; b < 64; ++b) body = body || op->body[row * 64 + b];
  if (!body) fail(format("row %u of instruction %u holds no body byte but is written", row, op->id));
  for (unsigned b = 0; b < 64; ++b) {
    if (!((s.rfwr_be >> b) & 1)) continue;
    unsigned at = row * 64 + b;
    if (!op->body[at]) {
      fail(format("instruction %u writes byte %u of row %u, which is not a body byte", op->id, b, row));
      continue;
    }
    op->image[row][b] = s.rfwr_data[b];
    op->written[at] = true;
  }
  op->row_offer[row] = held_rfwr_.since;
  if (!stats.first_write) stats.first_write = cycle;
}

void Harness::note_write(VecOp &v, const Sample &s) {
  unsigned row = s.rfwr_vreg % lsum::kGroupRegs;
  for (unsigned b = 0; b < 64; ++b) {
    if (!((s.rfwr_be >> b) & 1)) continue;
    v.image[row][b] = s.rfwr_data[b];
    v.written[row * 64 + b] = true;
  }
  v.row_offer[row] = held_rfwr_.since;
}

// An enabled byte may carry only what the load read for that byte's own field. A byte at or
// above the reported fault is kept, except that a row whose responses were all taken before
// the response error may hold the value at each clean field's own address.
unsigned Harness::check_row(VecOp &v, const Expect *e, unsigned row, bool complete) {
  unsigned bad = 0;
  for (unsigned b = 0; b < 64; ++b) {
    unsigned at = row * 64 + b;
    if (!v.written[at]) continue;
    const Expect &x = e[at];
    uint8_t got = v.image[row][b];
    auto holds = [&](const std::vector<uint8_t> &vals) {
      return std::find(vals.begin(), vals.end(), got) != vals.end();
    };
    bool ok = x.kind == Expect::Value ? holds(x.values) : holds(x.early) && v.row_response[row] < v.error_cycle;
    if (ok || bad++ >= 4) continue;

    std::string want = format("kept 0x%02x", v.ops.old[row][b]);
    if (x.kind == Expect::Value && complete) want = format("0x%02x", x.values.front());
    if (x.kind == Expect::Value && !complete) want += format(" or 0x%02x", x.values.front());
    if (x.kind == Expect::Keep && !x.early.empty())
      want += format(" (its own value 0x%02x only in a row whose responses all came before cycle %" PRIu64
                     ", the error response, its last in cycle %" PRIu64 ", offered in cycle %" PRIu64 ")",
                     x.early.front(), v.error_cycle, v.row_response[row], v.row_offer[row]);
    const lsum::Field *fd = lsum::field_at(v.plan, at);
    std::string field = fd ? format("field %u", fd->k) : "no field";
    std::string state = std::string(v.xflushed ? ", flushed" : "") + (v.killed ? ", killed" : "");
    fail_data(format("instruction %u tag %d (%s%s): row %u byte %u of %s written 0x%02x, expected %s", v.id, v.tag,
                     v.in.text().c_str(), state.c_str(), row, b, field.c_str(), got, want.c_str()));
  }
  return bad;
}

void Harness::check_loaded(VecOp &v, bool complete) {
  std::array<Expect, lsum::kGroupBytes> e = lsum::load_expect(v.plan, model_mem_);
  unsigned bad = 0;
  for (unsigned b = 0; complete && b < lsum::kGroupBytes; ++b) {
    if (e[b].kind != Expect::Value || v.written[b]) continue;
    if (bad++ < 4)
      fail(format("instruction %u (%s): row %u byte %u never written, holds 0x%02x, model 0x%02x", v.id,
                  v.in.text().c_str(), b / 64, b % 64, v.image[b / 64][b % 64], e[b].values.front()));
  }
  for (unsigned row = 0; row < lsum::kGroupRegs; ++row) bad += check_row(v, e.data(), row, complete);
  if (bad > 4) fail_data(format("instruction %u: %u register bytes differ from the model", v.id, bad));
  if (v.killed) v.expect.assign(e.begin(), e.end());
}

void Harness::completion_offer(const Sample &s) {
  VecOp *op = owner_[s.cpl_tag];
  if (!op) {
    fail(format("completion record with tag %u, which no instruction holds", s.cpl_tag));
    return;
  }
  if (held_cpl_.since != cycle) return;
  if (op->retired) {
    fail(format("second completion record of instruction %u", op->id));
    return;
  }
  if (op->killed && op->kill_cycle < cycle) fail(format("completion record of instruction %u offered after its kill", op->id));
  if (!op->cpl_offered) {
    op->cpl_offered = true;
    op->cpl_offer_cycle = cycle;
    rules_.completion_offered(cycle, s.cpl_tag);
    if (!(op->rec_sent && op->rec_cycle < cycle) && !op->killed)
      fail(format("completion record of instruction %u before its translation record", op->id));
    if (op->in.store && ((s.ord_pending >> s.cpl_tag) & 1) && !op->killed)
      fail(format("completion record of store %u while its ordering output is high", op->id));
    bool waiting = rsp_valid_ && rsp_.op == op;
    for (const Load &l : loads_) waiting = waiting || l.op == op;
    if (waiting && !op->killed)
      fail(format("completion record of instruction %u while one of its loads is outstanding", op->id));
  }
}

void Harness::completion(const Sample &s) {
  VecOp *op = owner_[s.cpl_tag];
  trace(format("completion tag %u outcome %u cause %u tval %" PRIx64 " idx %u", s.cpl_tag, s.cpl_outcome, s.cpl_cause,
               s.cpl_tval, s.cpl_idx));
  if (!op || op->retired) return;
  op->retired = true;
  op->retire_cycle = cycle;
  op->hold_done = true;
  op->cpl.outcome = Outcome(s.cpl_outcome);
  op->cpl.cause = uint8_t(s.cpl_cause);
  op->cpl.tval = s.cpl_tval;
  op->cpl.idx = s.cpl_idx;
  stats.last_retire = cycle;
  if (op->killed) return;
  if (op->cpl.outcome == lsum::Flush) ++flushes;
  if (op->cpl.outcome == lsum::Trap) {
    trap_kills_.push_back(op);
    squash_after(position(op));
    for (const auto &v : vecs_)
      if (v->in_flight() && position(v.get()) > position(op)) {
        cover("trap_kill");
        break;
      }
  }
}

void Harness::mem_request(const Sample &s, bool fresh) {
  // a new request while an instruction waits for its ordering input must come from an older one
  if (fresh && !(any_kill_ && last_kill_cycle_ + 2 >= cycle)) {
    const VecOp *waiting = nullptr;
    bool older_busy = false;
    std::vector<const VecOp *> live;
    for (const VecOp *v : owner_)
      if (v && v->in_flight()) live.push_back(v);
    std::sort(live.begin(), live.end(), [&](const VecOp *a, const VecOp *b) { return position(a) < position(b); });
    for (const VecOp *v : live) {
      if (!v->ord_seen || v->ord_seen_cycle >= cycle) {
        waiting = v;
        break;
      }
      if (!v->cpl_offered) older_busy = true;
    }
    if (waiting && !older_busy)
      fail(format("memory request while instruction %u waits for its ordering input", waiting->id));
  }
  if (!s.mem_req_ready) return;

  uint64_t base = s.mem_line * 64;
  trace(format("memory %s line %" PRIx64 " be %016" PRIx64 " lid %u", s.mem_store ? "write" : "read", base, s.mem_be,
               s.mem_lid));
  if (s.mem_be == 0) fail("memory request with no byte enabled");
  for (unsigned j = 0; j < 64; ++j)
    if (((s.mem_be >> j) & 1) && env.denied(base + j, 1))
      fail(format("memory request reaches PMP-denied byte 0x%" PRIx64, base + j));

  if (s.mem_store) {
    ++mem_writes;
    if (!stats.first_mem_store) stats.first_mem_store = cycle;
    bool pending = false;
    for (unsigned t = 0; t < 4; ++t)
      if (((s.ord_pending >> t) & 1) && owner_[t] && owner_[t]->in.store) pending = true;
    if (!pending) fail("memory write accepted while no store has its ordering output high");
    std::vector<const VecOp *> whole;
    for (const VecOp *v : owner_)
      if (v && v->in.store && v->committed && v->in_flight() && !v->xflushed) whole.push_back(v);
    for (unsigned j = 0; j < 64; ++j) {
      if (!((s.mem_be >> j) & 1)) continue;
      uint64_t pa = base + j;
      bool owned = false;
      for (const VecOp *v : whole) owned = owned || v->plan.write_bytes.count(pa);
      if (!owned) fail(format("memory write of byte 0x%" PRIx64 ", which no store in flight may write", pa));
      whole.erase(std::remove_if(whole.begin(), whole.end(), [&](const VecOp *v) { return !v->plan.write_bytes.count(pa); }),
                  whole.end());
      mem_[pa] = s.mem_data[j];
    }

    // the writing store's own bit stays high in the cycle its write is accepted
    if (whole.size() == 1 && !((s.ord_pending >> whole.front()->tag) & 1))
      fail(format("memory write of store %u accepted while its ordering output is low", whole.front()->id));
    return;
  }

  ++mem_reads;
  std::vector<const VecOp *> holders;
  for (const VecOp *v : owner_)
    if (v && !v->in.store && (v->in_flight() || (v->killed && held_mem_.since <= v->kill_cycle)) && !v->xflushed)
      holders.push_back(v);
  std::vector<const VecOp *> whole = holders;
  for (unsigned j = 0; j < 64; ++j) {
    if (!((s.mem_be >> j) & 1)) continue;
    bool owned = false;
    for (const VecOp *v : holders) owned = owned || v->read_bytes.count(base + j);
    whole.erase(std::remove_if(whole.begin(), whole.end(), [&](const VecOp *v) { return !v->read_bytes.count(base + j); }),
                whole.end());
    if (!owned) {
      fail(format("memory read of byte 0x%" PRIx64 ", which no load in flight reads", base + j));
      break;
    }
  }
  if (s.mem_lid >= load_ids_)
    fail(format("load identifier %u beyond the %u of the configuration", s.mem_lid, load_ids_));
  bool busy = rsp_valid_ && rsp_.lid == s.mem_lid;
  for (const Load &l : loads_) busy = busy || l.lid == s.mem_lid;
  if (busy) fail(format("load identifier %u reused while outstanding", s.mem_lid));
  Load l;
  l.lid = s.mem_lid;
  l.line = s.mem_line;
  l.be = s.mem_be;
  for (unsigned j = 0; j < 64; ++j) l.data[j] = uint8_t(memory(base + j));
  l.err = env.error_line(base);
  l.due = cycle + rng.range(knobs.mem_lat_min, knobs.mem_lat_max) + (l.err ? knobs.mem_error_delay : 0);
  if (whole.size() == 1) l.op = whole.front();
  loads_.push_back(l);
  if (loads_.size() + rsp_valid_ >= 16) cover("loads_outstanding_16");
}

// checks against the model, in program order

void Harness::advance_model() {
  while (eval_ < program_.size() && eval_ < dispatch_) {
    Op &o = program_[eval_];
    if (o.scalar) {
      ScalarOp &s = *o.scalar;
      if (s.performed && !s.squashed) {
        evaluate_scalar(s);
      } else if (!s.squashed) {
        break;
      }
    } else {
      VecOp &v = *o.vec;
      if (v.retired && !v.killed && !v.dropped) {
        evaluate(v);
      } else if (!v.killed && !v.dropped) {
        break;
      } else if (v.killed && !v.dropped && !v.unchecked && !v.in.store) {
        check_loaded(v, false);
      }
    }
    ++eval_;
  }
}

void Harness::evaluate_scalar(ScalarOp &o) {
  for (unsigned b = 0; b < o.size; ++b) {
    uint64_t pa = o.pa + b;
    if (o.store) {
      model_mem_.write(pa, uint8_t(o.data >> (8 * b)));
      continue;
    }
    std::vector<uint8_t> ok = model_mem_.values(pa);
    if (std::find(ok.begin(), ok.end(), o.read[b]) == ok.end())
      fail(format("scalar load of 0x%" PRIx64 " read 0x%02x, model 0x%02x", pa, o.read[b], ok.front()));
  }
}

void Harness::evaluate(VecOp &v) {
  v.evaluated = true;
  if (v.unchecked) return;
  static const char *forms[] = {"unit", "strided", "indexed_unordered", "indexed_ordered"};
  cover(std::string(forms[unsigned(v.in.form)]) + (v.in.store ? "_store" : "_load"));
  if (v.in.nf > 1) cover(v.in.store ? "segment_store" : "segment_load");
  if (v.in.fof && v.cpl.outcome == lsum::Trim) cover("fof_trim");
  if (v.in.fof && v.cpl.outcome == lsum::Trap) cover("fof_trap");
  if (v.cpl.outcome == lsum::Flush) cover("outcome_flush");
  if (v.plan.fault.valid && v.cpl == v.plan.record) {
    switch (v.plan.fault.source) {
      case lsum::Source::Translation: cover("fault_translation"); break;
      case lsum::Source::Pmp: cover(v.plan.fault.part ? "fault_pmp_second_part" : "fault_pmp_first_part"); break;
      case lsum::Source::Response: cover("fault_response"); break;
      case lsum::Source::Wrap: cover("fault_wrap"); break;
      default: break;
    }
  }
  Record want = v.plan.record;
  if (v.xflushed) want = Record{lsum::Flush, 0, 0, 0};
  if (!(v.cpl == want))
    fail(format("instruction %u (%s): completion %s, model %s", v.id, v.in.text().c_str(), v.cpl.text().c_str(),
                want.text().c_str()));
  if (v.xflushed) {
    if (v.flushed_by && v.flushed_by->killed && v.flushed_by->kill_cycle < v.first_beat_cycle)
      fail(format("instruction %u flushed in the name of instruction %u, killed before its first beat", v.id,
                  v.flushed_by->id));
    if (v.committed && !knobs.eager_commit) fail(format("committed instruction %u flushed", v.id));
    if (!v.in.store) check_loaded(v, false);
    return;
  }
  if (v.cpl.outcome == lsum::Flush) return;

  // fields sent to translation
  size_t need = v.plan.sent.size();
  const lsum::Fault &ft = v.plan.fault;
  if (ft.valid && (ft.source == lsum::Source::Pmp || ft.source == lsum::Source::Response)) {
    need = 0;
    while (need < v.plan.sent.size() && v.plan.sent[need] <= ft.k) ++need;
  }
  if (v.sent_pos < need)
    fail(format("instruction %u sent %u fields to translation, the model needs %zu", v.id, v.sent_pos, need));

  if (!v.in.store) {
    check_loaded(v, true);
    return;
  }

  lsum::apply_store(v.plan, model_mem_);
  for (uint64_t page : v.dirtied)
    if (!v.plan.d_allowed.count(page))
      fail(format("store %u set D of page 0x%" PRIx64 ", which it may not write", v.id, page << 12));
  for (uint64_t page : v.plan.d_required) {
    auto it = env.pages.find(page);
    if (it != env.pages.end() && !it->second.dirty)
      fail(format("store %u left D clear on page 0x%" PRIx64 ", which it wrote", v.id, page << 12));
  }
}

}  // namespace ltb
