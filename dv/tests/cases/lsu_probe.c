#include "lsu_probe.h"

extern volatile uint64_t trap_record[4];

uint64_t run_probe(const void *ops, uint64_t base, uint64_t stride, uint64_t vtype, uint64_t vl, uint64_t vstart,
                   uint64_t word, uint64_t mode);
void dump_group(void *out);

// the record that the log reader takes each instruction from
typedef struct {
  uint64_t seq;
  uint64_t kind, form, store, fof, nf, eew, idx_eew, emul, idx_emul, masked, evl, vstart, base, stride, priv, sum;
  uint64_t trapped, cause, tval, trap_vstart, vl;
} probe_t;

typedef struct {
  uint8_t mask[64];
  uint8_t index[512];
  uint8_t data[512];
} ops_t;

__attribute__((section(".probe"))) volatile layout_t layout;
__attribute__((section(".probe"))) volatile probe_t probe;
__attribute__((section(".probe"))) volatile ops_t ops;
__attribute__((section(".probe"))) volatile uint8_t result[512];

unsigned probe_mode = SUPER;
uint64_t (*index_pick)(uint64_t base, unsigned index_bytes, unsigned element_bytes);

static uint64_t *pt_next = pt_pool;
static uint64_t seed = 0x2545f4914f6cdd1dull;

__attribute__((noinline)) void probe_done(void) { __asm__ volatile("" ::: "memory"); }
__attribute__((noinline)) void dump_done(void) { __asm__ volatile("" ::: "memory"); }

uint64_t rnd(void) {
  seed ^= seed << 13;
  seed ^= seed >> 7;
  seed ^= seed << 17;
  return seed;
}

uint64_t *pt_alloc(void) {
  uint64_t *page = pt_next;
  if (page + 512 > pt_pool_end) {
    for (;;) {
    }
  }
  pt_next += 512;
  for (int i = 0; i < 512; i++) ((volatile uint64_t *)page)[i] = 0;
  return page;
}

void map(uint64_t *root, uint64_t va, uint64_t pa, uint64_t flags, int level) {
  uint64_t *table = root;
  for (int at = 2; at > level; at--) {
    volatile uint64_t *entry = &table[(va >> (12 + 9 * at)) & 511];
    if (!(*entry & PTE_V)) *entry = (((uint64_t)(uintptr_t)pt_alloc() >> 12) << 10) | PTE_V;
    table = (uint64_t *)(uintptr_t)((*entry >> 10) << 12);
  }
  table[(va >> (12 + 9 * level)) & 511] = ((pa >> 12) << 10) | flags;
}

void enable_sv39(uint64_t *root, unsigned asid) {
  uint64_t satp = (8ull << 60) | ((uint64_t)asid << 44) | ((uint64_t)(uintptr_t)root >> 12);
  __asm__ volatile("csrw satp, %0\n\tsfence.vma" ::"r"(satp));
  layout.satp = satp;
}

void add_region(uint64_t va, uint64_t pages) {
  layout.region[layout.regions][0] = va;
  layout.region[layout.regions][1] = pages;
  layout.regions++;
}

void add_window(uint64_t pa, uint64_t bytes) {
  layout.window[layout.windows][0] = pa;
  layout.window[layout.windows][1] = bytes;
  layout.windows++;
}

void add_deny(uint64_t pa, uint64_t bytes) {
  layout.deny[layout.denies][0] = pa;
  layout.deny[layout.denies][1] = bytes;
  layout.denies++;
}

void fill_windows(void) {
  for (uint64_t w = 0; w < layout.windows; w++) {
    volatile uint64_t *words = (volatile uint64_t *)(uintptr_t)layout.window[w][0];
    for (uint64_t i = 0; i < layout.window[w][1] / 8; i++) words[i] = rnd();
  }
}

// the windows as the probes left them, copied one after another to the dump area
void dump_windows(void) {
  volatile uint64_t *copy = (volatile uint64_t *)(uintptr_t)layout.dump;
  for (uint64_t w = 0; w < layout.windows; w++) {
    volatile uint64_t *words = (volatile uint64_t *)(uintptr_t)layout.window[w][0];
    for (uint64_t i = 0; i < layout.window[w][1] / 8; i++) *copy++ = words[i];
  }
  dump_done();
}

static uint32_t width_code(unsigned eew) { return eew == 0 ? 0 : eew + 4; }

void run(unsigned form, unsigned kind, unsigned store, unsigned fof, unsigned nf, unsigned sew, unsigned lmul,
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
    unsigned si = 1u << idx_eew;
    for (unsigned i = 0; i < 512 / si; i++) {
      uint64_t v = index_pick(base, si, 1u << sew);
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
  probe.priv = probe_mode == USER ? 0 : 1;
  probe.sum = probe_mode == SUPER_SUM;
  trap_record[3] = 0;

  uint64_t out_vl =
      run_probe((const void *)&ops, base, stride, vtype, kind == WHOLE ? 8 : vl, vstart, word, probe_mode);

  probe.trapped = trap_record[3];
  probe.cause = trap_record[1];
  probe.tval = trap_record[2];
  probe.trap_vstart = trap_record[0];
  probe.vl = out_vl;
  dump_group((void *)result);
  probe.seq++;
  probe_done();
}
