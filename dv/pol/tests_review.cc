#include "kp_util.h"

namespace kp_tb {

using namespace kp;

namespace {

const uint32_t kGigabit = byte_time(32768, 12);  // 8 ns per byte
const uint64_t kScrubPass = uint64_t(kSets) * kWays * 3;  // cycles of one scrub pass with no traffic

uint32_t read_counter(Env &env, uint16_t addr) {
  env.step(8);
  return env.read(addr);
}

}  // namespace

// SCRUB_INV counts contexts. A visit to pair 20 (set 5, way 0) also looks at
// shared pair 4 and clears both, and a later visit clears shared pair 5 alone.
KP_TEST(review, scrub_inv_counts_contexts) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  env.set_profile(0, kGigabit, 0);
  env.set_class(4, policer(0, false));
  env.set_class(5, policer(0, false));
  const FlowId flow = flows_in_set(5, 1).front();
  env.send(frame_of(flow, 64), verdict_word(rng, 4));
  env.send(raw_frame(non_ip_frame(64)), verdict_word(rng, 4));
  env.send(raw_frame(non_ip_frame(64)), verdict_word(rng, 5));
  env.drain();
  env.expect(env.model().way(5, 0).valid && env.model().pair(4).valid && env.model().pair(5).valid,
             "the three contexts were not written");

  // Every TAT is below now - 0 well within one pass
  env.step(2 * kScrubPass);
  const uint32_t value = read_counter(env, kRegScrubInv);
  env.expect(value == 3, "SCRUB_INV %u, want 3", value);
  finish_checks(env);
}

// LEN_SAT counts a frame when it is metered, like the other packet counters,
// and not when its record forms. With m_pvd held only 16 packets are metered.
KP_TEST(review, len_sat_counts_at_metering) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  env.ready_pvd(Ready::never());
  const unsigned frames = 24;
  for (unsigned i = 0; i < frames; ++i) env.send(frame_of(class_flow(1, i), 16400), verdict_word(rng, 1));
  env.wait_until([&] { return env.source().idle(); }, 100000, "every frame on s_pkt");
  env.step(200);
  const uint32_t value = read_counter(env, kRegLenSat);
  env.expect(value == 16, "LEN_SAT %u with 16 packets metered, want 16", value);
  env.ready_pvd(Ready::always());
  finish_checks(env);
}

}  // namespace kp_tb
