#pragma once

#include <cstdint>
#include <cstdlib>
#include <cstring>
#include <string>

// Plusargs of a unit bench: +seed=N, and +scenario=NAME to run one scenario
struct BenchArgs {
  uint64_t seed = 1;
  std::string only;  // empty for every scenario
};

inline BenchArgs bench_args(int argc, char **argv) {
  BenchArgs args;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) args.seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strncmp(argv[i], "+scenario=", 10) == 0) args.only = argv[i] + 10;
  }
  return args;
}
