#include "kp_env.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "Vkp_tb_chain.h"
#include "kt_model.h"
#include "verilated.h"

namespace kp_tb {

namespace {

constexpr uint64_t kStepLimit = uint64_t(1) << 29;
constexpr unsigned kSettleCycles = 8;
// One visit a slot over every context, and room for a sweep of 2,048 cycles

unsigned kept_lanes(uint32_t keep) {
  unsigned lanes = 0;
  while (lanes < 32 && ((keep >> lanes) & 1)) ++lanes;
  return lanes;
}

}  // namespace

// SOURCE
void Source::clear() {
  queue_.clear();
  active_ = false;
  presenting_ = false;
  beat_ = 0;
}

void Source::set_pacing(Pacing pacing, double mean_gap, uint64_t cycle) {
  pacing_ = pacing;
  mean_gap_ = mean_gap;
  next_start_ = double(cycle);
}

bool Source::offer(uint64_t cycle, std::mt19937_64 &rng, Beat &beat) {
  if (presenting_) {
    beat = current_;
    return true;
  }
  if (active_) {
    if (beat_gap_ > 0 && std::uniform_real_distribution<double>(0, 1)(rng) < beat_gap_) return false;
  } else {
    if (queue_.empty()) {
      next_start_ = std::max(next_start_, double(cycle));
      return false;
    }
    if (cycle < hold_until_) return false;
    if (pacing_ == Pacing::random_gaps && mean_gap_ > 0) {
      if (!gap_drawn_) {
        gap_until_ = cycle + uint64_t(std::exponential_distribution<double>(1.0 / mean_gap_)(rng));
        gap_drawn_ = true;
      }
      if (cycle < gap_until_) return false;
      gap_drawn_ = false;
    }
    if (pacing_ == Pacing::line_rate) {
      if (double(cycle) + 1e-9 < next_start_) return false;
      next_start_ += harness::wire_cycles(queue_.front().bytes.size());
    }
    frame_ = std::move(queue_.front());
    queue_.pop_front();
    active_ = true;
    beat_ = 0;
  }

  // Lanes past the end of the frame carry junk, which m_pkt must pass unchanged
  harness::beat_words(frame_.bytes, beat_, rng, current_.data);
  current_.keep = int(beat_) == frame_.keep_beat ? frame_.keep_value : tb::legal_keep(frame_, beat_);
  current_.user = beat_ == 0 ? frame_.port : uint8_t(rng() & 3);
  current_.last = beat_ + 1 == frame_.beats();
  presenting_ = true;
  beat = current_;
  return true;
}

bool Source::accepted() {
  presenting_ = false;
  const bool last = current_.last;
  ++beat_;
  if (last) active_ = false;
  return last;
}

// APB PORT
struct ApbPort {
  enum class State { idle, setup, access } state = State::idle;
  struct Op {
    unsigned handle = 0;
    bool write = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strb = 0xF;
    uint8_t prot = 0;
    bool data_free = false;  // read whose PWDATA changes at the access phase
    uint32_t access_data = 0;
  };
  std::deque<Op> queue;
  Op op;
  unsigned next_handle = 1;
  std::vector<ApbResult> results{ApbResult{}};

  unsigned post(bool write, uint16_t addr, uint32_t data, uint8_t strb) {
    const unsigned handle = next_handle++;
    results.push_back({});
    queue.push_back({handle, write, addr, data, strb});
    return handle;
  }
  unsigned post_read(uint16_t addr, uint32_t setup_data, uint32_t access_data) {
    const unsigned handle = post(false, addr, setup_data, 0);
    queue.back().data_free = true;
    queue.back().access_data = access_data;
    return handle;
  }
  uint32_t wdata(uint64_t cycle) const {
    if (op.write || state != State::access) return op.data;
    return op.data_free ? op.access_data : harness::read_pwdata(op.data, cycle);
  }
  bool idle() const { return queue.empty() && state == State::idle; }
  void abort(uint64_t cycle) {
    if (state != State::idle) results[op.handle] = {0, true, cycle, true};
    for (const Op &pending : queue) results[pending.handle] = {0, true, cycle, true};
    queue.clear();
    state = State::idle;
  }
};

// CONSTRUCTION
Env::Env(const Options &options)
    : harness::Log(cycle_, options.error_limit),
      options_(options),
      rng_(harness::test_seed(options.seed, options.test_name)) {
  context_ = harness::new_context(rng_);
  dut_ = std::make_unique<Vkp_tb_chain>(context_.get(), "tb");
  engine_apb_ = std::make_unique<ApbPort>();
  trace_ = std::getenv("KP_TRACE") != nullptr;
  top_apb_ = std::make_unique<ApbPort>();

  context_->assertOn(false);
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  assert_reset();
  step(1);
  context_->assertOn(true);
  step(5);
  release_reset();
}

Env::~Env() {
  if (dut_) dut_->final();
}

// RESULT
void Env::figure(const std::string &name, double value, const char *unit) {
  std::printf("figure: %s: %-40s %14.3f %s\n", options_.test_name.c_str(), name.c_str(), value, unit);
}

// CLOCK
void Env::step(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) {
    if (cycle_ >= watchdog_) throw Abort{"watchdog expired at cycle " + std::to_string(cycle_)};
    drive();
    if (drive_hook_) drive_hook_(*dut_);
    dut_->eval();
    if (!chained_ && rst_n_) check_ready_independent();
    sample();
    if (sample_hook_) sample_hook_(*dut_);
    context_->timeInc(1);
    dut_->clk_i = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk_i = 0;
    ++cycle_;
    ++figures_.cycles;
  }
}

bool Env::wait_until(const std::function<bool()> &predicate, uint64_t timeout, const std::string &what) {
  return harness::wait_until(*this, predicate, timeout, what);
}

// RESET
void Env::assert_reset() {
  rst_n_ = false;
  init_seen_ = false;
  rx_.clear();
  direct_.clear();
  vrd_words_.clear();
  vrd_valid_ = false;
  engine_apb_->abort(cycle_);
  top_apb_->abort(cycle_);
  pkt_expected_.clear();
  pvd_expected_.clear();
  timing_.clear();
  timing_base_ = 0;
  in_frame_ = false;
  last_pkt_valid_ = false;
  last_pvd_valid_ = false;
  time_prev_valid_ = false;
  step_pending_ = false;
}

void Env::release_reset() {
  rst_n_ = true;
  release_cycle_ = cycle_;
  direct_first_beats_ = 0;
  vrd_offered_ = 0;
  vrd_seen_ = 0;
  last_seen_ = 0;
  pvd_seen_ = 0;
  surely_ = {};
  maybe_ = {};
  count_history_.clear();
  model_.reset();
}

void Env::reset(unsigned low_cycles) {
  assert_reset();
  step(low_cycles);
  release_reset();
}

void Env::start() {
  if (!wait_until([this] { return (read(kp::kRegStatus) & kp::kStatusInitDone) != 0; }, 40000,
                  "the engine's sweep after reset"))
    throw Abort{"STATUS.INIT_DONE never rose"};
  init_seen_ = true;
  if (!wait_until([this] { return (top_read(0x01C) & 1) != 0; }, 40000, "kt_top's sweep after reset"))
    throw Abort{"kt_top's sweep never ended"};
}

// TIME
void Env::set_time_rate(double ns_per_cycle) {
  time_base_ns_ = time_ns_;
  time_base_cycle_ = cycle_;
  time_rate_ = ns_per_cycle;
}

void Env::set_time(uint64_t time_ns) {
  time_ns_ = time_ns;
  time_base_ns_ = time_ns;
  time_base_cycle_ = cycle_;
}

// TRAFFIC
void Env::send(const Frame &frame, uint64_t verdict) {
  if (chained_) {
    rx_.push(frame);
  } else {
    direct_.push(frame);
    vrd_words_.push_back(verdict);
  }
}

void Env::send(const std::vector<Frame> &frames) {
  for (const Frame &frame : frames) send(frame, 0);
}

bool Env::traffic_idle() const {
  return rx_.idle() && direct_.idle() && vrd_words_.empty() && !vrd_valid_ && !in_frame_ &&
         model_.records_waiting() == 0 && pvd_expected_.empty() && pkt_expected_.empty();
}

// APB
unsigned Env::post(bool write, uint16_t addr, uint32_t data, uint8_t strb) {
  return engine_apb_->post(write, addr, data, strb);
}
unsigned Env::post_read(uint16_t addr, uint32_t setup_data, uint32_t access_data) {
  return engine_apb_->post_read(addr, setup_data, access_data);
}
bool Env::posted_done(unsigned handle) const { return engine_apb_->results[handle].done; }
ApbResult Env::posted(unsigned handle) const { return engine_apb_->results[handle]; }
bool Env::apb_idle() const { return engine_apb_->idle(); }

uint32_t Env::read(uint16_t addr) {
  const unsigned handle = post(false, addr);
  wait_until([&] { return posted_done(handle); }, 2000, "an APB read");
  return posted(handle).data;
}

bool Env::write(uint16_t addr, uint32_t data, uint8_t strb) {
  const unsigned handle = post(true, addr, data, strb);
  wait_until([&] { return posted_done(handle); }, 2000, "an APB write");
  return posted(handle).slverr;
}

uint32_t Env::top_read(uint16_t addr) {
  const unsigned handle = top_apb_->post(false, addr, 0, 0xF);
  wait_until([&] { return top_apb_->results[handle].done; }, 2000, "a kt_top APB read");
  return top_apb_->results[handle].data;
}

bool Env::top_write(uint16_t addr, uint32_t data) {
  const unsigned handle = top_apb_->post(true, addr, data, 0xF);
  wait_until([&] { return top_apb_->results[handle].done; }, 2000, "a kt_top APB write");
  return top_apb_->results[handle].slverr;
}

void Env::set_profile(unsigned index, uint32_t byte_time, uint32_t tolerance) {
  expect(!write(kp::kRegProfT + 8 * index, byte_time), "PROF_T[%u] write got PSLVERR", index);
  expect(!write(kp::kRegProfTol + 8 * index, tolerance), "PROF_TOL[%u] write got PSLVERR", index);
}

void Env::set_class(unsigned cls, const kp::ClassEntry &entry) {
  expect(!write(kp::kRegClass + 4 * cls, entry.word()), "CLASS[%u] write got PSLVERR", cls);
}

void Env::load_port_tree() {
  // Levels 0 to 3 split the source port (feature 8) into 16 ranges, level 4 holds the leaves
  for (unsigned index = 0; index < kt::kNodes; ++index) {
    kt::Node node;
    unsigned level = 0;
    while ((2u << level) - 1 <= index) ++level;
    const unsigned position = index - ((1u << level) - 1);
    if (level < 4) {
      node.fsel = 8;
      node.thr = uint16_t((position << (16 - level)) + (1u << (15 - level)));
    } else {
      node.leaf = true;
      node.thr = uint16_t(level == 4 ? position : 0);
    }
    expect(!top_write(uint16_t(0x400 + 4 * index), node.word()), "kt_top NODE write got PSLVERR");
  }
  expect(!top_write(0x018, 2), "kt_top COMMIT got PSLVERR");
}

// DRAIN
void Env::drain(uint64_t timeout) {
  if (!wait_until([this] { return traffic_idle(); }, timeout, "the extended verdicts to drain"))
    throw Abort{"traffic did not drain: " + std::to_string(pvd_expected_.size()) + " extended verdicts and " +
                std::to_string(model_.records_waiting()) + " records outstanding"};
  step(kSettleCycles + 4);
}

void Env::check_counters() {
  static const char *names[kp::kCounters] = {
      "PKTS_GREEN", "PKTS_YELLOW", "PKTS_RED", "BYTES_GREEN", "BYTES_YELLOW", "BYTES_RED",
      "DROP_RED",   "DROP_PACE",   "SHARED",   "UNMETERED",   "NOT_KEYED",    "IN_STALLS",
      "SCRUB_INV",  "TIME_STEPS",  "LEN_SAT",  "PVD_OUT"};
  if (!expect(traffic_idle(), "counters read with traffic in flight")) return;
  step(kSettleCycles);
  for (unsigned i = 0; i < kp::kCounters; ++i) {
    const uint16_t addr = uint16_t(kp::kRegPktsGreen + kp::kCounterStride * i);
    const uint32_t value = read(addr);
    const uint32_t high = read(uint16_t(addr + kp::kCounterHigh));
    if (i == kp::kScrubInv) {
      expect(value <= model_.context_writes(), "SCRUB_INV %u above the %llu context writes", value,
             (unsigned long long)model_.context_writes());
      note("SCRUB_INV %u, %llu context writes", value, (unsigned long long)model_.context_writes());
    } else {
      expect(value == uint32_t(model_.counter(kp::Counter(i))) && high == uint32_t(model_.counter(kp::Counter(i)) >> 32),
             "%s 0x%08x%08x, model 0x%016llx", names[i], high, value,
             (unsigned long long)model_.counter(kp::Counter(i)));
    }
  }
}

void Env::clear_figures() {
  figures_ = {};
}

void Env::finish() {
  if (rst_n_ && !in_reset()) {
    std::printf("summary: %llu extended verdicts checked, %llu cycles, %llu counter reads in traffic\n",
                (unsigned long long)pvd_seen_, (unsigned long long)cycle_, (unsigned long long)bounded_reads_);
  }
}

// DRIVE
void Env::apb_drive(ApbPort &port) {
  if (port.state == ApbPort::State::idle && !port.queue.empty() && rst_n_) {
    port.op = port.queue.front();
    port.queue.pop_front();
    // Unused write data and the protection bits are random but held for the
    // transfer, unless the read brought data of its own
    if (!port.op.write && !port.op.data_free) {
      port.op.data = uint32_t(rng_());
      port.op.strb = 0;
    }
    port.op.prot = uint8_t(rng_() & 7);
    port.state = ApbPort::State::setup;
  }
}

void Env::drive() {
  Vkp_tb_chain &dut = *dut_;
  dut.rst_ni = rst_n_;
  dut.chain_i = chained_;

  // Time: linear between set_time calls
  const uint64_t linear = time_base_ns_ + uint64_t(std::floor(double(cycle_ - time_base_cycle_) * time_rate_));
  time_ns_ = linear;
  dut.time_ns_i = time_ns_;

  // Sinks
  pkt_ready_ = harness::ready_now(ready_pkt_, cycle_, rng_);
  pvd_ready_ = harness::ready_now(ready_pvd_, cycle_, rng_);
  exp_ready_ = harness::ready_now(ready_exp_, cycle_, rng_);
  dut.m_pkt_tready_i = pkt_ready_;
  dut.m_pvd_tready_i = pvd_ready_;
  dut.m_exp_tready_i = exp_ready_;

  // kt_top receive
  rx_valid_ = rst_n_ && chained_ && rx_.offer(cycle_, rng_, rx_beat_);
  for (unsigned w = 0; w < 8; ++w) dut.rx_tdata_i[w] = rx_valid_ ? rx_beat_.data[w] : uint32_t(rng_());
  dut.rx_tkeep_i = rx_beat_.keep;
  dut.rx_tuser_i = rx_beat_.user;
  dut.rx_tlast_i = rx_beat_.last;
  dut.rx_tvalid_i = rx_valid_;

  // Direct s_pkt
  direct_valid_ = rst_n_ && !chained_ && direct_.offer(cycle_, rng_, direct_beat_);
  for (unsigned w = 0; w < 8; ++w)
    dut.d_pkt_tdata_i[w] = direct_valid_ ? direct_beat_.data[w] : uint32_t(rng_());
  dut.d_pkt_tkeep_i = direct_beat_.keep;
  dut.d_pkt_tuser_i = direct_beat_.user;
  dut.d_pkt_tlast_i = direct_beat_.last;
  dut.d_pkt_tvalid_i = direct_valid_;

  // Direct s_vrd: a verdict follows its frame's last beat, or its first beat when early
  if (rst_n_ && !chained_ && !vrd_valid_ && !vrd_words_.empty()) {
    const uint64_t frames_ready = vrd_early_ ? timing_base_ + timing_.size() : last_seen_;
    const bool gap = vrd_gap_ > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < vrd_gap_;
    if (vrd_offered_ < frames_ready && !gap) {
      vrd_word_ = vrd_words_.front();
      vrd_words_.pop_front();
      vrd_valid_ = true;
      ++vrd_offered_;
    }
  }
  dut.d_vrd_tdata_i = vrd_valid_ ? vrd_word_ : rng_();
  dut.d_vrd_tvalid_i = vrd_valid_;

  // APB
  apb_drive(*engine_apb_);
  apb_drive(*top_apb_);
  const ApbPort &e = *engine_apb_;
  dut.e_psel_i = e.state != ApbPort::State::idle;
  dut.e_penable_i = e.state == ApbPort::State::access;
  dut.e_paddr_i = e.state == ApbPort::State::idle ? uint16_t(rng_() & 0xFFF) : e.op.addr;
  dut.e_pwrite_i = e.state == ApbPort::State::idle ? (rng_() & 1) : e.op.write;
  dut.e_pwdata_i = e.state == ApbPort::State::idle ? uint32_t(rng_()) : e.wdata(cycle_);
  dut.e_pstrb_i = e.state == ApbPort::State::idle ? (rng_() & 0xF) : e.op.strb;
  dut.e_pprot_i = e.state == ApbPort::State::idle ? (rng_() & 7) : e.op.prot;
  const ApbPort &t = *top_apb_;
  dut.t_psel_i = t.state != ApbPort::State::idle;
  dut.t_penable_i = t.state == ApbPort::State::access;
  dut.t_paddr_i = t.op.addr;
  dut.t_pwrite_i = t.op.write;
  dut.t_pwdata_i = t.wdata(cycle_);
  dut.t_pstrb_i = t.op.write ? 0xF : 0;
}

// SAMPLE
bool Env::apb_sample(ApbPort &port, bool engine) {
  Vkp_tb_chain &dut = *dut_;
  if (port.state == ApbPort::State::setup) {
    port.state = ApbPort::State::access;
    return false;
  }
  if (port.state != ApbPort::State::access) return false;
  const bool ready = engine ? dut.e_pready_o : dut.t_pready_o;
  if (!ready) return false;
  ApbResult result;
  result.data = engine ? dut.e_prdata_o : dut.t_prdata_o;
  result.slverr = engine ? dut.e_pslverr_o : dut.t_pslverr_o;
  result.cycle = cycle_;
  result.done = true;
  port.results[port.op.handle] = result;
  port.state = ApbPort::State::idle;

  if (engine) {
    const ApbPort::Op &op = port.op;
    if (op.write) {
      const bool settled = traffic_idle() && cycle_ >= last_activity_ + kSettleCycles;
      const bool slverr = model_.apb_write(op.addr, op.data, op.strb, cycle_, settled);
      expect(slverr == result.slverr, "APB write 0x%03x = 0x%08x strb %x: PSLVERR %d, model %d", op.addr, op.data,
             op.strb, result.slverr, slverr);
    } else {
      const bool settled = traffic_idle() && cycle_ >= last_activity_ + kSettleCycles;
      const kp::ApbAnswer answer = model_.apb_read(op.addr, cycle_, settled);
      expect(answer.slverr == result.slverr, "APB read 0x%03x: PSLVERR %d, model %d", op.addr, result.slverr,
             answer.slverr);
      if (!result.slverr && (result.data & answer.mask) != (answer.data & answer.mask))
        error("APB read 0x%03x: 0x%08x, model 0x%08x (mask 0x%08x)", op.addr, result.data, answer.data,
              answer.mask);
      if (!settled && !result.slverr) check_counter_bounds(op.addr, result.data);
    }
  } else if (port.op.write && result.slverr) {
    error("kt_top APB write 0x%03x got PSLVERR", port.op.addr);
  }
  return true;
}

void Env::sample() {
  Vkp_tb_chain &dut = *dut_;

  // Outputs held low in reset
  if (!rst_n_) {
    if (cycle_ > 0 && (dut.mon_vrd_tready_o || dut.mon_pkt_tready_o || dut.m_pkt_tvalid_o ||
                       dut.m_pvd_tvalid_o || dut.e_pready_o))
      error("an engine ready, valid or PREADY is high in reset");
    return;
  }

  // Engine s_pkt
  const bool pkt_valid = dut.mon_pkt_tvalid_o;
  const bool pkt_ready = dut.mon_pkt_tready_o;
  bool first_beat_now = false;
  if (pkt_valid && pkt_ready) {
    Source::Beat beat;
    for (unsigned w = 0; w < 8; ++w) beat.data[w] = dut.mon_pkt_tdata_o[w];
    beat.keep = dut.mon_pkt_tkeep_o;
    beat.user = dut.mon_pkt_tuser_o;
    beat.last = dut.mon_pkt_tlast_o;
    if (!in_frame_) {
      const uint64_t outstanding = timing_base_ + timing_.size() - vrd_seen_;
      records_max_ = std::max(records_max_, outstanding + 1);
      if (outstanding >= 32) error("first beat accepted with %llu records waiting for verdicts", (unsigned long long)outstanding);
      in_frame_ = true;
      frame_user_ = beat.user;
      frame_bytes_.clear();
      frame_beats_ = 0;
      frame_fault_ = -1;
      model_.first_beat(time_ns_);
      if (trace_) std::printf("trace: cycle %llu first beat at %llu ns\n", (unsigned long long)cycle_,
                              (unsigned long long)time_ns_);
      first_beat_now = true;
      timing_.push_back({});
      ++figures_.packets;
      if (!figures_.first_accept) figures_.first_accept = cycle_;
      figures_.last_accept = cycle_;
    }
    const bool legal = beat.last ? beat.keep != 0 && (beat.keep & (beat.keep + 1)) == 0 : beat.keep == 0xFFFFFFFFu;
    if (!legal && frame_fault_ < 0) frame_fault_ = int(frame_beats_);
    ++frame_beats_;
    const unsigned lanes = beat.last ? kept_lanes(beat.keep) : 32;
    for (unsigned lane = 0; lane < lanes; ++lane)
      frame_bytes_.push_back(uint8_t(beat.data[lane / 4] >> (8 * (lane % 4))));
    if (beat.last) {
      model_.last_beat(frame_bytes_, frame_user_, frame_fault_);
      if (model_.last_key_open())
        error("stimulus: a keep fault on beat %d may fall either side of the record", frame_fault_);
      in_frame_ = false;
      Timing &timing = timing_.back();
      timing.last_cycle = cycle_;
      timing.last_seen = true;
      ++last_seen_;
    }
    pkt_expected_.push_back(beat);
    last_activity_ = cycle_;
  }

  // Time steps take effect one cycle after the jump, so a first beat of the
  // jump cycle or the next is still metered before the clear
  if (step_pending_) {
    model_.time_step(unsigned(step_first_beat_) + unsigned(first_beat_now));
    step_pending_ = false;
  }
  if (time_prev_valid_ && (time_ns_ < time_prev_ || time_ns_ - time_prev_ > kStepLimit)) {
    step_pending_ = true;
    step_first_beat_ = first_beat_now;
    ++surely_[kp::kTimeSteps];
    ++maybe_[kp::kTimeSteps];
  }
  time_prev_ = time_ns_;
  time_prev_valid_ = cycle_ > release_cycle_ + 1;

  // Engine s_vrd
  const bool vrd_valid = dut.mon_vrd_tvalid_o;
  const bool vrd_ready = dut.mon_vrd_tready_o;
  if (vrd_valid && vrd_ready) {
    const uint64_t data = dut.mon_vrd_tdata_o;
    const std::optional<kp::Extended> expected = model_.verdict(data);
    if (!expected) {
      error("verdict 0x%016llx accepted before its frame's last beat", (unsigned long long)data);
    } else {
      pvd_expected_.push_back({expected->pack(), vrd_seen_, model_.last_unsure()});
      count_packet(maybe_, *expected, true, false);
    }
    const uint64_t index = vrd_seen_ - timing_base_;
    if (index < timing_.size()) {
      timing_[index].vrd_cycle = cycle_;
      timing_[index].vrd_seen = true;
    }
    ++vrd_seen_;
    last_activity_ = cycle_;
    if (!chained_) vrd_valid_ = false;
  }

  // m_pvd
  if (dut.m_pvd_tvalid_o && pvd_ready_) {
    const std::array<uint64_t, 2> words = {uint64_t(dut.m_pvd_tdata_o[0]) | uint64_t(dut.m_pvd_tdata_o[1]) << 32,
                                           uint64_t(dut.m_pvd_tdata_o[2]) | uint64_t(dut.m_pvd_tdata_o[3]) << 32};
    const kp::Extended seen = kp::Extended::unpack(words);
    if (trace_) std::printf("trace: cycle %llu m_pvd %s\n", (unsigned long long)cycle_, seen.text().c_str());
    if (pvd_expected_.empty()) {
      error("extended verdict %s without an accepted verdict", seen.text().c_str());
    } else {
      const Expected want = pvd_expected_.front();
      pvd_expected_.pop_front();
      const kp::Extended model = kp::Extended::unpack(want.words);
      if (want.unsure) {
        // Outcome open: only the fields that do not depend on meter state are compared
        kp::Extended masked = seen;
        masked.colour = model.colour;
        masked.drop = model.drop;
        masked.cause = model.cause;
        masked.delay = model.delay;
        masked.shared = model.shared;
        if (masked.pack() != want.words || seen.colour > kp::Colour::red)
          error("packet %llu: extended verdict %s, model %s (outcome open)", (unsigned long long)want.id,
                seen.text().c_str(), model.text().c_str());
        model_.settle(model, seen);
      } else if (words != want.words) {
        error("packet %llu: extended verdict %s, model %s", (unsigned long long)want.id, seen.text().c_str(),
              model.text().c_str());
      }
    }
    // Latency from the later of the verdict and the last beat, when m_pvd was ready
    if (!timing_.empty()) {
      const Timing timing = timing_.front();
      timing_.pop_front();
      ++timing_base_;
      if (timing.last_seen && timing.vrd_seen) {
        const uint64_t from = std::max(timing.last_cycle, timing.vrd_cycle);
        figures_.latency_max = std::max(figures_.latency_max, cycle_ - from);
        ++figures_.latency_count;
      }
    }
    if (keep_log_) {
      pvd_log_.push_back(seen);
      pvd_cycles_.push_back(cycle_);
    }
    model_.add_pvd_out();
    count_packet(surely_, seen, true, true);
    count_packet(maybe_, seen, false, true);
    ++pvd_seen_;
    last_activity_ = cycle_;
  }

  // m_pkt
  if (dut.m_pkt_tvalid_o && pkt_ready_) {
    Source::Beat beat;
    for (unsigned w = 0; w < 8; ++w) beat.data[w] = dut.m_pkt_tdata_o[w];
    beat.keep = dut.m_pkt_tkeep_o;
    beat.user = dut.m_pkt_tuser_o;
    beat.last = dut.m_pkt_tlast_o;
    if (pkt_expected_.empty()) {
      error("m_pkt beat without an accepted s_pkt beat");
    } else {
      const Source::Beat &want = pkt_expected_.front();
      if (beat.data != want.data || beat.keep != want.keep || beat.user != want.user || beat.last != want.last)
        error("m_pkt beat differs from the s_pkt beat (keep 0x%08x/0x%08x last %d/%d)", beat.keep, want.keep,
              beat.last, want.last);
      pkt_expected_.pop_front();
    }
    last_activity_ = cycle_;
  }

  // APB
  apb_sample(*engine_apb_, true);
  apb_sample(*top_apb_, false);

  // Input stalls after the sweep
  if (init_seen_) {
    const bool pkt_stall = pkt_valid && !pkt_ready;
    const bool vrd_stall = vrd_valid && !vrd_ready;
    figures_.pkt_stalls += pkt_stall;
    figures_.vrd_stalls += vrd_stall;
    if (pkt_stall || vrd_stall) {
      model_.add_in_stall();
      ++surely_[kp::kInStalls];
      ++maybe_[kp::kInStalls];
    }
  }

  check_stable();
  count_history_.emplace_back(surely_, maybe_);
  if (count_history_.size() > 6) count_history_.pop_front();

  // Source handshakes
  if (rx_valid_ && dut.rx_tready_o) rx_.accepted();
  if (direct_valid_ && pkt_ready) direct_.accepted();
}

// Neither input ready may follow its valid: both valids flipped, readies compared
void Env::check_ready_independent() {
  Vkp_tb_chain &dut = *dut_;
  const bool pkt_ready = dut.mon_pkt_tready_o;
  const bool vrd_ready = dut.mon_vrd_tready_o;
  dut.d_pkt_tvalid_i = !dut.d_pkt_tvalid_i;
  dut.d_vrd_tvalid_i = !dut.d_vrd_tvalid_i;
  dut.eval();
  const bool pkt_flipped = dut.mon_pkt_tready_o;
  const bool vrd_flipped = dut.mon_vrd_tready_o;
  dut.d_pkt_tvalid_i = !dut.d_pkt_tvalid_i;
  dut.d_vrd_tvalid_i = !dut.d_vrd_tvalid_i;
  dut.eval();
  if (pkt_flipped != pkt_ready || vrd_flipped != vrd_ready)
    error("s_pkt_tready_o or s_vrd_tready_o depends on its valid input");
}

// COUNTER BOUNDS
void Env::count_packet(Counts &counts, const kp::Extended &e, bool at_metering, bool at_transfer) {
  if (at_transfer) {
    const unsigned colour = std::min(unsigned(e.colour), 2u);
    ++counts[kp::kPktsGreen + colour];
    counts[kp::kBytesGreen + colour] += e.length;
    ++counts[kp::kPvdOut];
  }
  if (at_metering) {
    counts[kp::kDropRed] += e.cause == kp::Cause::red;
    counts[kp::kDropPace] += e.cause == kp::Cause::pace;
    counts[kp::kShared] += e.shared;
    counts[kp::kUnmetered] += !e.a_applied && !e.b_applied;
    counts[kp::kNotKeyed] += e.not_keyed;
    counts[kp::kLenSat] += e.length_saturated;
  }
}

// A read in cycle c sees every event up to c - 5 and none after c - 1
void Env::check_counter_bounds(uint16_t addr, uint32_t value) {
  if (addr < kp::kRegPktsGreen || addr > kp::kRegPvdOut || count_history_.size() < 6) return;
  const unsigned index = (addr - kp::kRegPktsGreen) / kp::kCounterStride;
  if (index == kp::kScrubInv || (addr & kp::kCounterHigh) || model_.counter_open(kp::Counter(index))) return;
  const uint64_t base = model_.counter_base(kp::Counter(index));
  const uint64_t lower = count_history_[count_history_.size() - 5].first[index] + base;
  const uint64_t upper = count_history_.back().second[index] + base;
  ++bounded_reads_;
  if (uint32_t(value - uint32_t(lower)) > upper - lower)
    error("counter 0x%03x read %u in traffic, outside %llu to %llu", addr, value, (unsigned long long)lower,
          (unsigned long long)upper);
}

// AXI4-Stream rules on the engine outputs
void Env::check_stable() {
  Vkp_tb_chain &dut = *dut_;
  std::array<uint32_t, 11> pkt{};
  for (unsigned w = 0; w < 8; ++w) pkt[w] = dut.m_pkt_tdata_o[w];
  pkt[8] = dut.m_pkt_tkeep_o;
  pkt[9] = dut.m_pkt_tuser_o;
  pkt[10] = dut.m_pkt_tlast_o;
  std::array<uint32_t, 4> pvd{};
  for (unsigned w = 0; w < 4; ++w) pvd[w] = dut.m_pvd_tdata_o[w];

  if (last_pkt_valid_ && (!dut.m_pkt_tvalid_o || pkt != last_pkt_))
    error("m_pkt valid fell or its payload changed before the transfer");
  if (last_pvd_valid_ && (!dut.m_pvd_tvalid_o || pvd != last_pvd_))
    error("m_pvd valid fell or its payload changed before the transfer");
  last_pkt_valid_ = dut.m_pkt_tvalid_o && !pkt_ready_;
  last_pvd_valid_ = dut.m_pvd_tvalid_o && !pvd_ready_;
  last_pkt_ = pkt;
  last_pvd_ = pvd;
}

}  // namespace kp_tb
