#include "kp_util.h"

namespace kp_tb {

using namespace kp;

namespace {

const uint32_t kOneMegabit = byte_time(64000, 21);

void every_class(Env &env, const ClassEntry &entry) {
  for (unsigned c = 0; c < kClasses; ++c) env.set_class(c, entry);
}

bool is_red(const Extended &e) { return e.colour == Colour::red; }

// E1: flows in rotation at 2 Mb/s each against a 1 Mb/s drop-red policer
void rotation(Env &env, unsigned flows, unsigned rounds) {
  env.set_watchdog(4000000);
  setup(env, true);
  env.set_profile(0, kOneMegabit, 0);
  every_class(env, policer(0, true));
  env.keep_log(true);
  // One round of 60-byte frames takes 240 us of NIC time, 2 Mb/s a flow
  const double cycles_per_packet = 3.5;
  env.set_time_rate(240000.0 / (double(flows) * cycles_per_packet));
  unsigned sent = 0;
  const unsigned total = flows * rounds;
  feed(
      env, [&] { env.send(frame_of(class_flow(1, sent % flows), 60)); ++sent; },
      [&] { return sent >= total; }, 8000000);
  env.drain(2000000);
  const size_t red = count_pvd(env, flows, is_red);
  const double share = double(red) / double(total - flows);
  env.figure("red_share_after_first_round", share);
  const size_t shared = count_pvd(env, 0, [](const Extended &e) { return e.shared; });
  env.figure("shared_fraction", double(shared) / double(total));
  // Flows on their own way are red half the time, flows on a shared pair more often
  env.expect(share > 0.4, "%.3f of the packets after the first round red, want half or more", share);
  finish_checks(env);
}

}  // namespace

KP_TEST(chain, e1_rotation_16k) { rotation(env, 16384, 3); }
KP_TEST(chain, e1_rotation_20k) { rotation(env, 20000, 3); }

// E1: thirteen flows colliding in both candidate sets
KP_TEST(chain, e1_thirteen_colliding) {
  setup(env, true);
  env.set_profile(0, kOneMegabit, 0);
  every_class(env, policer(0, true));
  const std::vector<FlowId> flows = flows_in_sets(2047, 2047, 13, class_flow(1, 0));
  env.set_time_rate(50.0);
  for (unsigned round = 0; round < 20; ++round)
    for (const FlowId &flow : flows) env.send(frame_of(flow, 60 + round * 10));
  env.drain();
  const size_t shared = count_pvd(env, 0, [](const Extended &e) { return e.shared; });
  env.expect(shared >= 1, "no packet of the thirteenth flow went to a shared pair");
  finish_checks(env);
}

// E1: a paced flow keeps its backlog while kt_top ages its entry out
KP_TEST(chain, e1_paced_flow_aged_out) {
  env.set_watchdog(4000000);
  setup(env, true);
  env.set_profile(1, byte_time(40960, 15), 50000000);  // 80 ns per byte, 100 Mb/s
  every_class(env, pacer(1));
  // Aging in kt_top: timeout 3 us in ns units, every cycle
  env.expect(!env.top_write(0x010, 3000), "AGE_TIMEOUT write got PSLVERR");
  env.expect(!env.top_write(0x014, 1), "AGE_INTERVAL write got PSLVERR");
  env.set_time_rate(2.0);
  const FlowId flow = class_flow(2, 77);
  for (unsigned i = 0; i < 6; ++i) {
    env.send(frame_of(flow, 1500));
    env.step(25000);  // 50 us, longer than the timeout and one aging walk
  }
  env.drain();
  const std::vector<Extended> &log = env.pvd_log();
  unsigned renewed = 0;
  uint32_t last_delay = 0;
  for (size_t i = 0; i < log.size(); ++i) {
    renewed += i > 0 && ((log[i].verdict >> 43) & 1);
    env.expect(i == 0 || log[i].delay > last_delay, "packet %zu delay %u not above %u", i, log[i].delay,
               last_delay);
    last_delay = log[i].delay;
  }
  env.expect(renewed > 0, "kt_top never aged the flow out between its packets");
  env.expect(!env.top_write(0x014, 0), "AGE_INTERVAL write got PSLVERR");
  finish_checks(env);
}

// E6: frames kt_top and the engine do not key, in a policed class
KP_TEST(chain, e6_not_keyed_chained) {
  setup(env, true);
  env.set_profile(0, kOneMegabit, 0);
  every_class(env, policer(0, true));
  env.set_time_rate(2.0);
  for (unsigned i = 0; i < 400; ++i) {
    const FlowId flow = class_flow(3, i);
    env.send(i % 2 ? raw_frame(ipv6_frame(flow, 100 + i)) : raw_frame(non_ip_frame(60 + i % 100)));
  }
  env.drain();
  const size_t dropped = count_pvd(env, 0, [](const Extended &e) { return e.drop && e.not_keyed; });
  env.expect(dropped >= 396, "%zu of 400 not-keyed frames dropped", dropped);
  finish_checks(env);
}

// Random flows and classes with backpressure on every output, a reset in mid-traffic
KP_TEST(chain, chain_random) {
  env.set_watchdog(4000000);
  std::mt19937_64 &rng = env.rng();
  for (unsigned life = 0; life < 2; ++life) {
    setup(env, true);
    for (unsigned p = 0; p < kProfiles; ++p)
      env.set_profile(p, byte_time(20000 + uint32_t(rng() % 45000), 4 + rng() % 14), uint32_t(rng() % 30000));
    for (unsigned c = 0; c < kClasses; ++c) env.write(uint16_t(kRegClass + 4 * c), uint32_t(rng()) & 0xFFF);
    env.expect(!env.top_write(0x010, 20000), "AGE_TIMEOUT write got PSLVERR");
    env.expect(!env.top_write(0x014, 3), "AGE_INTERVAL write got PSLVERR");
    env.ready_pvd(Ready::random(0.7));
    env.ready_pkt(Ready::random(0.8));
    env.ready_exp(Ready::random(0.5));
    env.set_time_rate(2.0833);
    const uint64_t reset_at = env.cycle() + 10000 + rng() % 20000;
    unsigned sent = 0;
    const unsigned total = 4000;
    const uint64_t end = env.cycle() + 600000;
    while ((sent < total || !env.traffic_idle()) && env.cycle() < end) {
      while (sent < total && env.source().pending() < 8) {
        const unsigned cls = rng() % kClasses;
        const unsigned length = rng() % 10 == 0 ? 60 + rng() % 9000 : 60 + rng() % 600;
        Frame frame = rng() % 10 == 0 ? raw_frame(ipv6_frame(class_flow(cls, rng() % 500), length))
                                      : frame_of(class_flow(cls, rng() % 3000), length, rng() & 3);
        env.send(frame);
        ++sent;
      }
      if (env.apb_idle() && rng() % 40 == 0)
        env.post(true, uint16_t(kRegClass + 4 * (rng() % 16)), uint32_t(rng()) & 0xFFF);
      else if (env.apb_idle() && rng() % 4 == 0)
        env.post(false, uint16_t(kRegPktsGreen + 4 * (rng() % 32)));
      env.step();
      if (life == 0 && env.cycle() >= reset_at) break;
    }
    if (life == 0) {
      env.reset(4);
      continue;
    }
    env.expect(sent == total, "only %u of %u frames sent", sent, total);
    env.ready_pvd(Ready::always());
    env.ready_pkt(Ready::always());
    env.ready_exp(Ready::always());
    finish_checks(env);
  }
}

// TARGETS: line rate behind kt_top with both meters, no input stalls, latency
namespace {

void line_rate(Env &env, const char *name, const std::function<FlowId(unsigned)> &flow_of, unsigned total) {
  env.set_watchdog(4000000);
  setup(env, true);
  env.set_profile(0, byte_time(41943, 5), 100000);  // 100 Gb/s policer
  env.set_profile(1, byte_time(41943, 6), 1000000); // 50 Gb/s pacer
  every_class(env, policed_pacer(0, 1, false));
  env.set_time_rate(1e9 / 480e6);
  env.source().set_pacing(Pacing::line_rate, 0, env.cycle());
  env.clear_figures();
  unsigned sent = 0;
  feed(env, [&] { env.send(frame_of(flow_of(sent), 60)); ++sent; }, [&] { return sent >= total; }, 4000000, 64);
  env.drain(1000000);
  const Figures &f = env.figures();
  const double mpps = 480.0 * double(f.packets - 1) / double(f.last_accept - f.first_accept);
  env.figure(std::string(name) + "_rate", mpps, "Mpps");
  env.figure(std::string(name) + "_s_pkt_stalls", double(f.pkt_stalls), "cycles");
  env.figure(std::string(name) + "_s_vrd_stalls", double(f.vrd_stalls), "cycles");
  env.figure(std::string(name) + "_pvd_latency_max", double(f.latency_max), "cycles");
  env.expect(mpps > 148.0, "%s: %.1f Mpps at the engine, below line rate", name, mpps);
  env.expect(f.pkt_stalls == 0 && f.vrd_stalls == 0, "%s: %llu s_pkt and %llu s_vrd stall cycles", name,
             (unsigned long long)f.pkt_stalls, (unsigned long long)f.vrd_stalls);
  env.expect(f.latency_max <= 16, "%s: extended verdict latency %llu cycles, above 16", name,
             (unsigned long long)f.latency_max);
  finish_checks(env);
}

}  // namespace

KP_TEST(targets, target_one_flow) {
  line_rate(env, "one_flow", [](unsigned) { return class_flow(1, 0); }, 20000);
}

KP_TEST(targets, target_four_flows_one_set) {
  const std::vector<FlowId> flows = flows_in_sets(99, 1099, 4, class_flow(1, 0));
  line_rate(env, "four_flows_one_set", [flows](unsigned i) { return flows[i % 4]; }, 20000);
}

KP_TEST(targets, target_random_flows) {
  std::mt19937_64 &rng = env.rng();
  line_rate(env, "random_flows", [&rng](unsigned) { return class_flow(1 + rng() % 15, rng() % 4096); }, 20000);
}

KP_TEST(targets, target_rotation_16k) {
  line_rate(env, "rotation_16k", [](unsigned i) { return class_flow(1 + (i / 4096) % 4, i % 4096); }, 2 * 16384);
}

}  // namespace kp_tb
