#include <map>
#include <set>

#include "tb_util.h"

namespace tb {

namespace {

// A flush walk gets at least one slot in 64, three cycles each
constexpr uint64_t kFlushBound = uint64_t(kt::kPairs) * 64 * 3 + 4096;

// Scanner ops between packets that never export: aging with the largest timeout
void scanner_noise(Env &env) {
  if (env.write(kAgeTimeout, 0xFFFFFFFFu)) env.error("AGE_TIMEOUT write got PSLVERR");
  if (env.write(kAgeInterval, 1)) env.error("AGE_INTERVAL write got PSLVERR");
}

void aging_off(Env &env) {
  if (env.write(kAgeInterval, 0)) env.error("AGE_INTERVAL write got PSLVERR");
}

std::set<unsigned> flows_of(Env &env, size_t first, size_t count) {
  std::set<unsigned> flows;
  for (size_t i = first; i < first + count && i < env.verdict_log().size(); ++i)
    if (!env.verdict_log()[i].not_keyed) flows.insert(env.verdict_log()[i].flow);
  return flows;
}

// One flush under traffic: returns its duration in cycles
uint64_t flush_while_feeding(Env &env, const std::vector<Frame> &frames, unsigned warmup,
                             uint64_t bound = kFlushBound) {
  feed(env, frames, [&] { return env.packets_accepted() >= warmup; }, 200000);
  const uint64_t start = env.cycle();
  if (env.write(kCmd, kCmdFlush)) env.error("flush command got PSLVERR");
  env.expect(env.write(kCmd, kCmdFlush), "a second flush while FLUSH_BUSY must get PSLVERR");
  uint64_t polls = 0;
  feed(env, frames, [&] { return (++polls % 8) == 0 && !(env.status() & kFlushBusy); }, bound);
  return env.cycle() - start;
}

}  // namespace

TB_TEST(flows, one_flow) {
  env.set_watchdog(400000);
  start(env);
  scanner_noise(env);
  const std::vector<Frame> frames = env.pcap("one_flow");
  env.set_pacing(Pacing::line_rate);
  const size_t first = run(env, frames);
  aging_off(env);

  const std::set<unsigned> flows = flows_of(env, first, frames.size());
  env.expect(flows.size() == 1, "one 5-tuple gave %zu flow indices", flows.size());
  for (size_t i = first; i < env.verdict_log().size(); ++i)
    env.expect(env.verdict_log()[i].new_flow == (i == first), "verdict %zu: new-flow flag %d", i,
               env.verdict_log()[i].new_flow);
  env.expect(env.exports_seen() == 0, "no export expected before the flush, got %llu",
             (unsigned long long)env.exports_seen());

  env.flush_and_wait(kFlushBound);
  env.drain();
  const auto flushed = exports_of(env, kt::ExportReason::flushed);
  env.expect(flushed.size() == 1 && flushed[0].count == frames.size(), "flush must export the flow once with count %zu",
             frames.size());
  env.expect(check_flow_lives(env) == 0, "flows left after the flush");
  read_all_counters(env);
}

// One flow two packets past 2^k at every switch exponent, so the length and
// then the IAT statistics make their first exponential update
TB_TEST(flows, phase_switch) {
  env.set_watchdog(1500000);
  start(env);
  const std::vector<Frame> trace = env.pcap("one_flow");
  env.set_pacing(Pacing::random_gaps, 2.0);
  for (unsigned wexp = 8; wexp <= 12; ++wexp) {
    if (env.write(kCtrl, ctrl_value(0, 0, 0, 8, wexp))) env.error("CTRL write got PSLVERR");
    const size_t packets = (size_t(1) << wexp) + 2;
    std::vector<Frame> frames;
    while (frames.size() < packets) frames.push_back(trace[frames.size() % trace.size()]);
    const size_t first = run(env, frames);

    // Packet P of the flow, with P packets before it, is exponential from P = 2^k on
    const std::vector<kt::Verdict> &log = env.verdict_log();
    if (log.size() >= first + packets) {
      env.expect(!log[first + packets - 3].exp_phase && log[first + packets - 2].exp_phase,
                 "k = %u: exponential flag %d on packet 2^k - 1 and %d on packet 2^k", wexp,
                 log[first + packets - 3].exp_phase, log[first + packets - 2].exp_phase);
    }

    const size_t first_export = env.export_log().size();
    env.flush_and_wait(kFlushBound);
    env.drain();
    const auto flushed = exports_of(env, kt::ExportReason::flushed, first_export);
    env.expect(flushed.size() == 1 && flushed[0].count == packets, "k = %u: flush must export one flow of %zu packets",
               wexp, packets);
  }
  env.expect(check_flow_lives(env) == 0, "flows left after the flushes");
}

TB_TEST(flows, four_flows_one_set) {
  env.set_watchdog(600000);
  start(env);
  scanner_noise(env);
  const std::vector<Frame> frames = env.pcap("four_flows_one_set");
  env.set_pacing(Pacing::line_rate);
  const size_t first = run(env, frames);

  // Burst above line rate as well
  env.set_pacing(Pacing::back_to_back);
  run(env, frames);
  aging_off(env);

  const std::set<unsigned> flows = flows_of(env, first, env.verdict_log().size() - first);
  std::set<unsigned> sets;
  std::set<unsigned> ways;
  for (unsigned flow : flows) {
    sets.insert(flow >> 2);
    ways.insert(flow & 3);
  }
  env.expect(flows.size() == 4 && sets.size() == 1 && ways.size() == 4,
             "four flows of one set must take its four ways (%zu flows, %zu sets)", flows.size(), sets.size());
  env.expect(env.exports_seen() == 0, "no export expected, got %llu", (unsigned long long)env.exports_seen());

  env.flush_and_wait(kFlushBound);
  env.drain();
  const auto flushed = exports_of(env, kt::ExportReason::flushed);
  env.expect(flushed.size() == 4, "flush exported %zu flows, expected 4", flushed.size());
  for (const kt::ExportRecord &record : flushed)
    env.expect(record.count == 2 * frames.size() / 4, "flow %u flushed with count %u", record.flow, record.count);
  env.expect(check_flow_lives(env) == 0, "flows left after the flush");
  read_all_counters(env);
}

TB_TEST(flows, two_flows_alternating) {
  env.set_watchdog(600000);
  start(env);
  scanner_noise(env);
  const std::vector<Frame> frames = env.pcap("two_flows_alternating");
  env.set_pacing(Pacing::line_rate);
  const size_t first = run(env, frames);
  env.set_pacing(Pacing::back_to_back);
  run(env, frames);
  aging_off(env);

  const std::set<unsigned> flows = flows_of(env, first, env.verdict_log().size() - first);
  env.expect(flows.size() == 2, "two flows gave %zu flow indices", flows.size());
  env.flush_and_wait(kFlushBound);
  env.drain();
  const auto flushed = exports_of(env, kt::ExportReason::flushed);
  env.expect(flushed.size() == 2, "flush exported %zu flows, expected 2", flushed.size());
  for (const kt::ExportRecord &record : flushed)
    env.expect(record.count == frames.size(), "flow %u flushed with count %u", record.flow, record.count);
  env.expect(check_flow_lives(env) == 0, "flows left after the flush");
}

TB_TEST(flows, random_flows) {
  env.set_watchdog(800000);
  start(env);
  scanner_noise(env);
  const std::vector<Frame> frames = env.pcap("random_flows");
  env.set_pacing(Pacing::random_gaps, 1.5);
  env.ready_vrd(Ready::random(0.8));
  env.ready_exp(Ready::random(0.7));
  run(env, frames);
  aging_off(env);
  env.flush_and_wait(kFlushBound);
  env.drain();
  env.expect(check_flow_lives(env) == 0, "flows left after the flush");
  read_all_counters(env);
}

TB_TEST(flows, random_new_flows) {
  env.set_watchdog(400000);
  start(env);
  scanner_noise(env);
  const std::vector<Frame> frames = env.pcap("random_new_flows");
  env.set_pacing(Pacing::line_rate);
  const size_t first = run(env, frames);
  aging_off(env);

  // Eight sets of four ways fill with the first 32 flows, then every packet evicts
  size_t victims = 0;
  for (size_t i = first; i < env.verdict_log().size(); ++i) {
    const kt::Verdict &v = env.verdict_log()[i];
    env.expect(v.new_flow, "verdict %zu: every packet is a new flow", i);
    victims += v.victim;
  }
  env.expect(victims == frames.size() - 32, "%zu victims, expected %zu", victims, frames.size() - 32);
  const auto evicted = exports_of(env, kt::ExportReason::evicted);
  env.expect(evicted.size() == victims, "%zu eviction exports for %zu victims", evicted.size(), victims);
  for (const kt::ExportRecord &record : evicted)
    env.expect(record.count == 1, "evicted flow %u has count %u, expected 1", record.flow, record.count);
  env.flush_and_wait(kFlushBound);
  env.drain();
  env.expect(exports_of(env, kt::ExportReason::flushed).size() == 32, "flush must export the 32 resident flows");
  env.expect(check_flow_lives(env) == 0, "flows left after the flush");
  read_all_counters(env);
}

TB_TEST(flows, new_flow_back_to_back) {
  env.set_watchdog(300000);
  start(env);
  const std::vector<Frame> frames = env.pcap("new_flow_back_to_back");
  env.set_pacing(Pacing::back_to_back);
  const size_t first = run(env, frames);
  for (size_t i = 0; i + 1 < frames.size(); i += 2) {
    const kt::Verdict &a = env.verdict_log()[first + i];
    const kt::Verdict &b = env.verdict_log()[first + i + 1];
    env.expect(a.new_flow && !b.new_flow && a.flow == b.flow,
               "pair %zu: first must insert and second hit the same flow (new %d/%d, flow %u/%u)", i / 2, a.new_flow,
               b.new_flow, a.flow, b.flow);
  }
  env.flush_and_wait(kFlushBound);
  env.drain();
  env.expect(check_flow_lives(env) == 0, "flows left after the flush");
}

TB_TEST(flows, evict_race) {
  env.set_watchdog(600000);
  start(env);

  // Time units of 2^20 ns, so every packet arrives in one unit and all ways tie on idle time
  if (env.write(kTscale, 20)) env.error("TSCALE write got PSLVERR on an empty, idle block");
  const std::vector<Frame> frames = env.pcap("evict_race");
  env.set_pacing(Pacing::back_to_back);
  const size_t first = run(env, frames);

  size_t close = 0;
  for (size_t i = 0; i < frames.size(); ++i) {
    if (frames[i].label != "miss") continue;
    const kt::Verdict &v = env.verdict_log()[first + i];
    env.expect(v.new_flow && v.victim && (v.flow & 3) == 0, "frame %zu: the miss must evict way 0 (flow %u, new %d, "
               "victim %d)", i, v.flow, v.new_flow, v.victim);
    close += env.accept_log()[first + i] - env.accept_log()[first + i - 1] <= 3;
  }
  env.expect(close >= 30, "only %zu of 40 misses came right behind their hit", close);
  const auto evicted = exports_of(env, kt::ExportReason::evicted);
  env.expect(evicted.size() == 40, "%zu evictions, expected 40", evicted.size());
  for (const kt::ExportRecord &record : evicted)
    env.expect(record.count == 2, "evicted flow %u has count %u: the hit right before the miss must be in it",
               record.flow, record.count);

  // Flush walks that reach set 0 while its flow runs back to back
  env.flush_and_wait(kFlushBound);
  const std::vector<Frame> race = env.pcap("flush_race");
  for (unsigned round = 0; round < 4; ++round) {
    std::vector<Frame> burst(race.begin() + 60 * round, race.begin() + 60 * (round + 1));
    env.send(burst);
    env.step(20 + 7 * round);
    if (env.write(kCmd, kCmdFlush)) env.error("flush command got PSLVERR");
    env.drain();
    while (env.status() & kFlushBusy) env.step(64);
  }
  env.drain();
  env.expect(check_flow_lives(env) == 0, "flows left after the flushes");

  // The race happened: a flush op placed right after a hit on the flow it exports
  size_t behind_hit = 0;
  const auto &exports = env.export_log();
  for (size_t e = 0; e < exports.size(); ++e) {
    const uint64_t position = env.export_positions()[e];
    if (exports[e].reason != kt::ExportReason::flushed || position == 0) continue;
    const kt::Verdict &before = env.verdict_log()[position - 1];
    behind_hit += !before.new_flow && before.flow == exports[e].flow;
  }
  env.expect(behind_hit >= 2, "only %zu flush ops came right behind a hit on their flow", behind_hit);
  env.figure("flush_right_behind_hit", double(behind_hit), "exports");
  read_all_counters(env);
}

TB_TEST(flows, alias_flows) {
  env.set_watchdog(300000);
  start(env);
  const std::vector<Frame> frames = env.pcap("alias_flows");
  env.set_pacing(Pacing::random_gaps, 1.0);
  const size_t first = run(env, frames);

  std::set<std::vector<uint8_t>> keys;
  size_t new_flows = 0;
  for (size_t i = 0; i < frames.size(); ++i) {
    keys.emplace(frames[i].bytes.begin() + 26, frames[i].bytes.begin() + 38);
    new_flows += env.verdict_log()[first + i].new_flow;
  }
  const std::set<unsigned> flows = flows_of(env, first, frames.size());
  env.expect(keys.size() == 12 && flows.size() == 6, "%zu keys must share %zu flow indices pairwise", keys.size(),
             flows.size());
  env.expect(new_flows == 6, "six aliasing pairs must make six flows, got %zu new flows", new_flows);
  env.flush_and_wait(kFlushBound);
  env.drain();
  const auto flushed = exports_of(env, kt::ExportReason::flushed);
  env.expect(flushed.size() == 6, "flush exported %zu flows, expected 6", flushed.size());
  env.expect(check_flow_lives(env) == 0, "flows left after the flush");
}

TB_TEST(flows, flush_under_traffic) {
  env.set_watchdog(4 * kFlushBound + 400000);
  start(env);
  const char *patterns[] = {"line_rate_one_flow", "line_rate_four_flows", "line_rate_random_flows"};
  for (const char *pattern : patterns) {
    const std::vector<Frame> frames = env.pcap(pattern);
    env.set_pacing(Pacing::line_rate);
    const size_t first_export = env.export_log().size();
    const uint64_t cycles = flush_while_feeding(env, frames, unsigned(env.packets_accepted() + 300));
    env.figure(std::string("flush_cycles_") + pattern, double(cycles), "cycles");
    env.expect(cycles <= kFlushBound, "%s: flush took %llu cycles", pattern, (unsigned long long)cycles);
    env.drain();

    // Every flow the walk found is exported once
    std::map<unsigned, unsigned> seen;
    for (const kt::ExportRecord &record : exports_of(env, kt::ExportReason::flushed, first_export))
      ++seen[record.flow];
    for (const auto &[flow, times] : seen)
      env.expect(times == 1, "%s: flow index %u flushed %u times in one walk", pattern, flow, times);
    env.expect(!seen.empty(), "%s: the flush exported nothing", pattern);
  }
  env.flush_and_wait(kFlushBound);
  env.drain();
  env.expect(check_flow_lives(env) == 0, "flows left after the last flush");
  read_all_counters(env);
}

// Arrival times across the 32-bit wrap, at large time scales, and IATs that saturate
// Flush while every packet evicts and m_exp drains slower than packets come,
// so export credits run out at the scanner's owed slots. The walk must still
// get one operation in every 64, and so ends within the bound of a
// quarter-rate export stream.
TB_TEST(flows, flush_export_backpressure) {
  env.set_watchdog(5000000);
  start(env);
  aging_off(env);
  const std::vector<Frame> frames = env.pcap("random_new_flows");
  env.set_pacing(Pacing::back_to_back);
  env.ready_exp(Ready::random(0.25));
  const uint64_t bound = uint64_t(kt::kPairs) * 64 * 4 * 11 / 10 + 4096;
  const uint64_t cycles = flush_while_feeding(env, frames, 64, bound);
  env.figure("flush_cycles_export_quarter_rate", double(cycles), "cycles");

  env.ready_exp(Ready::always());
  env.clear_source();
  env.drain();
  check_flow_lives(env);
}

TB_TEST(flows, time_wrap) {
  env.set_watchdog(600000);
  start(env);
  const std::vector<Frame> frames = slice(env.pcap("random_flows"), 0, 600);
  const std::vector<Frame> one = slice(env.pcap("one_flow"), 0, 200);
  struct Phase {
    unsigned tscale;
    uint64_t start_ns;
    double rate;
  };
  const Phase phases[] = {
      {0, (1ull << 32) - 40000, 100.0},        // wraps during the traffic
      {20, (1ull << 62) + 12345, 5000.0},       // bits 51:20 of a large time
      {7, (1ull << 39) - 300000, 60.0},         // wraps in 128 ns units
      {0, (1ull << 40) + 777, 3000.0},          // every IAT above 0xFFFF
  };
  if (env.write(kAgeTimeout, 200000)) env.error("AGE_TIMEOUT write got PSLVERR");
  if (env.write(kAgeInterval, 2)) env.error("AGE_INTERVAL write got PSLVERR");
  for (const Phase &phase : phases) {
    env.write(kAgeInterval, 0);
    env.flush_and_wait(kFlushBound);
    env.drain();
    if (env.write(kTscale, phase.tscale)) env.error("TSCALE %u refused on an empty block", phase.tscale);
    env.jump_time(std::max(env.time_ns(), phase.start_ns));
    env.set_time_rate(phase.rate);
    env.write(kAgeInterval, 2);
    env.set_pacing(Pacing::random_gaps, 3.0);
    run(env, frames);
    run(env, one);
  }
  env.write(kAgeInterval, 0);
  env.flush_and_wait(kFlushBound);
  env.drain();
  env.expect(check_flow_lives(env) == 0, "flows left after the last flush");
  read_all_counters(env);
}

TB_TEST(flows, aging_timeout_zero) {
  env.set_watchdog(600000);
  start(env);
  if (env.write(kAgeTimeout, 0)) env.error("AGE_TIMEOUT write got PSLVERR");
  if (env.write(kAgeInterval, 1)) env.error("AGE_INTERVAL write got PSLVERR");
  const std::vector<Frame> frames = env.pcap("random_flows");
  env.set_pacing(Pacing::line_rate);
  env.send(frames);
  env.wait_until([&] { return env.source_idle(); }, 200000, "the traffic to be sent");

  // Every flow ages on the next visit once traffic stops
  uint64_t polls = 0;
  env.wait_until([&] { return (++polls % 64) == 0 && env.read(kOccupancy) == 0; }, 200000, "OCCUPANCY to reach 0");
  aging_off(env);
  env.drain();

  const auto aged = exports_of(env, kt::ExportReason::aged);
  env.expect(!aged.empty(), "no flow was aged");
  uint32_t previous = 0;
  for (const kt::ExportRecord &record : aged) {
    const uint32_t idle = record.op_time - record.last;
    env.expect(idle != 0 && idle < 0x80000000u, "aged flow %u with op_time %u and last %u", record.flow,
               record.op_time, record.last);
    env.expect(int32_t(record.op_time - previous) >= 0, "aged op_time %u before the previous %u", record.op_time,
               previous);
    previous = record.op_time;
  }
  env.expect(check_flow_lives(env) == 0, "flows left after aging");
  read_all_counters(env);
}

TB_TEST(flows, aging_idle) {
  env.set_watchdog(900000);
  start(env);

  // 1,024 ns units, time running at 50 ns a cycle, timeout of 500 units
  constexpr uint32_t kTimeout = 500;
  constexpr double kRate = 50.0;
  if (env.write(kTscale, 10)) env.error("TSCALE write got PSLVERR on an empty, idle block");
  env.set_time_rate(kRate);
  if (env.write(kAgeTimeout, kTimeout)) env.error("AGE_TIMEOUT write got PSLVERR");
  if (env.write(kAgeInterval, 1)) env.error("AGE_INTERVAL write got PSLVERR");

  // Idle flows once each, and one flow refreshed every 200 cycles (about 10 units)
  std::vector<Frame> idle = env.pcap("random_flows");
  idle.resize(300);
  const std::vector<Frame> refreshed = env.pcap("one_flow");
  env.send(idle);
  size_t refresh_index = 0;
  const uint64_t refresh_end = env.cycle() + 80000;
  while (env.cycle() < refresh_end) {
    env.send(refreshed[refresh_index++ % refreshed.size()]);
    env.step(200);
  }
  const uint64_t refresh_packets = refresh_index;
  const uint64_t refresh_stop_cycle = env.cycle();

  uint64_t polls = 0;
  env.wait_until([&] { return (++polls % 64) == 0 && env.read(kOccupancy) == 0; }, 300000, "OCCUPANCY to reach 0");
  aging_off(env);
  env.drain();

  // Each flow is aged once its idle time exceeds the timeout, within two walks
  const uint64_t walk_units = uint64_t(2.0 * kt::kPairs * 6 * kRate / 1024.0) + 2;
  const auto aged = exports_of(env, kt::ExportReason::aged);
  std::set<uint32_t> refreshed_tags;
  for (const kt::ExportRecord &record : aged) {
    const uint32_t idle_units = record.op_time - record.last;
    env.expect(idle_units > kTimeout, "flow %u aged after %u units, timeout %u", record.flow, idle_units, kTimeout);
    env.expect(idle_units <= kTimeout + walk_units, "flow %u aged only after %u units (timeout %u, walk %llu)",
               record.flow, idle_units, kTimeout, (unsigned long long)walk_units);
    if (record.count > 1) refreshed_tags.insert(record.tag);
  }
  env.expect(aged.size() >= 2, "only %zu flows aged", aged.size());
  env.note("%llu refresh packets, refresh stopped at cycle %llu, %zu aged", (unsigned long long)refresh_packets,
           (unsigned long long)refresh_stop_cycle, aged.size());

  // The refreshed flow is aged once, after refreshing stopped, with all its packets
  size_t refreshed_exports = 0;
  for (const kt::ExportRecord &record : aged)
    if (record.count == refresh_packets) ++refreshed_exports;
  env.expect(refreshed_exports == 1, "the refreshed flow must be aged exactly once, with count %llu",
             (unsigned long long)refresh_packets);
  env.expect(env.read(kAged) == aged.size(), "AGED counter differs from the aged exports");
  env.expect(check_flow_lives(env) == 0, "flows left after aging");
  read_all_counters(env);
}

}  // namespace tb
