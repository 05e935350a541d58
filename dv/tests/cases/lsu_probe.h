#pragma once

#include <stdint.h>

#define PTE_V (1ull << 0)
#define PTE_R (1ull << 1)
#define PTE_W (1ull << 2)
#define PTE_X (1ull << 3)
#define PTE_U (1ull << 4)
#define PTE_A (1ull << 6)
#define PTE_D (1ull << 7)
#define PTE_RW (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define PTE_RO (PTE_V | PTE_R | PTE_A)

enum { UNIT = 0, STRIDED = 1, IDX_UNORD = 2, IDX_ORD = 3 };
enum { PLAIN = 0, WHOLE = 1, MASK = 2 };

// privilege of the probe's accesses: S with SUM clear, S with SUM set, or U
enum { SUPER = 0, SUPER_SUM = 1, USER = 2 };

// what the log reader needs once: the context, the page map and the memory windows
typedef struct {
  uint64_t satp;
  uint64_t dump;
  uint64_t regions, windows, denies;
  uint64_t region[8][2];
  uint64_t window[8][2];
  uint64_t deny[8][2];
} layout_t;

extern uint64_t pt_pool[];
extern uint64_t pt_pool_end[];
extern uint8_t scratch[];
extern char user_slot[];

extern volatile layout_t layout;
extern unsigned probe_mode;
extern uint64_t (*index_pick)(uint64_t base, unsigned index_bytes, unsigned element_bytes);

uint64_t rnd(void);
uint64_t *pt_alloc(void);
void map(uint64_t *root, uint64_t va, uint64_t pa, uint64_t flags, int level);
void enable_sv39(uint64_t *root, unsigned asid);

void add_region(uint64_t va, uint64_t pages);
void add_window(uint64_t pa, uint64_t bytes);
void add_deny(uint64_t pa, uint64_t bytes);
void fill_windows(void);
void dump_windows(void);

void run(unsigned form, unsigned kind, unsigned store, unsigned fof, unsigned nf, unsigned sew, unsigned lmul,
         unsigned idx_eew, unsigned masked, unsigned vl, unsigned vstart, uint64_t base, uint64_t stride);
