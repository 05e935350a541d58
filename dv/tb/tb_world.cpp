#include "tb_world.h"

namespace tb {

using namespace cvtm;

namespace {
constexpr uint64_t kGlobalVa = 0x40200000ull;
constexpr int kGlobalPages = 24;
}  // namespace

uint64_t World::page_bytes(int size) {
  switch (size) {
    case Size64K: return 1ull << 16;
    case Size2M: return 1ull << 21;
    case Size1G: return 1ull << 30;
    case Size512G: return 1ull << 39;
    default: return 1ull << 12;
  }
}

uint64_t World::random_ppn(int size) {
  uint64_t ppn = h.rng.range(0x100000, (1ull << 40) - 1);
  int low = size == Size64K ? 4 : size == Size2M ? 9 : size == Size1G ? 18 : size == Size512G ? 27 : 0;
  return ppn & ~((1ull << low) - 1);
}

uint64_t World::random_flags() {
  static const uint64_t perms[] = {kPteR | kPteW, kPteR | kPteW, kPteR | kPteW, kPteR | kPteW,
                                   kPteR, kPteR, kPteR | kPteX, kPteX, kPteR | kPteW | kPteX};
  uint64_t f = kPteV | perms[h.rng.next() % 9];
  if (h.rng.chance(0.4)) f |= kPteU;
  if (h.rng.chance(0.85)) f |= kPteA;
  if ((f & kPteW) && h.rng.chance(0.7)) f |= kPteD;
  return f;
}

uint64_t World::add_page(int s, uint64_t va, int size, bool allow_bad) {
  const Space &sp = spaces[s];
  uint64_t ppn = random_ppn(size);
  uint64_t flags = random_flags();
  Page p;
  p.va = va;
  p.size = size;
  p.space = s;
  bool bad = allow_bad && h.rng.chance(0.12);
  if (bad) {
    p.good = false;
    switch (h.rng.next() % 8) {
      case 0: flags &= ~kPteV; break;
      case 1: flags = (flags & ~(kPteR | kPteX)) | kPteW; break;
      case 2: flags |= 1ull << h.rng.range(54, 60); break;
      case 3: flags |= 1ull << h.rng.range(61, 62); break;
      case 4:
        if (size == Size4K) {
          flags = kPteV;
        } else if (size >= Size2M) {
          ppn |= 1;
        } else {
          flags |= kPteX;
          p.good = true;
        }
        break;
      case 5:
        // a stray N bit must not form a valid napot encoding by chance, because a napot
        // group whose ptes differ may be translated from any of them
        if (size != Size64K) {
          flags |= kPteN;
          if (size == Size4K) ppn = (ppn & ~0xfull) | 0x3;
        } else {
          p.good = true;
        }
        break;
      default: p.good = true; break;
    }
  }
  p.leaf_addr = tables.map(sp, va, size, ppn, flags);
  if (bad && p.good && h.rng.chance(0.5)) {
    if (size == Size64K) {
      for (int k = 0; k < 16; ++k) h.mem.set_error((p.leaf_addr & ~0x7full) + 8 * k, true);
    } else {
      h.mem.set_error(p.leaf_addr, true);
    }
    p.good = false;
  }
  pages.push_back(p);
  by_space[s].push_back(int(pages.size()) - 1);
  return p.leaf_addr;
}

void World::add_space(Mode mode, uint16_t asid, uint64_t global_table) {
  Space sp = tables.make_space(mode, asid);
  spaces.push_back(sp);
  by_space.emplace_back();
  int s = int(spaces.size()) - 1;
  Rng &r = h.rng;

  // 4 KiB pages in four 2 MiB regions, with runs of neighbours for straddles
  for (int reg = 0; reg < 4; ++reg) {
    uint64_t base = 0x100000000ull + uint64_t(reg) * 0x200000;
    std::set<uint64_t> used;
    while (used.size() < 20) {
      uint64_t idx = r.range(0, 511);
      int run = int(r.range(1, 3));
      for (int k = 0; k < run && idx + k < 512; ++k) used.insert(idx + k);
    }
    for (uint64_t idx : used) add_page(s, base + idx * 0x1000, Size4K, true);
  }

  // 64 KiB napot pages
  for (int k = 0; k < 8; ++k) add_page(s, 0x200000000ull + uint64_t(k) * 0x10000, Size64K, true);

  // 2 MiB and 1 GiB pages
  for (int k = 0; k < 6; ++k) add_page(s, 0x300000000ull + uint64_t(k) * 0x200000, Size2M, true);
  for (int k = 0; k < 3; ++k) add_page(s, 0x800000000ull + uint64_t(k) * 0x40000000, Size1G, true);

  // 512 GiB pages and the upper half
  if (mode == Mode::Sv48) {
    for (int k = 1; k < 3; ++k) add_page(s, uint64_t(k) << 39, Size512G, true);
    for (int k = 0; k < 6; ++k) add_page(s, 0xffff800000000000ull + uint64_t(k) * 0x1000, Size4K, true);
  } else {
    for (int k = 0; k < 6; ++k) add_page(s, 0xffffffc000000000ull + uint64_t(k) * 0x1000, Size4K, true);
  }

  // a region under a non-leaf pte with A set, and one whose non-leaf read errors
  uint64_t bad_nonleaf = tables.pte_addr(sp, 0x400000000ull, 1);
  for (int k = 0; k < 3; ++k) add_page(s, 0x400000000ull + uint64_t(k) * 0x1000, Size4K, false);
  tables.write(bad_nonleaf, h.mem.read(bad_nonleaf) | kPteA);
  for (int k = 0; k < 3; ++k) pages[by_space[s][by_space[s].size() - 1 - k]].good = false;
  uint64_t err_nonleaf = tables.pte_addr(sp, 0x400200000ull, 1);
  for (int k = 0; k < 3; ++k) add_page(s, 0x400200000ull + uint64_t(k) * 0x1000, Size4K, false);
  h.mem.set_error(err_nonleaf, true);
  for (int k = 0; k < 3; ++k) pages[by_space[s][by_space[s].size() - 1 - k]].good = false;

  // shared global pages, identical in every space
  tables.link(sp, kGlobalVa, 1, global_table);
  for (int k = 0; k < kGlobalPages; ++k) {
    Page p;
    p.va = kGlobalVa + uint64_t(k) * 0x1000;
    p.size = Size4K;
    p.global = true;
    p.space = s;
    p.leaf_addr = (global_table << 12) + uint64_t(k) * 8;
    pages.push_back(p);
    by_space[s].push_back(int(pages.size()) - 1);
  }
}

World::World(Harness &harness, bool with_sv48) : h(harness), tables(harness.tables) {
  with_sv48 = with_sv48 && h.model->options().sv48;
  uint64_t global_table = tables.new_table();
  for (int k = 0; k < kGlobalPages; ++k) {
    uint64_t f = kPteV | kPteR | kPteW | kPteG | kPteA | (h.rng.chance(0.5) ? kPteD : 0) |
                 (h.rng.chance(0.3) ? kPteU : 0);
    tables.write((global_table << 12) + uint64_t(k) * 8, Tables::leaf(random_ppn(Size4K), f));
  }
  add_space(Mode::Sv39, 1, global_table);
  add_space(with_sv48 ? Mode::Sv48 : Mode::Sv39, 2, global_table);
  add_space(Mode::Sv39, 3, global_table);
  if (with_sv48) add_space(Mode::Sv48, 4, global_table);
}

Context World::context_for(int s, Priv priv, bool sum, bool mxr) const {
  Context c;
  c.priv = priv;
  c.sum = sum;
  c.mxr = mxr;
  if (s < 0) {
    c.mode = Mode::Bare;
    return c;
  }
  c.mode = spaces[s].mode;
  c.asid = spaces[s].asid;
  c.root = spaces[s].root;
  return c;
}

Context World::random_context() {
  Rng &r = h.rng;
  int s = r.chance(0.08) ? -1 : int(r.range(0, spaces.size() - 1));
  Priv priv = r.chance(0.7) ? Priv::S : Priv::U;
  if (s >= 0 && r.chance(0.04)) priv = Priv::M;
  space = priv == Priv::M ? -1 : s;
  return context_for(s, priv, r.chance(0.5), r.chance(0.3));
}

uint64_t World::random_va(int s, const std::vector<int> &hot) {
  Rng &r = h.rng;
  if (s < 0) {
    uint64_t va = r.range(0, (1ull << 40) - 1);
    if (r.chance(0.02)) va |= 1ull << r.range(56, 62);
    return va;
  }
  if (r.chance(0.02)) return r.next() & ~(1ull << 63);
  if (r.chance(0.02)) return r.range(0, (1ull << 37) - 1);
  const Page &p = pages[hot[r.next() % hot.size()]];
  uint64_t bytes = page_bytes(p.size);
  uint64_t off;
  if (r.chance(0.06)) {
    uint64_t boundary = (r.range(1, bytes / 0x1000)) * 0x1000;
    off = boundary - r.range(1, 7);
  } else if (bytes > 0x100000 && r.chance(0.5)) {
    off = r.range(0, 15) * 0x1000 + r.range(0, 0xfff);
  } else {
    off = r.range(0, bytes - 1);
  }
  return p.va + off;
}

Insn World::random_insn() {
  Rng &r = h.rng;
  Insn in;
  in.store = r.chance(0.4);
  in.fof = !in.store && r.chance(0.25);
  in.size = unsigned(r.range(0, 3));
  bool align = r.chance(0.7);
  unsigned n;
  double pick = double(r.next() % 1000) / 1000;
  if (pick < 0.3) {
    n = unsigned(r.range(1, 8));
  } else if (pick < 0.85) {
    n = unsigned(r.range(9, 64));
  } else {
    n = unsigned(r.range(65, 300));
  }
  if (r.chance(0.02)) n = 0;
  std::vector<int> hot;
  if (space >= 0) {
    const auto &mine = by_space[space];
    unsigned k = unsigned(r.range(1, 8));
    for (unsigned i = 0; i < k; ++i) hot.push_back(mine[r.next() % mine.size()]);
  }
  unsigned idx = unsigned(r.range(0, 2));
  double skip = r.chance(0.5) ? 0.0 : 0.2;
  for (unsigned i = 0; i < n && idx < 512; ++i) {
    uint64_t va = random_va(space, hot);
    if (align && !r.chance(0.05)) va &= ~uint64_t(elem_bytes(in.size) - 1);
    in.elems.push_back({idx, va});
    idx += 1 + (r.chance(skip) ? unsigned(r.range(1, 3)) : 0);
  }
  in.per_beat = r.chance(0.6) ? 8 : 0;
  in.sparse_lanes = r.chance(0.3);
  in.empty_last = r.chance(0.1);
  return in;
}

Fence World::random_fence() {
  Rng &r = h.rng;
  Fence f;
  f.rs1_nz = r.chance(0.5);
  f.rs2_nz = r.chance(0.5);
  const Page &p = pages[r.next() % pages.size()];
  f.va = p.va + r.range(0, page_bytes(p.size) - 1);
  f.asid = r.chance(0.8) ? spaces[r.next() % spaces.size()].asid : uint16_t(r.range(0, 65535));
  return f;
}

void World::remap_and_fence() {
  Rng &r = h.rng;
  const Page *p = nullptr;
  for (int tries = 0; tries < 20 && !p; ++tries) {
    const Page &c = pages[r.next() % pages.size()];
    if (c.good && !c.global) p = &c;
  }
  if (!p) return;
  const Space &sp = spaces[p->space];
  uint64_t ppn = random_ppn(p->size);
  uint64_t flags = random_flags();
  if (p->size == Size64K) {
    uint64_t base = p->leaf_addr & ~(16ull * 8 - 1);
    for (int i = 0; i < 16; ++i)
      tables.write(base + 8 * i, Tables::leaf((ppn & ~0xfull) | 8, flags | kPteN));
  } else {
    tables.write(p->leaf_addr, Tables::leaf(ppn, flags));
  }
  Fence f;
  switch (r.next() % 4) {
    case 0: break;
    case 1:
      f.rs2_nz = true;
      f.asid = sp.asid;
      break;
    case 2:
      f.rs1_nz = true;
      f.va = p->va + r.range(0, page_bytes(p->size) - 1);
      break;
    default:
      f.rs1_nz = f.rs2_nz = true;
      f.va = p->va + r.range(0, page_bytes(p->size) - 1);
      f.asid = sp.asid;
      break;
  }
  h.fence(f);
}

}  // namespace tb
