#include <cstdio>
#include <string>

#include "ka_env.h"

int main(int argc, char **argv) {
  harness::RunOptions run;
  ka_tb::Options options;
  const auto extra = [&](const std::string &argument, const std::function<std::string()> &value) {
    if (argument != "--pcap-dir") return false;
    options.pcap_dir = value();
    return true;
  };
  if (!harness::parse_options(argc, argv,
                              "usage: tb_acl [--seed N] [--pcap-dir DIR] [--out-dir DIR] [--jobs N] [--time-limit S] "
                              "[--error-limit N] [--list] [--figures] TEST|GROUP|all ...\n",
                              run, extra))
    return 2;

  // The target group runs only when named
  options.seed = run.seed;
  options.out_dir = run.out_dir;
  options.error_limit = run.error_limit;
  return harness::run_tests<ka_tb::Env>(ka_tb::registry(), run, options, {"targets"});
}
