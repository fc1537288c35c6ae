#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "../common/harness.h"
#include "ka_build.h"
#include "ka_model.h"
#include "kt_acl_driver.h"
#include "tb_pcap.h"

class Vkt_acl_top;
class VerilatedContext;

namespace ka_tb {

using tb::Frame;
using Abort = harness::Abort;
using Ready = harness::Ready;

struct Options {
  uint64_t seed = 1;
  std::string out_dir = ".";
  std::string pcap_dir;
  std::string test_name;
  unsigned error_limit = 40;
};

enum class Pacing { back_to_back, line_rate, random_gaps };

// Frame source of s_pkt
class Source {
 public:
  struct Beat {
    std::array<uint32_t, 8> data{};
    uint32_t keep = 0;
    uint8_t user = 0;
    bool last = false;
  };

  void push(const Frame &frame) { queue_.push_back(frame); }
  void clear();
  bool idle() const { return queue_.empty() && !active_; }
  size_t pending() const { return queue_.size() + (active_ ? 1 : 0); }
  void set_pacing(Pacing pacing, double mean_gap, uint64_t cycle);
  void set_beat_gaps(double probability) { beat_gap_ = probability; }

  bool offer(uint64_t cycle, std::mt19937_64 &rng, Beat &beat);
  void accepted();

 private:
  std::deque<Frame> queue_;
  Frame frame_;
  bool active_ = false;
  bool presenting_ = false;
  unsigned beat_ = 0;
  Beat current_;
  Pacing pacing_ = Pacing::back_to_back;
  double mean_gap_ = 0;
  double next_start_ = 0;
  uint64_t gap_until_ = 0;
  bool gap_drawn_ = false;
  double beat_gap_ = 0;
};

struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
  uint64_t start = 0;  // cycle of the setup phase
  uint64_t cycle = 0;  // cycle PREADY was seen
  bool done = false;
};

struct ApbPort;

struct Figures {
  uint64_t in_stalls = 0;  // s_pkt valid and not ready, after reset
  uint64_t mid_frame_stalls = 0;  // the same inside a frame
  uint64_t packets = 0;
  uint64_t latency_max = 0;  // first beat to verdict
  uint64_t latency_count = 0;
  uint64_t first_accept = 0;
  uint64_t last_accept = 0;
  uint64_t commit_wait_max = 0;  // COMMIT access phase
  uint64_t last_word_wait_max = 0;  // NODE_HI or RULE_WORD[13] access phase
};

class Env : public harness::Log {
 public:
  explicit Env(const Options &options);
  ~Env();
  Env(const Env &) = delete;
  Env &operator=(const Env &) = delete;

  // CLOCK
  void step(uint64_t cycles = 1);
  bool wait_until(const std::function<bool()> &predicate, uint64_t timeout, const std::string &what);
  uint64_t cycle() const { return cycle_; }
  void set_watchdog(uint64_t cycles) { watchdog_ = cycles; }

  // RESET: sources, sinks and the APB master restart with the block
  void assert_reset();
  void release_reset();
  void reset(unsigned low_cycles = 6);
  bool in_reset() const { return !rst_n_; }

  // TRAFFIC
  void send(const Frame &frame) { source_.push(frame); }
  void send(const std::vector<Frame> &frames);
  Source &source() { return source_; }
  bool traffic_idle() const;
  uint64_t verdicts_seen() const { return verdicts_seen_; }
  uint64_t packets_accepted() const { return accepted_; }
  const std::vector<ka::Verdict> &verdict_log() const { return verdict_log_; }

  // SINKS
  void ready_pkt(const Ready &ready) { ready_pkt_ = ready; }
  void ready_avd(const Ready &ready) { ready_avd_ = ready; }

  // APB
  unsigned post(bool write, uint16_t addr, uint32_t data = 0, uint8_t strb = 0xF);
  // Read that drives setup_data in its setup phase and access_data in its access phase
  unsigned post_read(uint16_t addr, uint32_t setup_data, uint32_t access_data);
  bool posted_done(unsigned handle) const;
  ApbResult posted(unsigned handle) const;
  bool apb_idle() const;
  uint32_t read(uint16_t addr);
  // Returns PSLVERR
  bool write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  uint64_t read_counter(unsigned counter);

  // PROGRAMMING: rows and shadows over APB, each expected to be accepted
  void write_node(unsigned level, unsigned index, const ka::Node &node);
  void write_rule(unsigned slot, const ka::Rule &rule);
  void write_root(unsigned tree, const ka::Node &node);
  void write_quota(unsigned q0, unsigned q1);
  void write_defaults(const ka::Defaults &defaults);
  void write_rows(const ka::build::Built &built);
  // Shadows of a built program, then COMMIT; the reference is the linear
  // search of `program`, or the candidate walk of `image`
  void commit(const ka::Program &program, const std::optional<ka::Image> &image = std::nullopt);
  // COMMIT posted; the reference takes effect when its access phase ends
  unsigned post_commit(const ka::Program &program, const std::optional<ka::Image> &image = std::nullopt);
  // Rows, shadows and COMMIT of a built program. Its verdicts are those of
  // the walk of the rows written, and the walk is checked against the list.
  void load(const ka::build::Built &built, const ka::Program &program);
  const ka::Image &image() const { return image_; }
  uint64_t commits() const { return generations_.commits(); }
  const ka::Generations &generations() const { return generations_; }
  // Wait until STATUS shows OLD_LIVE clear, so that rows of the retired program may be reused
  void wait_old_retired();

  // THE DRIVER'S BUS: every COMMIT it writes takes `reference` as its program.
  // With reset_after set, a reset is made before that many more accesses.
  KtAclBus &bus();
  void set_reference(const ka::Program &reference) { reference_ = reference; }
  void reset_after(unsigned accesses) {
    reset_after_ = int(accesses);
    reset_made_ = false;
  }
  void disarm_reset() { reset_after_ = -1; }
  bool reset_made() const { return reset_made_; }

  // CHECKS
  void drain(uint64_t timeout = 200000);
  void check_counters();
  void set_port_mode(bool on);
  bool port_mode() const { return port_mode_; }

  // FIGURES
  void clear_figures() { figures_ = {}; }
  const Figures &figures() const { return figures_; }
  void figure(const std::string &name, double value, const char *unit = "");

  std::mt19937_64 &rng() { return rng_; }
  const Options &options() const { return options_; }
  void finish();

  // Node row written past the APB checks (illegal fields), for the error tests.
  // The level memories are found by writing a row to each over APB and
  // looking for it in the public RAM storage.
  void backdoor_node(unsigned level, unsigned index, uint64_t word);

 private:
  struct Expected {
    ka::Key key;
    bool complete = false;  // last beat seen, key final
    bool checked = false;   // verdict seen before the last beat
    uint64_t earliest = 0;  // commits before the first beat
    uint64_t first_cycle = 0;
    uint64_t index = 0;
  };

  void drive();
  void sample();
  bool apb_sample();
  void check_stable();
  void check_ready_independent();
  void check_verdict(uint64_t word);
  std::array<uint64_t, 9> counter_events() const;
  void check_counter_read(uint16_t addr, uint32_t value);

  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkt_acl_top> dut_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 4000000;
  bool trace_ = false;  // KA_TRACE set: every frame and verdict printed

  // reset
  bool rst_n_ = false;
  uint64_t release_cycle_ = 0;

  // model
  ka::Generations generations_;
  ka::Image image_;  // rows written since reset, and the shadows
  std::vector<std::pair<unsigned, std::pair<ka::Program, std::optional<ka::Image>>>> commits_posted_;
  bool port_mode_ = false;
  bool port_mode_pending_ = false;
  uint64_t port_mode_cycle_ = 0;
  int last_generation_ = -1;

  // traffic
  Source source_;
  Source::Beat beat_;
  bool valid_ = false;
  std::vector<uint8_t> frame_bytes_;
  bool in_frame_ = false;
  uint8_t frame_user_ = 0;
  unsigned frame_beats_ = 0;
  int frame_fault_ = -1;
  uint32_t fault_keep_ = 0;
  bool frame_port_mode_ = false;
  std::deque<Expected> expected_;
  std::deque<Source::Beat> pkt_expected_;
  uint64_t accepted_ = 0;
  uint64_t verdicts_seen_ = 0;
  std::vector<ka::Verdict> verdict_log_;
  std::array<uint64_t, 9> counts_{};  // counter events seen at the ports
  uint64_t rule_rows_ = 0;            // rule rows accepted since reset
  uint64_t stalls_ = 0;               // input stall cycles since reset
  std::deque<std::array<uint64_t, 9>> count_history_;  // counter events up to each of the last cycles
  bool counters_written_ = false;
  uint64_t bounded_reads_ = 0;  // counter reads checked in traffic

  // sinks
  Ready ready_pkt_;
  Ready ready_avd_;
  bool pkt_ready_ = true;
  bool avd_ready_ = true;
  bool last_pkt_valid_ = false;
  bool last_avd_valid_ = false;
  std::array<uint32_t, 11> last_pkt_{};
  uint64_t last_avd_ = 0;

  std::unique_ptr<ApbPort> apb_;
  Figures figures_;
  std::vector<void *> level_memories_;  // VPI handles, level 1 at index 1

  // driver
  std::unique_ptr<KtAclBus> bus_;
  ka::Program reference_;
  int reset_after_ = -1;
  bool reset_made_ = false;
  friend class DriverBus;
};

// TEST REGISTRY
using TestCase = harness::TestCase<Env>;
using Registration = harness::Registration<Env>;
inline std::vector<TestCase> &registry() { return harness::registry<Env>(); }

#define KA_TEST(GROUP, NAME)                                               \
  static void test_##NAME(ka_tb::Env &env);                                \
  static ka_tb::Registration register_##NAME(#NAME, #GROUP, &test_##NAME); \
  static void test_##NAME(ka_tb::Env &env)

}  // namespace ka_tb
