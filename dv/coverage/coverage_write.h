#pragma once

#include <unistd.h>

#include <cstdlib>
#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// one file per process in WDW_COVERAGE_DIR, so that runs never overwrite each other
inline void wdw_coverage_write(VerilatedContext* context, const char* model) {
  const char* dir = std::getenv("WDW_COVERAGE_DIR");
  if (!dir || !*dir) return;
  std::string name = std::string(dir) + "/" + model + "." + std::to_string(getpid()) + ".dat";
  context->coveragep()->write(name);
}
