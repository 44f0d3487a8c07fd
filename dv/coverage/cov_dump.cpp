#include <cstdlib>

#include "verilated.h"
#include "verilated_cov.h"

// the run's counts go to the file that IDL_COV_FILE names, so that runs in parallel never share one
extern "C" void idl_cov_write() {
  const char* path = std::getenv("IDL_COV_FILE");
  Verilated::threadContextp()->coveragep()->write(path && *path ? path : "coverage.dat");
}
