#ifndef VM_H
#define VM_H

#include <stdint.h>

#define PTE_V (1ull << 0)
#define PTE_R (1ull << 1)
#define PTE_W (1ull << 2)
#define PTE_X (1ull << 3)
#define PTE_U (1ull << 4)
#define PTE_G (1ull << 5)
#define PTE_A (1ull << 6)
#define PTE_D (1ull << 7)
#define PTE_N (1ull << 63)
#define PTE_RSVD54 (1ull << 54)
#define PTE_PBMT_IO (2ull << 61)

#define PTE_RW (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define PTE_RO (PTE_V | PTE_R | PTE_A)

#define SATP_BARE 0ull
#define SATP_SV39 8ull
#define SATP_SV48 9ull

#define PRIV_U 0
#define PRIV_S 1
#define PRIV_M 3

#define PAGE_4K 0
#define PAGE_2M 1
#define PAGE_1G 2
#define PAGE_512G 3

#define MAX_ELEMS 64

enum probe_op { OP_LUXEI, OP_LOXEI, OP_SUXEI, OP_SOXEI };

extern uint8_t scratch[];

typedef struct {
  uint64_t *root;
  int levels;
  uint64_t asid;
} space_t;

void pt_reset(void);
space_t space_new(int levels, uint64_t asid, int user_code);
void map(space_t *space, uint64_t va, uint64_t pa, int level, uint64_t flags);
void map_napot(space_t *space, uint64_t va, uint64_t pa, uint64_t flags);
void set_pte(space_t *space, uint64_t va, int level, uint64_t pte);
uint64_t satp_of(const space_t *space);

void use_space(const space_t *space, int priv, int sum, int mxr);
void use_bare(int priv);

void gather(int op, unsigned size, unsigned count, uint64_t base, const uint64_t *offsets);
void fof(unsigned size, unsigned count, uint64_t base);

uint64_t pa_of(const void *pointer);

#endif
