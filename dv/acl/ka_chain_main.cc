#include <cstdio>
#include <string>

#include "kp_env.h"

namespace ka_chain {
extern std::string pcap_dir;
}

int main(int argc, char **argv) {
  harness::RunOptions run;
  const auto extra = [&](const std::string &argument, const std::function<std::string()> &value) {
    if (argument != "--pcap-dir") return false;
    ka_chain::pcap_dir = value();
    return true;
  };
  if (!harness::parse_options(argc, argv,
                              "usage: tb_acl_chain [--seed N] [--pcap-dir DIR] [--out-dir DIR] [--jobs N] "
                              "[--time-limit S] [--error-limit N] [--list] [--figures] TEST|GROUP|all ...\n",
                              run, extra))
    return 2;

  kp_tb::Options options;
  options.seed = run.seed;
  options.out_dir = run.out_dir;
  options.error_limit = run.error_limit;
  return harness::run_tests<kp_tb::Env>(kp_tb::registry(), run, options, {});
}
