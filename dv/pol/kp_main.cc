#include <sys/wait.h>
#include <unistd.h>

#include <chrono>
#include <csignal>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <set>
#include <string>
#include <vector>

#include "kp_env.h"

namespace {

struct Run {
  const kp_tb::TestCase *test = nullptr;
  pid_t pid = 0;
  std::chrono::steady_clock::time_point start;
  std::string log;
};

int run_child(const kp_tb::TestCase &test, kp_tb::Options options) {
  options.test_name = test.name;
  std::printf("test %s seed %llu\n", test.name.c_str(), (unsigned long long)options.seed);
  try {
    kp_tb::Env env(options);
    test.body(env);
    env.finish();
    if (env.errors()) {
      std::printf("FAILED: %u errors\n", env.errors());
      return 1;
    }
  } catch (const kp_tb::Abort &abort) {
    std::printf("FAILED: %s\n", abort.reason.c_str());
    return 1;
  } catch (const std::exception &exception) {
    std::printf("FAILED: %s\n", exception.what());
    return 1;
  }
  std::printf("PASSED\n");
  return 0;
}

}  // namespace

int main(int argc, char **argv) {
  kp_tb::Options options;
  unsigned jobs = 1;
  unsigned time_limit = 1800;
  bool list = false;
  std::vector<std::string> wanted;
  for (int i = 1; i < argc; ++i) {
    const std::string argument = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        std::printf("missing value after %s\n", argument.c_str());
        std::exit(2);
      }
      return argv[++i];
    };
    if (argument == "--seed")
      options.seed = std::stoull(value());
    else if (argument == "--out-dir")
      options.out_dir = value();
    else if (argument == "--jobs")
      jobs = unsigned(std::max(1, std::stoi(value())));
    else if (argument == "--time-limit")
      time_limit = unsigned(std::stoul(value()));
    else if (argument == "--list")
      list = true;
    else if (argument.rfind("+", 0) == 0)
      continue;
    else if (argument.rfind("-", 0) == 0) {
      std::printf("usage: tb_pol [--seed N] [--out-dir DIR] [--jobs N] [--time-limit S] [--list] TEST|GROUP|all ...\n");
      return 2;
    } else
      wanted.push_back(argument);
  }

  // SELECTION
  const std::vector<kp_tb::TestCase> &tests = kp_tb::registry();
  if (list) {
    for (const kp_tb::TestCase &test : tests) std::printf("%-32s %s\n", test.name.c_str(), test.group.c_str());
    return 0;
  }
  if (wanted.empty()) wanted.push_back("all");
  std::vector<const kp_tb::TestCase *> selected;
  std::set<std::string> seen;
  for (const std::string &name : wanted) {
    bool matched = false;
    for (const kp_tb::TestCase &test : tests) {
      const bool in_all = name == "all" && test.group != "targets" && test.group != "accuracy";
      if (in_all || test.name == name || test.group == name) {
        matched = true;
        if (seen.insert(test.name).second) selected.push_back(&test);
      }
    }
    if (!matched) {
      std::printf("unknown test or group: %s\n", name.c_str());
      return 2;
    }
  }

  // RUN: one child per test
  std::vector<Run> running;
  std::vector<std::string> figures;
  size_t next = 0;
  unsigned passed = 0, failed = 0;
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
      const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - run.start).count();
      const bool ok = WIFEXITED(status) && WEXITSTATUS(status) == 0;
      std::ifstream log(run.log);
      std::string line, summary;
      std::vector<std::string> errors;
      while (std::getline(log, line)) {
        if (line.rfind("figure: ", 0) == 0) figures.push_back(run.test->name + ": " + line.substr(8));
        if (line.rfind("summary: ", 0) == 0) summary = line.substr(9);
        if ((line.rfind("ERROR", 0) == 0 || line.rfind("FAILED", 0) == 0 || line.find("%Error") != std::string::npos) &&
            errors.size() < 12)
          errors.push_back(line);
      }
      if (ok) {
        ++passed;
        std::printf("PASS %-32s %7.1f s  %s\n", run.test->name.c_str(), seconds, summary.c_str());
      } else {
        ++failed;
        std::printf("FAIL %-32s %7.1f s  %s (log %s)\n", run.test->name.c_str(), seconds, summary.c_str(),
                    run.log.c_str());
        for (const std::string &error : errors) std::printf("     %s\n", error.c_str());
        if (WIFSIGNALED(status) && WTERMSIG(status) == SIGALRM)
          std::printf("     ended by the %u s time limit\n", time_limit);
        else if (WIFSIGNALED(status))
          std::printf("     ended by signal %d\n", WTERMSIG(status));
      }
      std::fflush(stdout);
      break;
    }
  }
  if (!figures.empty()) {
    std::printf("measured figures:\n");
    for (const std::string &figure : figures) std::printf("  %s\n", figure.c_str());
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
