#include <cinttypes>
#include <cstdio>

#include "sys_world.h"

namespace lsys {

namespace {

// A vector store rewrites a leaf PTE through a window onto its table. Once the store has
// completed and a fence covers the page, a load of the page must use the new frame.
bool pte_store_fence(uint64_t seed, const std::string &name) {
  System s(seed, name);
  map_region(s, kTargetVa, 4);
  uint64_t page = kTargetVa + 0x2000;
  uint64_t leaf = s.leaf_of[page >> 12];
  uint64_t window = kTargetVa + 0x10000;
  s.map_page(window, leaf & ~0xfffull, kRw);
  start(s);
  s.mem_lat_min = 3;
  s.mem_lat_max = 9;
  s.mem_any_order = true;

  uint64_t frame = 0x300000000ull + (s.rng.range(0, 255) << 12);
  for (int round = 0; round < 3 && !s.stuck(); ++round) {
    lsum::Instr load = unit(false, 3, 0, 8, page + 0x40 * s.rng.range(0, 60));
    s.issue(load, random_operands(s.rng));
    s.drain();

    lsum::Operands o = random_operands(s.rng);
    uint64_t pte = ((frame >> 12) << 10) | kRw;
    for (unsigned b = 0; b < 8; ++b) o.data[0][b] = uint8_t(pte >> (8 * b));
    s.issue(unit(true, 3, 0, 1, window + (leaf & 0xfff)), o);
    s.drain();

    cvtm::Fence f;
    f.rs1_nz = round != 1;
    f.va = page + s.rng.range(0, 4095);
    s.fence(f);
    s.drain();
    s.refresh_env();
    if (s.env.pages[page >> 12].ppn != frame >> 12) s.fail("the walk of the rewritten PTE gives another frame");

    s.issue(load, random_operands(s.rng));
    s.issue(unit(true, 3, 1, 16, page + 0x400), random_operands(s.rng));
    s.issue(load, random_operands(s.rng));
    s.drain();
    frame += 0x1000;
  }
  return s.finish();
}

// loads and stores of every form on a few lines, with duplicate indices, in any response order
bool same_lines(uint64_t seed, const std::string &name) {
  System s(seed, name);
  map_region(s, kTargetVa, 2);
  start(s);
  s.mem_lat_min = 1;
  s.mem_lat_max = 24;
  s.mem_any_order = true;
  s.commit_delay_max = 2;
  for (int n = 0; n < 400; ++n) {
    lsum::Instr in;
    lsum::Operands o = random_operands(s.rng);
    in.form = lsum::Form(s.rng.range(0, 3));
    in.store = s.rng.chance(0.5);
    in.eew = unsigned(s.rng.range(0, 3));
    in.emul = 0;
    in.nf = 1;
    in.evl = unsigned(s.rng.range(1, 64u >> in.eew));
    in.base = kTargetVa + 0xfc0 + s.rng.range(0, 0x60);
    in.stride = uint64_t(int64_t(s.rng.range(0, 16)) - 8);
    in.masked = s.rng.chance(0.2);
    in.idx_eew = 0;
    in.idx_emul = 0;
    for (auto &b : o.index[0]) b = uint8_t(s.rng.range(0, 7) * 8 + (s.rng.chance(0.3) ? s.rng.range(1, 7) : 0));
    s.issue(in, o);
  }
  s.drain();
  return s.finish();
}

const Register directed_regs[] = {
    {"same_lines", [](uint64_t seed) { return same_lines(seed, "same_lines"); }},
    {"pte_store_fence", [](uint64_t seed) { return pte_store_fence(seed, "pte_store_fence"); }},
};

}  // namespace

}  // namespace lsys
