#include "harness.h"

#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <chrono>
#include <csignal>
#include <cstdarg>
#include <cstdlib>
#include <fstream>

#include "verilated.h"

namespace harness {

namespace {

constexpr double kWireBitsPerCycle = 100e9 / 480e6;
constexpr unsigned kWireOverheadBytes = 24;  // preamble, start, gap and FCS
constexpr size_t kMinFrameBytes = 60;
constexpr size_t kErrorLinesShown = 12;

uint64_t hash_name(const std::string &name) {
  uint64_t hash = 1469598103934665603ull;
  for (char c : name) hash = (hash ^ uint8_t(c)) * 1099511628211ull;
  return hash;
}

struct Run {
  size_t index = 0;
  pid_t pid = 0;
  std::chrono::steady_clock::time_point start;
  std::string log;
};

bool starts_with(const std::string &text, const char *prefix) { return text.rfind(prefix, 0) == 0; }

}  // namespace

uint64_t test_seed(uint64_t seed, const std::string &test_name) {
  return seed * 0x9E3779B97F4A7C15ull ^ hash_name(test_name);
}

std::unique_ptr<VerilatedContext> new_context(std::mt19937_64 &rng) {
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->randSeed(int(rng() & 0x7FFFFFFF));
  context->fatalOnError(true);
  return context;
}

bool ready_now(const Ready &ready, uint64_t cycle, std::mt19937_64 &rng) {
  switch (ready.kind) {
    case Ready::Kind::always:
      return true;
    case Ready::Kind::never:
      return false;
    case Ready::Kind::random:
      return std::uniform_real_distribution<double>(0, 1)(rng) < ready.probability;
    case Ready::Kind::stalls: {
      const uint64_t period = uint64_t(ready.on) + ready.off;
      return period == 0 || (cycle % period) < ready.on;
    }
    case Ready::Kind::custom:
      return ready.custom(cycle);
  }
  return true;
}

double wire_cycles(size_t frame_bytes) {
  const size_t bytes = std::max(frame_bytes, kMinFrameBytes) + kWireOverheadBytes;
  return double(bytes * 8) / kWireBitsPerCycle;
}

// LOG
namespace {

std::string format_list(const char *format, va_list args) {
  char buffer[1024];
  std::vsnprintf(buffer, sizeof buffer, format, args);
  return buffer;
}

}  // namespace

void Log::error(const char *format, ...) {
  va_list args;
  va_start(args, format);
  const std::string text = format_list(format, args);
  va_end(args);
  count_error(text);
}

void Log::note(const char *format, ...) {
  va_list args;
  va_start(args, format);
  const std::string text = format_list(format, args);
  va_end(args);
  std::printf("note cycle %llu: %s\n", (unsigned long long)cycle_, text.c_str());
}

bool Log::expect(bool condition, const char *format, ...) {
  if (condition) return true;
  va_list args;
  va_start(args, format);
  const std::string text = format_list(format, args);
  va_end(args);
  count_error(text);
  return false;
}

void Log::count_error(const std::string &text) {
  ++errors_;
  if (errors_ <= error_limit_) {
    std::printf("ERROR cycle %llu: %s\n", (unsigned long long)cycle_, text.c_str());
  } else if (errors_ == error_limit_ + 1) {
    std::printf("ERROR further errors are counted, not printed\n");
  }
}

// OPTIONS
bool parse_options(int argc, char **argv, const char *usage, RunOptions &options, const ExtraOption &extra) {
  for (int i = 1; i < argc; ++i) {
    const std::string argument = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) {
        std::printf("missing value after %s\n%s", argument.c_str(), usage);
        std::exit(2);
      }
      return argv[++i];
    };
    if (argument == "--seed") {
      options.seed = std::stoull(value());
    } else if (argument == "--out-dir") {
      options.out_dir = value();
    } else if (argument == "--error-limit") {
      options.error_limit = unsigned(std::stoul(value()));
    } else if (argument == "--time-limit") {
      options.time_limit = unsigned(std::stoul(value()));
    } else if (argument == "--jobs") {
      options.jobs = unsigned(std::max(1, std::stoi(value())));
    } else if (argument == "--list") {
      options.list = true;
    } else if (argument == "--figures") {
      options.figures = true;
    } else if (starts_with(argument, "+")) {
      // simulator plusargs are taken by the context of each test
    } else if (starts_with(argument, "-")) {
      if (!extra || !extra(argument, value)) {
        std::printf("%s", usage);
        return false;
      }
    } else {
      options.wanted.push_back(argument);
    }
  }
  return true;
}

// RUNNER
int run_listed(const std::vector<Listing> &tests, const RunOptions &options,
               const std::set<std::string> &left_out, const std::function<int(size_t)> &child) {
  if (options.list) {
    for (const Listing &test : tests) std::printf("%-32s %s\n", test.name.c_str(), test.group.c_str());
    return 0;
  }

  // SELECTION
  std::vector<std::string> wanted = options.wanted;
  if (wanted.empty()) wanted.push_back("all");
  std::vector<size_t> selected;
  std::set<std::string> seen;
  for (const std::string &name : wanted) {
    bool matched = false;
    for (size_t index = 0; index < tests.size(); ++index) {
      const Listing &test = tests[index];
      const bool in_all = name == "all" && left_out.count(test.group) == 0;
      if (in_all || test.name == name || test.group == name) {
        matched = true;
        if (seen.insert(test.name).second) selected.push_back(index);
      }
    }
    if (!matched) {
      std::printf("unknown test or group: %s\n", name.c_str());
      return 2;
    }
  }

  // RUN
  std::vector<Run> running;
  std::vector<std::string> figures;
  size_t next = 0;
  unsigned passed = 0;
  unsigned failed = 0;
  while (next < selected.size() || !running.empty()) {
    while (next < selected.size() && running.size() < options.jobs) {
      Run run;
      run.index = selected[next++];
      run.log = options.out_dir + "/" + tests[run.index].name + ".log";
      run.start = std::chrono::steady_clock::now();
      std::fflush(stdout);
      const pid_t pid = fork();
      if (pid == 0) {
        alarm(options.time_limit);
        if (!std::freopen(run.log.c_str(), "w", stdout)) std::_Exit(3);
        dup2(fileno(stdout), fileno(stderr));
        setvbuf(stdout, nullptr, _IOLBF, 0);
        const int code = child(run.index);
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
      const std::string &name = tests[run.index].name;
      const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - run.start).count();
      const bool ok = WIFEXITED(status) && WEXITSTATUS(status) == 0;

      // Figures, the summary and the first errors from the test's log
      std::ifstream log(run.log);
      std::string line;
      std::string summary;
      std::vector<std::string> errors;
      while (std::getline(log, line)) {
        if (starts_with(line, "figure: ")) figures.push_back(line.substr(8));
        if (starts_with(line, "summary: ")) summary = line.substr(9);
        const bool error_line =
            starts_with(line, "ERROR") || starts_with(line, "FAILED") || line.find("%Error") != std::string::npos;
        if (error_line && errors.size() < kErrorLinesShown) errors.push_back(line);
      }

      if (ok) {
        ++passed;
        std::printf("PASS %-32s %7.1f s  %s\n", name.c_str(), seconds, summary.c_str());
      } else {
        ++failed;
        std::printf("FAIL %-32s %7.1f s  %s (log %s)\n", name.c_str(), seconds, summary.c_str(), run.log.c_str());
        for (const std::string &error : errors) std::printf("     %s\n", error.c_str());
        if (WIFSIGNALED(status) && WTERMSIG(status) == SIGALRM)
          std::printf("     ended by the %u s time limit\n", options.time_limit);
        else if (WIFSIGNALED(status))
          std::printf("     ended by signal %d\n", WTERMSIG(status));
      }
      std::fflush(stdout);
      break;
    }
  }

  if (options.figures || !figures.empty()) {
    std::printf("measured figures:\n");
    for (const std::string &figure : figures) std::printf("  %s\n", figure.c_str());
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}

}  // namespace harness
