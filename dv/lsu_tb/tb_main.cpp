#include <cstdio>
#include <cstdlib>
#include <string>

#include "tb.h"
#include "verilated.h"

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a == "--seed" && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (a[0] != '+' && a[0] != '-') {
      test = a;
    }
  }

  if (test.empty() || test == "list") {
    for (const auto &t : ltb::registry()) std::printf("%-32s %s\n", t.name.c_str(), t.about.c_str());
    return test.empty() ? 1 : 0;
  }

  for (const auto &t : ltb::registry()) {
    if (t.name != test) continue;
    bool pass = t.fn(seed);
    std::printf("%s %s (seed %llu)\n", pass ? "PASS" : "FAIL", test.c_str(), static_cast<unsigned long long>(seed));
    return pass ? 0 : 1;
  }
  std::printf("FAIL unknown test %s\n", test.c_str());
  return 2;
}
