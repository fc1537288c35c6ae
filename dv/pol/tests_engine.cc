#include "kp_util.h"

namespace kp_tb {

using namespace kp;

namespace {

const uint32_t kOneMegabit = byte_time(64000, 21);  // 8,000 ns per byte
const uint32_t kGigabit = byte_time(32768, 12);     // 8 ns per byte
const uint32_t kHalfGigabit = byte_time(32768, 13); // 16 ns per byte

bool is_red(const Extended &e) { return e.colour == Colour::red; }

}  // namespace

// E8: 1 Mb/s with 9,000-byte frames at twice the rate, then 1,000-byte frames
KP_TEST(engine, policer_1m_9000) {
  setup(env, false);
  env.set_profile(1, kOneMegabit, 0);
  env.set_class(2, policer(1, true));
  const FlowId flow = class_flow(2, 1);
  const uint64_t t0 = env.time_ns() + 1000;  // ahead of the current time, no time step
  for (unsigned i = 0; i < 8; ++i) send_at(env, frame_of(flow, 9000), verdict_word(env.rng(), 2), t0 + 36000000ull * i);
  for (unsigned i = 0; i < 8; ++i)
    send_at(env, frame_of(flow, 1000), verdict_word(env.rng(), 2), t0 + 300000000ull + 4000000ull * i);
  env.drain();
  // Every other frame conforms
  env.expect(count_pvd(env, 0, is_red) == 8, "%zu red of 16, want 8", count_pvd(env, 0, is_red));
  finish_checks(env);
}

// Two-rate marker at each colour boundary
KP_TEST(engine, two_rate_boundaries) {
  setup(env, false);
  env.set_profile(4, kHalfGigabit, 1000);
  env.set_profile(5, kGigabit, 500);
  env.set_class(7, two_rate(4, 5, false));
  const FlowId flow = class_flow(7, 3);
  const uint64_t offsets[] = {0, 300, 1099, 1100, 2200, 3799};
  const uint64_t t0 = env.time_ns() + 1000;  // ahead of the current time, no time step
  for (uint64_t offset : offsets) send_at(env, frame_of(flow, 100), verdict_word(env.rng(), 7), t0 + offset);
  env.drain();
  const Colour want[] = {Colour::green, Colour::yellow, Colour::red, Colour::green, Colour::green, Colour::yellow};
  for (size_t i = 0; i < env.pvd_log().size() && i < 6; ++i)
    env.expect(env.pvd_log()[i].colour == want[i], "packet %zu colour %u, want %u", i,
               unsigned(env.pvd_log()[i].colour), unsigned(want[i]));
  finish_checks(env);
}

// Pacer delays up to the horizon, then pace overflow
KP_TEST(engine, pacer_horizon) {
  setup(env, false);
  env.set_profile(2, kGigabit, 2500);
  env.set_class(3, pacer(2));
  const FlowId flow = class_flow(3, 0);
  const uint64_t offsets[] = {0, 10, 10, 500, 1499, 1500};
  const uint64_t t0 = env.time_ns() + 1000;  // ahead of the current time, no time step
  for (uint64_t offset : offsets) send_at(env, frame_of(flow, 125), verdict_word(env.rng(), 3), t0 + offset);
  env.drain();
  const uint32_t delays[] = {0, 990, 1990, 2500, 0, 2500};
  for (size_t i = 0; i < env.pvd_log().size() && i < 6; ++i)
    env.expect(env.pvd_log()[i].delay == delays[i], "packet %zu delay %u, want %u", i, env.pvd_log()[i].delay,
               delays[i]);
  finish_checks(env);
}

// Largest horizon and tolerance, 100 Gb/s and 1 Mb/s profiles
KP_TEST(engine, limits_tolerance_horizon) {
  setup(env, false);
  env.set_profile(0, byte_time(41943, 5), 0x3FFFFFFF);
  env.set_profile(1, byte_time(40000, 25), 0x3FFFFFFF);
  env.set_profile(2, byte_time(41943, 5), 0);
  env.set_class(0, pacer(1));
  env.set_class(1, policer(0, true));
  env.set_class(2, two_rate(2, 0, true));
  for (unsigned i = 0; i < 300; ++i) {
    const unsigned cls = i % 3;
    env.send(frame_of(class_flow(cls, i % 5), 60 + (i * 97) % 9000), verdict_word(env.rng(), cls));
  }
  finish_checks(env);
}

// E5: red packets marked at twice the policed rate still pass the pacer in order
KP_TEST(engine, e5_red_through_pacer) {
  setup(env, false);
  env.set_profile(0, kHalfGigabit, 0);
  env.set_profile(1, kHalfGigabit, 100000);
  env.set_class(5, policed_pacer(0, 1, false));
  const FlowId flow = class_flow(5, 9);
  const uint64_t t0 = env.time_ns() + 1000;  // ahead of the current time, no time step
  for (unsigned i = 0; i < 24; ++i) send_at(env, frame_of(flow, 100), verdict_word(env.rng(), 5), t0 + 800ull * i);
  env.drain();
  uint64_t last_release = 0;
  for (size_t i = 0; i < env.pvd_log().size(); ++i) {
    const Extended &e = env.pvd_log()[i];
    const uint64_t release = t0 + 800ull * i + e.delay;
    env.expect(!e.drop, "packet %zu dropped", i);
    env.expect(i == 0 || release == last_release + 1600, "packet %zu released at %llu, previous %llu", i,
               (unsigned long long)release, (unsigned long long)last_release);
    last_release = release;
  }
  env.expect(count_pvd(env, 0, is_red) == 12, "%zu red of 24, want 12", count_pvd(env, 0, is_red));
  finish_checks(env);
}

// E6: not-keyed traffic on a 1 Mb/s drop-red class is policed on the shared pair
KP_TEST(engine, e6_not_keyed) {
  setup(env, false);
  env.set_profile(0, kOneMegabit, 0);
  env.set_class(4, policer(0, true));
  env.set_time_rate(2.0);
  for (unsigned i = 0; i < 300; ++i) {
    const Frame frame = i % 2 ? raw_frame(non_ip_frame(64 + i % 200, uint8_t(i)))
                              : raw_frame(ipv6_frame(class_flow(4, i), 100 + i % 400));
    env.send(frame, verdict_word(env.rng(), 4));
  }
  env.drain();
  const size_t dropped = count_pvd(env, 0, [](const Extended &e) { return e.drop && e.shared && e.not_keyed; });
  env.expect(dropped >= 299, "%zu of 300 not-keyed frames dropped", dropped);
  finish_checks(env);
}

// E3: a class without meters, then a pacing class, on one flow
KP_TEST(engine, e3_unmetered_then_pacer) {
  setup(env, false);
  env.set_profile(0, kGigabit, 1000000);
  env.set_class(1, pacer(0));
  const FlowId busy = class_flow(1, 100);
  const uint64_t t0 = env.time_ns() + 1000;  // ahead of the current time, no time step
  for (unsigned i = 0; i < 20; ++i) send_at(env, frame_of(busy, 1500), verdict_word(env.rng(), 1), t0);
  const FlowId quiet = class_flow(1, 200);
  send_at(env, frame_of(quiet, 1500), verdict_word(env.rng(), 0), t0 + 10);
  send_at(env, frame_of(quiet, 1500), verdict_word(env.rng(), 1), t0 + 20);
  env.drain();
  if (env.pvd_log().size() == 22) {
    const Extended &none = env.pvd_log()[20];
    env.expect(!none.a_applied && !none.b_applied && none.colour == Colour::green, "unmetered packet %s",
               none.text().c_str());
    env.expect(env.pvd_log()[21].delay == 0, "paced packet delay %u, want 0", env.pvd_log()[21].delay);
  } else {
    env.error("%zu extended verdicts, want 22", env.pvd_log().size());
  }
  finish_checks(env);
}

// Twelve flows of one pair of candidate sets back to back, then two more
// flows of the pair while all twelve ways hold debt
KP_TEST(engine, set_twelve_ways_debt) {
  setup(env, false);
  env.set_profile(0, kOneMegabit, 0);
  env.set_class(6, policer(0, false));
  const std::vector<FlowId> flows = flows_in_sets(1234, 234, 14);
  for (unsigned round = 0; round < 4; ++round)
    for (unsigned f = 0; f < 12; ++f) env.send(frame_of(flows[f], 100), verdict_word(env.rng(), 6));
  for (unsigned f = 12; f < 14; ++f) env.send(frame_of(flows[f], 100), verdict_word(env.rng(), 6));
  env.drain();
  const size_t shared = count_pvd(env, 48, [](const Extended &e) { return e.shared; });
  env.expect(shared == 2, "%zu of the last two packets on the shared pair", shared);
  finish_checks(env);
}

// Back-to-back frames of one flow with both meters, then a flow idle past the TAT range
KP_TEST(engine, back_to_back_one_flow) {
  setup(env, false);
  env.set_profile(0, byte_time(41943, 5), 2000);
  env.set_profile(1, kGigabit, 100000);
  env.set_class(3, policed_pacer(0, 1, false));
  const FlowId flow = class_flow(3, 7);
  for (unsigned i = 0; i < 2000; ++i) env.send(frame_of(flow, 60 + (i % 3) * 40), verdict_word(env.rng(), 3));
  finish_checks(env);
}

KP_TEST(engine, idle_across_wrap) {
  // Time starts just below a wrap of 2^40 ns, set while the block is in reset
  env.assert_reset();
  env.set_time((uint64_t(1) << 40) - (uint64_t(1) << 28));
  env.step(6);
  env.release_reset();
  setup(env, false);
  env.set_profile(0, kOneMegabit, 0);
  env.set_class(2, policer(0, true));
  env.set_profile(1, kGigabit, 1000000);
  env.set_class(3, pacer(1));
  const FlowId flow = class_flow(2, 5);
  const FlowId paced = class_flow(3, 6);
  env.set_time_rate(2.0);
  for (unsigned i = 0; i < 4; ++i) {
    env.send(frame_of(flow, 9000), verdict_word(env.rng(), 2));
    env.send(frame_of(paced, 9000), verdict_word(env.rng(), 3));
  }
  env.drain();

  // 1,300 ns a cycle for 2^29 ns crosses the wrap and stays well inside the
  // specification's limit on time per scrub period
  const uint64_t start_ns = env.time_ns();
  env.set_time_rate(1300.0);
  env.wait_until([&] { return env.time_ns() > start_ns + (uint64_t(1) << 29); }, 1000000,
                 "time to pass the wrap");
  env.set_time_rate(2.0);
  for (unsigned i = 0; i < 4; ++i) {
    env.send(frame_of(flow, 9000), verdict_word(env.rng(), 2));
    env.send(frame_of(paced, 9000), verdict_word(env.rng(), 3));
  }
  env.drain();
  const std::vector<Extended> &log = env.pvd_log();
  if (log.size() == 16) {
    env.expect(log[8].colour == Colour::green && log[9].delay == 0, "returning flows meet old state: %s, %s",
               log[8].text().c_str(), log[9].text().c_str());
  } else {
    env.error("%zu extended verdicts, want 16", log.size());
  }
  finish_checks(env);
}

// Jumbo frames whose verdict arrives before their last beat, lengths around saturation
KP_TEST(engine, jumbo_early_verdict) {
  setup(env, false);
  env.set_profile(0, kGigabit, 50000);
  env.set_class(1, two_rate(0, 0, false));
  env.set_verdict_early(true);
  const unsigned lengths[] = {9000, 16382, 16383, 16384, 20000, 64, 16415, 16416, 30000, 61};
  for (unsigned length : lengths) env.send(frame_of(class_flow(1, 2), length), verdict_word(env.rng(), 1));
  env.drain(1000000);
  const size_t saturated = count_pvd(env, 0, [](const Extended &e) { return e.length_saturated; });
  env.expect(saturated == 5, "%zu saturated lengths, want 5", saturated);
  finish_checks(env);
}

// E4: class-map and profile writes around every verdict acceptance and between profile words
KP_TEST(engine, e4_writes_around_acceptance) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  for (unsigned p = 0; p < kProfiles; ++p) env.set_profile(p, byte_time(32768 + p * 1000, 8 + p % 8), 200 * p);
  for (unsigned c = 0; c < kClasses; ++c) env.write(uint16_t(kRegClass + 4 * c), uint32_t(rng()) & 0xFFF);
  env.set_verdict_gap(0.3);
  env.set_time_rate(2.1);
  unsigned sent = 0;
  const unsigned total = 3000;
  auto push = [&] {
    const unsigned cls = rng() % kClasses;
    env.send(frame_of(class_flow(cls, rng() % 24), 60 + rng() % 300), verdict_word(rng, cls));
    ++sent;
  };
  const uint64_t end = env.cycle() + 400000;
  while (sent < total || !env.traffic_idle()) {
    while (sent < total && env.source().pending() < 8) push();
    if (env.apb_idle()) {
      const unsigned kind = rng() % 4;
      const unsigned index = rng() % 16;
      if (kind == 0) env.post(true, uint16_t(kRegClass + 4 * index), uint32_t(rng()) & 0xFFF);
      if (kind == 1) env.post(true, uint16_t(kRegProfT + 8 * index), byte_time(uint32_t(rng()), 4 + rng() % 14));
      if (kind == 2) env.post(true, uint16_t(kRegProfTol + 8 * index), uint32_t(rng() % 5000));
      if (kind == 3) env.post(false, uint16_t(kRegClass + 4 * index));
    }
    if (env.cycle() >= end) {
      env.error("traffic did not finish");
      break;
    }
    // Shift the access phase against the verdicts now and then
    env.step(1 + (rng() % 16 == 0));
  }
  finish_checks(env);
}

// E9: forward and backward time steps with packets queued
KP_TEST(engine, e9_time_steps) {
  setup(env, false);
  env.set_profile(0, kOneMegabit, 10000);
  env.set_profile(1, kGigabit, 1000000);
  env.set_class(1, policer(0, false));
  env.set_class(2, pacer(1));
  env.ready_pvd(Ready::random(0.5));
  env.set_time_rate(2.0);
  std::mt19937_64 &rng = env.rng();
  unsigned steps = 0;
  for (unsigned burst = 0; burst < 12; ++burst) {
    for (unsigned i = 0; i < 40; ++i) {
      const unsigned cls = 1 + rng() % 2;
      env.send(frame_of(class_flow(cls, rng() % 6), 200 + rng() % 200), verdict_word(rng, cls));
    }
    env.wait_until([&] { return env.source().pending() < 20 && env.source().mid_frame(); }, 100000,
                   "a frame in progress");
    // Forward steps of 2^30 ns three times, backward ones otherwise, so time
    // advances less than 2^32 ns over the run
    const uint64_t now = env.time_ns();
    const bool forward = burst % 4 == 0;
    const uint64_t target = forward ? now + (uint64_t(1) << 30) + rng() % 1000 : now - 1000000 - rng() % 100000;
    env.set_time(target);
    env.set_time_rate(2.0);
    ++steps;
    env.step(2);
    env.expect((env.read(kRegStatus) & kStatusStepBusy) != 0, "STATUS.STEP_BUSY low just after a time step");
    if (burst % 4 == 3) {
      env.step(3);
      env.set_time(env.time_ns() - 5000000);  // a second step while the first is handled
      ++steps;
    }
  }
  env.drain();
  env.wait_until([&] { return (env.read(kRegStatus) & kStatusStepBusy) == 0; }, 50000, "STATUS.STEP_BUSY to fall");
  env.expect(env.model().counter(kTimeSteps) == steps, "model saw %llu steps, the test made %u",
             (unsigned long long)env.model().counter(kTimeSteps), steps);
  finish_checks(env);
}

// Time steps at random cycles, first beats in the jump cycle among them. Time
// starts at a PTP-like value, set in reset, and only steps backwards.
KP_TEST(engine, e9_steps_random) {
  env.assert_reset();
  env.set_time(1700000000000000000ull);
  env.step(6);
  env.release_reset();
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  env.set_profile(0, byte_time(41943, 11), 2000);
  env.set_profile(1, byte_time(41943, 12), 200000);
  env.set_class(1, two_rate(0, 1, false));
  env.set_class(2, policed_pacer(0, 1, true));
  env.ready_pvd(Ready::random(0.7));
  env.set_time_rate(2.0833);
  unsigned sent = 0, steps = 0;
  const unsigned total = 2000;
  const uint64_t end = env.cycle() + 600000;
  while ((sent < total || !env.traffic_idle()) && env.cycle() < end) {
    while (sent < total && env.source().pending() < 6) {
      const unsigned cls = 1 + rng() % 2;
      env.send(frame_of(class_flow(cls, rng() % 10), 60 + rng() % 120), verdict_word(rng, cls));
      ++sent;
    }
    if (sent < total && rng() % 1500 == 0) {
      env.set_time(env.time_ns() - 100000 - rng() % 100000);
      env.set_time_rate(2.0833);
      ++steps;
    }
    env.step();
  }
  env.expect(steps >= 4, "only %u time steps", steps);
  env.ready_pvd(Ready::always());
  finish_checks(env);
}

// Time within 2^29 ns of the top of its 64-bit range advances without a step
KP_TEST(engine, time_near_top) {
  env.assert_reset();
  env.set_time(~uint64_t(0) - (uint64_t(1) << 28));
  env.set_time_rate(2.0833);
  env.step(6);
  env.release_reset();
  setup(env, false);
  env.set_profile(0, byte_time(41943, 11), 2000);
  env.set_class(1, policer(0, false));
  for (unsigned i = 0; i < 400; ++i) env.send(frame_of(class_flow(1, i % 7), 100), verdict_word(env.rng(), 1));
  env.wait_until([&] { return env.pvd_seen() == 400; }, 100000, "400 extended verdicts");
  const uint32_t status = env.read(kRegStatus);
  const uint32_t steps = env.read(kRegTimeSteps);
  env.expect((status & kStatusStepBusy) == 0, "STATUS.STEP_BUSY high without a time step");
  env.expect(steps == env.model().counter(kTimeSteps), "TIME_STEPS %u, want %llu", steps,
             (unsigned long long)env.model().counter(kTimeSteps));
  if (env.pvd_seen() == 400) finish_checks(env);
}

// Idle flows that scrubbing may be visiting send pairs of frames: the second
// frame must meet the debt of the first
KP_TEST(engine, scrub_race) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  env.set_profile(0, kGigabit, 0);
  env.set_profile(1, kGigabit, 4000);
  env.set_class(1, policer(0, true));
  env.set_class(2, pacer(1));
  env.set_time_rate(2.0833);
  env.ready_pvd(Ready::random(0.9));
  unsigned sent = 0;
  const unsigned total = 30000;
  const uint64_t end = env.cycle() + 600000;
  while ((sent < total || !env.traffic_idle()) && env.cycle() < end) {
    while (sent < total && env.source().pending() < 8) {
      const unsigned cls = 1 + rng() % 2;
      const FlowId flow = class_flow(cls, rng() % 4000);
      env.send(frame_of(flow, 64), verdict_word(rng, cls));
      env.send(frame_of(flow, 64), verdict_word(rng, cls));
      sent += 2;
    }
    env.step();
  }
  finish_checks(env);
}

// E2: a long m_pvd stall with small tolerances while scrubbing runs
KP_TEST(engine, e2_stall_with_scrub) {
  setup(env, false);
  env.set_profile(0, kGigabit, 5000);
  env.set_profile(1, byte_time(32768, 14), 5000);
  env.set_class(1, policer(0, true));
  env.set_class(2, two_rate(1, 0, false));
  std::mt19937_64 &rng = env.rng();
  env.set_time_rate(2.0833);
  for (unsigned i = 0; i < 200; ++i) {
    const unsigned cls = 1 + i % 2;
    env.send(frame_of(class_flow(cls, i % 50), 1500), verdict_word(rng, cls));
  }
  env.drain();
  env.step(60000);  // idle flows age past every tolerance
  for (unsigned round = 0; round < 3; ++round) {
    const uint64_t hold_until = env.cycle() + 9600;  // 20 us
    env.ready_pvd(Ready::by([hold_until](uint64_t cycle) { return cycle >= hold_until; }));
    for (unsigned i = 0; i < 80; ++i) {
      const unsigned cls = 1 + rng() % 2;
      env.send(frame_of(class_flow(cls, rng() % 50), 64 + rng() % 1400), verdict_word(rng, cls));
    }
    env.drain();
    env.ready_pvd(Ready::always());
    env.step(20000);
  }
  finish_checks(env);
}

// Four flows of one pair of candidate sets alternating back to back with both meters
KP_TEST(engine, four_flows_alternating) {
  setup(env, false);
  env.set_profile(0, byte_time(41943, 7), 300);     // 25 Gb/s policer
  env.set_profile(1, byte_time(41943, 8), 100000);  // 12.5 Gb/s pacer
  env.set_class(9, policed_pacer(0, 1, true));
  env.set_time_rate(1e9 / 480e6);
  const std::vector<FlowId> flows = flows_in_sets(2000, 1000, 4);
  for (unsigned i = 0; i < 4000; ++i) env.send(frame_of(flows[i % 4], 60 + (i / 4 % 4) * 64), verdict_word(env.rng(), 9));
  finish_checks(env);
}

// 100 Gb/s policer fed at the rate of 64-byte frames on the wire
KP_TEST(engine, rate_100g_line) {
  setup(env, false);
  env.set_profile(0, byte_time(41943, 5), 0);
  env.set_class(1, policer(0, true));
  env.set_time_rate(1e9 / 480e6);
  env.source().set_pacing(Pacing::line_rate, 0, env.cycle());
  for (unsigned i = 0; i < 6000; ++i) env.send(frame_of(class_flow(1, 0), 60 + (i % 7 == 0) * 1000), verdict_word(env.rng(), 1));
  env.drain();
  env.source().set_pacing(Pacing::back_to_back, 0, env.cycle());
  finish_checks(env);
}

// E4: packets between the two words of a profile use the old profile
KP_TEST(engine, e4_profile_between_words) {
  setup(env, false);
  env.set_profile(3, byte_time(32768, 12), 1000);
  env.set_class(2, policer(3, true));
  env.set_class(3, pacer(3));
  env.set_time_rate(2.0);
  std::mt19937_64 &rng = env.rng();
  for (unsigned round = 0; round < 40; ++round) {
    env.post(true, kRegProfT + 8 * 3, byte_time(32768 + uint32_t(rng() % 30000), 8 + rng() % 8));
    for (unsigned i = 0; i < 6; ++i) {
      const unsigned cls = 2 + rng() % 2;
      env.send(frame_of(class_flow(cls, rng() % 3), 60 + rng() % 1400), verdict_word(rng, cls));
    }
    env.step(rng() % 40);
    env.post(true, kRegProfTol + 8 * 3, uint32_t(rng() % 4000));
    if (round % 5 == 0) env.post(true, kRegClass + 4 * 2, two_rate(3, 3, rng() & 1).word());
    env.step(rng() % 40);
  }
  finish_checks(env);
}

// Counter reads back to back in traffic, each within the events of its last five cycles
KP_TEST(engine, counters_in_traffic) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  env.set_profile(0, byte_time(41943, 9), 500);
  env.set_profile(1, byte_time(41943, 10), 3000);
  env.set_class(0, two_rate(0, 1, true));
  env.set_class(1, policed_pacer(0, 1, false));
  env.set_class(2, pacer(1));
  env.set_time_rate(1e9 / 480e6);
  env.ready_pvd(Ready::random(0.8));
  unsigned sent = 0;
  const unsigned total = 4000;
  const uint64_t end = env.cycle() + 200000;
  while ((sent < total || !env.traffic_idle()) && env.cycle() < end) {
    while (sent < total && env.source().pending() < 6) {
      const unsigned cls = rng() % 4;
      const Frame frame = rng() % 6 == 0 ? raw_frame(non_ip_frame(60 + rng() % 100))
                                         : frame_of(class_flow(cls, rng() % 40), 60 + rng() % (rng() % 20 ? 300 : 17000));
      env.send(frame, verdict_word(rng, cls));
      ++sent;
    }
    if (env.apb_idle()) env.post(false, uint16_t(kRegPktsGreen + 4 * (rng() % 32)));
    env.step();
  }
  env.ready_pvd(Ready::always());
  finish_checks(env);
}

// Keep faults: at or before the record the frame is not keyed, later ones are ignored
KP_TEST(engine, keep_faults) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  env.set_profile(0, kOneMegabit, 20000);
  env.set_class(5, policer(0, true));
  env.set_time_rate(2.0);
  unsigned faults = 0;
  for (unsigned i = 0; i < 600; ++i) {
    Frame frame = frame_of(class_flow(5, rng() % 12), 60 + rng() % (rng() % 3 ? 200 : 1200));
    const unsigned beats = frame.beats();
    const unsigned kind = rng() % 5;
    uint32_t bad = uint32_t(rng());
    if (bad == 0xFFFFFFFFu) bad = 0x7FFF7FFF;
    if (kind == 1 && beats > 1) {
      frame.keep_beat = 0;  // early
      frame.keep_value = bad;
    } else if (kind == 2 && beats > 8) {
      frame.keep_beat = 7;  // after the sixth beat, so late
      frame.keep_value = bad;
    } else if (kind == 3 && beats > 8) {
      frame.keep_beat = int(beats - 1);  // late, on the last beat
      frame.keep_value = (bad | 0x3) & ~0x4u;
    }
    faults += frame.keep_beat >= 0;
    env.send(frame, verdict_word(rng, 5));
  }
  env.drain();
  env.expect(faults > 100, "only %u faulty frames", faults);
  finish_checks(env);
}

// CTRL writes in traffic: each frame keys with the mode of its first beat
KP_TEST(engine, ctrl_writes_in_traffic) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  env.set_profile(0, byte_time(41943, 9), 200);
  env.set_class(3, policer(0, true));
  env.set_time_rate(2.0833);
  unsigned sent = 0;
  const unsigned total = 3000;
  const uint64_t end = env.cycle() + 200000;
  while ((sent < total || !env.traffic_idle()) && env.cycle() < end) {
    while (sent < total && env.source().pending() < 4) {
      const FlowId flow = class_flow(3, rng() % 8);
      const unsigned length = 60 + rng() % 100;
      env.send(raw_frame(rng() & 1 ? ipv6_frame(flow, length) : ipv4_frame(flow, length), rng() & 3),
               verdict_word(rng, 3));
      ++sent;
    }
    if (env.apb_idle()) env.post(true, kRegCtrl, uint32_t(rng() & 3));
    env.step(1 + (rng() % 8 == 0));
  }
  finish_checks(env);
}

// Verdicts held back: s_pkt takes first beats only while fewer than 32 records wait
KP_TEST(engine, record_queue_limit) {
  setup(env, false);
  env.set_profile(0, kGigabit, 100000);
  env.set_class(1, pacer(0));
  env.set_time_rate(2.0);
  std::mt19937_64 &rng = env.rng();
  for (unsigned round = 0; round < 4; ++round) {
    env.set_verdict_gap(1.0);
    for (unsigned i = 0; i < 60; ++i) env.send(frame_of(class_flow(1, rng() % 5), 60 + rng() % 200), verdict_word(rng, 1));
    env.step(3000);
    env.figure("records_waiting_at_most", double(env.records_max()));
    env.expect(env.records_max() == 32, "%llu records waited for verdicts at most, want the 32 of the queue",
               (unsigned long long)env.records_max());
    env.set_verdict_gap(round % 2 ? 0.5 : 0.0);
    env.drain();
  }
  finish_checks(env);
}

// Random traffic, backpressure, writes and resets in mid-traffic
KP_TEST(engine, random_direct) {
  std::mt19937_64 &rng = env.rng();
  for (unsigned life = 0; life < 3; ++life) {
    setup(env, false);
    for (unsigned p = 0; p < kProfiles; ++p)
      env.set_profile(p, byte_time(20000 + uint32_t(rng() % 45000), 6 + rng() % 14), uint32_t(rng() % 20000));
    for (unsigned c = 0; c < kClasses; ++c) env.write(uint16_t(kRegClass + 4 * c), uint32_t(rng()) & 0xFFF);
    env.ready_pvd(Ready::random(0.6));
    env.ready_pkt(Ready::random(0.7));
    env.set_verdict_gap(0.2);
    env.source().set_beat_gaps(0.1);
    env.set_time_rate(2.0833);
    const std::vector<FlowId> crowded = flows_in_sets(77, 1077, 14);
    unsigned sent = 0;
    const unsigned total = 1500;
    const uint64_t end = env.cycle() + 300000;
    const uint64_t reset_at = env.cycle() + 5000 + rng() % 20000;
    while ((sent < total || !env.traffic_idle()) && env.cycle() < end) {
      while (sent < total && env.source().pending() < 6) {
        const unsigned cls = rng() % kClasses;
        Frame frame = rng() % 8 == 0 ? raw_frame(non_ip_frame(60 + rng() % 100))
                      : rng() % 3 == 0 ? frame_of(crowded[rng() % crowded.size()], 60 + rng() % 600)
                                       : frame_of(class_flow(cls, rng() % 300), 60 + rng() % 1500, rng() & 3);
        env.send(frame, verdict_word(rng, cls));
        ++sent;
      }
      if (env.apb_idle() && rng() % 50 == 0)
        env.post(true, uint16_t(kRegClass + 4 * (rng() % 16)), uint32_t(rng()) & 0xFFF);
      else if (env.apb_idle() && rng() % 4 == 0)
        env.post(false, uint16_t(kRegPktsGreen + 4 * (rng() % 32)));
      env.step();
      if (life < 2 && env.cycle() >= reset_at) break;  // reset in mid-traffic
    }
    if (life < 2) {
      // An ID read posted in reset starts in the first cycle after it
      env.assert_reset();
      env.step(3 + rng() % 5);
      const unsigned early = env.post(false, kRegId);
      env.release_reset();
      env.wait_until([&] { return env.posted_done(early); }, 200, "the first APB access after reset");
      env.expect(env.posted(early).data == kIdValue && !env.posted(early).slverr, "ID read after reset: 0x%08x",
                 env.posted(early).data);
      continue;
    }
    env.expect(sent == total, "only %u of %u frames sent", sent, total);
    env.ready_pvd(Ready::always());
    env.ready_pkt(Ready::always());
    finish_checks(env);
  }
}

}  // namespace kp_tb
