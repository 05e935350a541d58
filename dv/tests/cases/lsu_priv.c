#include "lsu_probe.h"

#define MIB 0x100000ull
#define ASID 9

// eight 4 KiB pages, then a supervisor 2 MiB page, a user 2 MiB page and nothing
#define SMALL_VA 0x401f8000ull
#define SMALL_PAGES 8
#define LOW_VA 0x40200000ull
#define HIGH_VA 0x40400000ull
#define TOP_VA 0x40600000ull

#define SMALL_PA ((uint64_t)(uintptr_t)scratch + 4 * MIB)
#define LOW_PA ((uint64_t)(uintptr_t)scratch)
#define HIGH_PA ((uint64_t)(uintptr_t)scratch + 2 * MIB)

// virtual ranges whose mapped bytes all lie in the windows
static const struct {
  uint64_t va, bytes;
} zone[] = {
    {SMALL_VA, 0xa000},
    {LOW_VA + MIB, 0x1000},
    {LOW_VA + 2 * MIB - 0x2000, 0x4000},
    {HIGH_VA + MIB, 0x1000},
    {HIGH_VA + 2 * MIB - 0x2000, 0x3000},
};
#define ZONES (sizeof zone / sizeof zone[0])

static uint64_t index_span;

static uint64_t small(unsigned page, unsigned offset) { return SMALL_VA + 4096ull * page + offset; }

// page 3 is a hole
static void build_space(void) {
  static const uint8_t frame[SMALL_PAGES] = {5, 2, 7, 0, 3, 6, 1, 4};
  static const uint64_t flags[SMALL_PAGES] = {
      PTE_RW, PTE_RW | PTE_U, PTE_RO | PTE_U, 0, PTE_RO, PTE_RW | PTE_U, PTE_RW, PTE_RW | PTE_U,
  };
  uint64_t *root = pt_alloc();
  for (unsigned i = 0; i < SMALL_PAGES; i++)
    if (flags[i]) map(root, small(i, 0), SMALL_PA + 4096ull * frame[i], flags[i], 0);
  map(root, LOW_VA, LOW_PA, PTE_RW, 1);
  map(root, HIGH_VA, HIGH_PA, PTE_RW | PTE_U, 1);

  uint64_t code = (uint64_t)(uintptr_t)user_slot & ~0xfffull;
  map(root, code, code, PTE_V | PTE_R | PTE_X | PTE_U | PTE_A, 0);
  enable_sv39(root, ASID);

  add_region(SMALL_VA, SMALL_PAGES);
  add_region(LOW_VA, 512);
  add_region(HIGH_VA, 512);
  add_region(TOP_VA, 1);
  add_window(SMALL_PA, 4096 * SMALL_PAGES);
  for (uint64_t pa = LOW_PA; pa <= HIGH_PA; pa += 2 * MIB) {
    add_window(pa, 0x2000);
    add_window(pa + MIB, 0x1000);
    add_window(pa + 2 * MIB - 0x2000, 0x2000);
  }
  layout.dump = (uint64_t)(uintptr_t)scratch + 5 * MIB;
}

// With no span set, the indices spread over every zone, which needs a base at or
// below SMALL_VA and indices of 32 bits or more.
static uint64_t zone_index(uint64_t base, unsigned index_bytes, unsigned element_bytes) {
  uint64_t align = ~(uint64_t)(element_bytes - 1);
  if (!index_span) {
    unsigned z = (unsigned)(rnd() % ZONES);
    return (zone[z].va - base + rnd() % (zone[z].bytes - 64)) & align;
  }
  uint64_t limit = index_span - 64;
  if (index_bytes == 1 && limit > 256) limit = 256;
  if (index_bytes == 2 && limit > 0x10000) limit = 0x10000;
  return (rnd() % limit) & align;
}

static void random_cases(unsigned count) {
  for (unsigned n = 0; n < count; n++) {
    probe_mode = (unsigned)(rnd() % 3);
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
    unsigned masked = rnd() % 3 == 0;
    unsigned fof = form == UNIT && !store && rnd() % 3 == 0;

    unsigned z = (unsigned)(rnd() % ZONES);
    uint64_t size = 1ull << sew, segment = nf * size, reach = vl * segment, stride = 0, step = 0;
    if (form == STRIDED) {
      stride = ((rnd() % 64) * size) - 16 * size;
      step = (int64_t)stride < 0 ? -stride : stride;
      if (step && (zone[z].bytes - segment) / step + 1 < vl) vl = (unsigned)((zone[z].bytes - segment) / step + 1);
      reach = step * (vl - 1) + segment;
    } else if (form >= IDX_UNORD) {
      index_span = zone[z].bytes;
      reach = zone[z].bytes;
    }
    unsigned vstart = rnd() % 5 ? 0 : (unsigned)(rnd() % vl);
    uint64_t base = (zone[z].va + rnd() % (zone[z].bytes - reach + 1)) & ~(size - 1);
    if ((int64_t)stride < 0) base += step * (vl - 1);
    run(form, PLAIN, store, fof, nf, sew, lmul, idx_eew, masked, vl, vstart, base, stride);
  }
}

int main(void) {
  index_pick = zone_index;
  build_space();
  fill_windows();

  // the supervisor 2 MiB page in every form
  probe_mode = SUPER;
  index_span = 0x2000;
  run(UNIT, PLAIN, 0, 0, 1, 0, 0, 0, 0, 64, 0, LOW_VA + 0x40, 0);
  run(UNIT, PLAIN, 1, 0, 1, 2, 1, 0, 0, 32, 0, LOW_VA + MIB + 0x100, 0);
  run(UNIT, PLAIN, 0, 0, 1, 3, 3, 0, 1, 64, 3, LOW_VA + 2 * MIB - 0x1000, 0);
  run(UNIT, PLAIN, 0, 0, 4, 1, 1, 0, 0, 32, 0, LOW_VA + 0xf80, 0);
  run(UNIT, PLAIN, 1, 0, 3, 2, 0, 0, 1, 16, 0, LOW_VA + 0x1f00, 0);
  run(STRIDED, PLAIN, 0, 0, 1, 3, 0, 0, 0, 2, 0, LOW_VA + 0x8, MIB + 8);
  run(STRIDED, PLAIN, 1, 0, 1, 2, 0, 0, 0, 3, 0, LOW_VA + 2 * MIB - 0x100, 0 - (MIB - 0x200));
  run(STRIDED, PLAIN, 0, 0, 2, 1, 1, 0, 1, 24, 0, LOW_VA + MIB, 96);
  run(IDX_UNORD, PLAIN, 0, 0, 1, 2, 1, 2, 0, 32, 0, LOW_VA, 0);
  run(IDX_ORD, PLAIN, 1, 0, 1, 3, 2, 3, 1, 32, 0, LOW_VA + 2 * MIB - 0x2000, 0);
  run(UNIT, WHOLE, 0, 0, 1, 2, 2, 0, 0, 0, 0, LOW_VA + 0x400, 0);
  run(UNIT, WHOLE, 1, 0, 1, 0, 1, 0, 0, 0, 0, LOW_VA + MIB + 0x800, 0);
  run(UNIT, MASK, 0, 0, 1, 0, 0, 0, 0, 100, 0, LOW_VA + 0x777, 0);
  run(UNIT, MASK, 1, 0, 1, 0, 0, 0, 0, 64, 0, LOW_VA + 2 * MIB - 8, 0);

  // out of the supervisor page into the user page above it, SUM clear
  run(UNIT, PLAIN, 0, 0, 1, 2, 2, 0, 0, 64, 0, LOW_VA + 2 * MIB - 0x80, 0);
  run(UNIT, PLAIN, 1, 0, 1, 3, 1, 0, 0, 16, 0, LOW_VA + 2 * MIB - 0x40, 0);
  run(UNIT, PLAIN, 0, 0, 3, 1, 0, 0, 0, 20, 0, LOW_VA + 2 * MIB - 0x3e, 0);
  run(UNIT, PLAIN, 0, 1, 1, 0, 1, 0, 0, 128, 0, LOW_VA + 2 * MIB - 0x30, 0);
  run(UNIT, PLAIN, 0, 1, 1, 3, 0, 0, 0, 8, 0, HIGH_VA, 0);
  run(STRIDED, PLAIN, 0, 0, 1, 3, 0, 0, 0, 4, 0, LOW_VA + 0x10, MIB);
  run(STRIDED, PLAIN, 1, 0, 1, 2, 0, 0, 1, 8, 0, LOW_VA + 2 * MIB - 0x100, 0x60);
  index_span = 0;
  run(IDX_ORD, PLAIN, 0, 0, 1, 2, 1, 2, 0, 32, 0, SMALL_VA, 0);

  // the same crossings with SUM set, and the user page into the unmapped one
  probe_mode = SUPER_SUM;
  run(UNIT, PLAIN, 0, 0, 1, 2, 2, 0, 0, 64, 0, LOW_VA + 2 * MIB - 0x80, 0);
  run(UNIT, PLAIN, 1, 0, 1, 3, 1, 0, 0, 16, 0, LOW_VA + 2 * MIB - 0x40, 0);
  run(STRIDED, PLAIN, 0, 0, 1, 3, 0, 0, 0, 5, 0, LOW_VA + 0x18, MIB);
  run(UNIT, PLAIN, 0, 0, 1, 1, 2, 0, 1, 100, 7, HIGH_VA + 2 * MIB - 0x60, 0);
  run(UNIT, PLAIN, 0, 1, 2, 2, 1, 0, 0, 32, 0, HIGH_VA + 2 * MIB - 0x84, 0);
  run(UNIT, PLAIN, 1, 0, 1, 0, 0, 0, 0, 64, 0, small(7, 0xfe0), 0);
  run(IDX_UNORD, PLAIN, 0, 0, 1, 3, 3, 2, 0, 64, 0, SMALL_VA, 0);
  run(UNIT, PLAIN, 1, 0, 1, 2, 0, 0, 0, 16, 0, small(2, 0x100), 0);
  run(UNIT, PLAIN, 0, 0, 1, 2, 0, 0, 0, 16, 0, small(1, 0x100), 0);
  run(UNIT, WHOLE, 1, 0, 1, 0, 2, 0, 0, 0, 0, HIGH_VA + 0x1f00, 0);

  // user 4 KiB pages with SUM clear
  probe_mode = SUPER;
  run(UNIT, PLAIN, 0, 0, 1, 2, 0, 0, 0, 16, 0, small(1, 0x100), 0);
  run(UNIT, PLAIN, 0, 0, 1, 3, 1, 0, 0, 16, 0, small(0, 0xfc0), 0);
  run(UNIT, PLAIN, 1, 0, 1, 3, 0, 0, 0, 8, 0, small(5, 0x200), 0);
  run(UNIT, PLAIN, 0, 0, 1, 0, 0, 0, 0, 32, 0, small(4, 0x10), 0);

  // U mode
  probe_mode = USER;
  index_span = 0x3000;
  run(UNIT, PLAIN, 0, 0, 1, 2, 1, 0, 0, 32, 0, small(1, 0x40), 0);
  run(UNIT, PLAIN, 1, 0, 2, 1, 0, 0, 1, 32, 2, small(5, 0x7f0), 0);
  run(UNIT, PLAIN, 1, 0, 1, 2, 0, 0, 0, 16, 0, small(2, 0x80), 0);
  run(UNIT, PLAIN, 0, 0, 1, 3, 0, 0, 0, 8, 0, small(0, 0x80), 0);
  run(UNIT, PLAIN, 0, 0, 1, 1, 0, 0, 0, 32, 0, small(2, 0xfe0), 0);
  run(UNIT, PLAIN, 0, 0, 1, 3, 2, 0, 0, 32, 0, small(5, 0xf80), 0);
  run(UNIT, PLAIN, 0, 0, 1, 2, 2, 0, 0, 64, 0, small(7, 0xf40), 0);
  run(UNIT, PLAIN, 0, 0, 1, 3, 3, 0, 0, 64, 0, HIGH_VA + 0x100, 0);
  run(UNIT, PLAIN, 1, 0, 4, 0, 1, 0, 1, 64, 0, HIGH_VA + MIB + 0x333, 0);
  run(STRIDED, PLAIN, 0, 0, 1, 3, 0, 0, 0, 4, 0, HIGH_VA + 0x28, MIB);
  run(STRIDED, PLAIN, 1, 0, 1, 2, 1, 0, 0, 16, 0, HIGH_VA + 0x1800, (uint64_t)-0x80);
  run(UNIT, PLAIN, 0, 0, 1, 3, 3, 0, 0, 64, 0, HIGH_VA + 2 * MIB - 0x100, 0);
  run(UNIT, PLAIN, 1, 0, 1, 1, 1, 0, 0, 64, 0, HIGH_VA + 2 * MIB - 0x42, 0);
  run(UNIT, PLAIN, 0, 1, 1, 2, 1, 0, 0, 32, 0, HIGH_VA + 2 * MIB - 0x20, 0);
  run(UNIT, PLAIN, 0, 1, 1, 2, 1, 0, 0, 32, 0, TOP_VA + 0x40, 0);
  run(UNIT, PLAIN, 0, 1, 1, 2, 1, 0, 0, 32, 0, LOW_VA + 0x40, 0);
  run(IDX_UNORD, PLAIN, 0, 0, 1, 2, 1, 2, 1, 32, 0, HIGH_VA + 2 * MIB - 0x2000, 0);
  index_span = 0;
  run(IDX_ORD, PLAIN, 1, 0, 1, 3, 1, 3, 0, 16, 0, SMALL_VA, 0);
  run(UNIT, WHOLE, 0, 0, 1, 3, 3, 0, 0, 0, 0, HIGH_VA + MIB, 0);
  run(UNIT, WHOLE, 1, 0, 1, 0, 0, 0, 0, 0, 0, small(7, 0xfc0), 0);
  run(UNIT, MASK, 0, 0, 1, 0, 0, 0, 0, 256, 0, HIGH_VA + 2 * MIB - 0x10, 0);
  run(UNIT, MASK, 1, 0, 1, 0, 0, 0, 0, 512, 0, small(1, 0x999), 0);

  random_cases(60);
  dump_windows();
  return 0;
}
