#include "vm.h"

#define VA_4K 0x10000000ull
#define VA_HOLE (VA_4K + 0x5000)
#define VA_RO (VA_4K + 0x8000)
#define VA_USER (VA_4K + 0x9000)
#define VA_XONLY (VA_4K + 0xa000)
#define VA_WONLY (VA_4K + 0xb000)
#define VA_RSVD (VA_4K + 0xc000)
#define VA_PBMT (VA_4K + 0xd000)
#define VA_2M 0x10200000ull
#define VA_2M_BAD 0x10400000ull
#define VA_64K 0x10610000ull
#define VA_1G 0x40000000ull
#define VA_NONCANON 0x0000004000000000ull

static uint64_t list[MAX_ELEMS];

static void spread(unsigned count, uint64_t stride, uint64_t start) {
  for (unsigned i = 0; i < count; i++) {
    list[i] = start + i * stride;
  }
}

int main(void) {
  uint64_t pa = pa_of(scratch);
  uint64_t pa_2m = (pa + 0x1fffff) & ~0x1fffffull;

  pt_reset();
  space_t kernel = space_new(3, 5, 0);
  space_t user = space_new(3, 9, 1);
  space_t *spaces[] = {&kernel, &user};

  for (int s = 0; s < 2; s++) {
    space_t *space = spaces[s];
    uint64_t user_bit = s ? PTE_U : 0;
    for (int page = 0; page < 8; page++) {
      if (VA_4K + page * 0x1000ull != VA_HOLE) {
        map(space, VA_4K + page * 0x1000ull, pa + page * 0x1000ull, PAGE_4K, PTE_RW | user_bit);
      }
    }
    map(space, VA_RO, pa + 0x8000, PAGE_4K, PTE_RO | user_bit);
    map(space, VA_USER, pa + 0x9000, PAGE_4K, PTE_RW | PTE_U);
    map(space, VA_XONLY, pa + 0xa000, PAGE_4K, PTE_V | PTE_X | PTE_A | user_bit);
    map(space, VA_WONLY, pa + 0xb000, PAGE_4K, PTE_V | PTE_W | PTE_A | PTE_D | user_bit);
    map(space, VA_RSVD, pa + 0xc000, PAGE_4K, PTE_RW | PTE_RSVD54 | user_bit);
    map(space, VA_PBMT, pa + 0xd000, PAGE_4K, PTE_RW | PTE_PBMT_IO | user_bit);
    map(space, VA_2M, pa_2m, PAGE_2M, PTE_RW | PTE_G | user_bit);
    map(space, VA_2M_BAD, pa_2m + 0x1000, PAGE_2M, PTE_RW | user_bit);
    map_napot(space, VA_64K, pa + 0x10000, PTE_RW | user_bit);
    map(space, VA_1G, 0x80000000ull, PAGE_1G, PTE_RW | user_bit);
  }
  map(&user, VA_4K + 0x7000, pa + 0x7000, PAGE_4K, PTE_RW);
  uint64_t off_1g = pa + 0x20000 - 0x80000000ull;

  use_space(&kernel, PRIV_S, 0, 0);

  // hits across 4 KiB pages
  spread(8, 0x800, 0x18);
  gather(OP_LUXEI, 8, 8, VA_4K, list);
  spread(16, 0x408, 0);
  gather(OP_LOXEI, 4, 16, VA_4K, list);

  // one element in an unmapped page
  spread(16, 0x600, 0x40);
  gather(OP_LUXEI, 4, 16, VA_4K, list);

  // every page size in one gather
  for (int i = 0; i < 32; i++) {
    uint64_t pick = (uint64_t)(i % 4);
    list[i] = pick == 0   ? 0x100 + (uint64_t)i * 8
              : pick == 1 ? (VA_2M - VA_4K) + 0x1ff000 - i * 64
              : pick == 2 ? (VA_64K - VA_4K) + (uint64_t)i * 0x800
                          : (VA_1G - VA_4K) + off_1g + (uint64_t)i * 8;
  }
  gather(OP_LOXEI, 1, 32, VA_4K, list);

  // stores: read-only page at element 3, unmapped page at element 0
  spread(8, 0x100, 0);
  list[3] = VA_RO - VA_4K + 0x10;
  gather(OP_SUXEI, 8, 8, VA_4K, list);
  spread(8, 0x2, VA_HOLE - VA_4K);
  gather(OP_SOXEI, 2, 8, VA_4K, list);

  // the lowest faulting element wins
  spread(12, 0x10, 0);
  list[9] = VA_HOLE - VA_4K;
  list[4] = VA_RO - VA_4K;
  gather(OP_SUXEI, 4, 12, VA_4K, list);

  // user page from S mode, without and with SUM
  spread(6, 0x20, 0);
  list[2] = VA_USER - VA_4K + 0x80;
  gather(OP_LUXEI, 8, 6, VA_4K, list);
  use_space(&kernel, PRIV_S, 1, 0);
  gather(OP_LUXEI, 8, 6, VA_4K, list);

  // execute-only page, without and with MXR
  spread(4, 0x8, VA_XONLY - VA_4K);
  use_space(&kernel, PRIV_S, 0, 0);
  gather(OP_LUXEI, 8, 4, VA_4K, list);
  use_space(&kernel, PRIV_S, 0, 1);
  gather(OP_LUXEI, 8, 4, VA_4K, list);
  use_space(&kernel, PRIV_S, 0, 0);

  // reserved encodings and a misaligned megapage
  spread(8, 0x8, 0);
  list[1] = VA_WONLY - VA_4K;
  gather(OP_LUXEI, 8, 8, VA_4K, list);
  list[1] = 0;
  list[5] = VA_RSVD - VA_4K;
  gather(OP_LUXEI, 8, 8, VA_4K, list);
  list[5] = VA_PBMT - VA_4K;
  gather(OP_LUXEI, 8, 8, VA_4K, list);
  list[5] = 0;
  list[4] = VA_2M_BAD - VA_4K + 0x3000;
  gather(OP_LUXEI, 8, 8, VA_4K, list);

  // a non-canonical address
  spread(8, 0x8, 0);
  list[7] = VA_NONCANON - VA_4K;
  gather(OP_LUXEI, 8, 8, VA_4K, list);

  // U mode: own pages, then a supervisor page
  use_space(&user, PRIV_U, 0, 0);
  spread(8, 0x200, 0);
  gather(OP_SUXEI, 8, 8, VA_USER, list);
  spread(8, 0x400, 0);
  gather(OP_LUXEI, 8, 8, VA_4K + 0x6000, list);

  // bare translation, from S mode with satp off and from M mode
  use_bare(PRIV_S);
  spread(8, 0x1000, 0);
  gather(OP_LUXEI, 8, 8, pa, list);
  use_space(&kernel, PRIV_M, 0, 0);
  gather(OP_SOXEI, 8, 8, pa, list);

  // fault-only-first: trim at the unmapped page, trap when element 0 faults
  use_space(&kernel, PRIV_S, 0, 0);
  fof(4, 16, VA_HOLE - 0x14);
  fof(8, 8, VA_HOLE - 0x40);
  fof(1, 64, VA_HOLE);
  fof(2, 32, VA_4K + 0x3fc0);
  return 0;
}
