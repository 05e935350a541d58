#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>

#include "tb_directed.h"

namespace ltb {

namespace {

using namespace directed;

// EEW 64 fields 0x40 apart and 4 bytes below a line, so that every field has a first part in
// the top 4 bytes of one line and a second part in the bottom 4 bytes of the next
constexpr uint64_t kBase = kVa + 0x213c;
constexpr uint64_t kStride = 0x40;
constexpr unsigned kHoldCycles = 60;

lsum::Instr straddling(bool store, unsigned evl) {
  lsum::Instr in = unit_instr(store, 3, evl, kBase, evl > 8 ? 3 : 0);
  in.form = lsum::Form::Strided;
  in.stride = kStride;
  return in;
}

uint64_t second_part_va(const lsum::Instr &in, unsigned k) { return ((in.base + k * in.stride) | 63) + 1; }

void deny_second_part(Harness &h, const lsum::Instr &in, unsigned k) {
  uint64_t pa = pa_of(h, second_part_va(in, k));
  h.env.pmp_deny.push_back({pa, pa + 4});
}

uint64_t part_bytes(const lsum::Part &pt) {
  uint64_t ones = pt.bytes >= 64 ? ~0ull : (1ull << pt.bytes) - 1;
  return ones << (pt.pa % 64);
}

struct Cut {
  uint64_t deny = UINT64_MAX;  // first answer that denies the part alone
  uint64_t first_part = UINT64_MAX;  // first offer of the request with field k's first part
  unsigned late = 0;
  unsigned outstanding = 0;  // loads outstanding in the cycle of the deny
};

// Every request of the instruction with a byte of field k or above must be first offered
// before the cycle in which the PMP denies the second part of field k alone.
Cut deny_cut(Harness &h, const VecOp &v, unsigned k) {
  Cut c;
  const lsum::Field *fd = v.plan.field(k);
  if (!fd || fd->parts.size() != 2) {
    h.fail("field " + std::to_string(k) + " does not have two parts");
    return c;
  }
  const lsum::Part &denied = fd->parts[1];
  for (const Harness::PmpEvent &e : h.pmp_log)
    if (e.denied && e.store == v.in.store && e.pa == denied.pa && e.count == denied.bytes) {
      c.deny = e.cycle;
      break;
    }
  if (c.deny == UINT64_MAX) {
    h.fail("the second part of field " + std::to_string(k) + " was never denied on its own range");
    return c;
  }

  for (const Harness::MemEvent &m : h.mem_log) {
    if (m.response) {
      if (m.cycle < c.deny) --c.outstanding;
      continue;
    }
    if (m.store != v.in.store) continue;
    if (!m.store && m.cycle < c.deny) ++c.outstanding;
    unsigned high = 0;
    bool above = false;
    for (const lsum::Field &f : v.plan.fields) {
      if (f.k < k) continue;
      for (const lsum::Part &pt : f.parts) {
        if (pt.pa / 64 != m.line || !(m.be & part_bytes(pt))) continue;
        if (f.k == k && &pt == &f.parts[0]) c.first_part = std::min(c.first_part, m.offered);
        above = true;
        high = std::max(high, f.k);
      }
    }
    if (!above || m.offered < c.deny) continue;
    if (c.late++ < 4)
      h.fail(lsum::format("memory %s of line 0x%" PRIx64 " (be 0x%016" PRIx64 ") first offered in cycle %" PRIu64
                  " carries fields up to %u, at or above the PMP deny of field %u answered in cycle %" PRIu64,
                  m.store ? "write" : "read", m.line * 64, m.be, m.offered, high, k, c.deny));
  }
  return c;
}

// The record follows from the specification: PMP access cause, the address of the denied
// part as tval and the field's segment as vstart. The model must give the same.
bool record_is(Harness &h, const VecOp &v, const lsum::Record &want) {
  bool ok = true;
  if (!(v.plan.record == want)) {
    h.fail("the model gives " + v.plan.record.text() + ", the specification " + want.text());
    ok = false;
  }
  if (!v.retired || !(v.cpl == want)) {
    h.fail("completion " + (v.retired ? v.cpl.text() : std::string("none")) + ", expected " + want.text());
    ok = false;
  }
  return ok;
}

lsum::Record deny_record(const lsum::Instr &in, unsigned k) {
  return lsum::Record{lsum::Trap, in.store ? lsum::StoreAccess : lsum::LoadAccess, second_part_va(in, k), k / in.nf};
}

std::string cycle_text(uint64_t c) { return c == UINT64_MAX ? "never" : "cycle " + std::to_string(c); }

// One access of a single straddling field whose second part is denied, behind a scalar store
// that keeps the access's ordering input low for 60 cycles.
bool held_run(uint64_t seed, const std::string &test, bool store) {
  Harness h(test, seed);
  map_window(h);
  lsum::Instr in = straddling(store, 1);
  deny_second_part(h, in, 0);
  h.log_memory = true;
  h.knobs.scalar_p = 0;
  h.scalar_store(pa_of(h, kVa + 0x7000), 8, h.rng.next());
  VecOp *op = h.vec(in);
  h.start();
  h.run(kHoldCycles);
  if (op->ord_seen) h.fail("the ordering input rose while the older scalar store waits");
  h.knobs.scalar_p = 1;
  bool ok = h.finish();

  Cut c = deny_cut(h, *op, 0);
  std::printf("%s: ordering input high from cycle %" PRIu64 ", deny of the second part of field 0 answered in %s, "
              "first part first offered in %s, %u requests at or above field 0 first offered from the deny on, "
              "record %s\n",
              h.name.c_str(), op->ord_seen_cycle, cycle_text(c.deny).c_str(), cycle_text(c.first_part).c_str(), c.late,
              op->retired ? op->cpl.text().c_str() : "none");
  ok = record_is(h, *op, deny_record(in, 0)) && ok;
  return ok && c.late == 0 && h.passed();
}

}  // namespace

static Register held_load("deny_held_load",
                          "strided load of one field split at a line, second part PMP-denied, ordering input held low "
                          "for 60 cycles by an older scalar store",
                          [](uint64_t seed) { return held_run(seed, "deny_held_load", false); });

static Register held_store("deny_held_store", "the store of deny_held_load",
                           [](uint64_t seed) { return held_run(seed, "deny_held_store", true); });

// 64 fields of two parts, one request each, with 40-cycle memory. The first part of field
// load_ids / 2 is the first load to wait for an identifier, and its second part is denied.
static Register lid_stall("deny_lid_stall",
                          "strided load of 64 fields split at lines, 40-cycle memory, second part of the first field "
                          "to wait for a load identifier PMP-denied",
                          [](uint64_t seed) {
  Harness h("deny_lid_stall", seed);
  map_window(h);
  unsigned k = h.load_ids() / 2;
  lsum::Instr in = straddling(false, 64);
  deny_second_part(h, in, k);
  h.knobs.mem_lat_min = h.knobs.mem_lat_max = 40;
  h.log_memory = true;
  VecOp *op = h.vec(in);
  bool ok = h.finish();

  Cut c = deny_cut(h, *op, k);
  std::printf("deny_lid_stall: deny of the second part of field %u answered in %s with %u of %u loads outstanding, "
              "first part first offered in %s, %u requests at or above field %u first offered from the deny on, "
              "record %s\n",
              k, cycle_text(c.deny).c_str(), c.outstanding, h.load_ids(), cycle_text(c.first_part).c_str(), c.late, k,
              op->retired ? op->cpl.text().c_str() : "none");
  ok = record_is(h, *op, deny_record(in, k)) && ok;
  return ok && c.late == 0 && h.passed();
});

}  // namespace ltb
