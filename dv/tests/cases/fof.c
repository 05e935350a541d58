#include "vm.h"

#define VA_39 0x20000000ull
#define VA_48 0x0000500000000000ull
#define VA_2M 0x20200000ull

static uint64_t list[MAX_ELEMS];

int main(void) {
  uint64_t pa = pa_of(scratch);

  pt_reset();
  space_t sv39 = space_new(3, 1, 1);
  space_t sv48 = space_new(4, 2, 0);

  // pages 0, 1 and 3 mapped for U mode; page 2 is a hole and page 4 is read-only
  map(&sv39, VA_39, pa, PAGE_4K, PTE_RW | PTE_U);
  map(&sv39, VA_39 + 0x1000, pa + 0x1000, PAGE_4K, PTE_RW | PTE_U);
  map(&sv39, VA_39 + 0x3000, pa + 0x3000, PAGE_4K, PTE_RW | PTE_U);
  map(&sv39, VA_39 + 0x4000, pa + 0x4000, PAGE_4K, PTE_RO | PTE_U);
  map(&sv39, VA_39 + 0x5000, pa + 0x5000, PAGE_4K, PTE_RW);
  map(&sv39, VA_2M, pa, PAGE_2M, PTE_RW | PTE_U);

  // Sv48: a 64 KiB page with an unmapped page after it
  map_napot(&sv48, VA_48, pa + 0x10000, PTE_RW);

  use_space(&sv39, PRIV_U, 0, 0);

  // trims at each element size, and a load that starts in the hole
  fof(1, 64, VA_39 + 0x2000 - 0x21);
  fof(2, 32, VA_39 + 0x2000 - 0x3e);
  fof(4, 16, VA_39 + 0x2000 - 0x4);
  fof(8, 8, VA_39 + 0x2000 - 0x30);
  fof(8, 8, VA_39 + 0x2000);

  // across a page boundary that is mapped, and into a supervisor page from U mode
  fof(4, 16, VA_39 + 0x1000 - 0x20);
  fof(8, 8, VA_39 + 0x5000 - 0x18);

  // a megapage, then gathers where the hole at element 4 comes before a read-only page
  fof(8, 16, VA_2M + 0x1fff80);
  for (int i = 0; i < 8; i++) {
    list[i] = (uint64_t)i * 0x800;
  }
  gather(OP_LOXEI, 8, 8, VA_39, list);
  list[6] = 0x4000;
  gather(OP_SOXEI, 8, 8, VA_39, list);

  // Sv48 from S mode: out of the NAPOT page, then a load that starts past it
  use_space(&sv48, PRIV_S, 0, 0);
  fof(8, 16, VA_48 + 0xffc0);
  fof(4, 16, VA_48 + 0x10000);
  return 0;
}
