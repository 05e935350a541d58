#pragma once

#include "sys_harness.h"

namespace lsys {

// sv39 data regions for the tests
constexpr uint64_t kTargetVa = 0x10000000ull;
constexpr uint64_t kRandomVa = 0x40000000ull;
constexpr uint64_t kFrameBase = 0x100000ull;

cvtm::Context sv39_context(const System &s, uint16_t asid, uint64_t root);
std::vector<uint64_t> map_region(System &s, uint64_t va, unsigned pages, uint64_t flags = kRw);
void start(System &s, uint16_t asid = 1);

lsum::Operands random_operands(Rng &r);
lsum::Instr unit(bool store, unsigned eew, unsigned emul, unsigned evl, uint64_t base, unsigned nf = 1);

}  // namespace lsys
