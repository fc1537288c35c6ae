#pragma once

#include <array>
#include <cstdint>
#include <cstdio>
#include <exception>
#include <functional>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

class VerilatedContext;

namespace harness {

// Test failure that ends the test at once (watchdog, broken stimulus)
struct Abort {
  std::string reason;
};

// Generator seed of one test: the run's seed mixed with the test's name
uint64_t test_seed(uint64_t seed, const std::string &test_name);

// Simulator context whose random initial state is drawn from the test's generator
std::unique_ptr<VerilatedContext> new_context(std::mt19937_64 &rng);

// Steps env until predicate holds. A timeout is a test error and returns false.
template <class Env>
bool wait_until(Env &env, const std::function<bool()> &predicate, uint64_t timeout, const std::string &what) {
  const uint64_t end = env.cycle() + timeout;
  while (!predicate()) {
    if (env.cycle() >= end) {
      env.error("timed out after %llu cycles waiting for %s", (unsigned long long)timeout, what.c_str());
      return false;
    }
    env.step();
  }
  return true;
}

// READY PATTERNS OF THE OUTPUT SINKS
struct Ready {
  enum class Kind { always, never, random, stalls, custom } kind = Kind::always;
  double probability = 1.0;  // random: chance of ready in a cycle
  unsigned on = 0;           // stalls: cycles ready, then cycles held low
  unsigned off = 0;
  std::function<bool(uint64_t)> custom;

  static Ready always() { return {}; }
  static Ready never() { return {Kind::never}; }
  static Ready random(double probability) { return {Kind::random, probability}; }
  static Ready stalls(unsigned on, unsigned off) { return {Kind::stalls, 1.0, on, off}; }
  static Ready by(std::function<bool(uint64_t)> function) {
    Ready ready{Kind::custom};
    ready.custom = std::move(function);
    return ready;
  }
};

// Draws from rng only for the random pattern
bool ready_now(const Ready &ready, uint64_t cycle, std::mt19937_64 &rng);

// PWDATA of a read past its setup phase. APB4 leaves PWDATA free on reads, so
// it changes in every access and wait cycle, without drawing from the random
// stream so that a seed replays the same traffic.
inline uint32_t read_pwdata(uint32_t setup_pwdata, uint64_t cycle) {
  return setup_pwdata ^ uint32_t((cycle * 0x9E3779B97F4A7C15ull) >> 32);
}

// AXI4-STREAM BEATS OF 32 BYTES
// Cycles at 480 MHz that a frame holds a 100 Gb/s wire, with 20 bytes of
// preamble and gap and 4 of FCS, and 60 bytes at the least
double wire_cycles(size_t frame_bytes);

// Data words of one beat, byte 0 in the low lane. Lanes past the end of the
// frame take junk(), called in lane order.
template <class Junk>
void beat_words(const std::vector<uint8_t> &bytes, unsigned beat, Junk &&junk, std::array<uint32_t, 8> &words) {
  const size_t base = size_t(beat) * 32;
  for (unsigned word = 0; word < 8; ++word) {
    uint32_t value = 0;
    for (unsigned lane = 0; lane < 4; ++lane) {
      const size_t index = base + word * 4 + lane;
      const uint8_t byte = index < bytes.size() ? bytes[index] : uint8_t(junk());
      value |= uint32_t(byte) << (8 * lane);
    }
    words[word] = value;
  }
}

// ERRORS AND NOTES, each line stamped with the cycle
class Log {
 public:
  Log(const uint64_t &cycle, unsigned error_limit) : cycle_(cycle), error_limit_(error_limit) {}

  void error(const char *format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char *format, ...) __attribute__((format(printf, 2, 3)));
  bool expect(bool condition, const char *format, ...) __attribute__((format(printf, 3, 4)));
  unsigned errors() const { return errors_; }

 private:
  void count_error(const std::string &text);

  const uint64_t &cycle_;
  unsigned error_limit_;  // errors printed in full
  unsigned errors_ = 0;
};

// TEST REGISTRY
template <class Env>
struct TestCase {
  std::string name;
  std::string group;
  std::function<void(Env &)> body;
};

template <class Env>
std::vector<TestCase<Env>> &registry() {
  static std::vector<TestCase<Env>> tests;
  return tests;
}

template <class Env>
struct Registration {
  Registration(const char *name, const char *group, void (*body)(Env &)) {
    registry<Env>().push_back({name, group, body});
  }
};

// RUNNER
struct RunOptions {
  uint64_t seed = 1;
  std::string out_dir = ".";
  unsigned error_limit = 40;
  unsigned jobs = 1;
  unsigned time_limit = 1800;  // seconds a test may run
  bool list = false;
  bool figures = false;  // print the figures block even when no test measured one
  std::vector<std::string> wanted;
};

// A harness's own option: value() takes the next argument. Returns false for
// an option it does not know.
using ExtraOption = std::function<bool(const std::string &argument, const std::function<std::string()> &value)>;

// Returns false, with the usage printed, on a bad command line
bool parse_options(int argc, char **argv, const char *usage, RunOptions &options, const ExtraOption &extra);

struct Listing {
  std::string name;
  std::string group;
};

// Lists the tests, or runs the selection by test name, group name or all,
// in registry order. The groups in left_out run only when named. Each test
// runs in a child process of its own with its log in the output folder, so
// an assertion abort or a hang ends that test only. child(index) returns the
// exit code of one test.
int run_listed(const std::vector<Listing> &tests, const RunOptions &options,
               const std::set<std::string> &left_out, const std::function<int(size_t)> &child);

// One test in the child, on a fresh simulator and model
template <class Env, class Options>
int run_one(const TestCase<Env> &test, Options options, const std::function<void(Env &)> &after) {
  options.test_name = test.name;
  std::printf("test %s seed %llu\n", test.name.c_str(), (unsigned long long)options.seed);
  std::fflush(stdout);
  try {
    Env env(options);
    test.body(env);
    env.finish();
    if (after) after(env);
    if (env.errors()) {
      std::printf("FAILED: %u errors\n", env.errors());
      return 1;
    }
  } catch (const Abort &abort) {
    std::printf("FAILED: %s\n", abort.reason.c_str());
    return 1;
  } catch (const std::exception &exception) {
    std::printf("FAILED: %s\n", exception.what());
    return 1;
  }
  std::printf("PASSED\n");
  return 0;
}

template <class Env, class Options>
int run_tests(const std::vector<TestCase<Env>> &tests, const RunOptions &run, const Options &options,
              const std::set<std::string> &left_out = {}, const std::function<void(Env &)> &after = nullptr) {
  std::vector<Listing> listing;
  for (const TestCase<Env> &test : tests) listing.push_back({test.name, test.group});
  return run_listed(listing, run, left_out, [&](size_t index) { return run_one(tests[index], options, after); });
}

}  // namespace harness
