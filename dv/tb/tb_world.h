#pragma once

#include "tb_harness.h"

namespace tb {

// address spaces with every page size and every broken pte kind
class World {
 public:
  World(Harness &h, bool with_sv48 = true);

  Harness &h;
  Tables &tables;
  std::vector<Space> spaces;
  std::vector<Page> pages;
  std::vector<std::vector<int>> by_space;
  int space = -1;

  static uint64_t page_bytes(int size);
  Context context_for(int space_index, Priv priv, bool sum, bool mxr) const;
  Context random_context();
  Insn random_insn();
  uint64_t random_va(int space_index, const std::vector<int> &hot);
  void remap_and_fence();
  Fence random_fence();

 private:
  void add_space(Mode mode, uint16_t asid, uint64_t global_table);
  uint64_t add_page(int s, uint64_t va, int size, bool allow_bad);
  uint64_t random_ppn(int size);
  uint64_t random_flags();
};

}  // namespace tb
