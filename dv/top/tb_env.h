#pragma once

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
#include "kt_model.h"
#include "tb_pcap.h"

class Vkt_top;
class VerilatedContext;

namespace tb {

// REGISTER MAP
enum Register : uint16_t {
  kId = 0x000,
  kCtrl = 0x004,
  kEntThr = 0x008,
  kTscale = 0x00C,
  kAgeTimeout = 0x010,
  kAgeInterval = 0x014,
  kCmd = 0x018,
  kStatus = 0x01C,
  kOccupancy = 0x020,
  kInflight = 0x024,
  kRxPkts = 0x100,  // counters: low word, high word 4 above
  kRxPort0 = 0x108,
  kRxStalls = 0x128,
  kNotKeyed = 0x130,
  kNoL4 = 0x138,
  kParseErr = 0x140,
  kLateKeep = 0x148,
  kLenSat = 0x150,
  kHits = 0x158,
  kNewFlows = 0x160,
  kEvicted = 0x168,
  kAged = 0x170,
  kFlushed = 0x178,
  kEntLow = 0x180,
  kVerdicts = 0x188,
  kExports = 0x190,
  kNode = 0x400,
};

constexpr uint16_t kCounterStride = 8;
constexpr uint16_t kCounterHigh = 4;

enum StatusBit : uint32_t {
  kInitDone = 1u << 0,
  kFlushBusy = 1u << 1,
  kActiveBank = 1u << 2,
  kBank0Valid = 1u << 3,
  kBank1Valid = 1u << 4,
  kShadowBusy = 1u << 5,
  kIdle = 1u << 6,
};

constexpr uint32_t kCmdFlush = 1u << 0;
constexpr uint32_t kCmdCommit = 1u << 1;

uint32_t ctrl_value(bool port_mode, bool key_v6, unsigned ent_m, unsigned ent_n, unsigned wexp);

// RUN OPTIONS
struct Options {
  uint64_t seed = 1;
  std::string pcap_dir = ".";
  std::string out_dir = ".";
  std::string test_name;
  unsigned error_limit = 40;  // errors printed in full
};

using Abort = harness::Abort;
using Ready = harness::Ready;

enum class Pacing {
  back_to_back,  // next frame right after the last beat
  line_rate,     // 100 Gb/s wire time, with 20 bytes of preamble and gap and 4 of FCS
  random_gaps,   // back to back with random idle cycles between frames
};

enum class TimeMode {
  linear,       // base plus a fixed rate per cycle
  frame_stamps  // each frame's pcap time from its first beat on
};

// Figures measured over a window opened by clear_measurements()
struct Measurements {
  uint64_t cycles = 0;
  uint64_t stalls = 0;             // tvalid high and tready low, after the sweep
  uint64_t frame_stalls = 0;       // of which on a first beat
  uint64_t packets = 0;            // first beats accepted
  uint64_t verdicts = 0;
  uint64_t latency_max = 0;        // first-beat acceptance to verdict transfer
  uint64_t latency_sum = 0;
  uint64_t latency_over = 0;       // verdicts later than the 64-cycle bound
  uint64_t first_cycle = 0;
  uint64_t last_accept_cycle = 0;
};

class Env : public harness::Log {
 public:
  explicit Env(const Options &options);
  ~Env();
  Env(const Env &) = delete;
  Env &operator=(const Env &) = delete;

  // CLOCK AND WATCHDOG
  void step(uint64_t cycles = 1);
  // Step until predicate holds; a timeout is a test error and returns false
  bool wait_until(const std::function<bool()> &predicate, uint64_t timeout, const std::string &what);
  uint64_t cycle() const { return cycle_; }
  void set_watchdog(uint64_t cycles) { watchdog_ = cycles; }

  // RESET
  // rst_ni low for low_cycles (source, sinks and APB master reset with it)
  void reset(unsigned low_cycles = 6);
  void assert_reset();
  void release_reset();
  bool in_reset() const { return !rst_n_; }
  // Reset released and the table sweep finished (tready seen high)
  bool sweep_done() const { return sweep_done_; }
  void wait_sweep();

  // TIME
  void set_time_rate(double ns_per_cycle);
  void set_time_mode(TimeMode mode) { time_mode_ = mode; }
  void jump_time(uint64_t time_ns);  // forward only
  uint64_t time_ns() const { return time_ns_; }

  // RECEIVE SOURCE
  void send(const Frame &frame);
  void send(const std::vector<Frame> &frames);
  void set_pacing(Pacing pacing, double mean_gap = 0.0);
  void set_beat_gaps(double probability) { beat_gap_probability_ = probability; }
  void set_junk_lanes(bool on) { junk_lanes_ = on; }
  // Hold the next first beat until this cycle (for same-cycle cases)
  void hold_until(uint64_t cycle) { hold_until_ = cycle; }
  bool source_idle() const { return queue_.empty() && !active_; }
  bool source_mid_frame() const { return active_ && beat_ > 0; }
  void clear_source() { queue_.clear(); }
  uint64_t stalls_since_reset() const { return stalls_since_reset_; }
  uint64_t beats_accepted() const { return beats_accepted_; }
  size_t source_pending() const { return queue_.size() + (active_ ? 1 : 0); }
  uint64_t packets_accepted() const { return accepted_; }
  uint64_t last_first_beat_cycle() const { return last_first_beat_cycle_; }
  bool tready() const;

  // OUTPUT SINKS
  void ready_pkt(const Ready &ready) { ready_pkt_ = ready; }
  void ready_vrd(const Ready &ready) { ready_vrd_ = ready; }
  void ready_exp(const Ready &ready) { ready_exp_ = ready; }
  void ready_all(const Ready &ready);
  uint64_t verdicts_seen() const { return verdicts_; }
  uint64_t exports_seen() const { return exports_; }
  const std::vector<kt::Verdict> &verdict_log() const { return verdict_log_; }
  const std::vector<kt::ExportRecord> &export_log() const { return export_log_; }
  // Unwrapped next_seq of each export: the packets before it in the operation order
  const std::vector<uint64_t> &export_positions() const { return export_positions_; }
  const std::vector<uint64_t> &verdict_cycles() const { return verdict_cycles_; }
  const std::vector<uint64_t> &accept_log() const { return accept_log_; }  // first-beat cycles
  void keep_logs(bool on) { keep_logs_ = on; }

  // APB MASTER
  struct ApbResult {
    uint32_t data = 0;
    bool slverr = false;
    uint64_t cycle = 0;  // cycle of the access phase that completed
    unsigned waits = 0;
  };
  uint32_t read(uint16_t addr);
  bool write(uint16_t addr, uint32_t data, uint8_t strb = 0xF);  // returns PSLVERR
  ApbResult read_full(uint16_t addr);
  ApbResult write_full(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  // Read that drives PWDATA with one value in its setup phase and another in
  // its access phase, as APB4 allows for reads
  ApbResult read_with_pwdata(uint16_t addr, uint32_t setup_pwdata, uint32_t access_pwdata);
  // Non-blocking: the access starts with a setup phase in the next cycle
  // that steps, so its access phase completes one cycle later.
  unsigned apb_post(bool write, uint16_t addr, uint32_t data = 0, uint8_t strb = 0xF);
  unsigned apb_post_read(uint16_t addr, uint32_t setup_pwdata, uint32_t access_pwdata);
  bool apb_done(unsigned handle) const;
  ApbResult apb_result(unsigned handle) const;
  bool apb_idle() const { return apb_queue_.empty() && apb_state_ == ApbState::idle; }

  // HIGH-LEVEL REGISTER STEPS
  void program(const std::array<uint32_t, kt::kNodes> &words);  // node writes, checked
  bool commit();                                                // returns PSLVERR
  void load_program(const std::array<uint32_t, kt::kNodes> &words);  // write and commit
  bool flush_and_wait(uint64_t timeout);
  uint32_t status() { return read(kStatus); }

  // DRAIN: source empty, every verdict out, outputs quiet; then the model drains
  void drain(uint64_t timeout = 200000, unsigned quiet = 400);

  // MEASUREMENTS
  void clear_measurements();
  const Measurements &measured() const { return measured_; }
  void figure(const std::string &name, double value, const char *unit = "");

  // RESULT
  kt::Model &model() { return *model_; }
  std::mt19937_64 &rng() { return rng_; }
  const Options &options() const { return options_; }
  std::vector<Frame> pcap(const std::string &name) const;
  void finish();  // final model drain and summary
  void write_coverage(const std::string &path);

 private:
  enum class ApbState { idle, setup, access };
  struct ApbOp {
    unsigned handle = 0;
    bool write = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0xF;
    uint8_t prot = 0;
    bool given_pwdata = false;   // read with PWDATA set for each phase
    uint32_t access_pwdata = 0;  // PWDATA of its access phase
  };
  struct SentBeat {
    std::array<uint32_t, 8> data{};
    uint32_t keep = 0;
    uint8_t user = 0;
    bool last = false;
  };
  using Payload = std::array<uint32_t, 10>;  // data, then keep, then user and last
  struct OutSample {
    bool valid = false;
    Payload data{};
  };

  void drive_inputs();
  void sample_and_check();
  void check_reset_outputs();
  void check_stable(const char *name, OutSample &previous, bool valid, bool ready, const Payload &data);
  void build_beat(SentBeat &beat);
  bool source_wants_valid();
  void on_first_beat();
  void on_verdict(uint64_t data);
  void on_export(const std::array<uint32_t, 8> &data);
  void on_apb_complete();
  void start_frame_timing(const Frame &frame);

  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkt_top> dut_;
  std::unique_ptr<kt::Model> model_;
  std::mt19937_64 rng_;

  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 2000000;

  // reset
  bool rst_n_ = false;
  bool power_up_ = false;
  uint64_t release_cycle_ = 0;
  bool sweep_done_ = false;

  // time
  TimeMode time_mode_ = TimeMode::linear;
  double time_rate_ = 1e9 / 480e6;
  uint64_t time_base_ns_ = 1000;
  uint64_t time_base_cycle_ = 0;
  uint64_t time_ns_ = 1000;

  // source
  std::deque<Frame> queue_;
  Frame frame_;
  bool active_ = false;  // frame_ started (first beat presented)
  unsigned beat_ = 0;
  SentBeat current_beat_;
  bool presenting_ = false;
  Pacing pacing_ = Pacing::back_to_back;
  double mean_gap_ = 0.0;
  double next_start_ = 0.0;  // line rate schedule, in cycles
  uint64_t gap_until_ = 0;
  uint64_t hold_until_ = 0;
  double beat_gap_probability_ = 0.0;
  bool junk_lanes_ = true;
  uint64_t accepted_ = 0;
  uint64_t stalls_since_reset_ = 0;
  uint64_t last_first_beat_cycle_ = 0;
  std::deque<uint64_t> accept_cycles_;  // first-beat cycle of packets without a verdict yet
  std::deque<SentBeat> pkt_expected_;
  uint64_t beats_accepted_ = 0;

  // sinks
  Ready ready_pkt_;
  Ready ready_vrd_;
  Ready ready_exp_;
  bool pkt_ready_ = false;
  bool vrd_ready_ = false;
  bool exp_ready_ = false;
  uint64_t verdicts_ = 0;
  uint64_t exports_ = 0;
  uint64_t export_position_ = 0;  // unwrapped next_seq of the last export
  bool keep_logs_ = true;
  std::vector<kt::Verdict> verdict_log_;
  std::vector<uint64_t> verdict_cycles_;
  std::vector<uint64_t> accept_log_;
  std::vector<kt::ExportRecord> export_log_;
  std::vector<uint64_t> export_positions_;
  OutSample last_pkt_;
  OutSample last_vrd_;
  OutSample last_exp_;

  // apb
  std::deque<ApbOp> apb_queue_;
  ApbState apb_state_ = ApbState::idle;
  ApbOp apb_op_;
  unsigned apb_waits_ = 0;
  unsigned apb_next_handle_ = 1;
  std::vector<std::optional<ApbResult>> apb_results_;

  Measurements measured_;
  uint64_t latency_max_total_ = 0;
};

// TEST REGISTRY
using TestCase = harness::TestCase<Env>;
using Registration = harness::Registration<Env>;
inline std::vector<TestCase> &registry() { return harness::registry<Env>(); }

#define TB_TEST(GROUP, NAME)                                          \
  static void test_##NAME(tb::Env &env);                              \
  static tb::Registration register_##NAME(#NAME, #GROUP, &test_##NAME); \
  static void test_##NAME(tb::Env &env)

}  // namespace tb
