#include "sys_harness.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>

#include "Vlsu_sys_top.h"
#include "verilated.h"

namespace lsys {

namespace {

uint64_t mix(uint64_t h, uint64_t v) {
  h ^= v + 0x9e3779b97f4a7c15ull + (h << 6) + (h >> 2);
  return h;
}

template <class W> uint64_t mix_wide(uint64_t h, const W &w, int words) {
  for (int i = 0; i < words; ++i) h = mix(h, w[i]);
  return h;
}

template <class W> uint8_t wide_byte(const W &w, unsigned b) { return uint8_t(w[b / 4] >> (8 * (b % 4))); }

template <class W> void put_reg(W &w, const lsum::Reg &r) {
  for (unsigned i = 0; i < 16; ++i)
    w[i] = uint32_t(r[4 * i]) | uint32_t(r[4 * i + 1]) << 8 | uint32_t(r[4 * i + 2]) << 16 |
           uint32_t(r[4 * i + 3]) << 24;
}

const char *kind_name(unsigned k) { return k == 0 ? "mask" : k == 1 ? "index" : k == 2 ? "data" : "bad"; }

}  // namespace

std::string hex(uint64_t v) {
  char buf[32];
  std::snprintf(buf, sizeof buf, "0x%" PRIx64, v);
  return buf;
}

std::vector<TestEntry> &registry() {
  static std::vector<TestEntry> r;
  return r;
}

// physical memory

PhysMem::Frame &PhysMem::frame(uint64_t pa) {
  uint64_t n = pa >> 12;
  auto it = frames_.find(n);
  if (it != frames_.end()) return it->second;
  Frame &f = frames_[n];
  for (unsigned i = 0; i < 4096; ++i) f[i] = init_.initial((n << 12) + i);
  return f;
}

uint8_t PhysMem::byte(uint64_t pa) const {
  auto it = frames_.find(pa >> 12);
  if (it == frames_.end()) return init_.initial(pa);
  return it->second[pa & 0xfff];
}

void PhysMem::set_byte(uint64_t pa, uint8_t v) { frame(pa)[pa & 0xfff] = v; }

uint64_t PhysMem::read64(uint64_t pa) const {
  uint64_t v = 0;
  for (unsigned i = 0; i < 8; ++i) v |= uint64_t(byte(pa + i)) << (8 * i);
  return v;
}

void PhysMem::write64(uint64_t pa, uint64_t v) {
  for (unsigned i = 0; i < 8; ++i) set_byte(pa + i, uint8_t(v >> (8 * i)));
}

// page tables

uint64_t Tables::new_table() {
  uint64_t ppn = next_++;
  frames_.insert(ppn);
  for (unsigned i = 0; i < 512; ++i) mem_.write64((ppn << 12) + 8 * i, 0);
  return ppn;
}

void Tables::write(uint64_t addr, uint64_t pte) {
  mem_.write64(addr, pte);
  mirror_.write(addr, pte, cvtm::Writer::Test);
}

uint64_t Tables::pte_addr(uint64_t root, uint64_t va, int level) {
  uint64_t table = root;
  for (int i = 2; i > level; --i) {
    uint64_t addr = (table << 12) + ((va >> (12 + 9 * i)) & 0x1ff) * 8;
    uint64_t pte = mem_.read64(addr);
    bool nonleaf = (pte & cvtm::kPteV) && !(pte & (cvtm::kPteR | cvtm::kPteX));
    if (nonleaf) {
      table = (pte >> 10) & cvtm::kPpnMask;
    } else {
      uint64_t t = new_table();
      write(addr, (t << 10) | cvtm::kPteV);
      table = t;
    }
  }
  return (table << 12) + ((va >> (12 + 9 * level)) & 0x1ff) * 8;
}

void Tables::link(uint64_t root, uint64_t va, uint64_t table) {
  write(pte_addr(root, va, 1), (table << 10) | cvtm::kPteV);
}

uint64_t Tables::map(uint64_t root, uint64_t va, uint64_t ppn, uint64_t flags) {
  uint64_t addr = pte_addr(root, va, 0);
  write(addr, (ppn << 10) | flags);
  return addr;
}

// system

System::System(uint64_t seed, const std::string &test_name)
    : rng(seed * 0x9e3779b97f4a7c15ull + 29),
      mem(seed + 1),
      tables(mem, ptes, 0x80000000ull),
      expect(seed + 1),
      name(test_name) {
  xlate_opt.hw_ad = true;
  trace_ = std::getenv("LSU_SYS_TRACE") != nullptr;
  rules_.fail = [this](const std::string &msg) { fail(msg); };
  ctxp_ = std::make_unique<VerilatedContext>();
  ctxp_->randReset(2);
  ctxp_->randSeed(int(seed % 1000003) + 1);
  ctxp_->fatalOnError(false);
  dut_ = std::make_unique<Vlsu_sys_top>(ctxp_.get(), "sys");
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  dut_->rst_ni = 0;
  dut_->eval();
  root = tables.new_table();
}

System::~System() { dut_->final(); }

void System::fail(const std::string &msg) {
  if (errors_.size() < 200) errors_.push_back("cycle " + std::to_string(cycle) + ": " + msg);
}

std::string System::what(const Insn *x) const {
  return "insn " + std::to_string(x->id) + " tag " + std::to_string(x->tag) + " (" + x->in.text() + ")";
}

void System::map_page(uint64_t va, uint64_t pa, uint64_t flags) {
  uint64_t vpn = va >> 12;
  bool remap = leaf_of.count(vpn) != 0;
  uint64_t leaf = tables.map(root, va, pa >> 12, flags);
  leaf_of[vpn] = leaf;
  d_watch.erase(leaf);
  if (!remap && (flags & cvtm::kPteW) && !(flags & cvtm::kPteD)) d_watch[leaf] = vpn;
}

void System::unmap_page(uint64_t va) {
  uint64_t leaf = tables.pte_addr(root, va, 0);
  tables.write(leaf, 0);
  leaf_of[va >> 12] = leaf;
  d_watch.erase(leaf);
}

void System::refresh_env() {
  env.pages.clear();
  for (const auto &[vpn, leaf] : leaf_of) {
    uint64_t va = vpn << 12;
    lsum::Page p;
    if (ctx.bare()) {
      p.ppn = vpn;
    } else if (!cvtm::canonical(ctx, va)) {
      p.load_cause = lsum::LoadPage;
      p.store_cause = lsum::StorePage;
    } else {
      cvtm::Walk w = cvtm::walk(ptes, ctx, va, ptes.version(), xlate_opt);
      if (w.kind != cvtm::Kind::Ok) {
        p.load_cause = uint8_t(cvtm::cause_of(w.kind, false));
        p.store_cause = uint8_t(cvtm::cause_of(w.kind, true));
      } else {
        p.ppn = w.pa >> 12;
        p.load_cause = uint8_t(cvtm::cause_of(cvtm::release_check(w, ctx, false, xlate_opt), false));
        p.store_cause = uint8_t(cvtm::cause_of(cvtm::release_check(w, ctx, true, xlate_opt), true));
        p.dirty = (w.pte & cvtm::kPteD) != 0;
      }
    }
    env.pages[vpn] = p;
  }
}

Insn *System::issue(const lsum::Instr &in, const lsum::Operands &ops) {
  auto x = std::make_unique<Insn>();
  x->id = next_id_++;
  x->in = in;
  x->ops = ops;
  std::string why;
  if (!in.legal(&why)) fail("test issues an illegal instruction (" + why + "): " + in.text());
  Insn *p = x.get();
  all_.push_back(std::move(x));
  pending_.push_back(p);
  return p;
}

void System::context(const cvtm::Context &c, bool wait) {
  ctx_q_.push_back(c);
  ctx = c;
  if (wait) wait_ctx_ = true;
}

void System::fence(const cvtm::Fence &f) { fence_q_.push_back(f); }

void System::kill(Insn *victim) { kill_request_ = victim; }

unsigned System::in_flight() const { return unsigned(flight_.size()); }

bool System::idle() const {
  return pending_.empty() && !instr_valid_ && flight_.empty() && opreqs_.empty() && loads_out_ == 0 &&
         walks_.empty() && ctx_q_.empty() && fence_q_.empty() && !fence_open_ && !kill_request_ &&
         !trap_kill_after_;
}

Insn *System::holder(unsigned tag, const char *port) {
  Insn *x = holder_[tag & 3];
  if (!x) fail(std::string(port) + " names tag " + std::to_string(tag) + ", which no instruction has held");
  return x;
}

// Commits follow program order, and an instruction is committed once nothing older can still
// trap or be killed.
Insn *System::pick_commit() {
  for (Insn *x : order_) {
    if (x->discarded) continue;
    if (!x->committed && !x->retired && !x->killed) {
      if (x->kill_planned || x == kill_request_) return nullptr;
      if (cycle < x->accept_cycle + 1 + x->commit_delay) return nullptr;
      return x;
    }
    if (commit_mode == Commit::Safe && !x->retired &&
        (x->kill_planned || x->plan.record.outcome == lsum::Trap))
      return nullptr;
  }
  return nullptr;
}

void System::drive() {
  Vlsu_sys_top &d = *dut_;
  d.rst_ni = in_reset_ ? 0 : 1;

  if (in_reset_) {
    d.instr_valid_i = 0;
    d.commit_valid_i = 0;
    d.kill_valid_i = 0;
    d.opdata_valid_i = 0;
    d.mem_rsp_valid_i = 0;
    d.ctx_valid_i = 0;
    d.fence_valid_i = 0;
    d.walk_rsp_valid_i = 0;
    d.cpl_ready_i = rng.chance(0.5);
    d.opreq_ready_i = rng.chance(0.5);
    d.rfwr_ready_i = rng.chance(0.5);
    d.mem_req_ready_i = rng.chance(0.5);
    d.walk_req_ready_i = rng.chance(0.5);
    d.pmp_deny_i = rng.chance(0.5);
    d.ord_clear_i = 0;
    return;
  }

  // kill after a trap, else on request
  kill_valid_ = false;
  kill_insn_ = nullptr;
  if (trap_kill_after_) {
    for (Insn *x : flight_) {
      if (x->id > trap_kill_after_->id && !x->committed) {
        kill_insn_ = x;
        break;
      }
    }
    trap_kill_after_ = nullptr;
  }
  if (!kill_insn_ && kill_request_) {
    Insn *v = kill_request_;
    if (v->accepted && v->accept_cycle < cycle && !v->retired && !v->killed && !v->committed) kill_insn_ = v;
    kill_request_ = nullptr;
  }
  kill_valid_ = kill_insn_ != nullptr;
  d.kill_valid_i = kill_valid_;
  d.kill_tag_i = kill_valid_ ? kill_insn_->tag : rng.next() & 3;

  // commit
  commit_insn_ = kill_valid_ ? nullptr : pick_commit();
  commit_valid_ = commit_insn_ != nullptr;
  d.commit_valid_i = commit_valid_;
  d.commit_tag_i = commit_valid_ ? commit_insn_->tag : rng.next() & 3;

  // instruction
  if (!instr_valid_ && !pending_.empty() && !wait_ctx_ && !rng.chance(instr_gap_p)) instr_valid_ = true;
  d.instr_valid_i = instr_valid_;
  if (instr_valid_) {
    const lsum::Instr &in = pending_.front()->in;
    d.instr_form_i = unsigned(in.form);
    d.instr_store_i = in.store;
    d.instr_fof_i = in.fof;
    d.instr_nf_i = in.nf - 1;
    d.instr_eew_i = in.eew;
    d.instr_idx_eew_i = in.idx_eew;
    d.instr_emul_i = in.emul;
    d.instr_idx_emul_i = in.idx_emul;
    d.instr_masked_i = in.masked;
    d.instr_evl_i = in.evl;
    d.instr_vstart_i = in.vstart;
    d.instr_base_i = in.base;
    d.instr_stride_i = in.stride;
  }

  // ordering bits, raised some cycles after acceptance where older scalar stores are modelled
  ord_clear_ = 0xf;
  if (clear_delay_max > 0) {
    for (unsigned t = 0; t < 4; ++t) {
      Insn *x = holder_[t];
      if (x && !x->retired && !x->killed && cycle < x->clear_cycle) ord_clear_ &= uint8_t(~(1u << t));
    }
    Insn *last = holder_[next_tag_];
    if (instr_valid_ && (!last || last->retired || last->killed)) ord_clear_ &= uint8_t(~(1u << next_tag_));
  }
  d.ord_clear_i = ord_clear_;

  // ready inputs
  cpl_ready_ = rng.chance(cpl_ready_p);
  opreq_ready_ = rng.chance(opreq_ready_p);
  rfwr_ready_ = rng.chance(rfwr_ready_p);
  mem_req_ready_ = loads_out_ < 32 && rng.chance(mem_req_ready_p);
  walk_ready_ = rng.chance(walk_ready_p);
  d.cpl_ready_i = cpl_ready_;
  d.opreq_ready_i = opreq_ready_;
  d.rfwr_ready_i = rfwr_ready_;
  d.mem_req_ready_i = mem_req_ready_;
  d.walk_req_ready_i = walk_ready_;

  // operand data, in request order
  if (!opdata_valid_ && !opreqs_.empty() && opreqs_.front().due <= cycle && rng.chance(opdata_valid_p))
    opdata_valid_ = true;
  d.opdata_valid_i = opdata_valid_;
  if (opdata_valid_) {
    const OpReq &r = opreqs_.front();
    const lsum::Operands &o = r.insn->ops;
    const lsum::Reg &reg = r.kind == 0 ? o.mask : r.kind == 1 ? o.index[r.vreg & 7] : o.data[r.vreg & 7];
    put_reg(d.opdata_i, reg);
  }

  // load responses
  if (!rsp_valid_) {
    int pick = -1;
    unsigned due_count = 0;
    for (unsigned l = 0; l < 32; ++l) {
      if (!loads_[l].busy || loads_[l].due > cycle) continue;
      ++due_count;
      if (mem_any_order) {
        if (rng.next() % due_count == 0) pick = int(l);
      } else if (pick < 0 || loads_[l].due < loads_[pick].due) {
        pick = int(l);
      }
    }
    if (pick >= 0 && rng.chance(mem_rsp_valid_p)) {
      rsp_valid_ = true;
      rsp_lid_ = unsigned(pick);
    }
  }
  d.mem_rsp_valid_i = rsp_valid_;
  if (rsp_valid_) {
    const Load &l = loads_[rsp_lid_];
    d.mem_rsp_lid_i = rsp_lid_;
    d.mem_rsp_err_i = l.err;
    for (unsigned i = 0; i < 16; ++i)
      d.mem_rsp_data_i[i] = uint32_t(l.data[4 * i]) | uint32_t(l.data[4 * i + 1]) << 8 |
                            uint32_t(l.data[4 * i + 2]) << 16 | uint32_t(l.data[4 * i + 3]) << 24;
  }

  // pmp answer for the previous cycle's range
  d.pmp_deny_i = pmp_pending_ ? pmp_answer_ : rng.chance(0.5);

  // context and fence
  d.ctx_valid_i = !ctx_q_.empty();
  if (!ctx_q_.empty()) {
    const cvtm::Context &c = ctx_q_.front();
    d.ctx_mode_i = unsigned(c.mode);
    d.ctx_asid_i = c.asid;
    d.ctx_root_i = c.root;
    d.ctx_priv_i = unsigned(c.priv);
    d.ctx_sum_i = c.sum;
    d.ctx_mxr_i = c.mxr;
  }
  d.fence_valid_i = !fence_q_.empty();
  if (!fence_q_.empty()) {
    const cvtm::Fence &f = fence_q_.front();
    d.fence_rs1_nz_i = f.rs1_nz;
    d.fence_va_i = f.va;
    d.fence_rs2_nz_i = f.rs2_nz;
    d.fence_asid_i = f.asid;
  }

  // walker responses, in any order
  if (!walk_rsp_valid_) {
    unsigned due_count = 0;
    for (const WalkReq &w : walks_) {
      if (w.due > cycle) continue;
      ++due_count;
      if (rng.next() % due_count == 0) {
        walk_rsp_ = w;
        walk_rsp_valid_ = true;
      }
    }
  }
  d.walk_rsp_valid_i = walk_rsp_valid_;
  if (walk_rsp_valid_) {
    d.walk_rsp_tag_i = walk_rsp_.tag;
    d.walk_rsp_data_i = walk_rsp_.data;
    d.walk_rsp_err_i = walk_rsp_.err;
  }
}

void System::accept(Insn *x, unsigned tag) {
  Insn *old = holder_[tag];
  if (old && !old->retired && !old->killed) fail("tag " + std::to_string(tag) + " given while " + what(old) + " is in flight");
  if (tag != next_tag_) fail("tag " + std::to_string(tag) + " out of ring order, expected " + std::to_string(next_tag_));
  next_tag_ = (tag + 1) & 3;
  x->tag = int(tag);
  x->accepted = true;
  x->accept_cycle = cycle;
  x->plan = lsum::plan(x->in, x->ops, env);
  x->regs = x->ops.old;
  x->commit_delay = commit_delay_max ? unsigned(rng.range(0, commit_delay_max)) : 0;
  x->clear_cycle = clear_delay_max ? cycle + rng.range(1, clear_delay_max) : 0;
  holder_[tag] = x;
  rules_.accept(cycle, tag, x->plan, what(x));
  order_.push_back(x);
  flight_.push_back(x);
  progress_ = cycle;
  if (trace_) std::printf("%" PRIu64 " accept %s\n", cycle, what(x).c_str());
}

void System::retire(Insn *x, const lsum::Record &r) {
  x->retired = true;
  x->retire_cycle = cycle;
  x->record = r;
  flight_.erase(std::remove(flight_.begin(), flight_.end(), x), flight_.end());
  progress_ = cycle;
  if (r.outcome == lsum::Trap) ++traps;
  if (r.outcome == lsum::Trim) ++trims;
  if (r.outcome == lsum::Flush) ++flushes;
  if (trace_) std::printf("%" PRIu64 " retire %s: %s\n", cycle, what(x).c_str(), r.text().c_str());

  // a trap squashes every younger instruction, which the core then kills
  if (r.outcome == lsum::Trap && !x->discarded) {
    for (Insn *y : order_)
      if (y->id > x->id) y->discarded = true;
    trap_kill_after_ = x;
  }
}

// Instructions that retired or were dropped from the program may still be in flight, so
// both lists are walked.
void System::do_kill(Insn *victim) {
  ++kills;
  for (Insn *y : order_)
    if (y->id >= victim->id && y->accept_cycle < cycle) y->discarded = true;
  std::vector<Insn *> left;
  for (Insn *y : flight_) {
    if (y->id >= victim->id && y->accept_cycle < cycle) {
      y->discarded = true;
      y->killed = true;
      y->kill_cycle = cycle;
      rules_.kill(cycle, unsigned(y->tag));
    } else {
      left.push_back(y);
    }
  }
  flight_ = left;
  progress_ = cycle;
  if (trace_) std::printf("%" PRIu64 " kill %s\n", cycle, what(victim).c_str());
}

void System::sample() {
  Vlsu_sys_top &d = *dut_;
  if (ctxp_->errorCount() != seen_errors_) {
    seen_errors_ = ctxp_->errorCount();
    fail("assertion failed in the design (see the simulator message above)");
  }

  if (in_reset_) {
    if (d.instr_ready_o || d.cpl_valid_o || d.opreq_valid_o || d.opdata_ready_o || d.rfwr_valid_o ||
        d.xl_elem_valid_o || d.xl_result_ready_o || d.xl_fault_ready_o || d.mem_req_valid_o ||
        d.mem_rsp_ready_o || d.pmp_valid_o || d.ord_pending_o)
      fail("a valid, ready or pending output is high during reset");
    return;
  }
  if (first_after_reset_) {
    first_after_reset_ = false;
    if (!d.instr_ready_o || d.instr_tag_o != 0) fail("instruction port not ready with tag 0 after reset");
  }

  for (unsigned t = 0; t < 4; ++t) {
    Insn *x = holder_[t];
    if (x && ((ord_clear_ >> t) & 1) && x->clear_seen == UINT64_MAX) x->clear_seen = cycle;
  }

  // ordering output, against the tags as held before this cycle's acceptance
  uint8_t pend = d.ord_pending_o;
  for (unsigned t = 0; t < 4; ++t) {
    bool bit = (pend >> t) & 1;
    Insn *x = holder_[t];
    if (!x) {
      if (bit) fail("ord_pending high for tag " + std::to_string(t) + ", which no instruction has held");
      continue;
    }
    if (!x->in.store) {
      if (bit) fail("ord_pending high for a load, " + what(x));
      continue;
    }
    if (cycle == x->accept_cycle + 1 && !bit && !x->killed)
      fail("ord_pending low in the cycle after the acceptance of " + what(x));
    if (bit && d.cpl_valid_o && d.cpl_tag_o == t && !x->retired)
      fail("ord_pending high while the completion record of " + what(x) + " is offered");
  }

  // instruction
  if (instr_valid_ && d.instr_ready_o) {
    Insn *x = pending_.front();
    pending_.pop_front();
    instr_valid_ = false;
    unsigned tag = d.instr_tag_o;
    if ((pend >> tag) & 1) fail("ord_pending high for tag " + std::to_string(tag) + " in its acceptance cycle");
    accept(x, tag);
  }

  // commit and kill as driven
  if (commit_valid_) {
    commit_insn_->committed = true;
    commit_insn_->commit_cycle = cycle;
  }
  if (kill_valid_) do_kill(kill_insn_);

  // completion
  if (d.cpl_valid_o) {
    unsigned tag = d.cpl_tag_o;
    uint64_t sig = mix(mix(mix(mix(mix(0, tag), d.cpl_outcome_o), d.cpl_cause_o), d.cpl_tval_o), d.cpl_idx_o);
    if (cpl_stall_ && sig != cpl_sig_) fail("completion record changed before its transfer");
    Insn *x = holder(tag, "completion");
    if (x && !cpl_stall_) {
      if (x->retired) fail("second completion record for " + what(x));
      if (x->killed && x->kill_cycle < cycle) fail("completion record of killed " + what(x) + " offered after the kill");
      x->cpl_offer_cycle = std::min(x->cpl_offer_cycle, cycle);
      rules_.completion_offered(cycle, tag);
    }
    if (x && cpl_ready_) {
      lsum::Record r;
      r.outcome = lsum::Outcome(d.cpl_outcome_o);
      r.cause = uint8_t(d.cpl_cause_o);
      r.tval = d.cpl_tval_o;
      r.idx = d.cpl_idx_o;
      if (!x->killed && !x->retired) retire(x, r);
    }
    cpl_stall_ = !cpl_ready_;
    cpl_sig_ = sig;
  } else {
    if (cpl_stall_) fail("completion record withdrawn before its transfer");
    cpl_stall_ = false;
  }

  // operand requests and data
  if (d.opreq_valid_o) {
    unsigned tag = d.opreq_tag_o, kind = d.opreq_kind_o, vreg = d.opreq_vreg_o;
    uint64_t sig = mix(mix(mix(0, tag), kind), vreg);
    if (opreq_stall_ && sig != opreq_sig_) fail("operand request changed before its transfer");
    if (!opreq_stall_) rules_.operand_offer(cycle, tag, kind, vreg);
    if (opreq_ready_) {
      rules_.operand_taken(tag, kind, vreg);
      Insn *x = holder(tag, "operand request");
      if (x) {
        const lsum::Instr &in = x->in;
        bool ok = (kind == 0 && in.masked && vreg == 0) ||
                  (kind == 1 && in.indexed() && vreg < (1u << in.idx_emul)) ||
                  (kind == 2 && in.store && vreg < in.rows());
        if (!ok) fail("operand request " + std::string(kind_name(kind)) + " " + std::to_string(vreg) + " for " + what(x));
        if (kind == 2 && ok) {
          if (x->data_rows_requested & (1u << vreg)) fail("store data row " + std::to_string(vreg) + " requested twice by " + what(x));
          x->data_rows_requested |= uint8_t(1u << vreg);
        }
        if (kind == 0) {
          if (x->mask_requested) fail("mask requested twice by " + what(x));
          x->mask_requested = true;
        }
        opreqs_.push_back({x, kind, vreg, cycle + op_latency});
      }
    }
    opreq_stall_ = !opreq_ready_;
    opreq_sig_ = sig;
  } else {
    if (opreq_stall_) fail("operand request withdrawn before its transfer");
    opreq_stall_ = false;
  }
  if (opdata_valid_ && d.opdata_ready_o) {
    opreqs_.pop_front();
    opdata_valid_ = false;
    rules_.operand_answered();
  }

  // register writes
  if (d.rfwr_valid_o) {
    unsigned tag = d.rfwr_tag_o, row = d.rfwr_vreg_o;
    uint64_t be = d.rfwr_be_o;
    uint64_t sig = mix_wide(mix(mix(mix(0, tag), row), be), d.rfwr_data_o, 16);
    if (rfwr_stall_ && sig != rfwr_sig_) fail("register write changed before its transfer");
    if (!rfwr_stall_) rfwr_since_ = cycle;
    Insn *x = holder(tag, "register write");
    if (x && !rfwr_stall_ && x->killed && x->kill_cycle < cycle)
      fail("register write of killed " + what(x) + " offered after the kill");
    if (x && rfwr_ready_) {
      if (x->in.store) fail("register write for store " + what(x));
      if (x->cpl_offer_cycle < cycle) fail("register write after the completion record of " + what(x));
      if (x->rows_written & (1u << row)) fail("row " + std::to_string(row) + " written twice by " + what(x));
      x->rows_written |= uint8_t(1u << row);
      for (unsigned b = 0; b < 64; ++b) {
        if (!((be >> b) & 1)) continue;
        x->regs[row][b] = wide_byte(d.rfwr_data_o, b);
        x->written[row * 64 + b] = true;
      }
      x->row_offer[row] = rfwr_since_;
      if (trace_) std::printf("%" PRIu64 " register write tag %u row %u be %s\n", cycle, tag, row, hex(be).c_str());
      x->first_rfwr_cycle = std::min(x->first_rfwr_cycle, cycle);
      if (!x->expect_bytes.empty()) {
        std::string first;
        if (check_row(x, x->expect_bytes.data(), row, false, first))
          fail(what(x) + ", out of the program: register bytes wrong, first " + first);
      }
    }
    rfwr_stall_ = !rfwr_ready_;
    rfwr_sig_ = sig;
  } else {
    if (rfwr_stall_) fail("register write withdrawn before its transfer");
    rfwr_stall_ = false;
  }

  // faults reported in this cycle, ahead of the memory requests that they may forbid
  bool trapped = d.xl_fault_outcome_o == lsum::Trap || d.xl_fault_outcome_o == lsum::Trim;
  if (d.xl_fault_valid_o && d.xl_fault_ready_o && trapped)
    rules_.translation_fault(cycle, d.xl_fault_tag_o, d.xl_fault_idx_o);
  if (pmp_pending_ && pmp_answer_) rules_.pmp_denied(cycle, pmp_pa_, pmp_count_, pmp_store_);

  // data cache requests
  if (d.mem_req_valid_o) {
    uint64_t line = d.mem_req_line_o, be = d.mem_req_be_o;
    bool store = d.mem_req_store_o;
    unsigned lid = d.mem_req_lid_o;
    uint64_t sig = mix(mix(mix(mix(0, line), be), store), store ? 0 : lid);
    if (store) sig = mix_wide(sig, d.mem_req_data_o, 16);
    if (mem_stall_ && sig != mem_sig_) fail("memory request changed before its transfer");
    if (!mem_stall_) rules_.memory_offer(cycle, store, line, be);
    if (mem_req_ready_) rules_.memory_taken(store, lid);

    // A request belongs to an instruction that holds its tag and whose ordering bit has been
    // high, and a store request to a committed store.
    if (!mem_stall_) {
      bool owner = false;
      for (Insn *x : holder_)
        if (x && x->in.store == store && x->clear_seen < cycle && (!store || x->committed)) owner = true;
      if (!owner)
        fail(std::string(store ? "store" : "load") + " request at " + hex(line << 6) +
             " with no " + (store ? "committed store" : "load") + " whose ordering bit was high in an earlier cycle");
    }
    if (mem_req_ready_) {
      uint64_t pa = line << 6;
      if (be == 0) {
        fail("memory request at " + hex(pa) + " with no byte enabled");
      } else {
        unsigned first = unsigned(__builtin_ctzll(be)), last = 63 - unsigned(__builtin_clzll(be));
        if (env.denied(pa + first, last - first + 1))
          fail("memory request at " + hex(pa + first) + " over a range the PMP denies");
      }
      if (store) {
        ++mem_stores;
        first_store_write = std::min(first_store_write, cycle);
        for (unsigned b = 0; b < 64; ++b) {
          if (!((be >> b) & 1)) continue;
          mem.set_byte(pa + b, wide_byte(d.mem_req_data_o, b));
          stored_.insert(pa + b);
        }
        if (tables.is_table(pa))
          for (unsigned w = 0; w < 8; ++w)
            if ((be >> (8 * w)) & 0xff) ptes.write(pa + 8 * w, mem.read64(pa + 8 * w), cvtm::Writer::Other);
        if (trace_) std::printf("%" PRIu64 " store %s be %s\n", cycle, hex(pa).c_str(), hex(be).c_str());
      } else {
        ++mem_loads;
        Load &l = loads_[lid & 31];
        if (l.busy) fail("load identifier " + std::to_string(lid) + " used while outstanding");
        l.busy = true;
        l.line = line;
        l.be = be;
        l.err = env.error_line(pa);
        for (unsigned b = 0; b < 64; ++b) l.data[b] = l.err ? uint8_t(rng.next()) : mem.byte(pa + b);
        if (l.err) ++rsp_errors;
        l.due = cycle + rng.range(mem_lat_min, mem_lat_max);
        ++loads_out_;
        if (trace_) std::printf("%" PRIu64 " load %s be %s lid %u\n", cycle, hex(pa).c_str(), hex(be).c_str(), lid);
      }
    }
    mem_stall_ = !mem_req_ready_;
    mem_sig_ = sig;
  } else {
    if (mem_stall_) fail("memory request withdrawn before its transfer");
    mem_stall_ = false;
  }
  if (rsp_valid_ && d.mem_rsp_ready_o) {
    // the cycle in which a load learns of its reported response error, and of each row's
    // responses. A line that two loads read alike counts for both.
    const Load &l = loads_[rsp_lid_];
    if (trace_) std::printf("%" PRIu64 " response lid %u%s\n", cycle, rsp_lid_, l.err ? " error" : "");
    for (Insn *x : holder_) {
      if (!x || x->in.store || x->cpl_offer_cycle != UINT64_MAX) continue;
      unsigned rows = lsum::response_rows(x->plan, l.line, l.be);
      for (unsigned r = 0; r < lsum::kGroupRegs; ++r)
        if ((rows >> r) & 1) x->row_response[r] = cycle;
      if (!l.err || x->plan.fault.source != lsum::Source::Response) continue;
      uint64_t pa = x->plan.field(x->plan.fault.k)->parts[x->plan.fault.part].pa;
      if (pa / 64 == l.line && ((l.be >> (pa % 64)) & 1)) x->error_cycle = cycle;
    }
    rules_.memory_response(cycle, rsp_lid_, l.err);
    loads_[rsp_lid_].busy = false;
    --loads_out_;
    rsp_valid_ = false;
  }

  // pmp
  pmp_pending_ = d.pmp_valid_o;
  if (pmp_pending_) {
    uint64_t pa = d.pmp_pa_o;
    unsigned count = d.pmp_count_o;
    if (count == 0 || count > 64 || (pa & 63) + count > 64)
      fail("pmp range " + hex(pa) + " of " + std::to_string(count) + " bytes is not within one line");
    pmp_answer_ = env.denied(pa, count ? count : 1);
    pmp_pa_ = pa;
    pmp_count_ = count;
    pmp_store_ = d.pmp_store_o;
    if (pmp_answer_) ++pmp_denies;
  }

  // context and fence
  if (!ctx_q_.empty() && d.ctx_ready_o) {
    ctx_q_.pop_front();
    ++ctx_writes;
    if (ctx_q_.empty()) wait_ctx_ = false;
  }
  if (!fence_q_.empty() && d.fence_ready_o) {
    fence_q_.pop_front();
    fence_open_ = true;
  }
  if (d.fence_ack_o) {
    ++fence_acks;
    fence_open_ = false;
  }

  // walker memory
  if (d.walk_req_valid_o && walk_ready_) {
    WalkReq w{unsigned(d.walk_req_tag_o), 0, false, cycle + rng.range(walk_lat_min, walk_lat_max)};
    uint64_t addr = d.walk_req_addr_o;
    for (const WalkReq &o : walks_)
      if (o.tag == w.tag) fail("walk tag " + std::to_string(w.tag) + " reused while outstanding");
    if (ptes.error(addr)) {
      w.err = true;
    } else if (d.walk_req_cas_o) {
      ++walk_cas;
      w.data = mem.read64(addr);
      if (w.data == d.walk_req_cmp_o) {
        mem.write64(addr, d.walk_req_swap_o);
        ptes.write(addr, d.walk_req_swap_o, cvtm::Writer::Block);
      }
    } else {
      ++walk_reads;
      w.data = mem.read64(addr);
    }
    walks_.push_back(w);
  }
  if (walk_rsp_valid_ && d.walk_rsp_ready_o) {
    for (size_t i = 0; i < walks_.size(); ++i) {
      if (walks_[i].tag == walk_rsp_.tag) {
        walks_.erase(walks_.begin() + long(i));
        break;
      }
    }
    walk_rsp_valid_ = false;
  }

  // translation beats
  if (d.xl_elem_valid_o && d.xl_elem_ready_o) {
    ++beats;
    Insn *x = holder(d.xl_elem_tag_o, "element beat");
    if (x) {
      if (x->in.store && !x->committed) fail("store beat before the commit of " + what(x));
      x->elem_seen = true;
    }
  }

  if (!idle() && cycle - progress_ > watchdog) {
    stuck_ = true;
    for (Insn *x : flight_)
      fail("in flight: " + what(x) + (x->committed ? ", committed" : "") + (x->elem_seen ? ", beats seen" : "") +
           ", rows written " + hex(x->rows_written) + (x->cpl_offer_cycle != UINT64_MAX ? ", record offered" : ""));
    fail("watchdog: nothing accepted, retired or killed for " + std::to_string(watchdog) + " cycles, " +
         std::to_string(flight_.size()) + " in flight, " + std::to_string(loads_out_) + " loads outstanding");
    progress_ = cycle;
  }

  process();
}

// checks in program order, once every older instruction is settled
void System::process() {
  while (!order_.empty()) {
    Insn *x = order_.front();
    if (!x->discarded && !x->retired) break;
    if (x->discarded) {
      ++discards;

      // a store cut off by a reset may have written any part of its fields
      if (x->dropped && x->in.store) {
        for (const lsum::MemWrite &w : x->plan.writes) expect.write_maybe(w.pa, w.value);
        d_allowed.insert(x->plan.d_allowed.begin(), x->plan.d_allowed.end());
      } else if (!x->dropped && !x->in.store) {
        check_discarded(x);
      }
    } else {
      check_insn(x);
    }
    order_.pop_front();
  }
}

void System::check_insn(Insn *x) {
  ++checked;
  const lsum::Plan &p = x->plan;
  if (!(x->record == p.record))
    fail(what(x) + ": record " + x->record.text() + ", expected " + p.record.text());

  if (x->in.store) {
    lsum::apply_store(p, expect);
    d_required.insert(p.d_required.begin(), p.d_required.end());
    d_allowed.insert(p.d_allowed.begin(), p.d_allowed.end());
    return;
  }

  auto e = lsum::load_expect(p, expect);
  unsigned bad = 0;
  std::string first;
  for (unsigned b = 0; b < lsum::kGroupBytes; ++b) {
    if (e[b].kind != lsum::Expect::Value || x->written[b]) continue;
    if (bad++ == 0)
      first = "row " + std::to_string(b / 64) + " byte " + std::to_string(b % 64) + " not written, holds " +
              hex(x->regs[b / 64][b % 64]) + ", expected " + hex(e[b].values.front());
  }
  for (unsigned row = 0; row < lsum::kGroupRegs; ++row) bad += check_row(x, e.data(), row, true, first);
  if (bad) fail(what(x) + ": " + std::to_string(bad) + " register bytes wrong, first " + first);
  uint8_t body_rows = 0;
  for (const lsum::Field &fd : p.fields) body_rows |= uint8_t(1u << fd.row);
  if (x->rows_written & ~body_rows) fail(what(x) + ": wrote a row that holds no body byte");
}

// An enabled byte may carry only what the load read for that byte's own field. A byte at or
// above the reported fault is kept, except that a row whose responses were all taken before
// the response error may hold the value at each clean field's own address.
unsigned System::check_row(Insn *x, const lsum::Expect *e, unsigned row, bool complete, std::string &first) {
  unsigned bad = 0;
  for (unsigned b = 0; b < 64; ++b) {
    unsigned at = row * 64 + b;
    if (!x->written[at]) continue;
    const lsum::Expect &w = e[at];
    uint8_t got = x->regs[row][b];
    auto holds = [&](const std::vector<uint8_t> &vals) {
      return std::find(vals.begin(), vals.end(), got) != vals.end();
    };
    bool ok = w.kind == lsum::Expect::Value ? holds(w.values) : holds(w.early) && x->row_response[row] < x->error_cycle;
    if (ok) continue;
    if (bad++ > 0 || !first.empty()) continue;

    const lsum::Field *fd = lsum::field_at(x->plan, at);
    std::string want = "kept " + hex(x->ops.old[row][b]);
    if (w.kind == lsum::Expect::Value && complete) want = hex(w.values.front());
    if (w.kind == lsum::Expect::Value && !complete) want += " or " + hex(w.values.front());
    if (w.kind == lsum::Expect::Keep && !w.early.empty())
      want += " (its own value " + hex(w.early.front()) + " only in a row whose responses all came before cycle " +
              std::to_string(x->error_cycle) + ", the error response, its last in cycle " +
              std::to_string(x->row_response[row]) + ", offered in cycle " + std::to_string(x->row_offer[row]) + ")";
    first = "row " + std::to_string(row) + " byte " + std::to_string(b) + " of " +
            (fd ? "field " + std::to_string(fd->k) : std::string("no field")) + " written " + hex(got) +
            ", expected " + want;
  }
  return bad;
}

// a load dropped from the program by a kill or an older trap is held to what it read, at its
// place in the program, and its writes still in flight are checked as they arrive
void System::check_discarded(Insn *x) {
  auto e = lsum::load_expect(x->plan, expect);
  unsigned bad = 0;
  std::string first;
  for (unsigned row = 0; row < lsum::kGroupRegs; ++row) bad += check_row(x, e.data(), row, false, first);
  std::string state = x->killed ? ", killed" : x->retired ? ", " + x->record.text() + ", out of the program"
                                                         : ", out of the program";
  if (bad) fail(what(x) + state + ": " + std::to_string(bad) + " register bytes wrong, first " + first);
  x->expect_bytes.assign(e.begin(), e.end());
}

void System::tick() {
  drive();
  dut_->clk_i = 0;
  dut_->eval();
  sample();
  dut_->clk_i = 1;
  dut_->eval();
  ++cycle;
}

void System::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !stuck_; ++i) tick();
}

bool System::run_until(const std::function<bool()> &done, uint64_t max_cycles) {
  // a wrong value does not stop the run, so that the figures of a target stay valid
  for (uint64_t i = 0; i < max_cycles; ++i) {
    if (done()) return true;
    if (stuck_ || errors_.size() >= 100) return false;
    tick();
  }
  return done();
}

bool System::drain(uint64_t max_cycles) {
  bool ok = run_until([&] { return idle(); }, max_cycles);
  if (!ok && !stuck_) {
    fail("did not drain within " + std::to_string(max_cycles) + " cycles");
    stuck_ = true;
  }
  return ok;
}

void System::reset(unsigned cycles) {
  in_reset_ = true;
  for (unsigned i = 0; i < cycles; ++i) tick();
  in_reset_ = false;
  first_after_reset_ = true;
  progress_ = cycle;
  rules_.reset();
}

// the unit, Chaco-VTLB and every neighbour are reset together, so nothing outstanding survives
void System::reset_in_traffic(unsigned cycles) {
  uint64_t oldest = UINT64_MAX;
  for (Insn *x : flight_) {
    x->discarded = true;
    x->dropped = true;
    oldest = std::min(oldest, x->id);
  }

  // a younger instruction already flushed in the name of a dropped trap is never killed now
  for (Insn *x : order_)
    if (x->id > oldest && x->retired && x->record.outcome == lsum::Flush) x->discarded = true;
  flight_.clear();
  for (Insn *&h : holder_) h = nullptr;
  next_tag_ = 0;
  instr_valid_ = false;
  kill_request_ = trap_kill_after_ = nullptr;
  opreqs_.clear();
  opdata_valid_ = false;
  for (Load &l : loads_) l.busy = false;
  loads_out_ = 0;
  rsp_valid_ = false;
  pmp_pending_ = false;
  walks_.clear();
  walk_rsp_valid_ = false;
  ctx_q_.clear();
  fence_q_.clear();
  fence_open_ = false;
  cpl_stall_ = rfwr_stall_ = mem_stall_ = opreq_stall_ = false;
  reset(cycles);
  context(ctx);
}

bool System::finish() {
  if (!stuck_) drain();
  if (!stuck_ && !order_.empty()) fail(std::to_string(order_.size()) + " instructions left unchecked");
  if (!stuck_) rules_.finish();

  // memory against the model, and D against the stores performed
  unsigned bad = 0;
  std::string first;
  for (const auto &[pa, vals] : expect.touched()) {
    uint8_t v = mem.byte(pa);
    if (std::find(vals.begin(), vals.end(), v) == vals.end() && bad++ == 0)
      first = hex(pa) + " holds " + hex(v) + ", expected " + hex(vals.front());
  }
  for (uint64_t pa : stored_)
    if (!expect.touched().count(pa) && bad++ == 0) first = hex(pa) + " written by no performed store";
  if (bad) fail(std::to_string(bad) + " memory bytes wrong, first " + first);
  for (const auto &[leaf, vpn] : d_watch) {
    bool d = mem.read64(leaf) & cvtm::kPteD;
    if (d && !d_allowed.count(vpn)) fail("D set on page " + hex(vpn << 12) + ", which no performed store may set");
    if (!d && d_required.count(vpn)) fail("D clear on page " + hex(vpn << 12) + ", which a performed store wrote");
  }

  std::printf("%s: %" PRIu64 " cycles, %" PRIu64 " checked, %" PRIu64 " discarded, %" PRIu64 " kills, %" PRIu64
              " traps, %" PRIu64 " trims, %" PRIu64 " flushes, %" PRIu64 " loads, %" PRIu64 " stores, %" PRIu64
              " pmp denies, %" PRIu64 " errors, %" PRIu64 " walks, %" PRIu64 " cas, %" PRIu64 " fences, %" PRIu64
              " context writes\n",
              name.c_str(), cycle, checked, discards, kills, traps, trims, flushes, mem_loads, mem_stores, pmp_denies,
              rsp_errors, walk_reads, walk_cas, fence_acks, ctx_writes);
  if (!errors_.empty()) std::printf("  %zu failures\n", errors_.size());
  size_t shown = std::getenv("LSU_SYS_KEEP_GOING") ? errors_.size() : 12;
  for (size_t i = 0; i < errors_.size() && i < shown; ++i) std::printf("  %s\n", errors_[i].c_str());
  return errors_.empty();
}

}  // namespace lsys
