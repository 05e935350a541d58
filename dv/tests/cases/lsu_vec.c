#include <stdint.h>

#define PTE_V (1ull << 0)
#define PTE_R (1ull << 1)
#define PTE_W (1ull << 2)
#define PTE_U (1ull << 4)
#define PTE_A (1ull << 6)
#define PTE_D (1ull << 7)
#define PTE_RW (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define PTE_RO (PTE_V | PTE_R | PTE_A)

#define REGION_VA 0x40000000ull
#define REGION_PAGES 16
#define ASID 5

enum { UNIT = 0, STRIDED = 1, IDX_UNORD = 2, IDX_ORD = 3 };
enum { PLAIN = 0, WHOLE = 1, MASK = 2 };

extern uint64_t pt_pool[];
extern uint64_t pt_pool_end[];
extern uint8_t scratch[];
extern volatile uint64_t trap_record[4];

uint64_t run_probe(const void *ops, uint64_t base, uint64_t stride, uint64_t vtype, uint64_t vl, uint64_t vstart,
                   uint64_t word);
void dump_group(void *out);

// the record that the log reader takes each case from
typedef struct {
  uint64_t seq;
  uint64_t satp;
  uint64_t region_va;
  uint64_t region_pages;
  uint64_t deny[2][2];
  uint64_t kind, form, store, fof, nf, eew, idx_eew, emul, idx_emul, masked, evl, vstart, base, stride;
  uint64_t trapped, cause, tval, trap_vstart, vl;
} probe_t;

typedef struct {
  uint8_t mask[64];
  uint8_t index[512];
  uint8_t data[512];
} ops_t;

__attribute__((section(".probe"))) volatile probe_t probe;
__attribute__((section(".probe"))) volatile ops_t ops;
__attribute__((section(".probe"))) volatile uint8_t result[512];

static uint64_t *pt_next;
static uint64_t *root;
static uint64_t seed = 0x2545f4914f6cdd1dull;

__attribute__((noinline)) void probe_done(void) { __asm__ volatile("" ::: "memory"); }
__attribute__((noinline)) void dump_done(void) { __asm__ volatile("" ::: "memory"); }

static uint64_t rnd(void) {
  seed ^= seed << 13;
  seed ^= seed >> 7;
  seed ^= seed << 17;
  return seed;
}

static uint64_t *pt_alloc(void) {
  uint64_t *page = pt_next;
  if (page + 512 > pt_pool_end) {
    for (;;) {
    }
  }
  pt_next += 512;
  for (int i = 0; i < 512; i++) ((volatile uint64_t *)page)[i] = 0;
  return page;
}

static void map(uint64_t va, uint64_t pa, uint64_t flags) {
  uint64_t *table = root;
  for (int level = 2; level > 0; level--) {
    volatile uint64_t *entry = &table[(va >> (12 + 9 * level)) & 511];
    if (!(*entry & PTE_V)) *entry = (((uint64_t)(uintptr_t)pt_alloc() >> 12) << 10) | PTE_V;
    table = (uint64_t *)(uintptr_t)((*entry >> 10) << 12);
  }
  table[(va >> 12) & 511] = ((pa >> 12) << 10) | flags;
}

// the region's pages in a shuffled order, with two holes, a read-only page and a user page
static void build_space(void) {
  static const uint8_t frame[REGION_PAGES] = {7, 3, 12, 0, 9, 15, 1, 10, 4, 13, 6, 2, 14, 8, 11, 5};
  pt_next = pt_pool;
  root = pt_alloc();
  for (uint64_t i = 0; i < REGION_PAGES; i++) {
    uint64_t flags = i == 9 ? PTE_RO : i == 12 ? PTE_RW | PTE_U : PTE_RW;
    if (i == 5 || i == 14) continue;
    map(REGION_VA + 4096 * i, (uint64_t)(uintptr_t)scratch + 4096ull * frame[i], flags);
  }
  uint64_t satp = (8ull << 60) | ((uint64_t)ASID << 44) | ((uint64_t)(uintptr_t)root >> 12);
  __asm__ volatile("csrw satp, %0\n\tsfence.vma" ::"r"(satp));
  probe.satp = satp;
  probe.region_va = REGION_VA;
  probe.region_pages = REGION_PAGES;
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
  probe.deny[0][0] = first;
  probe.deny[0][1] = 256;
  probe.deny[1][0] = second;
  probe.deny[1][1] = 64;
}

static void fill_region(void) {
  volatile uint64_t *words = (volatile uint64_t *)scratch;
  for (unsigned i = 0; i < REGION_PAGES * 512; i++) words[i] = rnd();
}

static uint32_t width_code(unsigned eew) { return eew == 0 ? 0 : eew + 4; }

static void run(unsigned form, unsigned kind, unsigned store, unsigned fof, unsigned nf, unsigned sew, unsigned lmul,
                unsigned idx_eew, unsigned masked, unsigned vl, unsigned vstart, uint64_t base, uint64_t stride) {
  unsigned indexed = form == IDX_UNORD || form == IDX_ORD;
  unsigned eew = sew, emul = lmul, evl = vl, idx_emul = 0, regs = 1u << lmul;
  int iemul = (int)idx_eew - (int)sew + (int)lmul;
  if (indexed) idx_emul = iemul < 0 ? 0 : (unsigned)iemul;
  if (kind == WHOLE) {
    if (store) eew = 0;
    nf = 1;
    masked = 0;
    evl = (64u << lmul) >> eew;
  } else if (kind == MASK) {
    eew = 0;
    emul = 0;
    nf = 1;
    masked = 0;
    evl = (vl + 7) / 8;
  }

  uint32_t mop = form == UNIT ? 0 : form == STRIDED ? 2 : form == IDX_UNORD ? 1 : 3;
  uint32_t field = form == STRIDED ? 11 : indexed ? 16 : kind == WHOLE ? 8 : kind == MASK ? 11 : fof ? 16 : 0;
  uint32_t width = indexed ? width_code(idx_eew) : width_code(eew);
  uint32_t fields = kind == WHOLE ? regs - 1 : nf - 1;
  uint32_t word = (fields << 29) | (mop << 26) | ((masked ? 0u : 1u) << 25) | (field << 20) | (10u << 15) |
                  (width << 12) | (8u << 7) | (store ? 0x27u : 0x07u);
  uint64_t vtype = kind == PLAIN ? ((uint64_t)sew << 3) | lmul : kind == MASK ? 3 : 0;

  for (unsigned i = 0; i < 64; i++) ops.mask[i] = (uint8_t)rnd();
  for (unsigned i = 0; i < 512; i++) ops.data[i] = (uint8_t)rnd();
  if (indexed) {
    unsigned si = 1u << idx_eew, s = 1u << sew;
    for (unsigned i = 0; i < 512 / si; i++) {
      uint64_t v = (rnd() % 0x3000) & ~(uint64_t)(s - 1);
      if (si == 1) v = (rnd() % 256) & ~(uint64_t)(s - 1);
      for (unsigned b = 0; b < si; b++) ops.index[i * si + b] = (uint8_t)(v >> (8 * b));
    }
  }

  probe.kind = kind;
  probe.form = form;
  probe.store = store;
  probe.fof = fof;
  probe.nf = nf;
  probe.eew = eew;
  probe.idx_eew = idx_eew;
  probe.emul = kind == WHOLE ? lmul : emul;
  probe.idx_emul = idx_emul;
  probe.masked = masked;
  probe.evl = evl;
  probe.vstart = vstart;
  probe.base = base;
  probe.stride = stride;
  trap_record[3] = 0;

  uint64_t out_vl = run_probe((const void *)&ops, base, stride, vtype, kind == WHOLE ? 8 : vl, vstart, word);

  probe.trapped = trap_record[3];
  probe.cause = trap_record[1];
  probe.tval = trap_record[2];
  probe.trap_vstart = trap_record[0];
  probe.vl = out_vl;
  dump_group((void *)result);
  probe.seq++;
  probe_done();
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
  build_space();
  deny_ranges();
  fill_region();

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

  // the region as the probes left it
  volatile uint64_t *words = (volatile uint64_t *)scratch;
  volatile uint64_t *copy = (volatile uint64_t *)(scratch + 4096 * REGION_PAGES);
  for (unsigned i = 0; i < REGION_PAGES * 512; i++) copy[i] = words[i];
  dump_done();
  return 0;
}
