#include <stdlib.h>
#include <unistd.h>

#include "verilated.h"
#include "verilated_cov.h"

// One file per process, because the harness runs every test in a child of its
// own. The name is made unique by the file system rather than by the process
// ID, which can be reused within one run.
extern "C" void kt_cover_write() {
  static bool written = false;
  if (written) return;
  written = true;
  char path[] = "coverage_pol_XXXXXX.dat";
  const int file = mkstemps(path, 4);
  if (file < 0) return;
  close(file);
  Verilated::threadContextp()->coveragep()->write(path);
}
