// One coverage file per harness model, named by process and model count.
#include <unistd.h>

#include <cstdlib>
#include <string>

#include "Vcmb_tb_top__Dpi.h"
#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// A test builds a new model, with its own context, for every case, so the
// counts are written from the context of the scope that finishes. A program
// started by hand, without CMB_COVERAGE_DIR, writes none.
void cmb_cov_write() {
  static int written = 0;
  const char* dir = std::getenv("CMB_COVERAGE_DIR");
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  if (!dir || !scope) return;
  const std::string name = std::string(dir) + "/cov_" + std::to_string(getpid()) + "_" +
                           std::to_string(written++) + ".dat";
  scope->contextp()->coveragep()->write(name);
}

void cmb_cov_zero() {
  const auto* scope = static_cast<const VerilatedScope*>(svGetScope());
  if (scope) scope->contextp()->coveragep()->zero();
}
