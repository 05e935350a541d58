#include "vm.h"

extern uint64_t pt_pool[];
extern uint64_t pt_pool_end[];
extern char vtest_luxei[], vtest_loxei[], vtest_suxei[], vtest_soxei[];
extern char vtest_ff8[], vtest_ff16[], vtest_ff32[], vtest_ff64[];

void vec_setup(uint64_t vl, uint64_t vtype, const uint64_t *offsets);
void enter_case(uint64_t base, uint64_t pc, uint64_t mpp, uint64_t count);

typedef struct {
  uint64_t seq;
  uint64_t satp;
  uint64_t priv;
  uint64_t sum;
  uint64_t mxr;
  uint64_t store;
  uint64_t fof;
  uint64_t size;
  uint64_t count;
  uint64_t addrs[MAX_ELEMS];
} probe_t;

__attribute__((section(".probe"))) volatile probe_t probe;

static uint64_t *pt_next;
static uint64_t cur_satp;
static int cur_priv = PRIV_M;
static int cur_sum;
static int cur_mxr;
static uint64_t seq;
static uint64_t offsets[MAX_ELEMS];

uint64_t pa_of(const void *pointer) { return (uint64_t)(uintptr_t)pointer; }

void pt_reset(void) { pt_next = pt_pool; }

static uint64_t *pt_alloc(void) {
  uint64_t *page = pt_next;
  if (page + 512 > pt_pool_end) {
    for (;;) {
    }
  }
  pt_next += 512;
  for (int i = 0; i < 512; i++) {
    ((volatile uint64_t *)page)[i] = 0;
  }
  return page;
}

static volatile uint64_t *slot(space_t *space, uint64_t va, int level) {
  uint64_t *table = space->root;
  for (int l = space->levels - 1; l > level; l--) {
    volatile uint64_t *entry = &table[(va >> (12 + 9 * l)) & 511];
    if (!(*entry & PTE_V)) {
      *entry = ((pa_of(pt_alloc()) >> 12) << 10) | PTE_V;
    }
    table = (uint64_t *)(uintptr_t)((*entry >> 10) << 12);
  }
  return &table[(va >> (12 + 9 * level)) & 511];
}

void set_pte(space_t *space, uint64_t va, int level, uint64_t pte) { *slot(space, va, level) = pte; }

void map(space_t *space, uint64_t va, uint64_t pa, int level, uint64_t flags) {
  set_pte(space, va, level, ((pa >> 12) << 10) | flags);
}

void map_napot(space_t *space, uint64_t va, uint64_t pa, uint64_t flags) {
  uint64_t ppn = ((pa >> 12) & ~0xfull) | 0x8;
  for (int i = 0; i < 16; i++) {
    set_pte(space, va + ((uint64_t)i << 12), PAGE_4K, (ppn << 10) | flags | PTE_N);
  }
}

space_t space_new(int levels, uint64_t asid, int user_code) {
  space_t space = {pt_alloc(), levels, asid};
  uint64_t code = PTE_V | PTE_R | PTE_X | PTE_A | (user_code ? PTE_U : 0);
  map(&space, 0x80000000ull, 0x80000000ull, PAGE_1G, code);
  return space;
}

uint64_t satp_of(const space_t *space) {
  uint64_t mode = space->levels == 4 ? SATP_SV48 : SATP_SV39;
  return (mode << 60) | (space->asid << 44) | (pa_of(space->root) >> 12);
}

static void set_status(int sum, int mxr) {
  uint64_t bits = (1ull << 18) | (1ull << 19);
  uint64_t value = ((uint64_t)sum << 18) | ((uint64_t)mxr << 19);
  __asm__ volatile("csrc mstatus, %0" ::"r"(bits));
  __asm__ volatile("csrs mstatus, %0" ::"r"(value));
}

void use_space(const space_t *space, int priv, int sum, int mxr) {
  cur_satp = satp_of(space);
  cur_priv = priv;
  cur_sum = sum;
  cur_mxr = mxr;
  __asm__ volatile("csrw satp, %0\n\tsfence.vma" ::"r"(cur_satp));
  set_status(sum, mxr);
}

void use_bare(int priv) {
  cur_satp = 0;
  cur_priv = priv;
  cur_sum = 0;
  cur_mxr = 0;
  __asm__ volatile("csrw satp, zero\n\tsfence.vma");
  set_status(0, 0);
}

static uint64_t vtype_of(unsigned size) {
  uint64_t code = size == 1 ? 0 : size == 2 ? 1 : size == 4 ? 2 : 3;
  return 0xc0 | (code << 3) | code;
}

static void describe(int store, int first_only, unsigned size, unsigned count, uint64_t base) {
  probe.seq = ++seq;
  probe.satp = cur_satp;
  probe.priv = (uint64_t)cur_priv;
  probe.sum = (uint64_t)cur_sum;
  probe.mxr = (uint64_t)cur_mxr;
  probe.store = (uint64_t)store;
  probe.fof = (uint64_t)first_only;
  probe.size = size;
  probe.count = count;
  for (unsigned i = 0; i < count; i++) {
    probe.addrs[i] = base + offsets[i];
  }
}

static void run(uint64_t base, const char *pc, unsigned count) {
  enter_case(base, (uint64_t)(uintptr_t)pc, (uint64_t)cur_priv, count);
}

void gather(int op, unsigned size, unsigned count, uint64_t base, const uint64_t *list) {
  static const char *const probes[] = {vtest_luxei, vtest_loxei, vtest_suxei, vtest_soxei};
  for (unsigned i = 0; i < count; i++) {
    offsets[i] = list[i];
  }
  describe(op == OP_SUXEI || op == OP_SOXEI, 0, size, count, base);
  vec_setup(count, vtype_of(size), offsets);
  run(base, probes[op], count);
}

void fof(unsigned size, unsigned count, uint64_t base) {
  const char *pc = size == 1 ? vtest_ff8 : size == 2 ? vtest_ff16 : size == 4 ? vtest_ff32 : vtest_ff64;
  for (unsigned i = 0; i < count; i++) {
    offsets[i] = (uint64_t)i * size;
  }
  describe(0, 1, size, count, base);
  vec_setup(count, vtype_of(size), offsets);
  run(base, pc, count);
}
