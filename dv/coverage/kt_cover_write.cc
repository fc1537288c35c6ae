#include <unistd.h>

#include <string>

#include "verilated.h"
#include "verilated_cov.h"

// One file per process, because the harness runs every test in a child of its own
extern "C" void kt_cover_write() {
  static bool written = false;
  if (written) return;
  written = true;
  const std::string path = "coverage_pol_" + std::to_string(getpid()) + ".dat";
  Verilated::threadContextp()->coveragep()->write(path);
}
