#include <cstdio>
#include <string>

#include "kp_env.h"

int main(int argc, char **argv) {
  harness::RunOptions run;
  if (!harness::parse_options(argc, argv,
                              "usage: tb_pol [--seed N] [--out-dir DIR] [--jobs N] [--time-limit S] [--error-limit N] "
                              "[--list] [--figures] TEST|GROUP|all ...\n",
                              run, nullptr))
    return 2;

  // The target and accuracy groups run only when named
  kp_tb::Options options;
  options.seed = run.seed;
  options.out_dir = run.out_dir;
  options.error_limit = run.error_limit;
  return harness::run_tests<kp_tb::Env>(kp_tb::registry(), run, options, {"targets", "accuracy"});
}
