#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "sys_harness.h"
#include "verilated.h"

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--replay") && i + 1 < argc) {
      bool ok = lsys::replay_file(argv[i + 1]);
      std::printf("%s replay %s\n", ok ? "PASS" : "FAIL", argv[i + 1]);
      return ok ? 0 : 1;
    }
    if (!std::strcmp(argv[i], "--seed") && i + 1 < argc) {
      seed = std::strtoull(argv[++i], nullptr, 0);
    } else if (argv[i][0] != '+' && test.empty()) {
      test = argv[i];
    }
  }
  if (test == "list" || test.empty()) {
    for (const auto &t : lsys::registry()) std::printf("%s\n", t.name.c_str());
    return test.empty() ? 2 : 0;
  }
  for (const auto &t : lsys::registry()) {
    if (t.name != test) continue;
    bool ok = t.fn(seed);
    std::printf("%s %s seed %llu\n", ok ? "PASS" : "FAIL", test.c_str(), (unsigned long long)seed);
    return ok ? 0 : 1;
  }
  std::printf("no test named %s\n", test.c_str());
  return 2;
}
