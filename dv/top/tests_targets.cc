#include <cinttypes>
#include <cstdio>

#include "kt_stats.h"
#include "tb_util.h"

namespace tb {

namespace {

constexpr uint64_t kLatencyBound = 64;

struct Latency {
  uint64_t max = 0;
  double mean = 0;
  uint64_t over = 0;
  uint64_t count = 0;
};

// Latency of packets whose first beat was accepted at or after `from`
Latency latency_since(Env &env, size_t first_packet, uint64_t from = 0) {
  Latency latency;
  const std::vector<uint64_t> &accepts = env.accept_log();
  const std::vector<uint64_t> &verdicts = env.verdict_cycles();
  uint64_t sum = 0;
  for (size_t i = first_packet; i < accepts.size() && i < verdicts.size(); ++i) {
    if (accepts[i] < from) continue;
    const uint64_t cycles = verdicts[i] - accepts[i];
    latency.max = std::max(latency.max, cycles);
    latency.over += cycles > kLatencyBound;
    sum += cycles;
    ++latency.count;
  }
  latency.mean = latency.count ? double(sum) / double(latency.count) : 0.0;
  return latency;
}

void setup_busy_block(Env &env) {
  start(env);
  env.load_program(random_full_tree(env.rng()));

  // Scanner ops compete for slots without exporting
  if (env.write(kAgeTimeout, 0xFFFFFFFFu)) env.error("AGE_TIMEOUT write got PSLVERR");
  if (env.write(kAgeInterval, 1)) env.error("AGE_INTERVAL write got PSLVERR");
}

}  // namespace

TB_TEST(targets, latency_line_rate) {
  env.set_watchdog(400000);
  setup_busy_block(env);
  for (const char *pattern : {"line_rate_one_flow", "line_rate_four_flows", "line_rate_random_flows"}) {
    const std::vector<Frame> frames = env.pcap(pattern);
    const size_t first = env.accept_log().size();
    env.set_pacing(Pacing::line_rate);
    env.clear_measurements();
    env.send(frames);
    env.wait_until([&] { return env.source_idle(); }, 100000, "the pattern to be sent");
    const Measurements measured = env.measured();
    env.drain();

    const Latency latency = latency_since(env, first);
    const uint64_t span = env.accept_log().back() - env.accept_log()[first];
    const double mpps = 480.0 * double(frames.size() - 1) / double(span);
    const std::string name(pattern + 10);
    env.figure(name + "_input_stalls", double(measured.stalls), "cycles");
    env.figure(name + "_rate", mpps, "Mpps");
    env.figure(name + "_latency_max", double(latency.max), "cycles");
    env.figure(name + "_latency_mean", latency.mean, "cycles");
    env.expect(measured.stalls == 0, "%s: %llu input stall cycles at line rate", pattern,
               (unsigned long long)measured.stalls);
    env.expect(mpps > 148.0, "%s: the source ran at %.1f Mpps, below line rate", pattern, mpps);
    env.expect(latency.over == 0, "%s: %llu verdicts later than 64 cycles (max %llu)", pattern,
               (unsigned long long)latency.over, (unsigned long long)latency.max);
  }
  if (env.write(kAgeInterval, 0)) env.error("AGE_INTERVAL write got PSLVERR");
}

TB_TEST(targets, latency_burst) {
  env.set_watchdog(400000);
  setup_busy_block(env);
  const std::vector<Frame> frames = env.pcap("line_rate_random_flows");
  const std::vector<Frame> longer = env.pcap("random_flows");
  env.set_pacing(Pacing::back_to_back);
  env.clear_measurements();
  for (unsigned burst = 0; burst < 30; ++burst) {
    // Two-beat frames every two cycles, and mixed lengths back to back
    env.send(burst % 3 == 2 ? slice(longer, 40 * burst, 40) : slice(frames, 40 * burst, 40));
    env.wait_until([&] { return env.source_idle(); }, 20000, "the burst to be sent");
    env.step(100 + env.rng()() % 200);
  }
  const Measurements measured = env.measured();
  env.drain();
  const Latency latency = latency_since(env, 0);
  env.figure("burst_input_stalls", double(measured.stalls), "cycles");
  env.figure("burst_latency_max", double(latency.max), "cycles");
  env.figure("burst_latency_mean", latency.mean, "cycles");
  env.expect(latency.over == 0, "%llu verdicts later than 64 cycles in bursts (max %llu)",
             (unsigned long long)latency.over, (unsigned long long)latency.max);
  env.expect(measured.stalls == measured.frame_stalls, "bursts stalled inside frames with m_pkt ready");
  if (env.write(kAgeInterval, 0)) env.error("AGE_INTERVAL write got PSLVERR");
}

TB_TEST(targets, latency_after_stall) {
  env.set_watchdog(400000);
  setup_busy_block(env);
  const std::vector<Frame> frames = env.pcap("line_rate_random_flows");
  env.set_pacing(Pacing::line_rate);

  // m_vrd held for 3,000 cycles under line-rate traffic, then released
  const uint64_t hold_start = env.cycle() + 500;
  const uint64_t release = hold_start + 3000;
  env.ready_vrd(Ready::by([=](uint64_t cycle) { return cycle < hold_start || cycle >= release; }));
  env.send(frames);
  env.wait_until([&] { return env.source_idle(); }, 200000, "the traffic to be sent");
  env.drain();

  const Latency after = latency_since(env, 0, release);
  env.figure("after_stall_latency_max", double(after.max), "cycles");
  env.figure("after_stall_packets", double(after.count), "packets");
  env.expect(after.count > 1000, "only %llu packets after the stall", (unsigned long long)after.count);
  env.expect(after.over == 0, "%llu verdicts later than 64 cycles after the m_vrd stall (max %llu)",
             (unsigned long long)after.over, (unsigned long long)after.max);
  if (env.write(kAgeInterval, 0)) env.error("AGE_INTERVAL write got PSLVERR");
}

// Offered load above capacity: one operation every three cycles, and a
// flush that still ends with one slot in 64
TB_TEST(targets, flush_full_load) {
  env.set_watchdog(3000000);
  start(env);
  env.load_program(random_full_tree(env.rng()));
  const std::vector<Frame> frames = env.pcap("line_rate_random_flows");
  env.set_pacing(Pacing::back_to_back);

  feed(env, frames, [&] { return env.packets_accepted() >= 2000; }, 100000);
  uint64_t first_packets = env.packets_accepted();
  uint64_t first_cycle = env.cycle();
  feed(env, frames, [&] { return env.cycle() >= first_cycle + 30000; }, 40000);
  const double capacity = 480.0 * double(env.packets_accepted() - first_packets) / double(env.cycle() - first_cycle);
  env.figure("capacity", capacity, "Mpps");
  env.expect(capacity >= 159.5, "the pipeline took %.2f Mpps, below one operation every three cycles", capacity);

  if (env.write(kCmd, kCmdFlush)) env.error("flush command got PSLVERR");
  first_packets = env.packets_accepted();
  first_cycle = env.cycle();
  uint64_t polls = 0;
  feed(env, frames, [&] { return (++polls % 16) == 0 && !(env.status() & kFlushBusy); }, 2000000);
  const uint64_t cycles = env.cycle() - first_cycle;
  const double with_flush = 480.0 * double(env.packets_accepted() - first_packets) / double(cycles);
  env.figure("flush_full_load_cycles", double(cycles), "cycles");
  env.figure("capacity_during_flush", with_flush, "Mpps");
  env.expect(cycles <= uint64_t(kt::kPairs) * 64 * 3 + 4096, "flush under full load took %llu cycles",
             (unsigned long long)cycles);
  env.expect(with_flush >= 157.4, "packet capacity %.2f Mpps during the flush, below 157.5", with_flush);
  env.clear_source();
  env.drain();
  check_flow_lives(env);
}

// ACCURACY: 4,096-packet flows with the arrival times of the trace
TB_TEST(accuracy, accuracy_flush) {
  env.set_watchdog(3000000);
  env.keep_logs(true);
  start(env, ctrl_value(0, 0, 0, 8, 12));
  env.set_time_mode(TimeMode::frame_stamps);
  env.set_pacing(Pacing::back_to_back);
  const std::vector<Frame> frames = env.pcap("accuracy");

  const std::string path = env.options().out_dir + "/accuracy_exports.txt";
  FILE *dump = std::fopen(path.c_str(), "w");
  if (!dump) throw Abort{"cannot write " + path};

  uint64_t offset = 0;
  for (unsigned wexp : {12u, 11u, 8u}) {
    if (env.write(kCtrl, ctrl_value(0, 0, 0, 8, wexp))) env.error("CTRL write got PSLVERR");

    // Timestamps move past the previous run, so time stays monotonic
    std::vector<Frame> shifted = frames;
    for (Frame &frame : shifted) frame.time_ns += offset;
    offset = shifted.back().time_ns + 1000000 - frames.front().time_ns;
    const size_t first_export = env.export_log().size();
    run(env, shifted);
    env.flush_and_wait(200000);
    env.drain();

    const auto flushed = exports_of(env, kt::ExportReason::flushed, first_export);
    env.expect(flushed.size() == 6, "k = %u: %zu flows flushed, expected 6", wexp, flushed.size());
    for (const kt::ExportRecord &record : flushed) {
      env.expect(record.count == 4096, "k = %u: flow %u exported with count %u", wexp, record.flow, record.count);
      std::fprintf(dump,
                   "k=%u set=%u tag=%u count=%u len_mean=%.9g len_var=%.9g iat_mean=%.9g iat_var=%.9g "
                   "raw=%09" PRIx64 "/%07x/%09" PRIx64 "/%07x\n",
                   wexp, record.flow >> 2, record.tag, record.count, kt::mean_value(record.stats.len_mean),
                   kt::var_value(record.stats.len_var), kt::mean_value(record.stats.iat_mean),
                   kt::var_value(record.stats.iat_var), record.stats.len_mean, record.stats.len_var,
                   record.stats.iat_mean, record.stats.iat_var);
    }
  }
  std::fclose(dump);
  env.note("exported statistics written to %s", path.c_str());
  check_flow_lives(env);
}

}  // namespace tb
