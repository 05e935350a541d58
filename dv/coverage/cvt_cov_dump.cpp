#include <unistd.h>

#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// one file per model, because a test may build several models in one process
extern "C" void cvt_cov_write() {
  static int models = 0;
  const char *dir = std::getenv("CVT_COV_DIR");
  std::string file = std::string(dir ? dir : ".") + "/" + std::to_string(getpid()) + "_" +
                     std::to_string(models++) + ".dat";
  auto *scope = static_cast<const VerilatedScope *>(svGetScope());
  scope->contextp()->coveragep()->write(file);
}
