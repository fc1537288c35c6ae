#include <algorithm>

#include "kp_spec_calc.h"
#include "kp_util.h"

namespace kp_tb {

using namespace kp;

namespace {

using kp_spec::Outcome;

constexpr uint32_t kByte8ns = 0x0C8000;      // MAN 32768, EXP 12
constexpr uint32_t kByte16ns = 0x0D8000;     // MAN 32768, EXP 13
constexpr uint32_t kByte8us = 0x15FA00;      // MAN 64000, EXP 21, 1 Mb/s
constexpr uint64_t kStepLimit = uint64_t(1) << 29;

uint32_t time_word(unsigned mantissa, unsigned exponent) { return (exponent & 0x1F) << 16 | (mantissa & 0xFFFF); }

uint32_t class_word(bool a_en, unsigned a_prof, bool b_en, unsigned b_prof, bool b_pacer, bool red_drop) {
  return (a_prof & 15) | uint32_t(a_en) << 4 | (b_prof & 15) << 5 | uint32_t(b_en) << 9 | uint32_t(b_pacer) << 10 |
         uint32_t(red_drop) << 11;
}

// A key change from the calculator applied to a flow's addresses and ports
FlowId apply_change(const FlowId &flow, const std::array<uint8_t, 38> &change) {
  FlowId other = flow;
  other.source ^= uint32_t(change[14]) << 24 | uint32_t(change[15]) << 16 | uint32_t(change[16]) << 8 | change[17];
  other.destination ^= uint32_t(change[30]) << 24 | uint32_t(change[31]) << 16 | uint32_t(change[32]) << 8 | change[33];
  other.sport ^= uint16_t(change[34] << 8 | change[35]);
  other.dport ^= uint16_t(change[36] << 8 | change[37]);
  return other;
}

constexpr int kAnySet = -1;

// Flows with distinct tags whose candidate sets are set0 and set1 (kAnySet
// leaves one to the hash), solved with the calculator's own hash
std::vector<FlowId> set_flows(int set0, int set1, unsigned count, uint32_t source = 0x0B000001) {
  FlowId base;
  base.source = source;
  base.destination = 0xC0A80101;
  base.sport = uint16_t(source);
  const kp_spec::Key origin = kp_spec::key_of(ipv4_frame(base, 100), 0, 0);
  const uint32_t mask = (set0 >= 0 ? 0x7FFu : 0u) | (set1 >= 0 ? 0x7FFu << 11 : 0u);
  const uint32_t want = uint32_t(std::max(set0, 0)) | uint32_t(std::max(set1, 0)) << 11;
  const uint32_t have = uint32_t(origin.sets[0]) | uint32_t(origin.sets[1]) << 11;
  std::vector<FlowId> flows;
  std::vector<uint32_t> tags;
  for (uint64_t variant = 1; flows.size() < count && variant < 64 * count; ++variant) {
    std::array<uint8_t, 38> change{};
    if (!kp_spec::set_change(mask, want ^ have, variant, change)) break;
    const FlowId flow = apply_change(base, change);
    const kp_spec::Key key = kp_spec::key_of(ipv4_frame(flow, 100), 0, 0);
    if (!key.keyed || ((uint32_t(key.sets[0]) | uint32_t(key.sets[1]) << 11) & mask) != (want & mask)) continue;
    if (std::find(tags.begin(), tags.end(), key.tag) != tags.end()) continue;
    tags.push_back(key.tag);
    flows.push_back(flow);
  }
  if (flows.size() < count)
    throw Abort{"no flows found in sets " + std::to_string(set0) + " and " + std::to_string(set1)};
  return flows;
}

FlowId plain_flow(unsigned index) {
  FlowId flow;
  flow.source = 0x0C000000u + index;
  flow.destination = 0xC0A80202;
  flow.sport = uint16_t(4000 + index);
  return flow;
}

// Harness with the calculator next to it. Every packet is sent with its
// first-beat time frozen, metered by the calculator, and compared in order.
class Checker {
 public:
  explicit Checker(Env &env) : env_(env), first_(env.pvd_log().size()), last_(env.time_ns()) {}

  kp_spec::Serial &serial() { return serial_; }

  void ctrl(uint32_t word) {
    env_.expect(!env_.write(kRegCtrl, word), "CTRL write got PSLVERR");
    serial_.set_ctrl(word);
  }
  void profile(unsigned index, uint32_t byte_time_word, uint32_t tolerance) {
    env_.set_profile(index, byte_time_word, tolerance);
    serial_.set_profile(index, byte_time_word, tolerance);
  }
  void class_entry(unsigned cls, uint32_t word) {
    env_.expect(!env_.write(uint16_t(kRegClass + 4 * cls), word), "CLASS[%u] write got PSLVERR", cls);
    serial_.set_class(cls, word);
  }

  size_t send(const Frame &frame, unsigned cls, uint64_t time_ns, bool keep_fault = false) {
    const uint64_t verdict = verdict_word(env_.rng(), cls);
    std::vector<uint8_t> bytes = frame.bytes;
    if (frame.keep_beat >= 0 && unsigned(frame.keep_beat) + 1 == frame.beats()) {
      unsigned lanes = 0;
      while (lanes < 32 && ((frame.keep_value >> lanes) & 1)) ++lanes;
      bytes.resize(size_t(frame.keep_beat) * 32 + lanes);
    }
    env_.expect(time_ns >= last_ && time_ns - last_ <= kStepLimit, "stimulus: %llu ns after %llu ns is a time step",
                (unsigned long long)time_ns, (unsigned long long)last_);
    last_ = time_ns;
    expected_.push_back(serial_.meter(bytes, frame.port, verdict, time_ns, keep_fault));
    times_.push_back(time_ns);
    if (queued_)
      env_.send(frame, verdict);
    else
      send_at(env_, frame, verdict, time_ns);
    return expected_.size() - 1;
  }

  // Without waiting for the first beat; time must be frozen at time_ns
  size_t queue(const Frame &frame, unsigned cls, uint64_t time_ns) {
    queued_ = true;
    const size_t index = send(frame, cls, time_ns);
    queued_ = false;
    return index;
  }

  // A time step to time_ns; returns once STATUS.STEP_BUSY has fallen
  void time_step(uint64_t time_ns) {
    env_.set_time(time_ns);
    env_.step(2);
    env_.wait_until([&] { return (env_.read(kRegStatus) & kStatusStepBusy) == 0; }, 100000, "the step to end");
    serial_.clear();
    last_ = time_ns;
  }
  void step_seen(uint64_t time_ns) {
    serial_.clear();
    last_ = time_ns;
  }
  // Time walked forward by the test in steps below the limit
  void moved(uint64_t time_ns) { last_ = time_ns; }

  // Compare every extended verdict seen so far, field by field and as words
  void check() {
    env_.drain(2000000);
    const std::vector<Extended> &log = env_.pvd_log();
    if (!env_.expect(log.size() - first_ == expected_.size(), "%zu extended verdicts, want %zu",
                     log.size() - first_, expected_.size()))
      return;
    for (size_t i = checked_; i < expected_.size(); ++i) {
      const Extended &seen = log[first_ + i];
      const Outcome &want = expected_[i];
      const bool same = seen.verdict == want.verdict && unsigned(seen.colour) == want.colour &&
                        seen.drop == want.drop && unsigned(seen.cause) == want.cause &&
                        seen.a_applied == want.a_applied && seen.b_applied == want.b_applied &&
                        seen.pacer == want.pacer && seen.shared == want.shared && seen.not_keyed == want.not_keyed &&
                        seen.length_saturated == want.length_saturated && seen.delay == want.delay &&
                        seen.length == want.length;
      env_.expect(same, "packet %zu at %llu ns: seen %s, want %s", i, (unsigned long long)times_[i],
                  seen.text().c_str(), want.text().c_str());
      env_.expect(!same || seen.pack() == want.words(), "packet %zu: field layout differs from the specification", i);
    }
    checked_ = expected_.size();
  }

  const Outcome &want(size_t index) const { return expected_[index]; }
  const Extended *seen(size_t index) const {
    const size_t at = first_ + index;
    return at < env_.pvd_log().size() ? &env_.pvd_log()[at] : nullptr;
  }
  void expect_colour(size_t index, unsigned colour, const char *why) {
    const Extended *e = seen(index);
    env_.expect(expected_[index].colour == colour, "calculator: packet %zu colour %u, by hand %u (%s)", index,
                expected_[index].colour, colour, why);
    env_.expect(e && unsigned(e->colour) == colour, "packet %zu colour %u, want %u (%s)", index,
                e ? unsigned(e->colour) : 9u, colour, why);
  }
  void expect_delay(size_t index, bool drop, uint32_t delay, const char *why) {
    const Extended *e = seen(index);
    env_.expect(expected_[index].drop == drop && expected_[index].delay == delay,
                "calculator: packet %zu drop %d delay %u, by hand %d %u (%s)", index, expected_[index].drop,
                expected_[index].delay, drop, delay, why);
    env_.expect(e && e->drop == drop && e->delay == delay, "packet %zu drop %d delay %u, want %d %u (%s)", index,
                e ? e->drop : 0, e ? e->delay : 0, drop, delay, why);
  }

  // Counters from the calculator; time steps from the test
  void check_counters(uint64_t time_steps) {
    env_.step(12);
    const kp_spec::Counts &c = serial_.counts();
    const struct {
      uint16_t addr;
      uint64_t want;
      const char *name;
    } rows[] = {
        {kRegPktsGreen, c.packets[0], "PKTS_GREEN"},   {kRegPktsYellow, c.packets[1], "PKTS_YELLOW"},
        {kRegPktsRed, c.packets[2], "PKTS_RED"},       {kRegBytesGreen, c.bytes[0], "BYTES_GREEN"},
        {kRegBytesYellow, c.bytes[1], "BYTES_YELLOW"}, {kRegBytesRed, c.bytes[2], "BYTES_RED"},
        {kRegDropRed, c.drop_red, "DROP_RED"},         {kRegDropPace, c.drop_pace, "DROP_PACE"},
        {kRegShared, c.shared, "SHARED"},              {kRegUnmetered, c.unmetered, "UNMETERED"},
        {kRegNotKeyed, c.not_keyed, "NOT_KEYED"},      {kRegTimeSteps, time_steps, "TIME_STEPS"},
        {kRegLenSat, c.len_sat, "LEN_SAT"},            {kRegPvdOut, c.pvd_out, "PVD_OUT"},
    };
    for (const auto &row : rows) {
      const uint32_t value = env_.read(row.addr);
      env_.expect(value == uint32_t(row.want), "%s %u, want %llu", row.name, value, (unsigned long long)row.want);
    }
  }

 private:
  Env &env_;
  kp_spec::Serial serial_;
  size_t first_ = 0;
  size_t checked_ = 0;
  std::vector<Outcome> expected_;
  std::vector<uint64_t> times_;
  uint64_t last_ = 0;
  bool queued_ = false;
};

uint64_t start_time(Env &env) { return env.time_ns() + 1000; }

}  // namespace

// INCREMENTS: rounding to the nearest TAT unit, ties up, and the largest increment
KP_TEST(spec, spec_increment_rounding) {
  setup(env, false);
  Checker check(env);
  // L * MAN * 2^EXP modulo 2^18 at 2^17 (tie), 2^17 - 1 and 2^17 + 1
  check.profile(0, time_word(1, 17), 0);      // L 129: 64.5 units, 65
  check.profile(1, time_word(5981, 0), 0);    // L 2827: 64 + (2^17 - 1) / 2^18, 64
  check.profile(2, time_word(16079, 0), 0);   // L 2095: 128 + (2^17 + 1) / 2^18, 129
  for (unsigned c = 0; c < 3; ++c) check.class_entry(1 + c, class_word(true, c, false, 0, false, false));
  const uint64_t t0 = start_time(env);
  const size_t tie = check.send(frame_of(plain_flow(1), 129), 1, t0);
  check.send(frame_of(plain_flow(1), 129), 1, t0 + 1);
  const size_t below = check.send(frame_of(plain_flow(2), 2827), 2, t0 + 2);
  check.send(frame_of(plain_flow(2), 2827), 2, t0 + 3);
  const size_t above = check.send(frame_of(plain_flow(3), 2095), 3, t0 + 4);
  check.send(frame_of(plain_flow(3), 2095), 3, t0 + 6);
  check.check();
  env.expect(kp_spec::increment(129, time_word(1, 17)) == 65 && kp_spec::increment(2827, time_word(5981, 0)) == 64 &&
                 kp_spec::increment(2095, time_word(16079, 0)) == 129,
             "calculator increments off");
  check.expect_colour(tie + 1, kp_spec::red, "tie rounded up leaves one unit of debt");
  check.expect_colour(below + 1, kp_spec::green, "below the tie rounds down to whole nanoseconds");
  check.expect_colour(above + 1, kp_spec::red, "above the tie rounds up");
  check.check_counters(0);
}

KP_TEST(spec, spec_increment_limit) {
  setup(env, false);
  Checker check(env);
  // 16383 * 2047 * 2^31 lies just below 2^56, so the tolerance may reach 2,359,167 ns
  const uint32_t slow = time_word(2047, 31);
  const uint64_t increment = kp_spec::increment(16383, slow);
  env.expect(increment == 33536001ull << 13, "calculator increment %llu", (unsigned long long)increment);
  check.profile(5, slow, 0);
  check.class_entry(9, class_word(true, 5, false, 0, false, true));
  const uint64_t t0 = start_time(env);
  const uint64_t whole = increment >> 6;  // 4,292,608,128 ns, no fraction
  const size_t first = check.send(frame_of(plain_flow(9), 16383), 9, t0);
  check.check();

  // Walk time in steps below the time-step limit
  uint64_t now = t0;
  while (now + (kStepLimit >> 1) < t0 + whole - 1) {
    now += kStepLimit >> 1;
    env.set_time(now);
    env.step(2);
  }
  check.moved(now);
  check.send(frame_of(plain_flow(9), 64), 9, t0 + whole - 1);
  check.send(frame_of(plain_flow(9), 64), 9, t0 + whole);
  check.check();
  check.expect_colour(first, kp_spec::green, "first packet of the flow");
  check.expect_colour(first + 1, kp_spec::red, "one ns before the 4.29 s increment has passed");
  check.expect_colour(first + 2, kp_spec::green, "the increment has passed and the red packet left no debt");
  check.check_counters(0);
}

// CONFORMANCE: d == tau * 64 conforms, one TAT unit more does not
KP_TEST(spec, spec_conform_boundary) {
  setup(env, false);
  Checker check(env);
  // MAN 12801 = 1 + 128 * 100 at EXP 17: a 129-byte frame costs 12,901 ns and one unit
  const uint32_t odd = time_word(12801, 17);
  env.expect(kp_spec::increment(129, odd) == 12901ull * 64 + 1, "calculator increment off");
  check.profile(0, odd, 1000);
  check.profile(1, kByte8ns, 300);
  check.class_entry(2, class_word(true, 0, false, 0, false, false));
  check.class_entry(3, class_word(false, 0, true, 1, false, true));  // B alone as a policer, red dropped
  const uint64_t t0 = start_time(env);
  const size_t a = check.send(frame_of(plain_flow(20), 129), 2, t0);
  check.send(frame_of(plain_flow(20), 129), 2, t0 + 11901);  // d = 1000 ns + 1 unit
  check.send(frame_of(plain_flow(20), 129), 2, t0 + 11902);  // d = 999 ns + 1 unit
  const uint64_t t1 = t0 + 20000;
  const size_t b = check.send(frame_of(plain_flow(21), 100), 3, t1);
  check.send(frame_of(plain_flow(21), 100), 3, t1 + 499);  // d = 301 ns
  check.send(frame_of(plain_flow(21), 100), 3, t1 + 500);  // d = 300 ns exactly
  check.send(frame_of(plain_flow(21), 100), 3, t1 + 500);  // d = 1100 ns
  check.check();
  check.expect_colour(a + 1, kp_spec::red, "one unit beyond the tolerance");
  check.expect_colour(a + 2, kp_spec::green, "one unit within the tolerance");
  check.expect_colour(b + 1, kp_spec::red, "B policer one ns beyond");
  check.expect_colour(b + 2, kp_spec::green, "B policer at d == tau * 64");
  check.expect_colour(b + 3, kp_spec::red, "B policer after a green update");
  check.check_counters(0);
}

// PACER: d == H * 64 passes, one unit more overflows, delays round down
KP_TEST(spec, spec_pacer_boundary) {
  setup(env, false);
  Checker check(env);
  const uint32_t odd = time_word(12801, 17);
  check.profile(0, odd, 12901);
  check.profile(1, odd, 12902);
  check.profile(2, kByte8ns, 800);
  check.class_entry(4, class_word(false, 0, true, 0, true, false));
  check.class_entry(5, class_word(false, 0, true, 1, true, false));
  check.class_entry(6, class_word(false, 0, true, 2, true, true));
  const uint64_t t0 = start_time(env);
  const size_t a = check.send(frame_of(plain_flow(30), 129), 4, t0);
  check.send(frame_of(plain_flow(30), 129), 4, t0);  // d = H + 1 unit
  const size_t b = check.send(frame_of(plain_flow(31), 129), 5, t0);
  check.send(frame_of(plain_flow(31), 129), 5, t0);  // d = H - 1 ns + 1 unit
  check.send(frame_of(plain_flow(31), 129), 5, t0 + 1);
  const uint64_t t1 = t0 + 10;
  const size_t c = check.send(frame_of(plain_flow(32), 100), 6, t1);
  check.send(frame_of(plain_flow(32), 100), 6, t1);       // d = H exactly
  check.send(frame_of(plain_flow(32), 100), 6, t1);       // 2 H, overflow
  check.send(frame_of(plain_flow(32), 100), 6, t1 + 800); // the overflow left nothing
  check.check();
  check.expect_delay(a + 1, true, 0, "one unit above the horizon");
  check.expect_delay(b + 1, false, 12901, "delay is d >> 6");
  check.expect_delay(b + 2, true, 0, "two increments ahead");
  check.expect_delay(c + 1, false, 800, "d == H * 64");
  check.expect_delay(c + 2, true, 0, "beyond the horizon");
  check.expect_delay(c + 3, false, 800, "a pace drop changes no meter");
  check.check_counters(0);
}

// DROPS: a dropped packet updates no meter, yellow updates B only
KP_TEST(spec, spec_drops_and_updates) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 1000);
  check.profile(1, kByte8ns, 500);
  check.profile(2, kByte8ns, 0);
  check.profile(3, kByte8ns, 5000);
  check.profile(4, kByte16ns, 1000);
  check.class_entry(1, class_word(true, 0, true, 1, true, false));  // policed pacer, red marked
  check.class_entry(2, class_word(true, 2, true, 3, true, true));   // policed pacer, red dropped
  check.class_entry(3, class_word(true, 4, true, 1, false, false)); // two-rate, red marked
  const uint64_t t0 = start_time(env);

  const size_t a = check.send(frame_of(plain_flow(40), 100), 1, t0);
  check.send(frame_of(plain_flow(40), 100), 1, t0);        // pace overflow
  check.send(frame_of(plain_flow(40), 100), 1, t0 + 300);  // A untouched by the drop
  check.send(frame_of(plain_flow(40), 100), 1, t0 + 300);  // red and paced out

  const uint64_t t1 = t0 + 1000;
  const size_t b = check.send(frame_of(plain_flow(41), 100), 2, t1);
  check.send(frame_of(plain_flow(41), 100), 2, t1);        // red dropped
  check.send(frame_of(plain_flow(41), 100), 2, t1 + 100);  // red dropped
  check.send(frame_of(plain_flow(41), 100), 2, t1 + 800);  // pacer never advanced

  const uint64_t t2 = t0 + 2000;
  const size_t c = check.send(frame_of(plain_flow(42), 100), 3, t2);
  check.send(frame_of(plain_flow(42), 100), 3, t2);         // B out: red
  check.send(frame_of(plain_flow(42), 100), 3, t2 + 300);   // yellow, B only
  check.send(frame_of(plain_flow(42), 100), 3, t2 + 600);   // red
  check.send(frame_of(plain_flow(42), 100), 3, t2 + 1100);  // green only if yellow left A alone
  check.check();

  check.expect_colour(a + 2, kp_spec::green, "a pace drop does not update meter A");
  check.expect_delay(a + 2, false, 500, "pacer at its horizon");
  check.expect_colour(a + 3, kp_spec::red, "A after one green update");
  check.expect_delay(a + 3, true, 0, "marked red still meets the pacer");
  check.expect_delay(b + 3, false, 0, "a red drop does not apply the pacer");
  check.expect_colour(c + 2, kp_spec::yellow, "B conforms, A does not");
  check.expect_colour(c + 3, kp_spec::red, "B after the yellow update");
  check.expect_colour(c + 4, kp_spec::green, "yellow did not update A");
  check.check_counters(0);
}

// LOOKUP: a hit in sub-table 1 wins over an invalid way and over the emptier
// set, exact scrub count
KP_TEST(spec, spec_hit_over_invalid_way) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.profile(1, kByte8us, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  check.class_entry(2, class_word(true, 1, false, 0, false, false));
  // Flows 0 and 2 take ways 0 and 1 of set 1222, flows 1 and 3 ways 0 and 1 of set 222
  const std::vector<FlowId> flows = set_flows(1222, 222, 4);
  const uint64_t t0 = start_time(env);
  for (unsigned f = 0; f < 3; ++f) check.send(frame_of(flows[f], 100), 1, t0 + f);
  const size_t debt = check.send(frame_of(flows[3], 1500), 2, t0 + 3);  // 12 ms of debt
  check.check();
  env.expect(check.serial().way(1, 222, 1).valid && check.serial().way(1, 222, 1).tag ==
                 kp_spec::key_of(ipv4_frame(flows[3], 100), 0, 0).tag,
             "calculator: the indebted flow is not in way 1 of sub-table 1");

  // Let the scrubber clear the other three ways, which went idle 800 ns later
  env.set_time_rate(0.5);
  uint32_t scrubbed = 0;
  for (unsigned round = 0; round < 64 && scrubbed < 3; ++round) {
    env.step(50000);
    scrubbed = env.read(kRegScrubInv);
  }
  env.expect(scrubbed == 3, "SCRUB_INV %u, want the 3 idle ways", scrubbed);
  const uint64_t t1 = env.time_ns() + 100;
  env.expect(t1 < t0 + 12000000, "time ran past the debt");
  const size_t hit = check.send(frame_of(flows[3], 100), 2, t1);
  check.send(frame_of(flows[0], 100), 1, t1 + 1);
  check.check();
  check.expect_colour(debt, kp_spec::green, "first packet of the flow");
  check.expect_colour(hit, kp_spec::red, "the flow hits its own way, not the lowest invalid one of the emptier set");
  env.expect(env.read(kRegScrubInv) == 3, "SCRUB_INV moved without idle contexts");
  check.check_counters(0);
}

// SHARED PAIRS: overflow and not-keyed packets of a class meet on one pair
KP_TEST(spec, spec_shared_pair_common) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(3, class_word(true, 0, false, 0, false, false));
  check.class_entry(4, class_word(true, 0, false, 0, false, false));
  const std::vector<FlowId> flows = set_flows(1000, 1900, 14);
  const uint64_t t0 = start_time(env);
  for (unsigned f = 0; f < 12; ++f) check.send(frame_of(flows[f], 100), 3, t0);
  const size_t over = check.send(frame_of(flows[12], 100), 3, t0);
  const size_t raw = check.send(raw_frame(non_ip_frame(100)), 3, t0 + 10);
  const size_t other = check.send(raw_frame(non_ip_frame(100)), 4, t0 + 10);
  const size_t v6 = check.send(raw_frame(ipv6_frame(flows[13], 100)), 3, t0 + 15);
  const size_t again = check.send(frame_of(flows[13], 100), 3, t0 + 20);
  const kp_spec::Key away = kp_spec::key_of(ipv4_frame(plain_flow(50), 100), 0, 0);
  env.expect(away.sets[0] != 1000 && away.sets[1] != 1900, "flow 50 in a crowded set");
  const size_t apart = check.send(frame_of(plain_flow(50), 100), 3, t0 + 20);
  const size_t later = check.send(frame_of(flows[12], 100), 3, t0 + 3000);  // ways idle: own way again
  check.check();
  const Extended *e = check.seen(over);
  env.expect(e && e->shared && !e->not_keyed, "thirteenth flow of two full sets not on the shared pair");
  e = check.seen(raw);
  env.expect(e && e->shared && e->not_keyed, "non-IP frame not on the shared pair");
  check.expect_colour(over, kp_spec::green, "new shared pair");
  check.expect_colour(raw, kp_spec::red, "not-keyed frame meets the overflow flow's debt");
  check.expect_colour(other, kp_spec::green, "each class has its own pair");
  check.expect_colour(v6, kp_spec::red, "IPv6 frame under IPv4 keys on the same pair");
  check.expect_colour(again, kp_spec::red, "fourteenth flow on the pair");
  check.expect_colour(apart, kp_spec::green, "flow of another set keeps its own way");
  e = check.seen(later);
  env.expect(e && !e->shared, "flow returning to an idle set still on the shared pair");
  check.check_counters(0);
}

// CONTEXTS: one flow's TATs are shared by every class it reaches
KP_TEST(spec, spec_flow_across_classes) {
  setup(env, false);
  Checker check(env);
  check.profile(2, kByte8ns, 0);
  check.profile(3, kByte16ns, 1000);
  check.profile(4, kByte8ns, 10000);
  check.class_entry(5, class_word(true, 2, false, 0, false, false));
  check.class_entry(6, class_word(true, 3, false, 0, false, false));
  check.class_entry(7, class_word(false, 0, true, 4, true, false));
  const FlowId flow = plain_flow(60);
  const uint64_t t0 = start_time(env);
  const size_t first = check.send(frame_of(flow, 100), 5, t0);
  check.send(frame_of(flow, 100), 6, t0 + 100);
  check.send(frame_of(flow, 100), 5, t0 + 200);
  check.send(frame_of(flow, 100), 7, t0 + 200);
  const size_t none = check.send(frame_of(flow, 100), 0, t0 + 300);
  check.send(frame_of(flow, 100), 7, t0 + 300);
  check.send(frame_of(flow, 100), 5, t0 + 2400);
  check.check();

  // Class 5 turns into a pacer while the flow is idle
  check.class_entry(5, class_word(false, 0, true, 4, true, false));
  check.send(frame_of(flow, 100), 5, t0 + 2500);
  check.send(frame_of(flow, 100), 5, t0 + 2500);
  check.check();

  check.expect_colour(first + 1, kp_spec::green, "class 6 meets class 5's TAT A within its tolerance");
  check.expect_colour(first + 2, kp_spec::red, "class 5 meets both updates");
  check.expect_delay(first + 3, false, 0, "TAT B started at the flow's first packet");
  const Extended *e = check.seen(none);
  env.expect(e && !e->a_applied && !e->b_applied && !e->pacer && !e->shared && !e->not_keyed &&
                 e->colour == Colour::green && e->delay == 0,
             "unmetered packet flags");
  check.expect_delay(first + 5, false, 700, "the unmetered packet left TAT B alone");
  check.expect_colour(first + 6, kp_spec::green, "TAT A paid off");
  check.expect_delay(first + 7, false, 0, "pacer backlog paid off");
  check.expect_delay(first + 8, false, 800, "second paced packet");
  check.check_counters(0);
}

// KEYS: port mode and key version
KP_TEST(spec, spec_key_modes) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  const FlowId flow = plain_flow(70);
  uint64_t t = start_time(env);
  const size_t single = check.send(frame_of(flow, 100, 0), 1, t);
  check.send(frame_of(flow, 100, 2), 1, t);  // 1x100G: the port is not in the key
  check.ctrl(1);
  t += 1000;
  const size_t quad = check.send(frame_of(flow, 100, 0), 1, t);
  check.send(frame_of(flow, 100, 2), 1, t);
  check.send(frame_of(flow, 100, 0), 1, t);
  check.ctrl(2);
  t += 1000;
  const size_t v6 = check.send(raw_frame(ipv6_frame(flow, 100)), 1, t);
  check.send(raw_frame(ipv6_frame(flow, 100)), 1, t);
  const size_t v4 = check.send(frame_of(flow, 100), 1, t);
  check.send(raw_frame(ipv6_frame(plain_flow(71), 100)), 1, t);
  check.ctrl(0);
  t += 1000;
  check.send(raw_frame(ipv6_frame(flow, 100)), 1, t);
  check.send(frame_of(flow, 100), 1, t);
  check.check();
  check.expect_colour(single + 1, kp_spec::red, "same flow on another port in 1x100G mode");
  check.expect_colour(quad + 1, kp_spec::green, "another port is another flow in 4x25G mode");
  check.expect_colour(quad + 2, kp_spec::red, "port 0 again");
  check.expect_colour(v6 + 1, kp_spec::red, "IPv6 keyed under KEY_V6");
  const Extended *e = check.seen(v4);
  env.expect(e && e->not_keyed && e->shared, "IPv4 frame under KEY_V6 keyed");
  check.check_counters(0);
}

// LENGTH: kept lanes of a faulty last beat, saturation at 16,383
KP_TEST(spec, spec_length_rules) {
  setup(env, false);
  Checker check(env);
  check.profile(1, kByte8ns, 100000);
  check.class_entry(2, class_word(false, 0, true, 1, true, false));
  uint64_t t = start_time(env);
  const unsigned lengths[] = {60, 64, 65, 16382, 16383, 16384, 16415, 16416};
  for (unsigned length : lengths) check.send(frame_of(plain_flow(80), length), 2, t += 100);
  const uint32_t keeps[] = {0x0000000Bu, 0xFFFFFFFEu, 0x00000005u, 0x7FFF7FFFu};
  for (uint32_t keep : keeps) {
    Frame frame = frame_of(plain_flow(81), 100);
    frame.keep_beat = 3;  // after the record beat
    frame.keep_value = keep;
    check.send(frame, 2, t += 100);
  }
  Frame empty = raw_frame(std::vector<uint8_t>(20, 0x33));
  empty.keep_beat = 0;
  empty.keep_value = 0;
  const size_t zero = check.send(empty, 2, t += 100, true);
  Frame early = frame_of(plain_flow(82), 300);
  early.keep_beat = 0;
  early.keep_value = 0x0000FFFF;
  const size_t fault = check.send(early, 2, t += 100, true);
  check.check();
  const Extended *e = check.seen(fault);
  env.expect(e && e->not_keyed && e->shared && e->length == 300, "keep fault on the first beat");
  e = check.seen(zero);
  env.expect(e && e->not_keyed && e->length == 0, "single beat without kept lanes");
  check.check_counters(0);
}

// TIME STEPS: exactly 2^29 ns forward is no step, one ns more is
KP_TEST(spec, spec_time_step_threshold) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8us, 0x3FFFFFFF);
  check.class_entry(1, class_word(false, 0, true, 0, true, false));
  const FlowId flow = plain_flow(90);
  const uint64_t t0 = start_time(env);
  for (unsigned i = 0; i < 8; ++i) check.send(frame_of(flow, 16383), 1, t0);
  check.check();

  env.set_time(t0 + kStepLimit);
  env.step(8);
  const uint32_t steps = env.read(kRegTimeSteps);
  env.expect(steps == 0 && (env.read(kRegStatus) & kStatusStepBusy) == 0, "a 2^29 ns advance counted as a step");
  const size_t kept = check.send(frame_of(flow, 100), 1, t0 + kStepLimit);
  check.check();

  const uint64_t t1 = t0 + 2 * kStepLimit + 1;
  env.set_time(t1);
  env.step(2);
  env.expect((env.read(kRegStatus) & kStatusStepBusy) != 0, "STATUS.STEP_BUSY low after a 2^29 + 1 ns advance");
  env.wait_until([&] { return (env.read(kRegStatus) & kStatusStepBusy) == 0; }, 100000, "the step to end");
  check.step_seen(t1);
  const size_t cleared = check.send(frame_of(flow, 100), 1, t1);
  check.check();

  check.time_step(t1 - 1);
  check.send(frame_of(flow, 100), 1, t1 - 1);
  check.send(frame_of(flow, 100), 1, t1 - 1);
  check.check();

  check.expect_delay(7, false, 7 * 131064000u, "eighth 16,383-byte frame at 1 Mb/s");
  check.expect_delay(kept, false, 8 * 131064000u - uint32_t(kStepLimit), "backlog kept over 2^29 ns");
  check.expect_delay(cleared, false, 0, "table cleared by the step");
  check.expect_delay(cleared + 1, false, 0, "table cleared by the backward step");
  check.expect_delay(cleared + 2, false, 800000, "new backlog");
  check.check_counters(2);
}

// TAT WRAP: debt carried across 2^40 ns, where TAT units wrap modulo 2^46
KP_TEST(spec, spec_debt_across_wrap) {
  env.assert_reset();
  env.set_time((uint64_t(1) << 40) - (uint64_t(1) << 21));
  env.step(6);
  env.release_reset();
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 100000);
  check.profile(1, kByte16ns, 1000);
  check.class_entry(1, class_word(true, 1, true, 0, true, false));
  const uint64_t t0 = (uint64_t(1) << 40) - 500;
  env.expect(env.time_ns() < t0 - 1000, "setup ran past the wrap");
  const size_t first = check.send(frame_of(plain_flow(95), 100), 1, t0);
  check.send(frame_of(plain_flow(95), 100), 1, t0 + 100);
  check.send(frame_of(plain_flow(95), 100), 1, t0 + 590);
  check.send(frame_of(plain_flow(95), 100), 1, t0 + 2700);
  check.check();
  check.expect_colour(first + 1, kp_spec::red, "A beyond its tolerance");
  check.expect_delay(first + 1, false, 700, "before the wrap");
  check.expect_colour(first + 2, kp_spec::red, "A debt carried across the wrap");
  check.expect_delay(first + 2, false, 1010, "pacer backlog carried across the wrap");
  check.expect_colour(first + 3, kp_spec::green, "A debt paid across the wrap");
  check.expect_delay(first + 3, false, 0, "pacer backlog paid across the wrap");
  check.check_counters(0);
}

// REGISTERS
KP_TEST(spec, spec_regs_access) {
  env.assert_reset();
  env.step(4);
  const unsigned held_write = env.post(true, kRegClass + 4 * 5, 0xABC);
  const unsigned held_read = env.post(false, kRegClass + 4 * 5);
  env.release_reset();
  env.wait_until([&] { return env.posted_done(held_read); }, 200, "the APB accesses after reset");
  env.expect(!env.posted(held_write).slverr, "write held over reset got PSLVERR in cycle %llu, read in %llu",
             (unsigned long long)env.posted(held_write).cycle, (unsigned long long)env.posted(held_read).cycle);
  env.expect(!env.posted(held_read).slverr && env.posted(held_read).data == 0xABC, "CLASS[5] 0x%x after a write held over reset",
             env.posted(held_read).data);
  env.expect(!env.write(kRegClass + 4 * 5, 0), "CLASS[5] write got PSLVERR");
  setup(env, false);
  auto read_ok = [&](uint16_t addr, uint32_t want) {
    const unsigned handle = env.post(false, addr);
    env.wait_until([&] { return env.posted_done(handle); }, 100, "a read");
    const ApbResult result = env.posted(handle);
    env.expect(!result.slverr && result.data == want, "read 0x%03x: 0x%08x PSLVERR %d, want 0x%08x", addr,
               result.data, result.slverr, want);
  };
  auto read_err = [&](uint16_t addr) {
    const unsigned handle = env.post(false, addr);
    env.wait_until([&] { return env.posted_done(handle); }, 100, "a read");
    env.expect(env.posted(handle).slverr, "read 0x%03x without PSLVERR", addr);
  };

  // Reset values
  read_ok(kRegId, 0x4B500101);
  read_ok(kRegCtrl, 0);
  read_ok(kRegStatus, 1);
  read_ok(kRegMaxTol, 0);
  for (unsigned i = 0; i < 16; ++i) {
    read_ok(uint16_t(kRegClass + 4 * i), 0);
    read_ok(uint16_t(kRegProfT + 8 * i), 0);
    read_ok(uint16_t(kRegProfTol + 8 * i), 0);
    read_ok(uint16_t(kRegPktsGreen + kCounterStride * i), 0);
    read_ok(uint16_t(kRegPktsGreen + kCounterStride * i + kCounterHigh), 0);
  }

  // Holes, unaligned addresses, read-only registers
  for (unsigned addr = 0x010; addr < 0x040; addr += 4) read_err(uint16_t(addr));
  for (unsigned addr = 0x180; addr < 0x1000; addr += 0x44) read_err(uint16_t(addr & ~3u));
  read_err(0xFFC);
  for (unsigned addr : {0x001u, 0x006u, 0x043u, 0x081u, 0x086u, 0x10Du, 0x13Fu}) read_err(uint16_t(addr));
  for (unsigned addr : {0x000u, 0x008u, 0x00Cu, 0x180u, 0x1FCu, 0x020u, 0x041u})
    env.expect(env.write(uint16_t(addr), 0xFFFFFFFF), "write 0x%03x without PSLVERR", addr);
  read_ok(kRegId, 0x4B500101);
  read_ok(kRegPktsGreen, 0);
  read_ok(kRegPvdOut, 0);

  // Reserved bits and strobes
  env.expect(!env.write(kRegCtrl, 0xFFFFFFFC | 1), "CTRL write got PSLVERR");
  read_ok(kRegCtrl, 1);
  env.expect(!env.write(kRegClass + 4 * 7, 0xFFFFFFFF), "CLASS write got PSLVERR");
  read_ok(kRegClass + 4 * 7, 0xFFF);
  for (uint8_t strobes : {0x0, 0x1, 0x7, 0xE, 0xB}) {
    env.expect(env.write(kRegClass + 4 * 7, 0x123, strobes), "CLASS write with strobes 0x%x accepted", strobes);
    env.expect(env.write(kRegCtrl, 2, strobes), "CTRL write with strobes 0x%x accepted", strobes);
    env.expect(env.write(kRegDropRed, 5, strobes), "counter write with strobes 0x%x accepted", strobes);
  }
  read_ok(kRegClass + 4 * 7, 0xFFF);
  read_ok(kRegCtrl, 1);
  env.expect(!env.write(kRegCtrl, 0), "CTRL write got PSLVERR");
  env.check_counters();
}

// PROFILE SHADOW: kept after a commit and after a refused commit
KP_TEST(spec, spec_profile_shadow) {
  setup(env, false);
  Checker check(env);
  auto reads = [&](unsigned p, uint32_t t, uint32_t tol, const char *when) {
    const uint32_t seen_t = env.read(uint16_t(kRegProfT + 8 * p));
    const uint32_t seen_tol = env.read(uint16_t(kRegProfTol + 8 * p));
    env.expect(seen_t == t && seen_tol == tol, "profile %u reads 0x%06x/%u, want 0x%06x/%u (%s)", p, seen_t,
               seen_tol, t, tol, when);
  };
  auto write_t = [&](unsigned p, uint32_t word) {
    env.expect(!env.write(uint16_t(kRegProfT + 8 * p), word), "PROF_T[%u] 0x%08x got PSLVERR", p, word);
  };
  auto write_tol = [&](unsigned p, uint32_t tol, bool error, uint8_t strobes = 0xF) {
    const bool slverr = env.write(uint16_t(kRegProfTol + 8 * p), tol, strobes);
    env.expect(slverr == error, "PROF_TOL[%u] %u strobes 0x%x: PSLVERR %d, want %d", p, tol, strobes, slverr, error);
  };

  write_t(2, kByte8ns);
  reads(2, 0, 0, "shadow only");
  write_tol(2, 100, false);
  reads(2, kByte8ns, 100, "committed");
  write_tol(2, 200, false);
  reads(2, kByte8ns, 200, "tolerance alone recommits the shadow");
  write_t(3, kByte16ns);
  write_tol(2, 250, false);
  reads(2, kByte8ns, 250, "another profile's shadow");
  write_t(2, 0xFFFFFFFF);
  reads(2, kByte8ns, 250, "PROF_T never takes effect alone");
  write_tol(2, 0x3FFFFFFF, true);
  write_tol(2, 0, true);  // the shadow is still MAN 0xFFFF EXP 31
  reads(2, kByte8ns, 250, "refused commits");
  write_t(2, time_word(2047, 31));
  write_tol(2, 2359168, true);
  env.expect(env.write(uint16_t(kRegProfTol + 8 * 2), 2359167, 0x7), "partial strobes accepted");
  reads(2, kByte8ns, 250, "partial strobes");
  write_tol(2, 2359167 | 0xC0000000u, false);
  reads(2, time_word(2047, 31), 2359167, "limit with reserved bits set");
  reads(3, 0, 0, "profile 3 never committed");
  env.expect(env.write(uint16_t(kRegProfT + 8 * 2), kByte8ns, 0x3), "PROF_T with partial strobes accepted");
  env.expect(env.write(uint16_t(kRegProfT + 8 * 2 + 1), kByte8ns), "unaligned PROF_T accepted");
  write_tol(2, 1000, false);
  reads(2, time_word(2047, 31), 1000, "refused PROF_T writes left the shadow");
  env.expect(!kp_spec::profile_ok(time_word(2047, 31), 2359168) && kp_spec::profile_ok(time_word(2047, 31), 2359167),
             "calculator limit off");

  // Limits at EXP 31, and sums that pass 2^57, 2^58 and beyond by a little
  const struct {
    unsigned mantissa;
    uint32_t tolerance;
    bool error;
  } limits[] = {{2048, 262143, false}, {2048, 262144, true}, {2049, 0, true},    {4097, 0, true},
                {8193, 0, true},       {16385, 0, true},     {32769, 0, true},   {65535, 0, true}};
  for (const auto &limit : limits) {
    write_t(6, time_word(limit.mantissa, 31));
    write_tol(6, limit.tolerance, limit.error);
    env.expect(kp_spec::profile_ok(time_word(limit.mantissa, 31), limit.tolerance) == !limit.error,
               "calculator limit off at MAN %u", limit.mantissa);
  }
  reads(6, time_word(2048, 31), 262143, "last accepted limit");

  // Packets between PROF_T and PROF_TOL use the old byte time
  check.profile(4, kByte8ns, 0);
  check.class_entry(1, class_word(true, 4, false, 0, false, false));
  uint64_t t = start_time(env);
  write_t(4, kByte16ns);
  const size_t old_time = check.send(frame_of(plain_flow(100), 100), 1, t);
  check.send(frame_of(plain_flow(100), 100), 1, t + 800);
  check.check();
  write_tol(4, 0, false);
  check.serial().set_profile(4, kByte16ns, 0);
  t += 5000;
  check.send(frame_of(plain_flow(100), 100), 1, t);
  check.send(frame_of(plain_flow(100), 100), 1, t + 800);
  check.check();
  check.expect_colour(old_time + 1, kp_spec::green, "shadow byte time not yet in effect");
  check.expect_colour(old_time + 3, kp_spec::red, "committed byte time");
  check.check_counters(0);
}

// MAX_TOL: the largest tolerance, falling as well as rising
KP_TEST(spec, spec_max_tol) {
  setup(env, false);
  auto settle = [&](uint32_t want, const char *when) {
    env.step(16);
    const uint32_t seen = env.read(kRegMaxTol);
    env.expect(seen == want, "MAX_TOL %u, want %u (%s)", seen, want, when);
  };
  settle(0, "reset");
  env.set_profile(4, kByte8ns, 5000);
  settle(5000, "first commit");
  env.set_profile(9, kByte8ns, 7000);
  settle(7000, "larger");
  env.set_profile(9, kByte8ns, 10);
  settle(5000, "the largest lowered");
  env.set_profile(4, kByte8ns, 0);
  settle(10, "both lowered");
  env.write(kRegProfT + 8 * 15, 0x1FFFFF);
  env.expect(env.write(kRegProfTol + 8 * 15, 0x3FFFFFFF), "out-of-range commit accepted");
  settle(10, "refused commit");
  env.set_profile(15, time_word(40000, 25), 0x3FFFFFFF);
  settle(0x3FFFFFFF, "largest tolerance");
  env.expect(env.write(kRegMaxTol, 0), "MAX_TOL write accepted");
  settle(0x3FFFFFFF, "after a write");
}

// RESET: registers, counters and table return to reset under traffic
KP_TEST(spec, spec_reset_under_traffic) {
  setup(env, false);
  {
    Checker check(env);
    check.profile(0, kByte8us, 0);
    check.class_entry(1, class_word(true, 0, false, 0, false, true));
    const uint64_t t0 = start_time(env);
    check.send(frame_of(plain_flow(110), 1500), 1, t0);
    check.check();
  }
  env.ready_pvd(Ready::never());
  env.set_time_rate(2.0);
  for (unsigned i = 0; i < 20; ++i) env.send(frame_of(plain_flow(110), 300), verdict_word(env.rng(), 1));
  env.step(600);
  env.assert_reset();
  env.step(4);
  env.release_reset();
  env.ready_pvd(Ready::always());
  setup(env, false);
  env.expect(env.read(kRegClass + 4) == 0 && env.read(kRegProfT) == 0 && env.read(kRegMaxTol) == 0,
             "configuration survived reset");
  for (unsigned i = 0; i < 16; ++i)
    env.expect(env.read(uint16_t(kRegPktsGreen + kCounterStride * i)) == 0, "counter 0x%03x not cleared",
               kRegPktsGreen + kCounterStride * i);
  Checker check(env);
  const uint64_t t1 = start_time(env);
  check.send(frame_of(plain_flow(110), 300), 1, t1);  // class 1 is unmetered again
  check.check();
  check.profile(0, kByte8us, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, true));
  const size_t after = check.send(frame_of(plain_flow(110), 300), 1, t1 + 10);
  check.check();
  check.expect_colour(after, kp_spec::green, "the flow's debt was swept");
  check.check_counters(0);
}

// SERIAL: random traffic against the calculator, with backpressure and idle gaps
KP_TEST(spec, spec_random_serial) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  Checker check(env);
  auto program = [&] {
    for (unsigned p = 0; p < kProfiles; ++p) {
      uint32_t word, tol;
      do {
        word = time_word(20000 + uint32_t(rng() % 45000), 4 + rng() % 12);
        tol = rng() % 4 ? uint32_t(rng() % 20000) : uint32_t(rng() % 2000000);
      } while (!kp_spec::profile_ok(word, tol));
      check.profile(p, word, tol);
    }
    for (unsigned c = 0; c < kClasses; ++c) check.class_entry(c, uint32_t(rng()) & 0xFFF);
  };
  program();
  const std::vector<FlowId> crowded = set_flows(321, 1321, 14);
  env.ready_pvd(Ready::random(0.6));
  env.ready_pkt(Ready::random(0.8));
  env.set_verdict_gap(0.2);
  uint64_t t = start_time(env);
  unsigned steps = 0;
  for (unsigned i = 0; i < 2500; ++i) {
    const unsigned kind = rng() % 16;
    const unsigned cls = rng() % kClasses;
    const unsigned length = rng() % 50 == 0 ? 16000 + rng() % 800 : 60 + rng() % 600;
    Frame frame;
    if (kind < 6) frame = frame_of(crowded[rng() % crowded.size()], length, uint8_t(rng() & 3));
    else if (kind < 12) frame = frame_of(plain_flow(200 + rng() % 40), length, uint8_t(rng() & 3));
    else if (kind < 14) frame = raw_frame(ipv6_frame(plain_flow(200 + rng() % 40), length), uint8_t(rng() & 3));
    else frame = raw_frame(non_ip_frame(length, uint8_t(rng())));
    t += rng() % 8 ? rng() % 300 : rng() % 20000;
    check.send(frame, cls, t);

    if (rng() % 100 == 0) check.ctrl(uint32_t(rng() & 3));
    if (rng() % 400 == 0) {
      check.check();
      program();
    }
    if (rng() % 500 == 0) {
      // Idle while time runs, so the scrubber visits
      check.check();
      env.set_time_rate(2.0);
      env.step(20000 + rng() % 40000);
      t = env.time_ns() + 10;
    }
    if (rng() % 800 == 0) {
      check.check();
      t -= 1000;
      check.time_step(t);
      ++steps;
    }
  }
  env.ready_pvd(Ready::always());
  env.ready_pkt(Ready::always());
  check.check();
  check.check_counters(steps);
  env.check_counters();
}

// TIME STEPS: a frame in progress completes on the old table
KP_TEST(spec, spec_step_mid_frame) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  const FlowId flow = plain_flow(120);
  const uint64_t t0 = start_time(env);
  check.send(frame_of(flow, 100), 1, t0);
  check.send(raw_frame(non_ip_frame(100)), 1, t0);
  check.check();
  const size_t jumbo = check.send(frame_of(flow, 9000), 1, t0 + 10);
  env.step(50);
  const uint64_t t1 = t0 - 1000000;
  env.set_time(t1);
  env.step(2);
  env.expect((env.read(kRegStatus) & kStatusStepBusy) != 0, "STATUS.STEP_BUSY low with a frame in progress");
  check.step_seen(t1);
  const size_t after = check.queue(frame_of(flow, 100), 1, t1);
  check.check();
  check.send(frame_of(flow, 100), 1, t1 + 10);
  const size_t pair = check.send(raw_frame(non_ip_frame(100)), 1, t1 + 10);
  check.check();
  check.expect_colour(pair, kp_spec::green, "the shared pair was cleared by the step");
  check.expect_colour(jumbo, kp_spec::red, "the started frame meets the old table");
  check.expect_colour(after, kp_spec::green, "the next frame meets the cleared table");
  check.expect_colour(after + 1, kp_spec::red, "new debt after the step");
  check.check_counters(1);
}

// SCRUBBING: a long m_pvd stall, with waiting packets of flows the scrubber must keep
KP_TEST(spec, spec_scrub_under_stall) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  const FlowId flow = plain_flow(130);
  const uint64_t t0 = start_time(env);
  check.send(frame_of(flow, 100), 1, t0);
  check.check();

  const uint64_t hold = env.cycle() + 80000;
  env.ready_pvd(Ready::by([hold](uint64_t cycle) { return cycle >= hold; }));
  for (unsigned i = 0; i < 30; ++i) check.send(frame_of(plain_flow(131 + i), 64), 1, t0 + 1 + i);
  const size_t late = check.send(frame_of(flow, 64), 1, t0 + 40);
  env.figure("records_waiting_at_most", double(env.records_max()));
  env.set_time_rate(2.0);  // 150 us pass while the packets wait
  env.wait_until([&] { return env.cycle() >= hold; }, 100000, "the stall to end");
  env.ready_pvd(Ready::always());
  check.check();
  check.expect_colour(late, kp_spec::red, "waiting packet meets its flow's debt");
  check.check_counters(0);
}

// COUNTERS: packet counters at metering, colour counters at the transfer
KP_TEST(spec, spec_counter_timing) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, true));
  const uint64_t t0 = start_time(env);
  check.send(raw_frame(non_ip_frame(100)), 1, t0);
  check.check();
  env.ready_pvd(Ready::never());
  const size_t held = check.send(raw_frame(non_ip_frame(16400)), 1, t0 + 10);
  env.step(1000);
  const struct {
    uint16_t addr;
    uint32_t want;
    const char *name;
  } rows[] = {
      {kRegPktsGreen, 1, "PKTS_GREEN"}, {kRegPktsRed, 0, "PKTS_RED"},   {kRegBytesGreen, 100, "BYTES_GREEN"},
      {kRegBytesRed, 0, "BYTES_RED"},   {kRegPvdOut, 1, "PVD_OUT"},     {kRegDropRed, 1, "DROP_RED"},
      {kRegShared, 2, "SHARED"},        {kRegNotKeyed, 2, "NOT_KEYED"}, {kRegLenSat, 1, "LEN_SAT"},
  };
  for (const auto &row : rows) {
    const uint32_t value = env.read(row.addr);
    env.expect(value == row.want, "%s %u with the verdict held, want %u", row.name, value, row.want);
  }
  env.ready_pvd(Ready::always());
  check.check();
  const Extended *e = check.seen(held);
  env.expect(e && e->drop && e->colour == Colour::red && e->length == 16383 && e->length_saturated,
             "held packet %s", e ? e->text().c_str() : "missing");
  check.check_counters(0);
}

// LATENCY: with m_pvd ready, 16 cycles from the later of verdict and last beat
KP_TEST(spec, spec_pvd_latency) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  for (unsigned p = 0; p < kProfiles; ++p) env.set_profile(p, time_word(30000 + p * 2000, 6 + p % 8), 500 * p);
  for (unsigned c = 0; c < kClasses; ++c) env.write(uint16_t(kRegClass + 4 * c), uint32_t(rng()) & 0xFFF);
  env.set_time_rate(2.0833);
  env.clear_figures();
  const std::vector<FlowId> crowded = set_flows(55, 1055, 14);
  for (unsigned phase = 0; phase < 3; ++phase) {
    env.set_verdict_early(phase == 1);
    env.set_verdict_gap(phase == 2 ? 0.3 : 0.0);
    for (unsigned i = 0; i < 1500; ++i) {
      const unsigned cls = rng() % kClasses;
      const unsigned length = rng() % 40 == 0 ? 1000 + rng() % 9000 : 60 + rng() % 200;
      const Frame frame = rng() % 3 ? frame_of(crowded[rng() % crowded.size()], length)
                                    : frame_of(plain_flow(300 + rng() % 500), length);
      env.send(frame, verdict_word(rng, cls));
    }
    env.step(2000);
    env.set_time(env.time_ns() - 1000000);  // a time step in traffic
    env.drain(2000000);
    env.step(30000);  // idle, the scrubber runs
  }
  env.figure("pvd_latency_max", double(env.figures().latency_max), "cycles");
  env.expect(env.figures().latency_count == 4500, "%llu latencies measured",
             (unsigned long long)env.figures().latency_count);
  env.expect(env.figures().latency_max <= 16, "extended verdict latency %llu cycles, above 16",
             (unsigned long long)env.figures().latency_max);
  finish_checks(env);
}

// SWEEP: s_pkt held during the sweep after reset is not an input stall
KP_TEST(spec, spec_stalls_in_sweep) {
  env.set_chained(false);
  const unsigned early = env.post(false, kRegStatus);
  env.send(frame_of(plain_flow(140), 100), verdict_word(env.rng(), 0));
  env.send(frame_of(plain_flow(141), 300), verdict_word(env.rng(), 0));
  env.start();
  env.expect(env.posted(early).done && !env.posted(early).slverr && env.posted(early).data == 0,
             "STATUS 0x%x during the sweep", env.posted(early).data);
  env.drain();
  const uint32_t stalls = env.read(kRegInStalls);
  const uint64_t seen = env.figures().pkt_stalls + env.figures().vrd_stalls;
  env.note("first beat taken at cycle %llu, IN_STALLS %u, %llu stall cycles seen after INIT_DONE",
           (unsigned long long)env.figures().first_accept, stalls, (unsigned long long)seen);
  env.expect(stalls <= seen, "IN_STALLS %u counts cycles of the sweep", stalls);
  env.check_counters();
}

// SWEEP: s_pkt stays not ready while STATUS.INIT_DONE reads low
KP_TEST(spec, spec_ready_after_sweep) {
  env.set_chained(false);
  for (unsigned life = 0; life < 2; ++life) {
    if (life) {
      env.reset(6);
      env.clear_figures();
    }
    env.step(life);  // reads in the other cycle parity
    std::vector<unsigned> reads;
    for (unsigned i = 0; i < 5000; ++i) reads.push_back(env.post(false, kRegStatus));
    env.send(frame_of(plain_flow(145), 100), verdict_word(env.rng(), 0));
    env.wait_until([&] { return env.apb_idle(); }, 20000, "the STATUS reads");
    uint64_t low = 0, high = 0;
    for (unsigned handle : reads) {
      const ApbResult result = env.posted(handle);
      if (!(result.data & kStatusInitDone)) low = result.cycle;
      if ((result.data & kStatusInitDone) && !high) high = result.cycle;
    }
    const uint64_t accepted = env.figures().first_accept;
    env.note("life %u: INIT_DONE read low in cycle %llu and high in %llu, first beat taken in %llu", life,
             (unsigned long long)low, (unsigned long long)high, (unsigned long long)accepted);
    env.expect(high && accepted, "INIT_DONE or the first beat not seen");
    env.expect(accepted > low, "first beat taken in cycle %llu, STATUS.INIT_DONE read low in cycle %llu",
               (unsigned long long)accepted, (unsigned long long)low);
    env.start();
    env.drain();
  }
}

// TIME STEPS after reset: jumps at cycles around the release of rst_ni
KP_TEST(spec, spec_step_after_reset) {
  const int offsets[] = {-2, 0, 1, 2, 3, 4, 8, 300};
  const uint64_t base = 5000000000ull;
  for (int offset : offsets) {
    env.assert_reset();
    env.set_time_rate(2.0);
    env.set_time(base);
    env.step(6);
    if (offset < 0) {
      env.step(4 + offset);
      env.set_time(base - 1000000);
      env.step(uint64_t(-offset));
      env.release_reset();
    } else {
      env.release_reset();
      env.step(uint64_t(offset));
      env.set_time(base - 1000000);
    }
    setup(env, false);
    env.wait_until([&] { return (env.read(kRegStatus) & kStatusStepBusy) == 0; }, 100000, "the step to end");
    const uint32_t steps = env.read(kRegTimeSteps);
    env.note("jump %d cycles after rst_ni rose: TIME_STEPS %u", offset, steps);
    env.expect(steps == (offset >= 3 ? 1u : 0u), "jump %d cycles after rst_ni rose: TIME_STEPS %u", offset, steps);
  }
}

// PARSING: which frames are keyed, and with which key
KP_TEST(spec, spec_parse_classes) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  struct Shape {
    unsigned vlans = 0;
    uint16_t type = 0x0800;
    unsigned version = 4;
    unsigned ihl = 5;
    uint16_t fragment = 0;
    uint8_t protocol = 17;
    unsigned offset = 5;
    unsigned length = 120;
    unsigned cut = 0;
    uint16_t sport = 5000;
  };
  auto build = [](const Shape &shape) {
    std::vector<uint8_t> bytes(shape.length, 0x5A);
    for (unsigned i = 0; i < 12; ++i) bytes[i] = uint8_t(0x10 + i);
    size_t at = 12;
    for (unsigned v = 0; v < shape.vlans; ++v) {
      const uint16_t tpid = v == 0 && shape.vlans > 1 ? 0x88A8 : 0x8100;
      bytes[at] = uint8_t(tpid >> 8), bytes[at + 1] = uint8_t(tpid), bytes[at + 2] = 0, bytes[at + 3] = uint8_t(v + 1);
      at += 4;
    }
    bytes[at] = uint8_t(shape.type >> 8), bytes[at + 1] = uint8_t(shape.type);
    at += 2;
    const size_t ip = at;
    const unsigned header = std::max(shape.ihl, 5u) * 4;
    const unsigned total = shape.length - unsigned(ip);
    bytes[ip] = uint8_t(shape.version << 4 | (shape.ihl & 15));
    bytes[ip + 1] = 0;
    bytes[ip + 2] = uint8_t(total >> 8), bytes[ip + 3] = uint8_t(total);
    bytes[ip + 6] = uint8_t(shape.fragment >> 8), bytes[ip + 7] = uint8_t(shape.fragment);
    bytes[ip + 8] = 64, bytes[ip + 9] = shape.protocol;
    const uint8_t addresses[8] = {10, 1, 2, 3, 10, 4, 5, 6};
    for (unsigned i = 0; i < 8; ++i) bytes[ip + 12 + i] = addresses[i];
    for (unsigned i = 20; i < header; ++i) bytes[ip + i] = 1;  // options
    const size_t l4 = ip + header;
    bytes[l4] = uint8_t(shape.sport >> 8), bytes[l4 + 1] = uint8_t(shape.sport);
    bytes[l4 + 2] = 0x00, bytes[l4 + 3] = 0x35;
    if (shape.protocol == 6) bytes[l4 + 12] = uint8_t(shape.offset << 4);
    if (shape.cut) bytes.resize(shape.cut);
    return raw_frame(bytes);
  };
  std::vector<Shape> shapes;
  Shape base;
  shapes.push_back(base);
  Shape s = base;
  s.vlans = 1, shapes.push_back(s);
  s.vlans = 2, shapes.push_back(s);
  s.vlans = 3, shapes.push_back(s);  // third tag: not IP
  s = base, s.ihl = 7, shapes.push_back(s);
  s = base, s.fragment = 0x0010, shapes.push_back(s);
  s.fragment = 0x2020, shapes.push_back(s);
  s = base, s.fragment = 0x2000, shapes.push_back(s);  // first fragment keeps its ports
  s = base, s.protocol = 1, shapes.push_back(s);
  s.cut = 34, shapes.push_back(s);     // ends with the IP header: still keyed
  s.cut = 33, shapes.push_back(s);     // ends inside it
  s = base, s.cut = 41, shapes.push_back(s);  // UDP header cut
  s.cut = 42, shapes.push_back(s);
  s = base, s.ihl = 4, shapes.push_back(s);
  s = base, s.version = 6, shapes.push_back(s);
  s = base, s.type = 0x86DD, s.version = 6, shapes.push_back(s);
  s = base, s.protocol = 6, s.offset = 4, shapes.push_back(s);
  s.offset = 8, s.sport = 6000, shapes.push_back(s);
  s.offset = 5, shapes.push_back(s);
  s.cut = 14 + 20 + 19, shapes.push_back(s);
  s = base, s.protocol = 6, s.offset = 8, s.sport = 7000, s.cut = 14 + 20 + 30, shapes.push_back(s);

  const uint64_t t0 = start_time(env);
  for (size_t i = 0; i < shapes.size(); ++i) check.send(build(shapes[i]), 1, t0 + i);
  check.ctrl(1);
  for (size_t i = 0; i < 6; ++i) check.send(build(shapes[i]), 1, t0 + 100 + i);
  check.check();
  const bool keyed[] = {true, true, true, false, true, true, true, true, true, true, false,
                        false, true, false, false, false, false, true, true, false, false};
  for (size_t i = 0; i < shapes.size() && i < sizeof keyed; ++i)
    env.expect(check.want(i).not_keyed == !keyed[i], "calculator: shape %zu keyed %d, by hand %d", i,
               !check.want(i).not_keyed, keyed[i]);
  check.check_counters(0);
}

// LOOKUP: a way is idle only when both its TATs are at or below now
KP_TEST(spec, spec_idle_needs_both_tats) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 1000000);
  check.profile(1, kByte8us, 0);
  check.class_entry(1, class_word(false, 0, true, 0, true, false));
  check.class_entry(2, class_word(true, 1, false, 0, false, false));
  const std::vector<FlowId> flows = set_flows(1333, 333, 14);
  const uint64_t t0 = start_time(env);
  for (unsigned i = 0; i < 10; ++i) check.send(frame_of(flows[0], 1500), 1, t0);  // TAT B 120 us ahead
  for (unsigned f = 1; f < 12; ++f) check.send(frame_of(flows[f], 1500), 2, t0);  // TAT A 12 ms ahead
  check.check();
  const uint64_t t1 = t0 + 50000;
  const size_t newcomer = check.send(frame_of(flows[12], 100), 2, t1);
  const size_t paced = check.send(frame_of(flows[0], 100), 1, t1);
  const size_t policed = check.send(frame_of(flows[1], 100), 2, t1);
  const uint64_t t2 = t0 + 13000000;
  const size_t idle = check.send(frame_of(flows[13], 100), 2, t2);
  check.check();
  const Extended *e = check.seen(newcomer);
  env.expect(e && e->shared, "a new flow replaced a way that still holds debt");
  check.expect_delay(paced, false, 70000, "pacer backlog kept");
  check.expect_colour(policed, kp_spec::red, "policer debt kept");
  e = check.seen(idle);
  env.expect(e && !e->shared, "a new flow found no idle way in an idle set");
  check.check_counters(0);
}

// SCRUBBING: a context with one TAT ahead is never invalidated
KP_TEST(spec, spec_scrub_one_tat_ahead) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8us, 0);  // a pacer with no horizon still holds TAT B ahead
  check.profile(1, kByte8us, 0);
  check.class_entry(1, class_word(false, 0, true, 0, true, false));
  check.class_entry(2, class_word(true, 1, false, 0, false, false));
  const uint64_t t0 = start_time(env);
  check.send(frame_of(plain_flow(150), 1500), 1, t0);
  check.send(frame_of(plain_flow(151), 1500), 2, t0);
  check.send(raw_frame(non_ip_frame(1500)), 1, t0);
  check.send(raw_frame(non_ip_frame(1500)), 2, t0);
  check.check();
  env.set_time_rate(1.0);
  env.step(200000);
  env.expect(env.read(kRegScrubInv) == 0, "SCRUB_INV counts a context with debt");
  const uint64_t t1 = env.time_ns() + 10;
  const size_t first = check.send(frame_of(plain_flow(150), 100), 1, t1);
  check.send(frame_of(plain_flow(151), 100), 2, t1);
  check.send(raw_frame(non_ip_frame(100)), 1, t1);
  check.send(raw_frame(non_ip_frame(100)), 2, t1);
  check.check();
  check.expect_delay(first, true, 0, "the pacer's TAT B is still ahead");
  check.expect_colour(first + 1, kp_spec::red, "the policer's TAT A is still ahead");
  check.expect_delay(first + 2, true, 0, "shared pacer pair");
  check.expect_colour(first + 3, kp_spec::red, "shared policer pair");
  check.check_counters(0);
}

// SCRUBBING: the margin of the largest tolerance, exact counts
KP_TEST(spec, spec_scrub_margin) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.profile(15, kByte8ns, 50000);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  auto scrubbed_after = [&](double rate, uint64_t cycles) {
    env.set_time_rate(rate);
    env.step(cycles);
    return env.read(kRegScrubInv);
  };
  uint64_t t = start_time(env);
  for (unsigned f = 0; f < 5; ++f) check.send(frame_of(plain_flow(160 + f), 100), 1, t);
  check.check();
  uint32_t count = scrubbed_after(0.25, 120000);  // 30 us, inside the 50 us margin
  env.expect(count == 0, "SCRUB_INV %u within the largest tolerance", count);
  count = scrubbed_after(2.0, 100000);
  env.expect(count == 5, "SCRUB_INV %u, want 5", count);

  t = env.time_ns() + 10;
  check.moved(t);
  check.profile(15, kByte8ns, 1000000000);
  for (unsigned f = 0; f < 5; ++f) check.send(frame_of(plain_flow(170 + f), 100), 1, t);
  check.check();
  count = scrubbed_after(2.0, 100000);
  env.expect(count == 5, "SCRUB_INV %u with a 1 s tolerance, want 5", count);
  check.profile(15, kByte8ns, 0);
  count = scrubbed_after(2.0, 100000);
  env.expect(count == 10, "SCRUB_INV %u after the tolerance fell, want 10", count);
  t = env.time_ns() + 10;
  check.moved(t);
  check.send(frame_of(plain_flow(160), 100), 1, t);
  check.check();
  check.check_counters(0);
}

// SCRUBBING: a shared pair is one context, counted once
KP_TEST(spec, spec_scrub_count_pairs) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  check.class_entry(2, class_word(true, 0, false, 0, false, false));
  const std::vector<FlowId> flows = set_flows(777, 1777, 13);
  const uint64_t t0 = start_time(env);
  for (unsigned f = 0; f < 13; ++f) check.send(frame_of(flows[f], 100), 1, t0);  // the thirteenth on pair 1
  check.send(raw_frame(non_ip_frame(100)), 2, t0);                              // pair 2
  check.check();
  env.expect(check.seen(12) && check.seen(12)->shared, "thirteenth flow of the two sets not on the shared pair");

  // Read SCRUB_INV back to back while time runs, so every step is seen
  env.set_time_rate(2.0);
  std::vector<unsigned> reads;
  for (unsigned i = 0; i < 40000; ++i) reads.push_back(env.post(false, kRegScrubInv));
  env.wait_until([&] { return env.apb_idle(); }, 200000, "the SCRUB_INV reads");
  uint32_t last = 0;
  for (unsigned handle : reads) {
    const ApbResult result = env.posted(handle);
    if (result.data != last) {
      env.note("cycle %llu: SCRUB_INV %u", (unsigned long long)result.cycle, result.data);
      env.expect(result.data == last + 1, "SCRUB_INV went from %u to %u in one read", last, result.data);
    }
    last = result.data;
  }
  env.expect(last == 14, "SCRUB_INV %u, want 12 ways and 2 shared pairs", last);
  check.check_counters(0);
}

// SCRUBBING: t_ref holds at the first beat of a frame still arriving, or of a record without its verdict
KP_TEST(spec, spec_scrub_t_ref_waiting) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  const FlowId flow = plain_flow(180);
  uint64_t t0 = start_time(env);
  check.send(frame_of(flow, 100), 1, t0);
  check.check();

  // m_pkt held: the frame stops a few beats in
  env.ready_pkt(Ready::never());
  const size_t held_frame = check.send(frame_of(flow, 9000), 1, t0 + 10);
  env.set_time_rate(1.0);
  env.step(150000);
  env.ready_pkt(Ready::always());
  check.check();

  // The verdict held: the record waits
  t0 = env.time_ns() + 10;
  check.moved(t0);
  check.send(frame_of(flow, 100), 1, t0);
  check.check();
  env.set_verdict_gap(1.0);
  const size_t held_verdict = check.send(frame_of(flow, 100), 1, t0 + 10);
  env.set_time_rate(1.0);
  env.step(150000);
  env.set_verdict_gap(0.0);
  check.check();
  check.expect_colour(held_frame, kp_spec::red, "frame held by m_pkt meets its flow's debt");
  check.expect_colour(held_verdict, kp_spec::red, "record waiting for its verdict meets its flow's debt");
  check.check_counters(0);
}

// LIMITS: the largest horizon reached exactly, the 30-bit delay at its top
KP_TEST(spec, spec_delay_field_limit) {
  setup(env, false);
  Checker check(env);
  // 10,923 bytes at 32,767 ns a byte is (2^30 - 1) / 3 ns, exactly
  const uint32_t slow = time_word(32767, 24);
  env.expect(kp_spec::increment(10923, slow) * 3 == uint64_t(0x3FFFFFFF) * 64, "calculator increment off");
  check.profile(0, slow, 0x3FFFFFFF);
  check.class_entry(1, class_word(false, 0, true, 0, true, false));
  check.class_entry(2, class_word(true, 0, false, 0, false, true));
  const uint64_t t0 = start_time(env);
  const size_t paced = check.send(frame_of(plain_flow(190), 10923), 1, t0);
  for (unsigned i = 0; i < 4; ++i) check.send(frame_of(plain_flow(190), 10923), 1, t0);
  const size_t policed = check.send(frame_of(plain_flow(191), 10923), 2, t0);
  for (unsigned i = 0; i < 4; ++i) check.send(frame_of(plain_flow(191), 10923), 2, t0);
  check.check();
  check.expect_delay(paced + 3, false, 0x3FFFFFFF, "d == H * 64 at the largest horizon");
  check.expect_delay(paced + 4, true, 0, "beyond the largest horizon");
  check.expect_colour(policed + 3, kp_spec::green, "d == tau * 64 at the largest tolerance");
  check.expect_colour(policed + 4, kp_spec::red, "beyond the largest tolerance");
  check.check_counters(0);
}

// LOOKUP: keys equal in one candidate set and the tag share an entry there,
// 11 set bits a sub-table and 24 tag bits
KP_TEST(spec, spec_tag_collision) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  auto changed = [&](const FlowId &flow, uint32_t set_change) {
    std::array<uint8_t, 38> change{};
    if (!kp_spec::key_change(0x3FFFFF, set_change, change)) throw Abort{"no key change found"};
    return apply_change(flow, change);
  };
  const FlowId base = plain_flow(200);
  const FlowId twin = changed(base, 0);       // both sets and the tag equal
  const FlowId near = changed(base, 0x800);   // set of sub-table 1 one apart
  const FlowId apart = changed(base, 0x001);  // set of sub-table 0 one apart
  const kp_spec::Key a = kp_spec::key_of(ipv4_frame(base, 100), 0, 0);
  const kp_spec::Key b = kp_spec::key_of(ipv4_frame(twin, 100), 0, 0);
  const kp_spec::Key c = kp_spec::key_of(ipv4_frame(near, 100), 0, 0);
  const kp_spec::Key d = kp_spec::key_of(ipv4_frame(apart, 100), 0, 0);
  env.note("base sets %u %u tag 0x%06x, twin %u %u 0x%06x, near %u %u 0x%06x, apart %u %u 0x%06x", a.sets[0],
           a.sets[1], a.tag, b.sets[0], b.sets[1], b.tag, c.sets[0], c.sets[1], c.tag, d.sets[0], d.sets[1], d.tag);
  env.expect(b.sets == a.sets && b.tag == a.tag && c.sets[0] == a.sets[0] && c.sets[1] == (a.sets[1] ^ 1) &&
                 c.tag == a.tag && d.sets[0] == (a.sets[0] ^ 1) && d.sets[1] == a.sets[1] && d.tag == a.tag,
             "calculator collision off");
  env.expect(base.source != twin.source || base.destination != twin.destination || base.sport != twin.sport ||
                 base.dport != twin.dport,
             "the twin is the same flow");
  const uint64_t t0 = start_time(env);
  const size_t first = check.send(frame_of(base, 100), 1, t0);
  const size_t shared = check.send(frame_of(twin, 100), 1, t0);
  const size_t beside = check.send(frame_of(near, 100), 1, t0);
  const size_t separate = check.send(frame_of(apart, 100), 1, t0);
  check.send(frame_of(apart, 100), 1, t0);
  check.check();
  check.expect_colour(first, kp_spec::green, "first flow, in sub-table 0");
  check.expect_colour(shared, kp_spec::red, "a key equal in both sets and the tag meets the same entry");
  check.expect_colour(beside, kp_spec::red, "a key equal in the set of sub-table 0 and the tag meets the entry there");
  check.expect_colour(separate, kp_spec::green, "set bit 0 of sub-table 0 separates the keys");
  check.check_counters(0);
}

// LOOKUP: a tag held in both candidate sets, by two keys that collide in the
// set of sub-table 0 and the tag, is taken from sub-table 0
KP_TEST(spec, spec_tag_in_both_sets) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 1000000);
  check.profile(1, kByte8us, 0);
  check.class_entry(1, class_word(false, 0, true, 0, true, false));  // pacer, 100 bytes 800 ns
  check.class_entry(2, class_word(true, 1, false, 0, false, false)); // 12 ms of debt per 1,500 bytes
  const FlowId base = plain_flow(230);
  const kp_spec::Key a = kp_spec::key_of(ipv4_frame(base, 100), 0, 0);
  const int other = (a.sets[1] + 5) % 2048;
  std::array<uint8_t, 38> change{};
  if (!kp_spec::key_change(0x3FFFFF, uint32_t(a.sets[1] ^ other) << 11, change)) throw Abort{"no key change found"};
  const FlowId twin = apply_change(base, change);
  const kp_spec::Key b = kp_spec::key_of(ipv4_frame(twin, 100), 0, 0);
  env.expect(b.sets[0] == a.sets[0] && b.sets[1] == other && b.tag == a.tag, "calculator collision off");

  // The base flow goes to sub-table 1 beside a busy way in its other set.
  // Two busy ways in the twin's set of sub-table 1 then send the twin to
  // sub-table 0, where it holds the same tag.
  const uint64_t t0 = start_time(env);
  check.send(frame_of(set_flows(a.sets[0], (other + 100) % 2048, 1, 0x0B400001)[0], 1500), 2, t0);
  check.send(frame_of(base, 100), 1, t0);
  for (const FlowId &flow : set_flows(77, other, 4, 0x0B500001)) check.send(frame_of(flow, 1500), 2, t0);
  for (unsigned i = 0; i < 5; ++i) check.send(frame_of(twin, 1500), 1, t0);
  const size_t both = check.send(frame_of(base, 100), 1, t0 + 10);
  check.check();
  env.expect(check.serial().way(1, a.sets[1], 0).tag == a.tag && check.serial().way(0, a.sets[0], 1).tag == a.tag,
             "calculator: the tag is not held in both sets");
  check.expect_delay(both, false, 59990, "the base flow meets the twin's backlog in sub-table 0");
  check.check_counters(0);
}

// TIME STEPS: STEP_BUSY and the held first beat in the cycles after a jump
KP_TEST(spec, spec_step_timing) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  const FlowId flow = plain_flow(210);
  const uint64_t t0 = start_time(env);
  check.send(frame_of(flow, 100), 1, t0);
  check.check();
  env.step(20);

  // Jump in cycle j, a STATUS read in j + 2, a first beat offered from j + 2
  const uint64_t t1 = t0 - 1000000;
  const uint64_t jump = env.cycle();
  env.set_time(t1);
  env.source().hold_until(jump + 2);
  check.step_seen(t1);
  const size_t after = check.queue(frame_of(flow, 100), 1, t1);
  env.step(1);
  const unsigned status = env.post(false, kRegStatus);
  env.wait_until([&] { return env.posted_done(status); }, 10, "a STATUS read");
  const ApbResult result = env.posted(status);
  env.expect(result.cycle == jump + 2 && (result.data & kStatusStepBusy),
             "STATUS 0x%x in cycle %llu after the jump, want STEP_BUSY in cycle 2", result.data,
             (unsigned long long)(result.cycle - jump));
  check.check();
  env.note("first beat taken %llu cycles after the jump", (unsigned long long)(env.figures().last_accept - jump));
  env.expect(env.figures().last_accept > jump + 2, "first beat taken %llu cycles after the jump",
             (unsigned long long)(env.figures().last_accept - jump));
  check.expect_colour(after, kp_spec::green, "first beat held until the table was cleared");
  check.check_counters(1);
}

// SNAPSHOT: the class entry and profiles of the verdict's acceptance, not of the first beat
KP_TEST(spec, spec_snapshot_at_verdict) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.profile(1, kByte8ns, 10000);
  const uint32_t policing = class_word(true, 0, false, 0, false, false);
  const uint32_t pacing = class_word(false, 0, true, 1, true, false);
  check.class_entry(1, policing);
  const FlowId flow = plain_flow(220);
  const uint64_t t0 = start_time(env);
  check.send(frame_of(flow, 100), 1, t0);
  check.check();

  // Frame complete, verdict held, then the class turns into a pacer
  env.set_verdict_gap(1.0);
  check.serial().set_class(1, pacing);
  const size_t paced = check.send(frame_of(flow, 100), 1, t0 + 10);
  env.step(100);
  env.expect(!env.write(kRegClass + 4, pacing), "CLASS write got PSLVERR");
  env.set_verdict_gap(0.0);
  check.check();

  // The same with a profile commit: the pacer's byte time doubles
  env.set_verdict_gap(1.0);
  check.serial().set_profile(1, kByte16ns, 10000);
  const size_t slower = check.send(frame_of(flow, 100), 1, t0 + 20);
  env.step(100);
  env.expect(!env.write(kRegProfT + 8, kByte16ns), "PROF_T write got PSLVERR");
  env.expect(!env.write(kRegProfTol + 8, 10000), "PROF_TOL write got PSLVERR");
  env.set_verdict_gap(0.0);
  check.send(frame_of(flow, 100), 1, t0 + 30);
  check.check();
  const Extended *e = check.seen(paced);
  env.expect(e && !e->a_applied && e->b_applied && e->pacer, "class entry of the first beat used");
  check.expect_delay(paced, false, 0, "pacer starts at now");
  check.expect_delay(slower, false, 790, "pacer after one 100-byte frame at 8 ns");
  check.expect_delay(slower + 1, false, 2380, "the held packet used the committed 16 ns profile");
  check.check_counters(0);
}

// COUNTERS: an event is counted within four cycles
KP_TEST(spec, spec_counter_latency) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  uint64_t t = start_time(env);
  for (unsigned delay = 0; delay <= 6; ++delay) {
    const uint64_t open = env.cycle() + 400;
    env.ready_pvd(Ready::by([open](uint64_t cycle) { return cycle >= open; }));
    check.send(frame_of(plain_flow(230), 100), 1, t += 1000);
    while (env.cycle() + 1 < open + delay) env.step();  // access phase in cycle open + delay
    const unsigned out = env.post(false, kRegPvdOut);
    const unsigned green = env.post(false, kRegPktsGreen);
    env.wait_until([&] { return env.posted_done(green); }, 20, "the reads");
    env.expect(!env.pvd_cycles().empty() && env.pvd_cycles().back() == open, "transfer not in the cycle m_pvd opened");
    const uint64_t out_cycle = env.posted(out).cycle - open, green_cycle = env.posted(green).cycle - open;
    const uint32_t want = delay + 1;
    env.note("PVD_OUT %u read %llu cycles after the transfer, PKTS_GREEN %u after %llu", env.posted(out).data,
             (unsigned long long)out_cycle, env.posted(green).data, (unsigned long long)green_cycle);
    if (out_cycle >= 5) env.expect(env.posted(out).data == want, "PVD_OUT %u %llu cycles after the transfer, want %u", env.posted(out).data, (unsigned long long)out_cycle, want);
    if (green_cycle >= 5) env.expect(env.posted(green).data == want, "PKTS_GREEN %u %llu cycles after the transfer, want %u", env.posted(green).data, (unsigned long long)green_cycle, want);
    if (out_cycle == 0) env.expect(env.posted(out).data == want - 1, "PVD_OUT counted in the cycle of the transfer");
    check.check();
  }
  env.ready_pvd(Ready::always());
  check.check_counters(0);
}

// KEEP: a fault on the record's own beat leaves the frame not keyed
KP_TEST(spec, spec_keep_fault_record_beat) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  uint64_t t = start_time(env);
  for (unsigned length : {100u, 200u, 400u}) {
    Frame frame = frame_of(plain_flow(240), length);
    const std::vector<uint8_t> &bytes = frame.bytes;
    const unsigned total = unsigned(bytes[16]) << 8 | bytes[17];
    const unsigned payload = total > 28 ? total - 28 : 0;
    const unsigned end = 42 + std::min(32u, payload);
    frame.keep_beat = int((end - 1) / 32);
    frame.keep_value = 0xFFFF0FFF;
    env.note("length %u: record at byte %u, fault on beat %d", length, end - 1, frame.keep_beat);
    const size_t index = check.send(frame, 1, t += 1000, true);
    check.check();
    const Extended *e = check.seen(index);
    env.expect(e && e->not_keyed, "keep fault on the record beat of a %u-byte frame ignored", length);
  }
  check.check_counters(0);
}

// SERIAL: bursts of frames sharing one first-beat time, so packets of one set meet back to back
KP_TEST(spec, spec_random_bursts) {
  setup(env, false);
  std::mt19937_64 &rng = env.rng();
  Checker check(env);
  for (unsigned p = 0; p < kProfiles; ++p) {
    uint32_t word, tol;
    do {
      word = time_word(16384 + uint32_t(rng() % 49000), 6 + rng() % 10);
      tol = rng() % 3 ? uint32_t(rng() % 3000) : uint32_t(rng() % 300000);
    } while (!kp_spec::profile_ok(word, tol));
    check.profile(p, word, tol);
  }
  for (unsigned c = 0; c < kClasses; ++c) check.class_entry(c, (uint32_t(rng()) & 0xFFF) | 1u << (4 + 5 * (c & 1)));
  // Two groups that share set 900 of sub-table 0 and not their set of sub-table 1
  std::vector<FlowId> flows = set_flows(900, 1900, 6);
  const std::vector<FlowId> more = set_flows(900, 1901, 6, 0x0B100001);
  flows.insert(flows.end(), more.begin(), more.end());
  env.ready_pvd(Ready::random(0.7));
  env.set_verdict_gap(0.1);
  uint64_t t = start_time(env);
  unsigned sent = 0;
  for (unsigned burst = 0; burst < 300; ++burst) {
    env.set_time_rate(0);
    env.set_time(t);
    const unsigned size = 1 + rng() % 16;
    for (unsigned i = 0; i < size; ++i) {
      const unsigned cls = rng() % kClasses;
      const unsigned length = 60 + rng() % 200;
      const Frame frame = rng() % 10 == 0 ? raw_frame(non_ip_frame(length)) : frame_of(flows[rng() % flows.size()], length);
      check.queue(frame, cls, t);
      ++sent;
    }
    env.wait_until([&] { return env.figures().packets == sent; }, 50000, "the burst's first beats");
    t += rng() % 4 ? rng() % 400 : rng() % 40000;
  }
  env.ready_pvd(Ready::always());
  check.check();
  check.check_counters(0);
}

// CHAINED: the engine keys with its own CTRL, whatever kt_top keyed
KP_TEST(spec, spec_chained_own_keys) {
  setup(env, true);
  env.set_profile(0, kByte8ns, 100000);
  for (unsigned c = 0; c < kClasses; ++c) env.set_class(c, policer(0, false));
  env.set_time_rate(2.0833);
  env.expect(!env.top_write(0x004, 0x00000A82), "kt_top CTRL write got PSLVERR");  // kt_top keys IPv6
  for (unsigned i = 0; i < 20; ++i) env.send(frame_of(class_flow(1, i), 100));
  env.drain();
  env.expect(!env.write(kRegCtrl, 2), "CTRL write got PSLVERR");
  env.expect(!env.top_write(0x004, 0x00000A80), "kt_top CTRL write got PSLVERR");  // kt_top keys IPv4
  for (unsigned i = 0; i < 20; ++i) env.send(frame_of(class_flow(1, i), 100));
  for (unsigned i = 0; i < 20; ++i) env.send(raw_frame(ipv6_frame(class_flow(1, i), 100)));
  env.drain();
  const std::vector<Extended> &log = env.pvd_log();
  if (env.expect(log.size() == 60, "%zu extended verdicts, want 60", log.size())) {
    for (size_t i = 0; i < 60; ++i) {
      const bool top_not_keyed = (log[i].verdict >> 49) & 1;
      const bool want = i >= 20 && i < 40;
      env.expect(log[i].not_keyed == want && log[i].shared == want,
                 "packet %zu: engine not-keyed %d shared %d, kt_top not-keyed %d, want %d", i, log[i].not_keyed,
                 log[i].shared, top_not_keyed, want);
      env.expect(top_not_keyed == (i < 20 || i >= 40), "packet %zu: kt_top not-keyed %d", i, top_not_keyed);
    }
  }
  finish_checks(env);
}

// SCRUBBING: pairs of packets sent as the scrubber reaches their idle way, in
// both sub-tables
KP_TEST(spec, spec_scrub_race_aimed) {
  setup(env, false);
  Checker check(env);
  check.profile(0, kByte8ns, 0);
  check.profile(1, kByte8us, 0);
  check.class_entry(1, class_word(true, 0, false, 0, false, false));
  check.class_entry(2, class_word(true, 1, false, 0, false, false));
  auto scrub_count = [&] { return env.read(kRegScrubInv); };

  // Five indebted ways in set 2040 of each sub-table steer the trial flows
  // into the other sub-table's set (12 ms of debt, never scrubbed here)
  constexpr int kBlocked = 2040;
  uint64_t t = start_time(env);
  for (const FlowId &flow : set_flows(kBlocked, 2041, 10, 0x0D100001)) check.send(frame_of(flow, 1500), 2, t);
  for (const FlowId &flow : set_flows(2042, kBlocked, 10, 0x0D200001)) check.send(frame_of(flow, 1500), 2, t);
  check.check();
  env.expect(check.serial().way(0, kBlocked, 4).valid && check.serial().way(1, kBlocked, 4).valid,
             "calculator: blocked sets not filled");

  // Locate the scrubber with one idle way in set 0 of sub-table 0
  check.send(frame_of(set_flows(0, kBlocked, 1, 0x0D000001)[0], 64), 1, t);
  check.check();
  env.set_time_rate(1.0);
  env.step(600);
  env.set_time_rate(0);
  if (!env.wait_until([&] { return scrub_count() == 1; }, 200000, "the scrubber at set 0")) return;

  // Trials ahead of it, the first half in sub-table 0, the second in
  // sub-table 1: a marker way, then a set of four idle ways right after it
  const unsigned trials = 64;
  struct Trial {
    unsigned sub_table;
    FlowId marker;
    std::vector<FlowId> ways;
  };
  std::vector<Trial> plan;
  for (unsigned j = 0; j < trials; ++j) {
    const unsigned sub = j < trials / 2 ? 0 : 1;
    const int set = int(300 + 50 * (j % (trials / 2)));
    const uint32_t source = 0x0E000001u + (j << 16);
    Trial trial{sub, {}, {}};
    trial.marker = (sub ? set_flows(kBlocked, set, 1, source) : set_flows(set, kBlocked, 1, source))[0];
    trial.ways = sub ? set_flows(kBlocked, set + 1, 4, source + 0x100) : set_flows(set + 1, kBlocked, 4, source + 0x100);
    plan.push_back(trial);
  }
  t = env.time_ns() + 10;
  check.moved(t);
  env.set_time(t);
  unsigned queued = unsigned(env.figures().packets);
  for (const Trial &trial : plan) {
    check.queue(frame_of(trial.marker, 64), 1, t);
    for (const FlowId &flow : trial.ways) check.queue(frame_of(flow, 64), 1, t);
    queued += 5;
  }
  env.wait_until([&] { return env.figures().packets == queued; }, 40000, "the trial ways");
  check.check();
  for (unsigned sub = 0; sub < 2; ++sub)
    env.expect(check.serial().way(sub, 301, 3).valid && !check.serial().way(sub, 301, 4).valid,
               "calculator: the trial ways of sub-table %u are not in place", sub);
  env.set_time_rate(1.0);
  env.step(600);
  env.set_time_rate(0);
  t = env.time_ns();
  check.moved(t);

  // The pair follows the marker's scrub by a delay swept over the trials, so
  // some first packets meet a visit of their own way
  std::vector<size_t> seconds;
  uint32_t count = scrub_count();
  for (unsigned j = 0; j < trials; ++j) {
    if (!env.wait_until([&] { return scrub_count() > count; }, 60000, "a marker way scrubbed")) break;
    const FlowId &target = plan[j].ways[j % 4];
    env.step((j * 5) % 41);
    check.queue(frame_of(target, 64), 1, t);
    env.step(j % 3);
    seconds.push_back(check.queue(frame_of(target, 64), 1, t));
    env.step(200);
    count = scrub_count();
  }
  check.check();
  for (size_t i = 0; i < seconds.size(); ++i)
    check.expect_colour(seconds[i], kp_spec::red, "second packet of the pair meets the first's debt");
  env.expect(seconds.size() == trials, "%zu of %u trials ran", seconds.size(), trials);
  env.note("SCRUB_INV %u after the trials", scrub_count());
  check.check_counters(0);
}

// MODEL: the calculator and the transaction model meter random traffic on
// crowded candidate sets alike, without the RTL
KP_TEST(spec, spec_calculator_agrees_with_model) {
  std::mt19937_64 &rng = env.rng();
  kp::Engine model;
  kp_spec::Serial serial;
  for (unsigned p = 0; p < kProfiles; ++p) {
    uint32_t word, tol;
    do {
      word = time_word(16384 + uint32_t(rng() % 49000), 12 + rng() % 6);
      tol = rng() % 3 ? uint32_t(rng() % 3000) : uint32_t(rng() % 300000);
    } while (!kp_spec::profile_ok(word, tol));
    model.apb_write(uint16_t(kRegProfT + 8 * p), word, 0xF, 0);
    model.apb_write(uint16_t(kRegProfTol + 8 * p), tol, 0xF, 0);
    serial.set_profile(p, word, tol);
  }
  for (unsigned c = 0; c < kClasses; ++c) {
    const uint32_t word = (uint32_t(rng()) & 0xFFF) | 1u << 4;  // meter A always on
    model.apb_write(uint16_t(kRegClass + 4 * c), word, 0xF, 0);
    serial.set_class(c, word);
  }
  std::vector<FlowId> flows = set_flows(10, 20, 20);
  for (const std::vector<FlowId> &group : {set_flows(10, 21, 10, 0x0B200001), set_flows(11, 20, 10, 0x0B300001)})
    flows.insert(flows.end(), group.begin(), group.end());
  uint64_t t = 5000000;
  unsigned shared = 0, mismatches = 0;
  for (unsigned i = 0; i < 200000 && mismatches < 10; ++i) {
    t += rng() % 8 ? rng() % 200 : rng() % 20000;
    const unsigned cls = rng() % kClasses;
    const std::vector<uint8_t> bytes =
        rng() % 20 ? ipv4_frame(flows[rng() % flows.size()], 60 + rng() % 1500) : non_ip_frame(60 + rng() % 100);
    const uint64_t verdict = verdict_word(rng, cls);
    kp::Record record = make_record(bytes, 0, 0, t);
    const Extended seen = model.meter(record, verdict, model.snapshot(verdict));
    const Outcome want = serial.meter(bytes, 0, verdict, t);
    shared += want.shared && !want.not_keyed;
    if (seen.pack() != want.words()) {
      ++mismatches;
      env.error("packet %u at %llu ns: model %s, calculator %s", i, (unsigned long long)t, seen.text().c_str(),
                want.text().c_str());
    }
  }
  env.note("%u keyed packets on shared pairs", shared);
  env.expect(shared > 1000, "only %u keyed packets found their candidate sets full", shared);
}

// LAYOUT: the harness compares all 128 bits with the model's packing; the
// packing is held here against the field table
KP_TEST(spec, spec_pvd_layout) {
  std::mt19937_64 &rng = env.rng();
  for (unsigned i = 0; i < 20000; ++i) {
    Outcome want;
    want.verdict = rng();
    want.colour = unsigned(rng() % 3);
    want.drop = rng() & 1;
    want.cause = unsigned(rng() % 3);
    want.a_applied = rng() & 1;
    want.b_applied = rng() & 1;
    want.pacer = rng() & 1;
    want.shared = rng() & 1;
    want.not_keyed = rng() & 1;
    want.length_saturated = rng() & 1;
    want.delay = uint32_t(rng()) & 0x3FFFFFFF;
    want.length = unsigned(rng() % 16384);
    Extended e;
    e.verdict = want.verdict;
    e.colour = Colour(want.colour);
    e.drop = want.drop;
    e.cause = Cause(want.cause);
    e.a_applied = want.a_applied;
    e.b_applied = want.b_applied;
    e.pacer = want.pacer;
    e.shared = want.shared;
    e.not_keyed = want.not_keyed;
    e.length_saturated = want.length_saturated;
    e.delay = want.delay;
    e.length = want.length;
    if (!env.expect(e.pack() == want.words(), "%s packs differently", want.text().c_str())) break;
    const std::array<uint64_t, 2> words = want.words();
    env.expect(words[1] >> 55 == 0, "reserved bits set");
  }
}

}  // namespace kp_tb
