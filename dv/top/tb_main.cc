#include <arpa/inet.h>

#include <cstdio>
#include <string>
#include <vector>

#include "tb_env.h"

namespace {

const char kUsage[] =
    "usage: tb_top [--seed N] [--pcap-dir DIR] [--out-dir DIR] [--jobs N] [--time-limit S] [--error-limit N] "
    "[--list] [--figures] TEST|GROUP|all ...\n"
    "       tb_top --parse PCAP [--key-v6]\n";

// Parsed keys of a trace, one line a frame, for the tshark cross-check
int print_keys(const std::string &path, bool port_mode, bool key_v6) {
  const std::vector<tb::Frame> frames = tb::read_pcap(path);
  for (size_t i = 0; i < frames.size(); ++i) {
    const kt::Parsed p = kt::Model::parse_only(frames[i].bytes, frames[i].port, port_mode, key_v6);
    char source[INET6_ADDRSTRLEN] = "-";
    char destination[INET6_ADDRSTRLEN] = "-";
    if (p.ip4) {
      inet_ntop(AF_INET, p.source.data() + 12, source, sizeof source);
      inet_ntop(AF_INET, p.destination.data() + 12, destination, sizeof destination);
    } else if (p.ip6) {
      inet_ntop(AF_INET6, p.source.data(), source, sizeof source);
      inet_ntop(AF_INET6, p.destination.data(), destination, sizeof destination);
    }
    std::printf("%zu keyed=%d no_l4=%d parse_error=%d proto=%u src=%s dst=%s sport=%u dport=%u set=%u tag=%u\n",
                i + 1, p.keyed, p.no_l4, p.parse_error, p.protocol, source, destination, p.sport, p.dport, p.set,
                p.tag);
  }
  return 0;
}

}  // namespace

int main(int argc, char **argv) {
  harness::RunOptions run;
  tb::Options options;
  bool key_v6 = false;
  std::string parse_path;
  const bool parsed = harness::parse_options(
      argc, argv, kUsage, run, [&](const std::string &argument, const std::function<std::string()> &value) {
        if (argument == "--pcap-dir") {
          options.pcap_dir = value();
        } else if (argument == "--parse") {
          parse_path = value();
        } else if (argument == "--key-v6") {
          key_v6 = true;
        } else {
          return false;
        }
        return true;
      });
  if (!parsed) return 2;
  if (!parse_path.empty()) return print_keys(parse_path, false, key_v6);

  options.seed = run.seed;
  options.out_dir = run.out_dir;
  options.error_limit = run.error_limit;
  return harness::run_tests<tb::Env>(tb::registry(), run, options, {}, [](tb::Env &env) {
    env.write_coverage(env.options().out_dir + "/coverage_" + env.options().test_name + ".dat");
  });
}
