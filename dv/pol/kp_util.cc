#include "kp_util.h"

namespace kp_tb {

Frame frame_of(const kp::FlowId &flow, unsigned length, uint8_t port) {
  return raw_frame(kp::ipv4_frame(flow, length), port);
}

Frame raw_frame(const std::vector<uint8_t> &bytes, uint8_t port) {
  Frame frame;
  frame.bytes = bytes;
  frame.port = port;
  return frame;
}

uint64_t verdict_word(std::mt19937_64 &rng, unsigned cls) {
  return (rng() & ~(uint64_t(0xF) << 13)) | uint64_t(cls & 0xF) << 13;
}

kp::FlowId class_flow(unsigned cls, unsigned index) {
  kp::FlowId flow;
  flow.sport = uint16_t((cls & 0xF) << 12 | (index & 0xFFF));
  flow.source = 0x0A000000u + (index >> 12) + 1;
  flow.destination = 0xC0A80001u;
  return flow;
}

kp::ClassEntry policer(unsigned profile, bool red_drop) {
  kp::ClassEntry entry;
  entry.a_en = true;
  entry.a_prof = profile;
  entry.red_drop = red_drop;
  return entry;
}

kp::ClassEntry pacer(unsigned profile) {
  kp::ClassEntry entry;
  entry.b_en = true;
  entry.b_pacer = true;
  entry.b_prof = profile;
  return entry;
}

kp::ClassEntry two_rate(unsigned committed, unsigned peak, bool red_drop) {
  kp::ClassEntry entry = policer(committed, red_drop);
  entry.b_en = true;
  entry.b_prof = peak;
  return entry;
}

kp::ClassEntry policed_pacer(unsigned policer_profile, unsigned pacer_profile, bool red_drop) {
  kp::ClassEntry entry = two_rate(policer_profile, pacer_profile, red_drop);
  entry.b_pacer = true;
  return entry;
}

void setup(Env &env, bool chained) {
  env.set_chained(chained);
  env.start();
  if (chained) env.load_port_tree();
}

void send_at(Env &env, const Frame &frame, uint64_t verdict, uint64_t time_ns) {
  env.set_time_rate(0);
  env.set_time(time_ns);
  const uint64_t before = env.figures().packets;
  env.send(frame, verdict);
  if (!env.wait_until([&] { return env.figures().packets > before; }, 20000, "a first beat at the engine"))
    throw Abort{"a frame was not taken"};
}

void finish_checks(Env &env) {
  env.drain();
  env.check_counters();
}

size_t count_pvd(const Env &env, size_t first, const std::function<bool(const kp::Extended &)> &predicate) {
  size_t count = 0;
  for (size_t i = first; i < env.pvd_log().size(); ++i) count += predicate(env.pvd_log()[i]);
  return count;
}

void feed(Env &env, const std::function<void()> &push_one, const std::function<bool()> &done, uint64_t limit,
          size_t low_water) {
  const uint64_t end = env.cycle() + limit;
  while (!done()) {
    while (env.source().pending() < low_water && !done()) push_one();
    if (env.cycle() >= end) {
      env.error("traffic did not finish within %llu cycles", (unsigned long long)limit);
      return;
    }
    env.step();
  }
}

}  // namespace kp_tb
