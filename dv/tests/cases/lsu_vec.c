#include "lsu_probe.h"

#define REGION_VA 0x40000000ull
#define REGION_PAGES 16
#define ASID 5

// the region's pages in a shuffled order, with two holes, a read-only page and a user page
static void build_space(void) {
  static const uint8_t frame[REGION_PAGES] = {7, 3, 12, 0, 9, 15, 1, 10, 4, 13, 6, 2, 14, 8, 11, 5};
  uint64_t *root = pt_alloc();
  for (uint64_t i = 0; i < REGION_PAGES; i++) {
    uint64_t flags = i == 9 ? PTE_RO : i == 12 ? PTE_RW | PTE_U : PTE_RW;
    if (i == 5 || i == 14) continue;
    map(root, REGION_VA + 4096 * i, (uint64_t)(uintptr_t)scratch + 4096ull * frame[i], flags, 0);
  }
  enable_sv39(root, ASID);
  add_region(REGION_VA, REGION_PAGES);
  add_window((uint64_t)(uintptr_t)scratch, 4096 * REGION_PAGES);
  layout.dump = (uint64_t)(uintptr_t)scratch + 4096 * REGION_PAGES;
}

// two ranges that the PMP denies to supervisor accesses, inside mapped pages
static void deny_ranges(void) {
  uint64_t first = (uint64_t)(uintptr_t)scratch + 4096 * 12 + 0x300;
  uint64_t second = (uint64_t)(uintptr_t)scratch + 4096 * 10 + 0x7c0;
  uint64_t cfg = 0x18 | (0x18 << 8) | (0x1f << 16);
  __asm__ volatile("csrw pmpaddr0, %0" ::"r"((first | 0x7f) >> 2));
  __asm__ volatile("csrw pmpaddr1, %0" ::"r"((second | 0x1f) >> 2));
  __asm__ volatile("csrw pmpaddr2, %0" ::"r"(-1ll));
  __asm__ volatile("csrw pmpcfg0, %0\n\tsfence.vma" ::"r"(cfg));
  add_deny(first, 256);
  add_deny(second, 64);
}

static uint64_t region_index(uint64_t base, unsigned index_bytes, unsigned element_bytes) {
  (void)base;
  uint64_t v = (rnd() % 0x3000) & ~(uint64_t)(element_bytes - 1);
  if (index_bytes == 1) v = (rnd() % 256) & ~(uint64_t)(element_bytes - 1);
  return v;
}

static uint64_t at(unsigned page, unsigned offset) { return REGION_VA + 4096ull * page + offset; }

static void random_cases(unsigned count) {
  for (unsigned n = 0; n < count; n++) {
    unsigned form = (unsigned)(rnd() % 4), store = (unsigned)(rnd() % 2);
    unsigned sew = (unsigned)(rnd() % 4), nf = rnd() % 3 ? 1 : 2 + (unsigned)(rnd() % 7);
    unsigned max_lmul = nf == 1 ? 3 : nf == 2 ? 2 : nf <= 4 ? 1 : 0;
    unsigned lmul = (unsigned)(rnd() % (max_lmul + 1));
    unsigned idx_eew = sew;
    if (form >= IDX_UNORD) {
      idx_eew = (unsigned)(rnd() % 4);
      while ((int)idx_eew - (int)sew + (int)lmul > 3) idx_eew--;
    }
    unsigned vlmax = (64u << lmul) >> sew;
    if (form >= IDX_UNORD && idx_eew > sew) {
      unsigned ilmax = (64u << ((int)idx_eew - (int)sew + (int)lmul)) >> idx_eew;
      if (ilmax < vlmax) vlmax = ilmax;
    }
    if (vlmax * nf > 512) vlmax = 512 / nf;
    unsigned vl = 1 + (unsigned)(rnd() % vlmax);
    unsigned vstart = rnd() % 5 ? 0 : (unsigned)(rnd() % vl);
    unsigned masked = rnd() % 3 == 0;
    unsigned fof = form == UNIT && !store && rnd() % 3 == 0;
    uint64_t s = 1ull << sew;
    uint64_t base = at((unsigned)(rnd() % 12), (unsigned)(rnd() % 4096)) & ~(s - 1);
    uint64_t stride = form == STRIDED ? ((rnd() % 64) * s) - 16 * s : 0;
    run(form, PLAIN, store, fof, nf, sew, lmul, idx_eew, masked, vl, vstart, base, stride);
  }
}

int main(void) {
  index_pick = region_index;
  build_space();
  deny_ranges();
  fill_windows();

  // unit-stride, plain and segment, masked and with vstart
  run(UNIT, PLAIN, 0, 0, 1, 0, 0, 0, 0, 64, 0, at(0, 0x40), 0);
  run(UNIT, PLAIN, 1, 0, 1, 2, 1, 0, 0, 32, 0, at(1, 0xf80), 0);
  run(UNIT, PLAIN, 0, 0, 1, 3, 3, 0, 1, 64, 3, at(2, 0x208), 0);
  run(UNIT, PLAIN, 0, 0, 3, 1, 1, 0, 0, 40, 0, at(3, 0xf00), 0);
  run(UNIT, PLAIN, 1, 0, 4, 0, 1, 0, 1, 100, 0, at(6, 0xff0), 0);
  run(UNIT, PLAIN, 0, 0, 8, 2, 0, 0, 0, 16, 2, at(7, 0x7c), 0);

  // strided, with negative and zero strides
  run(STRIDED, PLAIN, 0, 0, 1, 2, 2, 0, 0, 64, 0, at(0, 0x10), 72);
  run(STRIDED, PLAIN, 1, 0, 1, 3, 1, 0, 0, 16, 0, at(8, 0x400), (uint64_t)-24);
  run(STRIDED, PLAIN, 0, 0, 2, 1, 0, 0, 1, 32, 0, at(10, 0x100), 100);
  run(STRIDED, PLAIN, 1, 0, 1, 2, 0, 0, 0, 8, 0, at(11, 0x30), 0);

  // indexed, ordered and unordered
  run(IDX_UNORD, PLAIN, 0, 0, 1, 2, 1, 1, 0, 32, 0, at(0, 0), 0);
  run(IDX_ORD, PLAIN, 1, 0, 1, 0, 0, 3, 0, 64, 0, at(1, 0), 0);
  run(IDX_UNORD, PLAIN, 1, 0, 1, 3, 2, 2, 1, 32, 0, at(2, 0), 0);
  run(IDX_ORD, PLAIN, 0, 0, 2, 2, 1, 2, 0, 32, 0, at(6, 0), 0);
  run(IDX_UNORD, PLAIN, 0, 0, 1, 1, 1, 0, 1, 48, 5, at(7, 0x80), 0);

  // fault-only-first: trims and a trap at element 0
  run(UNIT, PLAIN, 0, 1, 1, 1, 1, 0, 0, 64, 0, at(5, 0) - 0x40, 0);
  run(UNIT, PLAIN, 0, 1, 1, 0, 0, 0, 0, 16, 0, at(5, 0x10), 0);
  run(UNIT, PLAIN, 0, 1, 2, 2, 1, 0, 1, 32, 0, at(4, 0xfc0), 0);
  run(UNIT, PLAIN, 0, 1, 1, 3, 0, 0, 0, 8, 0, at(12, 0), 0);

  // whole-register and mask forms
  run(UNIT, WHOLE, 0, 0, 1, 2, 1, 0, 0, 0, 0, at(3, 0x100), 0);
  run(UNIT, WHOLE, 1, 0, 1, 0, 2, 0, 0, 0, 0, at(10, 0x200), 0);
  run(UNIT, WHOLE, 0, 0, 1, 3, 3, 0, 0, 0, 0, at(11, 0), 0);
  run(UNIT, MASK, 0, 0, 1, 0, 0, 0, 0, 100, 0, at(0, 0x333), 0);
  run(UNIT, MASK, 1, 0, 1, 0, 0, 0, 0, 37, 0, at(1, 0x555), 0);

  // faults: holes, a read-only page and a user page
  run(UNIT, PLAIN, 0, 0, 1, 2, 2, 0, 0, 64, 0, at(5, 0) - 0x40, 0);
  run(UNIT, PLAIN, 1, 0, 1, 3, 1, 0, 0, 16, 0, at(9, 0) - 0x20, 0);
  run(STRIDED, PLAIN, 1, 0, 1, 2, 1, 0, 0, 32, 0, at(8, 0x800), 512);
  run(IDX_UNORD, PLAIN, 0, 0, 1, 2, 1, 2, 0, 32, 0, at(3, 0), 0);
  run(IDX_ORD, PLAIN, 1, 0, 1, 3, 1, 3, 1, 16, 0, at(10, 0), 0);
  run(UNIT, PLAIN, 1, 0, 3, 1, 0, 0, 0, 20, 0, at(9, 0) - 0x3c, 0);
  run(UNIT, PLAIN, 0, 0, 4, 0, 1, 0, 0, 64, 0, at(14, 0) - 0x80, 0);
  run(UNIT, PLAIN, 0, 0, 1, 1, 0, 0, 1, 32, 0, at(12, 0) - 0x20, 0);
  run(UNIT, PLAIN, 0, 0, 1, 0, 1, 0, 0, 128, 40, at(13, 0xfc0), 0);
  run(STRIDED, PLAIN, 0, 0, 1, 3, 0, 0, 1, 8, 2, at(4, 0x10), 4096);

  // PMP denies: frame 12 is page 2 and frame 10 is page 7
  run(UNIT, PLAIN, 0, 0, 1, 2, 1, 0, 0, 32, 0, at(2, 0x2c0), 0);
  run(UNIT, PLAIN, 1, 0, 1, 3, 0, 0, 0, 8, 0, at(2, 0x3f0), 0);
  run(UNIT, PLAIN, 0, 1, 1, 0, 1, 0, 0, 128, 0, at(7, 0x780), 0);
  run(UNIT, PLAIN, 1, 0, 2, 2, 1, 0, 0, 16, 0, at(7, 0x780), 0);
  run(STRIDED, PLAIN, 0, 0, 1, 3, 1, 0, 1, 16, 0, at(2, 0x0), 64);
  run(IDX_ORD, PLAIN, 1, 0, 1, 2, 0, 1, 0, 16, 0, at(2, 0x200), 0);

  random_cases(60);

  dump_windows();
  return 0;
}
