#pragma once

#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// one file per model in WDW_COVERAGE_DIR, named by process and by model order, so that neither
// runs nor the models of one testbench (dv/unit/sched builds one per case) overwrite each other
inline void wdw_coverage_write(VerilatedContext* context, const char* model) {
  static int models = 0;
  const char* dir = std::getenv("WDW_COVERAGE_DIR");
  if (!dir || !*dir) return;
  std::string name = std::string(dir) + "/" + model + "." + std::to_string(getpid()) + "." +
                     std::to_string(models++) + ".dat";
  context->coveragep()->write(name);
}
