#include "kp_util.h"

namespace kp_tb {

using namespace kp;

namespace {

const uint32_t kGigabit = byte_time(32768, 12);  // 8 ns per byte
const uint64_t kScrubPass = uint64_t(kContexts) * 3;  // cycles of one scrub pass with no traffic

uint32_t read_counter(Env &env, uint16_t addr) {
  env.step(8);
  return env.read(addr);
}

}  // namespace

// SCRUB_INV counts contexts. Visit 36 (sub-table 0, set 6, way 0) also looks
// at shared pair 4 and clears both, and a later visit clears shared pair 5 alone.
KP_TEST(review, scrub_inv_counts_contexts) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  env.set_profile(0, kGigabit, 0);
  env.set_class(4, policer(0, false));
  env.set_class(5, policer(0, false));
  const FlowId flow = flows_in_set(0, 6, 1).front();
  env.send(frame_of(flow, 64), verdict_word(rng, 4));
  env.send(raw_frame(non_ip_frame(64)), verdict_word(rng, 4));
  env.send(raw_frame(non_ip_frame(64)), verdict_word(rng, 5));
  env.drain();
  env.expect(env.model().way(0, 6, 0).valid && env.model().pair(4).valid && env.model().pair(5).valid,
             "the three contexts were not written");

  // With no tolerance the TATs fall behind now within a microsecond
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

// Scrubbing, tolerance commits, m_pvd stalls, saturated frames, early
// verdicts, backward time steps and counter reads, all in one run. Time runs
// at 40 ns a cycle with tolerances of a few microseconds, so idle flows age
// out and return while the scrubber visits them.
KP_TEST(review, mixed_scrub_commit_step) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  for (unsigned p = 0; p < kProfiles; ++p)
    env.set_profile(p, byte_time(16384 + uint32_t(rng() % 40000), 8 + rng() % 6), uint32_t(rng() % 8000));
  for (unsigned c = 0; c < kClasses; ++c) env.write(uint16_t(kRegClass + 4 * c), uint32_t(rng()) & 0xFFF);
  env.ready_pvd(Ready::stalls(400, 300));
  env.set_verdict_gap(0.1);
  env.set_verdict_early(true);
  env.set_time_rate(40.0);
  const std::vector<FlowId> crowded = flows_in_sets(1234, 234, 14);
  unsigned sent = 0, steps = 0, commits = 0;
  const unsigned total = 6000;
  const uint64_t end = env.cycle() + 1500000;
  while ((sent < total || !env.traffic_idle()) && env.cycle() < end) {
    while (sent < total && env.source().pending() < 6) {
      const unsigned cls = rng() % kClasses;
      const unsigned kind = rng() % 16;
      Frame frame = kind == 0   ? raw_frame(non_ip_frame(60 + rng() % 200))
                    : kind == 1 ? frame_of(class_flow(cls, rng() % 40), 16000 + rng() % 1000)
                    : kind < 6  ? frame_of(crowded[rng() % crowded.size()], 60 + rng() % 400)
                                : frame_of(class_flow(cls, rng() % 400), 60 + rng() % 300);
      env.send(frame, verdict_word(rng, cls));
      ++sent;
    }
    if (env.apb_idle()) {
      const unsigned what = rng() % 64;
      const unsigned index = rng() % kProfiles;
      if (what == 0) {
        env.post(true, uint16_t(kRegProfT + 8 * index), byte_time(16384 + uint32_t(rng() % 40000), 8 + rng() % 6));
      } else if (what == 1) {
        env.post(true, uint16_t(kRegProfTol + 8 * index), uint32_t(rng() % 8000));
        ++commits;
      } else if (what < 6) {
        env.post(false, uint16_t(kRegPktsGreen + 4 * (rng() % 32)));
      }
    }
    if (sent < total && rng() % 20000 == 0) {
      env.set_time(env.time_ns() - 20000 - rng() % 20000);
      env.set_time_rate(40.0);
      ++steps;
    }
    env.step();
  }
  env.expect(sent == total, "only %u of %u frames sent", sent, total);
  env.note("%u tolerance commits, %u time steps", commits, steps);
  env.ready_pvd(Ready::always());
  finish_checks(env);
  const uint32_t scrubbed = env.read(kRegScrubInv);
  env.expect(scrubbed > 100, "only %u contexts scrubbed", scrubbed);
}

}  // namespace kp_tb
