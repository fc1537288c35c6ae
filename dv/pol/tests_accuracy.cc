#include <cmath>

#include "kp_gcra_float.h"
#include "kp_util.h"

namespace kp_tb {

using namespace kp;

// Long-run conforming rate of the engine against the floating-point GCRA, at
// twice the configured rate, for a few points from 1 Mb/s to 100 Gb/s. Time
// runs faster than the specification's 2^32 ns per scrub period here, but the
// whole run spans under a minute of NIC time, so no TAT comparison leaves its
// range.
KP_TEST(accuracy, rate_accuracy_rtl) {
  setup(env, false);
  struct Point {
    double rate;
    unsigned length;
  };
  const Point points[] = {{1e6, 9000}, {1e6, 64}, {1e9, 1500}, {1e10, 512}, {1e11, 64}, {1e11, 9000}};
  std::mt19937_64 &rng = env.rng();
  unsigned cls = 0;
  uint64_t clock = env.time_ns() + 1000;
  for (const Point &point : points) {
    const uint32_t word = byte_time_for_rate(point.rate);
    const double packet_ns = 8e9 * point.length / point.rate;
    const uint32_t tolerance = uint32_t(std::min(2.0 * packet_ns, 1e9));
    env.set_profile(cls, word, tolerance);
    env.set_class(cls, policer(cls, true));
    FloatGcra reference(8e9 / point.rate, tolerance);
    const size_t first = env.pvd_log().size();
    std::vector<uint64_t> times;
    const unsigned packets = 1200;
    for (unsigned i = 0; i < packets; ++i) {
      // Gaps of a quarter to three quarters of a packet time, whole ns, at least 16 ns
      clock += std::max<uint64_t>(16, uint64_t(packet_ns * (0.25 + 0.5 * double(rng() % 1000) / 1000.0)));
      times.push_back(clock);
      send_at(env, frame_of(class_flow(cls, 1), point.length), verdict_word(rng, cls), clock);
    }
    env.drain();
    uint64_t engine_bytes = 0, float_bytes = 0;
    double engine_first = -1, engine_last = 0, float_first = -1, float_last = 0;
    for (unsigned i = 0; i < packets && first + i < env.pvd_log().size(); ++i) {
      if (!env.pvd_log()[first + i].drop) {
        if (engine_first < 0) engine_first = double(times[i]);
        engine_last = double(times[i]);
        engine_bytes += point.length;
      }
      if (reference.police(double(times[i]), point.length)) {
        if (float_first < 0) float_first = double(times[i]);
        float_last = double(times[i]);
        float_bytes += point.length;
      }
    }
    const double engine_rate = 8.0 * double(engine_bytes - point.length) / ((engine_last - engine_first) * 1e-9);
    const double float_rate = 8.0 * double(float_bytes - point.length) / ((float_last - float_first) * 1e-9);
    const double error = engine_rate / float_rate - 1.0;
    char name[64];
    std::snprintf(name, sizeof name, "rate_%.0e_%u_vs_float", point.rate, point.length);
    env.figure(name, 100.0 * error, "%");
    env.expect(std::fabs(error) < 0.005, "%.0e b/s, %u bytes: engine %.6e against float %.6e", point.rate,
               point.length, engine_rate, float_rate);
    cls = (cls + 1) % kClasses;
    clock += 100000000;
  }
  finish_checks(env);
}

}  // namespace kp_tb
