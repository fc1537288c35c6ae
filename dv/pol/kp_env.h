#pragma once

#include <array>
#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "../common/harness.h"
#include "kp_frames.h"
#include "kp_model.h"
#include "tb_pcap.h"

class Vkp_tb_chain;
class VerilatedContext;

namespace kp_tb {

using tb::Frame;

struct Options {
  uint64_t seed = 1;
  std::string out_dir = ".";
  std::string test_name;
  unsigned error_limit = 40;
};

using Abort = harness::Abort;
using Ready = harness::Ready;

enum class Pacing { back_to_back, line_rate, random_gaps };

// Frame source of one AXI4-Stream input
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
  bool mid_frame() const { return active_ && beat_ > 0; }
  size_t pending() const { return queue_.size() + (active_ ? 1 : 0); }
  void set_pacing(Pacing pacing, double mean_gap, uint64_t cycle);
  void set_beat_gaps(double probability) { beat_gap_ = probability; }
  void hold_until(uint64_t cycle) { hold_until_ = cycle; }

  // Called once a cycle before the edge
  bool offer(uint64_t cycle, std::mt19937_64 &rng, Beat &beat);
  // Called when the offered beat transferred; returns true on a last beat
  bool accepted();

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
  uint64_t hold_until_ = 0;
  double beat_gap_ = 0;
};

// APB master on one port
struct ApbPort;

struct ApbResult {
  uint32_t data = 0;
  bool slverr = false;
  uint64_t cycle = 0;
  bool done = false;
};

struct Figures {
  uint64_t cycles = 0;
  uint64_t pkt_stalls = 0;  // engine s_pkt valid and not ready
  uint64_t vrd_stalls = 0;  // engine s_vrd valid and not ready
  uint64_t packets = 0;     // first beats at the engine
  uint64_t latency_max = 0; // later of verdict and last beat to m_pvd
  uint64_t latency_count = 0;
  uint64_t first_accept = 0;
  uint64_t last_accept = 0;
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

  // MODE: kt_top in front, or the harness drives s_pkt and s_vrd
  void set_chained(bool chained) { chained_ = chained; }
  bool chained() const { return chained_; }

  // RESET
  void assert_reset();
  void release_reset();
  void reset(unsigned low_cycles = 6);
  // Both blocks swept, CTRL and the tree of kt_top loaded
  void start();
  bool in_reset() const { return !rst_n_; }

  // TIME (ns per cycle, set_time may step backwards)
  void set_time_rate(double ns_per_cycle);
  void set_time(uint64_t time_ns);
  uint64_t time_ns() const { return time_ns_; }

  // TRAFFIC
  // Chained: frames to kt_top. Direct: frames to s_pkt with these verdict words.
  void send(const Frame &frame, uint64_t verdict = 0);
  void send(const std::vector<Frame> &frames);
  Source &source() { return chained_ ? rx_ : direct_; }
  void set_verdict_gap(double probability) { vrd_gap_ = probability; }
  void set_verdict_early(bool on) { vrd_early_ = on; }
  bool traffic_idle() const;
  uint64_t pvd_seen() const { return pvd_seen_; }
  uint64_t records_max() const { return records_max_; }  // records queued or being built, at most
  uint64_t pvd_expected() const { return model_.packets(); }
  const std::vector<kp::Extended> &pvd_log() const { return pvd_log_; }
  const std::vector<uint64_t> &pvd_cycles() const { return pvd_cycles_; }
  void keep_log(bool on) { keep_log_ = on; }

  // SINKS
  void ready_pkt(const Ready &ready) { ready_pkt_ = ready; }
  void ready_pvd(const Ready &ready) { ready_pvd_ = ready; }
  void ready_exp(const Ready &ready) { ready_exp_ = ready; }

  // APB, blocking and posted; the engine's accesses are checked by the model
  uint32_t read(uint16_t addr);
  bool write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  unsigned post(bool write, uint16_t addr, uint32_t data = 0, uint8_t strb = 0xF);
  // Read with PSTRB 0 and PWDATA changed from setup_data to access_data
  unsigned post_read(uint16_t addr, uint32_t setup_data, uint32_t access_data);
  bool posted_done(unsigned handle) const;
  ApbResult posted(unsigned handle) const;
  bool apb_idle() const;
  uint32_t top_read(uint16_t addr);
  bool top_write(uint16_t addr, uint32_t data);

  // CONFIGURATION HELPERS
  void set_profile(unsigned index, uint32_t byte_time, uint32_t tolerance);
  void set_class(unsigned cls, const kp::ClassEntry &entry);
  // kt_top tree: class = source port >> 12
  void load_port_tree();

  // DRAIN and the final counter check against the model
  void drain(uint64_t timeout = 400000);
  void check_counters();

  // FIGURES
  void clear_figures();
  const Figures &figures() const { return figures_; }
  void figure(const std::string &name, double value, const char *unit = "");

  // PORTS OF A WIDER WRAPPER, driven after the harness's own inputs and
  // sampled after its own checks, every cycle
  using PortHook = std::function<void(Vkp_tb_chain &)>;
  void set_port_hooks(const PortHook &drive, const PortHook &sample) {
    drive_hook_ = drive;
    sample_hook_ = sample;
  }

  // RESULT
  kp::Engine &model() { return model_; }
  std::mt19937_64 &rng() { return rng_; }
  void finish();

 private:
  struct Expected {
    std::array<uint64_t, 2> words{};
    uint64_t id = 0;
    bool unsure = false;
  };
  struct Timing {
    uint64_t last_cycle = 0;
    uint64_t vrd_cycle = 0;
    bool last_seen = false;
    bool vrd_seen = false;
  };

  using Counts = std::array<uint64_t, kp::kCounters>;

  void drive();
  void sample();
  void count_packet(Counts &counts, const kp::Extended &e, bool at_metering, bool at_transfer);
  void check_counter_bounds(uint16_t addr, uint32_t value);
  void check_ready_independent();
  void apb_drive(ApbPort &port);
  bool apb_sample(ApbPort &port, bool engine);
  void check_stable();

  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkp_tb_chain> dut_;
  kp::Engine model_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 3000000;
  bool chained_ = true;
  bool trace_ = false;  // KP_TRACE set: first beats and extended verdicts printed

  // reset
  bool rst_n_ = false;
  uint64_t release_cycle_ = 0;
  bool init_seen_ = false;

  // time
  double time_rate_ = 1e9 / 480e6;
  uint64_t time_base_ns_ = 1000000;
  uint64_t time_base_cycle_ = 0;
  uint64_t time_ns_ = 1000000;
  uint64_t time_prev_ = 0;
  bool time_prev_valid_ = false;
  bool step_pending_ = false;  // a jump seen last cycle
  bool step_first_beat_ = false;

  // sources
  Source rx_;
  Source direct_;
  Source::Beat rx_beat_;
  Source::Beat direct_beat_;
  bool rx_valid_ = false;
  bool direct_valid_ = false;
  std::deque<uint64_t> vrd_words_;    // direct verdicts not yet offered
  uint64_t direct_first_beats_ = 0;   // frames whose first beat the engine took
  uint64_t vrd_offered_ = 0;          // verdicts taken by the engine
  bool vrd_valid_ = false;
  uint64_t vrd_word_ = 0;
  double vrd_gap_ = 0;
  bool vrd_early_ = false;

  // engine input monitor
  std::vector<uint8_t> frame_bytes_;
  bool in_frame_ = false;
  uint8_t frame_user_ = 0;
  unsigned frame_beats_ = 0;
  int frame_fault_ = -1;
  std::deque<Source::Beat> pkt_expected_;
  std::deque<Expected> pvd_expected_;
  std::deque<Timing> timing_;
  uint64_t timing_base_ = 0;
  uint64_t pvd_seen_ = 0;
  uint64_t vrd_seen_ = 0;
  uint64_t last_seen_ = 0;
  std::vector<kp::Extended> pvd_log_;
  std::vector<uint64_t> pvd_cycles_;
  bool keep_log_ = true;
  uint64_t last_activity_ = 0;

  // counter bounds for reads in traffic: events surely counted and maybe
  // counted, one entry a cycle for the last six cycles
  Counts surely_{};
  Counts maybe_{};
  std::deque<std::pair<Counts, Counts>> count_history_;
  uint64_t bounded_reads_ = 0;
  uint64_t records_max_ = 0;

  // sinks
  Ready ready_pkt_;
  Ready ready_pvd_;
  Ready ready_exp_;
  bool pkt_ready_ = true;
  bool pvd_ready_ = true;
  bool exp_ready_ = true;
  bool last_pkt_valid_ = false;
  bool last_pvd_valid_ = false;
  std::array<uint32_t, 11> last_pkt_{};
  std::array<uint32_t, 4> last_pvd_{};

  // apb
  std::unique_ptr<ApbPort> engine_apb_;
  std::unique_ptr<ApbPort> top_apb_;

  Figures figures_;
  PortHook drive_hook_;
  PortHook sample_hook_;
};

// TEST REGISTRY
using TestCase = harness::TestCase<Env>;
using Registration = harness::Registration<Env>;
inline std::vector<TestCase> &registry() { return harness::registry<Env>(); }

#define KP_TEST(GROUP, NAME)                                               \
  static void test_##NAME(kp_tb::Env &env);                                \
  static kp_tb::Registration register_##NAME(#NAME, #GROUP, &test_##NAME); \
  static void test_##NAME(kp_tb::Env &env)

}  // namespace kp_tb
