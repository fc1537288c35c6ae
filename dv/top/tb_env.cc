#include "tb_env.h"

#include <cmath>
#include <cstdio>

#include "Vkt_top.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr uint64_t kLatencyBound = 64;

}  // namespace

uint32_t ctrl_value(bool port_mode, bool key_v6, unsigned ent_m, unsigned ent_n, unsigned wexp) {
  return uint32_t(port_mode) | uint32_t(key_v6) << 1 | (ent_m & 3) << 2 | (ent_n & 0xF) << 4 |
         (wexp & 0xF) << 8;
}

// CONSTRUCTION
Env::Env(const Options &options)
    : harness::Log(cycle_, options.error_limit),
      options_(options),
      rng_(harness::test_seed(options.seed, options.test_name)) {
  context_ = harness::new_context(rng_);
  dut_ = std::make_unique<Vkt_top>(context_.get(), "top");
  model_ = std::make_unique<kt::Model>();
  model_->on_error([this](const std::string &message) { error("model: %s", message.c_str()); });

  // Power-up: random flops only take their asynchronous reset on a clock edge in
  // simulation, so assertions and the reset checks start after the first edge.
  context_->assertOn(false);
  dut_->clk_i = 0;
  dut_->rst_ni = 1;
  dut_->eval();
  assert_reset();
  power_up_ = true;
  step(1);
  power_up_ = false;
  context_->assertOn(true);
  step(5);
  release_reset();
}

Env::~Env() {
  if (dut_) dut_->final();
}

// CLOCK
void Env::step(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) {
    if (cycle_ >= watchdog_) throw Abort{"watchdog expired at cycle " + std::to_string(cycle_)};
    drive_inputs();
    sample_and_check();
    context_->timeInc(1);
    dut_->clk_i = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk_i = 0;
    ++cycle_;
    ++measured_.cycles;
  }
}

bool Env::wait_until(const std::function<bool()> &predicate, uint64_t timeout, const std::string &what) {
  return harness::wait_until(*this, predicate, timeout, what);
}

// RESET
void Env::assert_reset() {
  rst_n_ = false;
  sweep_done_ = false;

  // Source, packet sink and APB master go down with the block
  active_ = false;
  presenting_ = false;
  pkt_expected_.clear();
  accept_cycles_.clear();
  if (apb_state_ != ApbState::idle) {
    apb_results_[apb_op_.handle] = ApbResult{0, true, cycle_, 0};
    apb_state_ = ApbState::idle;
  }
  last_pkt_ = {};
  last_vrd_ = {};
  last_exp_ = {};
}

void Env::release_reset() {
  rst_n_ = true;
  release_cycle_ = cycle_;
  accepted_ = 0;
  beats_accepted_ = 0;
  stalls_since_reset_ = 0;
  verdicts_ = 0;
  exports_ = 0;
  export_position_ = 0;
  verdict_log_.clear();
  verdict_cycles_.clear();
  accept_log_.clear();
  export_log_.clear();
  export_positions_.clear();
  model_->reset(cycle_);
}

void Env::reset(unsigned low_cycles) {
  assert_reset();
  step(low_cycles);
  release_reset();
}

void Env::wait_sweep() {
  wait_until([this] { return sweep_done_; }, 20000, "the table sweep after reset");
}

// TIME
void Env::set_time_rate(double ns_per_cycle) {
  time_base_ns_ = time_ns_;
  time_base_cycle_ = cycle_;
  time_rate_ = ns_per_cycle;
}

void Env::jump_time(uint64_t time_ns) {
  if (time_ns < time_ns_) throw Abort{"time may only move forward"};
  time_ns_ = time_ns;
  time_base_ns_ = time_ns;
  time_base_cycle_ = cycle_;
}

// SOURCE
void Env::send(const Frame &frame) {
  if (frame.bytes.empty()) throw Abort{"empty frame"};
  if (frame.keep_beat >= 0 && unsigned(frame.keep_beat) < frame.beats() &&
      keep_is_legal(frame, unsigned(frame.keep_beat), frame.keep_value)) {
    throw Abort{"forced keep value is legal, so it is no fault: " + frame.label};
  }
  queue_.push_back(frame);
}

void Env::send(const std::vector<Frame> &frames) {
  for (const Frame &frame : frames) send(frame);
}

void Env::set_pacing(Pacing pacing, double mean_gap) {
  pacing_ = pacing;
  mean_gap_ = mean_gap;
  next_start_ = double(cycle_);
}

bool Env::tready() const { return dut_->s_axis_tready_o; }

void Env::build_beat(SentBeat &beat) {
  std::mt19937_64 junk(rng_() ^ cycle_);
  harness::beat_words(frame_.bytes, beat_, [&] { return junk_lanes_ ? uint8_t(junk()) : uint8_t(0); }, beat.data);
  beat.keep = (int(beat_) == frame_.keep_beat) ? frame_.keep_value : legal_keep(frame_, beat_);
  beat.user = beat_ == 0 ? frame_.port : (junk_lanes_ ? uint8_t(junk() & 3) : frame_.port);
  beat.last = beat_ + 1 == frame_.beats();
}

bool Env::source_wants_valid() {
  if (!rst_n_) return false;
  if (presenting_) return true;
  if (active_) {
    if (beat_gap_probability_ > 0.0 && std::uniform_real_distribution<double>(0, 1)(rng_) < beat_gap_probability_)
      return false;
    build_beat(current_beat_);
    presenting_ = true;
    return true;
  }

  // Frame boundary
  if (queue_.empty()) {
    next_start_ = std::max(next_start_, double(cycle_));
    return false;
  }
  if (cycle_ < hold_until_ || cycle_ < gap_until_) return false;
  if (pacing_ == Pacing::line_rate) {
    if (!sweep_done_) next_start_ = double(cycle_);
    if (double(cycle_) + 1e-9 < next_start_) return false;
  }

  frame_ = std::move(queue_.front());
  queue_.pop_front();
  active_ = true;
  beat_ = 0;
  if (time_mode_ == TimeMode::frame_stamps && frame_.time_ns > time_ns_) jump_time(frame_.time_ns);
  if (pacing_ == Pacing::line_rate) next_start_ += harness::wire_cycles(frame_.bytes.size());
  build_beat(current_beat_);
  presenting_ = true;
  return true;
}

// DRIVE
void Env::ready_all(const Ready &ready) {
  ready_pkt_ = ready;
  ready_vrd_ = ready;
  ready_exp_ = ready;
}

void Env::drive_inputs() {
  Vkt_top &dut = *dut_;
  dut.rst_ni = rst_n_;

  // Time
  if (time_mode_ == TimeMode::linear) {
    const uint64_t now =
        time_base_ns_ + uint64_t(std::floor(double(cycle_ - time_base_cycle_) * time_rate_));
    time_ns_ = std::max(time_ns_, now);
  }

  // Sinks
  pkt_ready_ = harness::ready_now(ready_pkt_, cycle_, rng_);
  vrd_ready_ = harness::ready_now(ready_vrd_, cycle_, rng_);
  exp_ready_ = harness::ready_now(ready_exp_, cycle_, rng_);
  dut.m_pkt_tready_i = pkt_ready_;
  dut.m_vrd_tready_i = vrd_ready_;
  dut.m_exp_tready_i = exp_ready_;

  // APB
  if (apb_state_ == ApbState::idle && !apb_queue_.empty() && rst_n_) {
    apb_op_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_op_.prot = rng_() & 7;

    // A read with given PWDATA still takes its draw, so the random stream
    // runs on as it would after a plain read
    if (!apb_op_.write) {
      const uint32_t drawn = uint32_t(rng_());
      if (!apb_op_.given_pwdata) apb_op_.data = drawn;
    }
    apb_state_ = ApbState::setup;
    apb_waits_ = 0;
  }
  if (apb_state_ == ApbState::idle) {
    dut.psel_i = 0;
    dut.penable_i = 0;
    dut.paddr_i = uint16_t(rng_() & 0xFFF);
    dut.pwrite_i = rng_() & 1;
    dut.pwdata_i = uint32_t(rng_());
    dut.pstrb_i = rng_() & 0xF;
  } else {
    dut.psel_i = 1;
    dut.penable_i = apb_state_ == ApbState::access;
    dut.paddr_i = apb_op_.addr;
    dut.pwrite_i = apb_op_.write;
    const bool access = apb_state_ == ApbState::access;
    if (apb_op_.write || !access)
      dut.pwdata_i = apb_op_.data;
    else
      dut.pwdata_i = apb_op_.given_pwdata ? apb_op_.access_pwdata : harness::read_pwdata(apb_op_.data, cycle_);
    dut.pstrb_i = apb_op_.write ? apb_op_.strb : 0;
  }
  dut.pprot_i = apb_state_ == ApbState::idle ? (rng_() & 7) : apb_op_.prot;

  // Source; tready is read with tvalid low first, since it must not depend on it
  const bool valid = source_wants_valid();
  for (unsigned word = 0; word < 8; ++word)
    dut.s_axis_tdata_i[word] = valid ? current_beat_.data[word] : uint32_t(rng_());
  dut.s_axis_tkeep_i = valid ? current_beat_.keep : uint32_t(rng_());
  dut.s_axis_tuser_i = valid ? current_beat_.user : (rng_() & 3);
  dut.s_axis_tlast_i = valid ? current_beat_.last : (rng_() & 1);
  dut.time_ns_i = time_ns_;
  dut.s_axis_tvalid_i = 0;
  dut.eval();
  if (valid) {
    const bool ready_without = dut.s_axis_tready_o;
    dut.s_axis_tvalid_i = 1;
    dut.eval();
    if (bool(dut.s_axis_tready_o) != ready_without)
      error("s_axis_tready_o changed with s_axis_tvalid_i");
  }
}

// SAMPLE
void Env::check_reset_outputs() {
  const Vkt_top &dut = *dut_;
  if (dut.s_axis_tready_o || dut.m_pkt_tvalid_o || dut.m_vrd_tvalid_o || dut.m_exp_tvalid_o || dut.pready_o)
    error("an output valid or ready is high while rst_ni is low (tready %d pkt %d vrd %d exp %d pready %d)",
          dut.s_axis_tready_o, dut.m_pkt_tvalid_o, dut.m_vrd_tvalid_o, dut.m_exp_tvalid_o, dut.pready_o);
}

void Env::check_stable(const char *name, OutSample &previous, bool valid, bool ready, const Payload &data) {
  if (previous.valid) {
    if (!valid) error("%s: tvalid fell before its transfer", name);
    else if (previous.data != data) error("%s: payload changed while tvalid waited for tready", name);
  }
  previous.valid = valid && !ready;
  previous.data = data;
}

void Env::sample_and_check() {
  Vkt_top &dut = *dut_;
  if (!rst_n_) {
    if (!power_up_) check_reset_outputs();
    return;
  }

  // Receive stream
  const bool ready = dut.s_axis_tready_o;
  if (presenting_) {
    if (ready) {
      pkt_expected_.push_back(current_beat_);
      ++beats_accepted_;
      if (beat_ == 0) on_first_beat();
      if (current_beat_.last) {
        model_->last_beat(cycle_);
        active_ = false;
        if (pacing_ == Pacing::random_gaps && mean_gap_ > 0) {
          std::geometric_distribution<unsigned> gap(1.0 / (1.0 + mean_gap_));
          gap_until_ = cycle_ + 1 + gap(rng_);
        }
      }
      presenting_ = false;
      ++beat_;
    } else if (sweep_done_) {
      model_->rx_stall_cycle(cycle_);
      ++stalls_since_reset_;
      ++measured_.stalls;
      if (beat_ == 0) ++measured_.frame_stalls;
    }
  }
  if (ready) sweep_done_ = true;

  // Packet stream
  std::array<uint32_t, 8> pkt_data;
  for (unsigned word = 0; word < 8; ++word) pkt_data[word] = dut.m_pkt_tdata_o[word];
  const bool pkt_valid = dut.m_pkt_tvalid_o;
  Payload pkt_payload{};
  std::copy(pkt_data.begin(), pkt_data.end(), pkt_payload.begin());
  pkt_payload[8] = dut.m_pkt_tkeep_o;
  pkt_payload[9] = uint32_t(dut.m_pkt_tuser_o) << 1 | dut.m_pkt_tlast_o;
  check_stable("m_pkt", last_pkt_, pkt_valid, pkt_ready_, pkt_payload);
  if (pkt_valid && pkt_ready_) {
    if (pkt_expected_.empty()) {
      error("m_pkt: beat with no accepted input beat");
    } else {
      const SentBeat &want = pkt_expected_.front();
      if (want.data != pkt_data || want.keep != dut.m_pkt_tkeep_o || want.user != dut.m_pkt_tuser_o ||
          want.last != bool(dut.m_pkt_tlast_o)) {
        error("m_pkt: beat differs from the accepted beat (keep %08x/%08x user %u/%u last %d/%d data0 %08x/%08x)",
              unsigned(dut.m_pkt_tkeep_o), want.keep, unsigned(dut.m_pkt_tuser_o), want.user,
              int(dut.m_pkt_tlast_o), int(want.last), pkt_data[0], want.data[0]);
      }
      pkt_expected_.pop_front();
    }
  }

  // Verdict stream
  const uint64_t vrd_data = dut.m_vrd_tdata_o;
  const Payload vrd_payload{uint32_t(vrd_data), uint32_t(vrd_data >> 32)};
  check_stable("m_vrd", last_vrd_, dut.m_vrd_tvalid_o, vrd_ready_, vrd_payload);
  if (dut.m_vrd_tvalid_o && vrd_ready_) on_verdict(vrd_data);

  // Export stream
  std::array<uint32_t, 8> exp_data;
  Payload exp_payload{};
  for (unsigned word = 0; word < 8; ++word) exp_payload[word] = exp_data[word] = dut.m_exp_tdata_o[word];
  check_stable("m_exp", last_exp_, dut.m_exp_tvalid_o, exp_ready_, exp_payload);
  if (dut.m_exp_tvalid_o && exp_ready_) on_export(exp_data);

  // APB
  if (apb_state_ == ApbState::setup) {
    apb_state_ = ApbState::access;
  } else if (apb_state_ == ApbState::access) {
    if (dut.pready_o) {
      on_apb_complete();
      apb_state_ = ApbState::idle;
    } else {
      ++apb_waits_;
    }
  }
}

void Env::on_first_beat() {
  const int fault = (frame_.keep_beat >= 0 && unsigned(frame_.keep_beat) < frame_.beats()) ? frame_.keep_beat : -1;
  model_->packet(frame_.bytes, fault, frame_.port, time_ns_, cycle_);
  accept_cycles_.push_back(cycle_);
  if (keep_logs_) accept_log_.push_back(cycle_);
  ++accepted_;
  ++measured_.packets;
  measured_.last_accept_cycle = cycle_;
  last_first_beat_cycle_ = cycle_;
}

void Env::on_verdict(uint64_t data) {
  model_->observe_verdict(data, cycle_);
  if (data >> 53) error("verdict %llu: reserved bits 63:53 are set (%016llx)", (unsigned long long)verdicts_,
                        (unsigned long long)data);
  if (accept_cycles_.empty()) {
    error("verdict %016llx with no accepted packet waiting for one", (unsigned long long)data);
  } else {
    const uint64_t latency = cycle_ - accept_cycles_.front();
    accept_cycles_.pop_front();
    measured_.latency_max = std::max(measured_.latency_max, latency);
    latency_max_total_ = std::max(latency_max_total_, latency);
    measured_.latency_sum += latency;
    if (latency > kLatencyBound) ++measured_.latency_over;
    ++measured_.verdicts;
  }
  ++verdicts_;
  if (keep_logs_) {
    verdict_log_.push_back(kt::Verdict::unpack(data));
    verdict_cycles_.push_back(cycle_);
  }
}

void Env::on_export(const std::array<uint32_t, 8> &data) {
  kt::Wide wide{};
  for (unsigned word = 0; word < 8; ++word) wide[word / 2] |= uint64_t(data[word]) << (32 * (word % 2));
  model_->observe_export(wide, cycle_, time_ns_);

  const kt::ExportRecord record = kt::ExportRecord::unpack(wide);
  if (data[7] >> 29) error("export %llu: reserved bits 255:253 are set", (unsigned long long)exports_);
  if (unsigned(record.reason) == 0) error("export %llu: reason 0", (unsigned long long)exports_);

  // Records leave in operation order, so next_seq never steps back. It names a
  // packet accepted by now, or the next one, which fixes its wrap.
  const uint64_t position = accepted_ - uint16_t(uint16_t(accepted_) - record.next_seq);
  if (position < export_position_)
    error("export %llu: next_seq %u is behind the previous export's %u", (unsigned long long)exports_,
          record.next_seq, unsigned(export_position_ & 0xFFFF));
  export_position_ = std::max(export_position_, position);
  ++exports_;
  if (keep_logs_) {
    export_log_.push_back(record);
    export_positions_.push_back(position);
  }
}

// APB
unsigned Env::apb_post(bool write, uint16_t addr, uint32_t data, uint8_t strb) {
  const unsigned handle = apb_next_handle_++;
  apb_results_.resize(handle + 1);
  apb_queue_.push_back({handle, write, addr, data, strb});
  return handle;
}

unsigned Env::apb_post_read(uint16_t addr, uint32_t setup_pwdata, uint32_t access_pwdata) {
  const unsigned handle = apb_post(false, addr, setup_pwdata);
  apb_queue_.back().given_pwdata = true;
  apb_queue_.back().access_pwdata = access_pwdata;
  return handle;
}

bool Env::apb_done(unsigned handle) const {
  return handle < apb_results_.size() && apb_results_[handle].has_value();
}

Env::ApbResult Env::apb_result(unsigned handle) const { return apb_results_.at(handle).value(); }

void Env::on_apb_complete() {
  const Vkt_top &dut = *dut_;
  ApbResult result{dut.prdata_o, bool(dut.pslverr_o), cycle_, apb_waits_};

  // Wait states are allowed only while the internal reset is still being released
  if (apb_waits_ > 0 && cycle_ - apb_waits_ > release_cycle_ + 2)
    error("APB %s 0x%03x took %u wait states", apb_op_.write ? "write" : "read", apb_op_.addr, apb_waits_);

  if (apb_op_.write) {
    const kt::ApbResult want = model_->apb_write(apb_op_.addr, apb_op_.data, apb_op_.strb, cycle_);
    if (want.slverr_known) {
      if (want.slverr != result.slverr)
        error("APB write 0x%03x = 0x%08x strb %x: PSLVERR %d, expected %d", apb_op_.addr, apb_op_.data,
              apb_op_.strb, result.slverr, want.slverr);
    } else {
      model_->apb_resolve(result.slverr);
    }
  } else {
    const kt::ApbResult want = model_->apb_read(apb_op_.addr, cycle_);
    if (want.slverr_known && want.slverr != result.slverr)
      error("APB read 0x%03x: PSLVERR %d, expected %d", apb_op_.addr, result.slverr, want.slverr);
    if (!result.slverr && ((result.data ^ want.data) & want.data_mask))
      error("APB read 0x%03x: 0x%08x, expected 0x%08x under mask 0x%08x", apb_op_.addr, result.data, want.data,
            want.data_mask);
    if (apb_op_.addr == kStatus && !result.slverr) model_->observe_status(result.data, cycle_);
  }
  apb_results_[apb_op_.handle] = result;
}

Env::ApbResult Env::read_full(uint16_t addr) {
  const unsigned handle = apb_post(false, addr);
  wait_until([&] { return apb_done(handle); }, 1000, "an APB read");
  if (!apb_done(handle)) throw Abort{"APB read never completed"};
  return apb_result(handle);
}

Env::ApbResult Env::read_with_pwdata(uint16_t addr, uint32_t setup_pwdata, uint32_t access_pwdata) {
  const unsigned handle = apb_post_read(addr, setup_pwdata, access_pwdata);
  wait_until([&] { return apb_done(handle); }, 1000, "an APB read");
  if (!apb_done(handle)) throw Abort{"APB read never completed"};
  return apb_result(handle);
}

Env::ApbResult Env::write_full(uint16_t addr, uint32_t data, uint8_t strb) {
  const unsigned handle = apb_post(true, addr, data, strb);
  wait_until([&] { return apb_done(handle); }, 1000, "an APB write");
  if (!apb_done(handle)) throw Abort{"APB write never completed"};
  return apb_result(handle);
}

uint32_t Env::read(uint16_t addr) { return read_full(addr).data; }

bool Env::write(uint16_t addr, uint32_t data, uint8_t strb) { return write_full(addr, data, strb).slverr; }

// REGISTER STEPS
void Env::program(const std::array<uint32_t, kt::kNodes> &words) {
  for (unsigned i = 0; i < kt::kNodes; ++i) {
    if (write(uint16_t(kNode + 4 * i), words[i])) error("node %u write got PSLVERR", i);
  }
}

bool Env::commit() { return write(kCmd, kCmdCommit); }

void Env::load_program(const std::array<uint32_t, kt::kNodes> &words) {
  program(words);
  if (commit()) error("commit got PSLVERR");
}

bool Env::flush_and_wait(uint64_t timeout) {
  if (write(kCmd, kCmdFlush)) {
    error("flush command got PSLVERR");
    return false;
  }
  const uint64_t end = cycle_ + timeout;
  while (status() & kFlushBusy) {
    if (cycle_ >= end) {
      error("flush still busy after %llu cycles", (unsigned long long)timeout);
      return false;
    }
    step(32);
  }
  return true;
}

// DRAIN
void Env::drain(uint64_t timeout, unsigned quiet) {
  ready_all(Ready::always());
  const uint64_t end = cycle_ + timeout;
  unsigned idle = 0;
  while (idle < quiet) {
    if (cycle_ >= end) {
      error("drain: outputs still busy after %llu cycles (%zu frames queued, %zu verdicts owed)",
            (unsigned long long)timeout, source_pending(), accept_cycles_.size());
      break;
    }
    const bool busy = !source_idle() || !accept_cycles_.empty() || !apb_idle() || dut_->m_pkt_tvalid_o ||
                      dut_->m_vrd_tvalid_o || dut_->m_exp_tvalid_o;
    idle = busy ? 0 : idle + 1;
    step();
  }
  if (!pkt_expected_.empty()) error("m_pkt: %zu accepted beats never came out", pkt_expected_.size());
  model_->drain(cycle_);
}

// MEASUREMENTS
void Env::clear_measurements() {
  measured_ = Measurements{};
  measured_.first_cycle = cycle_;
}

void Env::figure(const std::string &name, double value, const char *unit) {
  std::printf("figure: %s %s = %.10g%s%s\n", options_.test_name.c_str(), name.c_str(), value, *unit ? " " : "", unit);
}

// RESULT
std::vector<Frame> Env::pcap(const std::string &name) const {
  return read_pcap(options_.pcap_dir + "/" + name + ".pcap");
}

void Env::finish() {
  if (rst_n_) drain();
  std::printf("summary: %llu cycles, %llu verdicts and %llu exports checked, latency max %llu\n",
              (unsigned long long)cycle_, (unsigned long long)model_->verdicts_checked(),
              (unsigned long long)model_->exports_checked(), (unsigned long long)latency_max_total_);
}

void Env::write_coverage(const std::string &path) {
#if VM_COVERAGE
  context_->coveragep()->write(path.c_str());
#else
  (void)path;
#endif
}

}  // namespace tb
