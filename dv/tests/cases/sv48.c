#include "vm.h"

#define VA_4K 0x0000123400000000ull
#define VA_HOLE (VA_4K + 0x3000)
#define VA_RO (VA_4K + 0x4000)
#define VA_2M 0x0000123400200000ull
#define VA_1G 0x0000123440000000ull
#define VA_512G 0x0000600000000000ull
#define VA_512G_BAD 0x0000680000000000ull
#define VA_NO_L3 0x0000700000000000ull
#define VA_NONCANON 0x0000800000000000ull

static uint64_t list[MAX_ELEMS];

int main(void) {
  uint64_t pa = pa_of(scratch);

  pt_reset();
  space_t one = space_new(4, 0x123, 0);
  space_t two = space_new(4, 0x456, 1);
  space_t *spaces[] = {&one, &two};

  for (int s = 0; s < 2; s++) {
    space_t *space = spaces[s];
    uint64_t user_bit = s ? PTE_U : 0;
    map(space, VA_4K, pa, PAGE_4K, PTE_RW | user_bit);
    map(space, VA_4K + 0x1000, pa + 0x1000, PAGE_4K, PTE_RW | user_bit);
    map(space, VA_4K + 0x2000, pa + 0x2000, PAGE_4K, PTE_RW | PTE_G | user_bit);
    map(space, VA_RO, pa + 0x4000, PAGE_4K, PTE_RO | user_bit);
    map(space, VA_2M, pa, PAGE_2M, PTE_RW | user_bit);
    map(space, VA_1G, 0x80000000ull, PAGE_1G, PTE_RW | user_bit);
    map(space, VA_512G, 0, PAGE_512G, PTE_RW | user_bit);
    map(space, VA_512G_BAD, 0x40000000ull, PAGE_512G, PTE_RW | user_bit);
  }

  // the second space maps its first page elsewhere
  map(&two, VA_4K, pa + 0x8000, PAGE_4K, PTE_RW | PTE_U);

  uint64_t off_1g = pa + 0x30000 - 0x80000000ull;
  uint64_t off_512g = pa + 0x40000 - VA_4K + VA_512G;

  use_space(&one, PRIV_S, 0, 0);

  // scatter over 4 KiB, 2 MiB, 1 GiB and 512 GiB pages
  for (int i = 0; i < 24; i++) {
    uint64_t pick = (uint64_t)(i % 4);
    list[i] = pick == 0   ? (uint64_t)i * 0x100
              : pick == 1 ? (VA_2M - VA_4K) + 0x100000 + (uint64_t)i * 0x1000
              : pick == 2 ? (VA_1G - VA_4K) + off_1g + (uint64_t)i * 16
                          : off_512g + (uint64_t)i * 32;
  }
  gather(OP_SUXEI, 8, 24, VA_4K, list);
  gather(OP_LOXEI, 8, 24, VA_4K, list);

  // faults at each level: no level-3 entry, an unmapped 4 KiB page, a misaligned 512 GiB page
  for (int i = 0; i < 10; i++) {
    list[i] = (uint64_t)i * 0x200;
  }
  list[6] = VA_NO_L3 - VA_4K;
  gather(OP_LUXEI, 4, 10, VA_4K, list);
  list[6] = 0;
  list[2] = VA_HOLE - VA_4K + 0x18;
  gather(OP_SOXEI, 4, 10, VA_4K, list);
  list[2] = 0;
  list[8] = VA_512G_BAD - VA_4K;
  gather(OP_LUXEI, 4, 10, VA_4K, list);

  // a store to a read-only page, and a non-canonical address
  list[8] = 0;
  list[1] = VA_RO - VA_4K;
  gather(OP_SUXEI, 2, 10, VA_4K, list);
  list[1] = 0;
  list[9] = VA_NONCANON - VA_4K;
  gather(OP_LUXEI, 2, 10, VA_4K, list);

  // switch address spaces and privilege between two gathers
  list[9] = 0x900;
  gather(OP_LUXEI, 8, 10, VA_4K, list);
  use_space(&two, PRIV_U, 0, 0);
  gather(OP_LUXEI, 8, 10, VA_4K, list);
  gather(OP_SOXEI, 8, 10, VA_4K, list);

  // fault-only-first across the unmapped page
  use_space(&one, PRIV_S, 0, 0);
  fof(8, 16, VA_HOLE - 0x38);
  fof(4, 16, VA_4K + 0x1fe0);
  return 0;
}
