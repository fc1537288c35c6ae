#include <algorithm>

#include "kp_util.h"

namespace kp_tb {

using namespace kp;

namespace {

const uint32_t kOneMegabit = byte_time(64000, 21);  // 8,000 ns per byte
const uint32_t kGigabit = byte_time(32768, 12);     // 8 ns per byte
constexpr uint32_t kLargestHorizon = 0x3FFFFFFF;

void every_class(Env &env, const ClassEntry &entry) {
  for (unsigned c = 0; c < kClasses; ++c) env.set_class(c, entry);
}

bool is_shared(const Extended &e) { return e.shared; }

// Sends frames kt_top takes back to back, then drains
void send_all(Env &env, const std::vector<FlowId> &order, unsigned length) {
  unsigned sent = 0;
  feed(env, [&] { env.send(frame_of(order[sent], length)); ++sent; }, [&] { return sent >= order.size(); }, 2000000);
  env.drain(1000000);
}

bool same_flow(const FlowId &a, const FlowId &b) {
  return a.source == b.source && a.destination == b.destination && a.sport == b.sport && a.dport == b.dport;
}

std::vector<size_t> packets_of(const std::vector<FlowId> &order, const FlowId &flow, size_t first) {
  std::vector<size_t> found;
  for (size_t i = 0; i < order.size(); ++i)
    if (same_flow(order[i], flow)) found.push_back(first + i);
  return found;
}

std::optional<Place> place_of(Env &env, const FlowId &flow) {
  Record record;
  record.keyed = true;
  record.sets = flow_sets(flow);
  record.tag = flow_tag(flow);
  return env.model().find(record);
}

// E10: 16,384 paced flows that all hold debt, chained behind kt_top at line
// rate. A 1 Mb/s pacer gives a 60-byte frame 480 us, and a round of 16,384
// frames takes about 110 us, so every flow stays backlogged after its first
// packet.
void backlogged(Env &env, const std::string &name, unsigned rounds, const std::vector<FlowId> &flows) {
  const unsigned kFlows = unsigned(flows.size());
  env.set_watchdog(8000000);
  setup(env, true);
  env.set_profile(1, kOneMegabit, kLargestHorizon);
  every_class(env, pacer(1));
  env.set_time_rate(1e9 / 480e6);
  env.source().set_pacing(Pacing::line_rate, 0, env.cycle());
  env.clear_figures();
  const size_t first = env.pvd_log().size();
  unsigned sent = 0;
  const unsigned total = kFlows * rounds;
  feed(
      env,
      [&] {
        env.send(frame_of(flows[sent % kFlows], 60));
        ++sent;
      },
      [&] { return sent >= total; }, 6000000, 64);
  env.drain(1000000);
  env.source().set_pacing(Pacing::back_to_back, 0, env.cycle());

  const Figures &f = env.figures();
  const size_t shared = count_pvd(env, first, is_shared);
  const double fraction = double(shared) / double(total);
  size_t idle = 0;
  for (size_t i = first + kFlows; i < env.pvd_log().size(); ++i) idle += env.pvd_log()[i].delay == 0;
  const double mpps = 480.0 * double(f.packets - 1) / double(f.last_accept - f.first_accept);
  env.figure(name + "_shared_fraction", fraction);
  env.figure(name + "_shared_packets", double(shared));
  env.figure(name + "_rate", mpps, "Mpps");
  env.figure(name + "_s_pkt_stalls", double(f.pkt_stalls), "cycles");
  env.figure(name + "_s_vrd_stalls", double(f.vrd_stalls), "cycles");
  env.figure(name + "_pvd_latency_max", double(f.latency_max), "cycles");
  env.expect(env.pvd_log().size() - first == total, "%zu extended verdicts, want %u", env.pvd_log().size() - first,
             total);
  env.expect(idle == 0, "%zu packets after the first round met no backlog", idle);
  env.expect(fraction < 0.001, "%zu of %u packets (%.4f) on shared pairs, want under 0.1 %%", shared, total,
             fraction);
  env.expect(mpps > 148.0, "%.1f Mpps at the engine, below line rate", mpps);
  env.expect(f.pkt_stalls == 0 && f.vrd_stalls == 0, "%llu s_pkt and %llu s_vrd stall cycles",
             (unsigned long long)f.pkt_stalls, (unsigned long long)f.vrd_stalls);
  env.expect(f.latency_max <= 16, "extended verdict latency %llu cycles, above 16",
             (unsigned long long)f.latency_max);
  finish_checks(env);
}

// Flows of four classes that differ in their source port, as in the other
// rotation tests, or in every field of the key
std::vector<FlowId> rotation_flows() {
  std::vector<FlowId> flows;
  for (unsigned i = 0; i < 16384; ++i) flows.push_back(class_flow(1 + i / 4096, i % 4096));
  return flows;
}

std::vector<FlowId> random_flows(std::mt19937_64 &rng) {
  std::vector<FlowId> flows;
  for (unsigned i = 0; i < 16384; ++i) {
    FlowId flow;
    flow.source = uint32_t(rng());
    flow.destination = uint32_t(rng());
    flow.sport = uint16_t((1 + i % 4) << 12 | (rng() & 0xFFF));
    flow.dport = uint16_t(rng());
    flows.push_back(flow);
  }
  return flows;
}

}  // namespace

KP_TEST(table, e10_backlogged_16k) { backlogged(env, "e10_backlogged_16k", 3, rotation_flows()); }
KP_TEST(table, e10_backlogged_16k_random) {
  backlogged(env, "e10_backlogged_16k_random", 2, random_flows(env.rng()));
}
KP_TEST(targets, target_e10_backlogged_16k) { backlogged(env, "e10_backlogged_16k", 6, rotation_flows()); }
KP_TEST(targets, target_e10_backlogged_16k_random) {
  backlogged(env, "e10_backlogged_16k_random", 6, random_flows(env.rng()));
}

// Flows that share one candidate set and not the other, back to back behind
// kt_top. Nine flows of sets 500 and 1500 compete for those twelve ways with
// eight flows of sets 500 and 1600 and eight of sets 600 and 1500, so an
// insertion depends on ops just ahead of it that share only one of its sets.
// The 25 flows hold debt in 24 ways, so some end on the shared pair. Every
// flow is a backlogged pacer, so a lost or misplaced way shows in the delays.
KP_TEST(table, one_set_shared_back_to_back) {
  env.set_watchdog(4000000);
  setup(env, true);
  env.set_profile(1, kOneMegabit, kLargestHorizon);
  every_class(env, pacer(1));
  env.set_time_rate(2.0);
  std::vector<FlowId> flows = flows_in_sets(500, 1500, 9, class_flow(1, 0));
  const std::vector<FlowId> left = flows_in_sets(500, 1600, 8, class_flow(2, 0));
  const std::vector<FlowId> right = flows_in_sets(600, 1500, 8, class_flow(3, 0));
  flows.insert(flows.end(), left.begin(), left.end());
  flows.insert(flows.end(), right.begin(), right.end());
  std::mt19937_64 &rng = env.rng();
  std::vector<FlowId> order;
  for (unsigned round = 0; round < 40; ++round) {
    std::vector<FlowId> shuffled = flows;
    std::shuffle(shuffled.begin(), shuffled.end(), rng);
    order.insert(order.end(), shuffled.begin(), shuffled.end());
  }
  const size_t first = env.pvd_log().size();
  send_all(env, order, 60);

  // Stimulus: flows of each group in the shared set, and the shared pair reached
  unsigned left_in = 0, right_in = 0;
  for (const FlowId &flow : left) {
    const std::optional<Place> place = place_of(env, flow);
    left_in += place && place->sub_table == 0;
  }
  for (const FlowId &flow : right) {
    const std::optional<Place> place = place_of(env, flow);
    right_in += place && place->sub_table == 1;
  }
  const size_t shared = count_pvd(env, first, is_shared);
  env.note("%u flows of sets 500 and 1600 in set 500, %u of sets 600 and 1500 in set 1500, %zu packets shared",
           left_in, right_in, shared);
  env.expect(left_in + right_in > 0, "model: no flow sharing one set took a way in it");
  env.expect(shared > 0, "no flow of sets 500 and 1500 reached the shared pair");

  // Phase two: the ways go idle, and new flows of the same sets take them back to back
  env.set_time_rate(2000.0);
  env.step(20000);  // 40 ms, past every backlog
  env.set_time_rate(2.0);
  std::vector<FlowId> fresh = flows_in_sets(500, 1500, 10, class_flow(4, 0));
  const std::vector<FlowId> more = flows_in_sets(500, 1700, 4, class_flow(5, 0));
  fresh.insert(fresh.end(), more.begin(), more.end());
  order.clear();
  for (unsigned round = 0; round < 20; ++round) {
    std::vector<FlowId> shuffled = fresh;
    std::shuffle(shuffled.begin(), shuffled.end(), rng);
    order.insert(order.end(), shuffled.begin(), shuffled.end());
  }
  send_all(env, order, 60);
  finish_checks(env);
}

// A flow inserted in sub-table 1, because its set in sub-table 0 holds more
// busy ways, then hit back to back and from the RAM while other flows of its
// sets are inserted around it
KP_TEST(table, sub_table_one_hit) {
  setup(env, true);
  env.set_profile(1, kGigabit, kLargestHorizon);
  every_class(env, pacer(1));
  env.set_time_rate(2.0);
  const FlowId blocker = flows_in_sets(321, 1111, 1, class_flow(1, 0))[0];
  const std::vector<FlowId> pair = flows_in_sets(321, 1234, 3, class_flow(1, 0));
  const FlowId &flow = pair[0];

  const size_t first = env.pvd_log().size();
  std::vector<FlowId> order = {blocker, flow, flow, flow};
  send_all(env, order, 1500);
  const std::optional<Place> place = place_of(env, flow);
  env.expect(place && place->sub_table == 1 && place->set == 1234, "model: the flow is not in set 1234 of sub-table 1");

  // Back to back with two more flows of the same two sets, then alone after a gap
  order = {flow, pair[1], flow, pair[2], flow, flow};
  send_all(env, order, 1500);
  env.step(2000);
  order = {flow};
  send_all(env, order, 100);
  const std::vector<Extended> &log = env.pvd_log();
  const std::vector<size_t> indices = {1, 2, 3, 4, 6, 8, 9, 10};
  uint32_t last = 0;
  for (size_t i = 0; i < indices.size() && first + indices[i] < log.size(); ++i) {
    const Extended &e = log[first + indices[i]];
    env.expect(!e.shared && !e.drop, "packet %zu of the flow shared or dropped: %s", indices[i], e.text().c_str());
    env.expect(i == 0 || e.delay > last || indices[i] == 10, "packet %zu of the flow: delay %u after %u",
               indices[i], e.delay, last);
    last = e.delay;
  }
  env.expect(log.size() == first + 11 && log[first + 10].delay > 0, "the flow's last packet met no backlog");
  finish_checks(env);
}

// A pair of candidate sets whose twelve ways all hold debt: the thirteenth
// and fourteenth flows go to the shared pair, while flows that share only one
// of the two sets take a way in their other set
KP_TEST(table, twelve_ways_debt) {
  setup(env, true);
  env.set_profile(1, kOneMegabit, kLargestHorizon);
  every_class(env, pacer(1));
  env.set_time_rate(2.0);
  const std::vector<FlowId> pair = flows_in_sets(2047, 0, 14, class_flow(6, 0));
  const FlowId left = flows_in_sets(2047, 77, 1, class_flow(6, 0))[0];
  const FlowId right = flows_in_sets(88, 0, 1, class_flow(6, 0))[0];
  std::vector<FlowId> order;
  for (unsigned round = 0; round < 3; ++round) order.insert(order.end(), pair.begin(), pair.begin() + 12);
  for (unsigned round = 0; round < 3; ++round) {
    order.push_back(pair[12]);
    order.push_back(left);
    order.push_back(pair[13]);
    order.push_back(right);
    order.insert(order.end(), pair.begin(), pair.begin() + 12);
  }
  const size_t first = env.pvd_log().size();
  send_all(env, order, 200);
  const std::vector<Extended> &log = env.pvd_log();
  size_t wrong = 0;
  for (size_t i = 0; i < order.size() && first + i < log.size(); ++i) {
    const bool overflow = same_flow(order[i], pair[12]) || same_flow(order[i], pair[13]);
    wrong += log[first + i].shared != overflow;
  }
  env.expect(wrong == 0, "%zu packets with the shared flag where only the 13th and 14th flows belong there", wrong);
  const std::vector<size_t> late = packets_of(order, pair[13], first);
  env.expect(late.size() == 3 && late[0] < log.size() && log[late[0]].delay > 0,
             "the fourteenth flow did not meet the thirteenth's backlog on the shared pair");
  finish_checks(env);
}

// Scrubbing and the choice of sub-table. Flow F sits idle in set 1001 of
// sub-table 1 while set 1000 of sub-table 0, its other set, and set 1001 each
// hold five indebted flows. Two quiet scrub passes invalidate F's way. F's
// next packet is a miss whether or not its idle way was scrubbed, the tie
// sends it to set 1000, and flow H, whose other set is full, finds both its
// sets full. The model never scrubs, so the scrub must change nothing.
KP_TEST(table, scrub_idle_flow_choice) {
  setup(env, false);
  env.set_profile(0, kOneMegabit, 0);  // 1,500 bytes hold 12 ms of debt
  env.set_profile(1, kGigabit, 0);     // 100 bytes idle after 800 ns
  env.set_class(1, policer(0, false));
  env.set_class(2, policer(1, false));
  std::mt19937_64 &rng = env.rng();
  auto send = [&](const FlowId &flow, unsigned cls, unsigned length) {
    env.send(frame_of(flow, length), verdict_word(rng, cls));
  };
  env.set_time_rate(0);
  for (const FlowId &flow : flows_in_sets(1000, 1003, 10)) send(flow, 1, 1500);  // five in set 1000
  const FlowId idle_flow = flows_in_sets(1000, 1001, 1, class_flow(0, 1))[0];
  send(idle_flow, 2, 100);
  for (const FlowId &flow : flows_in_sets(1004, 1001, 11)) send(flow, 1, 1500);  // set 1001 full with F
  for (const FlowId &flow : flows_in_sets(1005, 1002, 12)) send(flow, 1, 1500);  // set 1002 full
  env.drain();
  const std::optional<Place> before = place_of(env, idle_flow);
  env.expect(before && before->sub_table == 1, "model: F not in sub-table 1");
  env.expect(env.model().busy_ways(0, 1000, tat_units(env.time_ns())) == 5, "model: set 1000 not at five busy ways");

  // Two scrub passes with F idle and every other flow in debt
  env.set_time_rate(0.1);
  env.step(2 * kContexts * 3 + 1000);
  env.set_time_rate(0);
  const uint32_t scrubbed = env.read(kRegScrubInv);
  env.note("SCRUB_INV %u before F returns", scrubbed);
  env.expect(scrubbed == 1, "SCRUB_INV %u, want F's way alone", scrubbed);

  send(idle_flow, 2, 100);
  const FlowId late = flows_in_sets(1000, 1002, 1, class_flow(0, 2))[0];
  send(late, 1, 100);
  env.drain();
  const std::vector<Extended> &log = env.pvd_log();
  env.expect(!log.empty() && log.back().shared, "flow H took a way after F's way was scrubbed");
  const std::optional<Place> after = place_of(env, idle_flow);
  env.expect(after && after->sub_table == 0, "model: F not moved to sub-table 0");
  finish_checks(env);
}

// Packets aimed at the scrubber's visit of their idle way, behind kt_top, in
// both sub-tables. A marker way is scrubbed first, and its count on SCRUB_INV
// starts a pair of packets to an idle way one to three sets later, after a
// delay swept over the trials. The second packet of the pair must meet the
// debt of the first.
KP_TEST(table, scrub_race_chained) {
  env.set_watchdog(6000000);
  setup(env, true);
  env.set_profile(0, kGigabit, 0);     // 64 bytes: 512 ns
  env.set_profile(1, kOneMegabit, 0);  // 1,500 bytes: 12 ms
  env.set_class(1, policer(0, false));
  env.set_class(2, policer(1, false));
  auto scrub_count = [&] { return env.read(kRegScrubInv); };
  size_t sent = env.pvd_log().size();
  auto send = [&](const FlowId &flow, unsigned length) {
    env.send(frame_of(flow, length));
    return sent++;
  };

  // Five indebted ways in set 2040 of each sub-table steer the trial flows
  // into the other sub-table's set
  constexpr uint16_t kBlocked = 2040;
  env.set_time_rate(0);
  for (const FlowId &flow : flows_in_sets(kBlocked, 2041, 10, class_flow(2, 0))) send(flow, 1500);
  for (const FlowId &flow : flows_in_sets(2042, kBlocked, 10, class_flow(2, 1))) send(flow, 1500);
  send(flows_in_sets(0, kBlocked, 1, class_flow(1, 0))[0], 64);
  env.drain();
  env.set_time_rate(1.0);
  env.step(600);
  env.set_time_rate(0);
  if (!env.wait_until([&] { return scrub_count() == 1; }, 200000, "the scrubber at set 0")) return;

  // Trials ahead of the scrubber, the first half in sub-table 0
  const unsigned trials = 64;
  std::vector<std::vector<FlowId>> groups;
  for (unsigned j = 0; j < trials; ++j) {
    const unsigned sub = j < trials / 2 ? 0 : 1;
    const uint16_t set = uint16_t(300 + 50 * (j % (trials / 2)));
    const uint16_t group = uint16_t(set + 1 + j % 3);
    const FlowId base = class_flow(1, 16 + j);
    send(sub ? flows_in_sets(kBlocked, set, 1, base)[0] : flows_in_sets(set, kBlocked, 1, base)[0], 64);
    groups.push_back(sub ? flows_in_sets(kBlocked, group, 4, base) : flows_in_sets(group, kBlocked, 4, base));
    for (const FlowId &flow : groups.back()) send(flow, 64);
  }
  env.drain();
  const std::optional<Place> first = place_of(env, groups.front()[3]);
  const std::optional<Place> last = place_of(env, groups.back()[3]);
  env.expect(first && first->sub_table == 0 && first->way == 3 && last && last->sub_table == 1 && last->way == 3,
             "model: the trial ways are not in place");
  env.set_time_rate(1.0);
  env.step(600);
  env.set_time_rate(0);

  std::vector<size_t> seconds;
  uint32_t count = scrub_count();
  for (unsigned j = 0; j < trials; ++j) {
    if (!env.wait_until([&] { return scrub_count() > count; }, 60000, "a marker way scrubbed")) break;
    const FlowId &target = groups[j][j % 4];
    env.step((j * 7) % 61);
    send(target, 64);
    env.step(j % 3);
    seconds.push_back(send(target, 64));
    env.step(300);
    count = scrub_count();
  }
  env.drain();
  const std::vector<Extended> &log = env.pvd_log();
  size_t green = 0;
  for (size_t index : seconds) green += index >= log.size() || log[index].colour != Colour::red;
  env.expect(seconds.size() == trials, "%zu of %u trials ran", seconds.size(), trials);
  env.expect(green == 0, "%zu second packets of a pair did not meet the first's debt", green);
  env.note("SCRUB_INV %u after the trials", scrub_count());
  finish_checks(env);
}

// The sweeps after a time step and after reset clear sub-table 1 as well:
// paced flows placed there with a backlog start new afterwards
KP_TEST(table, sweeps_clear_sub_table_one) {
  // Group 0 is stepped over, group 1 is reset over
  std::vector<FlowId> blockers[2], flows[2];
  for (unsigned group = 0; group < 2; ++group)
    for (unsigned k = 0; k < 8; ++k) {
      const uint16_t set = uint16_t(100 + 50 * group + 250 * k);
      blockers[group].push_back(flows_in_sets(set, uint16_t(set + 7), 1)[0]);
      flows[group].push_back(flows_in_sets(set, uint16_t(2047 - set), 1)[0]);
    }
  std::mt19937_64 &rng = env.rng();
  auto fill = [&](unsigned group) {
    for (unsigned k = 0; k < flows[group].size(); ++k) {
      env.send(frame_of(blockers[group][k], 1500), verdict_word(rng, 2));
      for (unsigned i = 0; i < 3; ++i) env.send(frame_of(flows[group][k], 1500), verdict_word(rng, 1));
    }
    env.drain();
    for (const FlowId &flow : flows[group]) {
      const std::optional<Place> place = place_of(env, flow);
      env.expect(place && place->sub_table == 1, "model: a paced flow is not in sub-table 1");
    }
  };
  for (unsigned life = 0; life < 2; ++life) {
    setup(env, false);
    env.set_profile(0, kOneMegabit, 0);
    env.set_profile(1, kGigabit, kLargestHorizon);
    env.set_class(2, policer(0, false));
    env.set_class(1, pacer(1));
    env.set_time_rate(2.0);
    if (life == 1) {
      // The first packet of each flow after reset must not find its backlog
      const size_t before = env.pvd_log().size();
      fill(1);
      const std::vector<Extended> &log = env.pvd_log();
      for (size_t i = before + 1; i < log.size(); i += 4)
        env.expect(log[i].delay == 0, "packet %zu after reset met a backlog of %u ns", i, log[i].delay);
      finish_checks(env);
      break;
    }

    // Time step backwards, then each flow once more
    fill(0);
    const size_t before = env.pvd_log().size();
    env.set_time(env.time_ns() - 1000000);
    env.step(4);
    env.wait_until([&] { return (env.read(kRegStatus) & kStatusStepBusy) == 0; }, 20000, "the step to end");
    for (const FlowId &flow : flows[0]) env.send(frame_of(flow, 1500), verdict_word(rng, 1));
    env.drain();
    const std::vector<Extended> &log = env.pvd_log();
    for (size_t i = before; i < log.size(); ++i)
      env.expect(log[i].delay == 0, "packet %zu after the step met a backlog of %u ns", i, log[i].delay);
    env.expect(log.size() == before + flows[0].size(), "%zu packets after the step", log.size() - before);

    // Group 1 in sub-table 1 with a backlog, then reset
    fill(1);
    finish_checks(env);
    env.reset(6);
  }
}

}  // namespace kp_tb
