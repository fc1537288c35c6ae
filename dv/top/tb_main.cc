#include <arpa/inet.h>
#include <sys/wait.h>
#include <unistd.h>

#include <chrono>
#include <csignal>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "tb_env.h"

namespace {

struct Run {
  const tb::TestCase *test = nullptr;
  pid_t pid = 0;
  std::chrono::steady_clock::time_point start;
  std::string log;
};

void usage() {
  std::printf(
      "usage: tb_top [--seed N] [--pcap-dir DIR] [--out-dir DIR] [--jobs N] [--time-limit S] [--error-limit N] [--list] [--figures] "
      "TEST|GROUP|all ...\n"
      "       tb_top --parse PCAP [--key-v6]\n");
}

// Runs in the child: one test on a fresh simulator and model
int run_child(const tb::TestCase &test, tb::Options options) {
  options.test_name = test.name;
  std::printf("test %s seed %llu\n", test.name.c_str(), (unsigned long long)options.seed);
  std::fflush(stdout);
  try {
    tb::Env env(options);
    test.body(env);
    env.finish();
    env.write_coverage(options.out_dir + "/coverage_" + test.name + ".dat");
    if (env.errors()) {
      std::printf("FAILED: %u errors\n", env.errors());
      return 1;
    }
  } catch (const tb::Abort &abort) {
    std::printf("FAILED: %s\n", abort.reason.c_str());
    return 1;
  } catch (const std::exception &exception) {
    std::printf("FAILED: %s\n", exception.what());
    return 1;
  }
  std::printf("PASSED\n");
  return 0;
}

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

std::vector<std::string> read_lines(const std::string &path) {
  std::vector<std::string> lines;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) lines.push_back(line);
  return lines;
}

}  // namespace

int main(int argc, char **argv) {
  tb::Options options;
  unsigned jobs = 1;
  bool list = false;
  bool figures = false;
  bool key_v6 = false;
  unsigned time_limit = 1800;  // seconds a test may run
  std::string parse_path;
  std::vector<std::string> wanted;

  // OPTIONS
  for (int i = 1; i < argc; ++i) {
    const std::string argument = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        usage();
        std::exit(2);
      }
      return argv[++i];
    };
    if (argument == "--seed") {
      options.seed = std::stoull(value());
    } else if (argument == "--pcap-dir") {
      options.pcap_dir = value();
    } else if (argument == "--out-dir") {
      options.out_dir = value();
    } else if (argument == "--error-limit") {
      options.error_limit = unsigned(std::stoul(value()));
    } else if (argument == "--time-limit") {
      time_limit = unsigned(std::stoul(value()));
    } else if (argument == "--jobs") {
      jobs = unsigned(std::max(1, std::stoi(value())));
    } else if (argument == "--list") {
      list = true;
    } else if (argument == "--figures") {
      figures = true;
    } else if (argument == "--parse") {
      parse_path = value();
    } else if (argument == "--key-v6") {
      key_v6 = true;
    } else if (argument.rfind("+", 0) == 0) {
      // simulator plusargs are taken by the context of each test
    } else if (argument.rfind("-", 0) == 0) {
      usage();
      return 2;
    } else {
      wanted.push_back(argument);
    }
  }

  if (!parse_path.empty()) return print_keys(parse_path, false, key_v6);

  // SELECTION: test names, group names or all, in registry order
  const std::vector<tb::TestCase> &tests = tb::registry();
  if (list) {
    for (const tb::TestCase &test : tests) std::printf("%-28s %s\n", test.name.c_str(), test.group.c_str());
    return 0;
  }
  if (wanted.empty()) wanted.push_back("all");
  std::vector<const tb::TestCase *> selected;
  std::set<std::string> seen;
  for (const std::string &name : wanted) {
    bool matched = false;
    for (const tb::TestCase &test : tests) {
      if (name == "all" || test.name == name || test.group == name) {
        matched = true;
        if (seen.insert(test.name).second) selected.push_back(&test);
      }
    }
    if (!matched) {
      std::printf("unknown test or group: %s\n", name.c_str());
      return 2;
    }
  }

  // RUN: one child process per test, so an assertion abort or a hang ends one test only
  std::fflush(stdout);
  std::vector<Run> running;
  std::map<std::string, bool> results;
  std::vector<std::string> order;
  size_t next = 0;
  unsigned passed = 0;
  unsigned failed = 0;
  std::vector<std::string> figure_lines;
  while (next < selected.size() || !running.empty()) {
    while (next < selected.size() && running.size() < jobs) {
      Run run;
      run.test = selected[next++];
      run.log = options.out_dir + "/" + run.test->name + ".log";
      run.start = std::chrono::steady_clock::now();
      std::fflush(stdout);
      const pid_t pid = fork();
      if (pid == 0) {
        alarm(time_limit);
        if (!std::freopen(run.log.c_str(), "w", stdout)) std::_Exit(3);
        dup2(fileno(stdout), fileno(stderr));
        setvbuf(stdout, nullptr, _IOLBF, 0);
        const int code = run_child(*run.test, options);
        std::fflush(stdout);
        std::_Exit(code);
      }
      run.pid = pid;
      running.push_back(run);
    }

    int status = 0;
    const pid_t done = wait(&status);
    for (size_t i = 0; i < running.size(); ++i) {
      if (running[i].pid != done) continue;
      const Run run = running[i];
      running.erase(running.begin() + long(i));
      const double seconds =
          std::chrono::duration<double>(std::chrono::steady_clock::now() - run.start).count();
      const bool ok = WIFEXITED(status) && WEXITSTATUS(status) == 0;
      const std::vector<std::string> lines = read_lines(run.log);
      std::string summary;
      for (const std::string &line : lines) {
        if (line.rfind("figure: ", 0) == 0) figure_lines.push_back(line.substr(8));
        if (line.rfind("summary: ", 0) == 0) summary = line.substr(9);
      }
      if (ok) {
        ++passed;
        std::printf("PASS %-28s %6.1f s  %s\n", run.test->name.c_str(), seconds, summary.c_str());
      } else {
        ++failed;
        std::printf("FAIL %-28s %6.1f s  %s (log %s)\n", run.test->name.c_str(), seconds, summary.c_str(),
                    run.log.c_str());
        size_t shown = 0;
        for (const std::string &line : lines) {
          if (line.rfind("ERROR", 0) == 0 || line.rfind("FAILED", 0) == 0 || line.find("%Error") != std::string::npos) {
            std::printf("     %s\n", line.c_str());
            if (++shown == 12) break;
          }
        }
        if (WIFSIGNALED(status) && WTERMSIG(status) == SIGALRM)
          std::printf("     ended by the %u s time limit\n", time_limit);
        else if (!WIFEXITED(status))
          std::printf("     ended by signal %d\n", WTERMSIG(status));
      }
      std::fflush(stdout);
      break;
    }
  }

  if (figures || !figure_lines.empty()) {
    std::printf("measured figures:\n");
    for (const std::string &line : figure_lines) std::printf("  %s\n", line.c_str());
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
