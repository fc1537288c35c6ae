#include <cmath>
#include <cstdio>
#include <random>

#include "kp_gcra_float.h"
#include "kp_model.h"

using namespace kp;

namespace {

constexpr double kLimit = 0.005;
constexpr unsigned kPackets = 200000;

struct Result {
  double model_rate = 0;
  double float_rate = 0;
};

// Offered load at twice the configured rate, gaps uniform in [0.5, 1.5] of the mean
Result run(double rate, unsigned length, bool pacing, uint64_t seed) {
  const uint32_t word = byte_time_for_rate(rate);
  const double packet_ns = 8e9 * length / rate;
  const double tolerance = std::min(2.0 * packet_ns, double((1u << 30) - 1));

  Engine engine;
  engine.apb_write(kRegProfT, word, 0xF, 0);
  if (engine.apb_write(kRegProfTol, uint32_t(tolerance), 0xF, 0)) std::printf("profile refused\n");
  ClassEntry entry;
  if (pacing) {
    entry.b_en = true;
    entry.b_pacer = true;
  } else {
    entry.a_en = true;
    entry.red_drop = true;
  }
  engine.apb_write(kRegClass, entry.word(), 0xF, 0);
  FloatGcra reference(8e9 / rate, uint32_t(tolerance));

  std::mt19937_64 rng(seed);
  std::uniform_real_distribution<double> gap(0.25 * packet_ns, 0.75 * packet_ns);
  double clock = 1e6;
  uint64_t model_bytes = 0;
  uint64_t float_bytes = 0;
  double model_first = -1, model_last = 0, float_first = -1, float_last = 0;
  for (unsigned i = 0; i < kPackets; ++i) {
    clock += gap(rng);
    const uint64_t now = uint64_t(clock);
    Record record;
    record.keyed = true;
    record.sets = {1, 1};
    record.tag = 2;
    record.length = length;
    record.now = tat_units(now);
    const Extended e = engine.meter(record, 0, engine.snapshot(0));
    if (!e.drop && (pacing || e.colour == Colour::green)) {
      const double release = double(now) + e.delay;
      if (model_first < 0) model_first = release;
      model_last = release;
      model_bytes += length;
    }
    const double delay = pacing ? reference.pace(double(now), length) : 0.0;
    const bool pass = pacing ? delay >= 0 : reference.police(double(now), length);
    if (pass) {
      const double release = double(now) + delay;
      if (float_first < 0) float_first = release;
      float_last = release;
      float_bytes += length;
    }
  }
  // Bytes of every frame but the last over the span between first and last
  Result result;
  result.model_rate = 8.0 * double(model_bytes - length) / ((model_last - model_first) * 1e-9);
  result.float_rate = 8.0 * double(float_bytes - length) / ((float_last - float_first) * 1e-9);
  return result;
}

}  // namespace

int main() {
  const double rates[] = {1e6, 1e7, 1e8, 1e9, 1e10, 4e10, 1e11};
  const unsigned lengths[] = {64, 512, 1500, 9000};
  unsigned failures = 0;
  double worst_model = 0, worst_float = 0;
  std::printf("%-8s %-8s %6s %12s %12s %10s %10s\n", "meter", "rate", "bytes", "model", "float",
              "model err", "vs float");
  for (const bool pacing : {false, true}) {
    for (const double rate : rates) {
      for (const unsigned length : lengths) {
        const Result r = run(rate, length, pacing, uint64_t(rate) ^ length);
        const double error = r.model_rate / rate - 1.0;
        const double versus = r.model_rate / r.float_rate - 1.0;
        worst_model = std::max(worst_model, std::fabs(error));
        worst_float = std::max(worst_float, std::fabs(versus));
        const bool ok = std::fabs(error) < kLimit && std::fabs(versus) < kLimit;
        failures += !ok;
        std::printf("%-8s %-8.0e %6u %12.6e %12.6e %+9.4f%% %+9.4f%%%s\n", pacing ? "pacer" : "policer",
                    rate, length, r.model_rate, r.float_rate, 100 * error, 100 * versus, ok ? "" : "  FAIL");
      }
    }
  }
  std::printf("worst error against the configured rate %.4f %%, against the float model %.4f %%\n",
              100 * worst_model, 100 * worst_float);
  std::printf("%u of %zu points outside 0.5 %%\n", failures, 2 * std::size(rates) * std::size(lengths));
  return failures ? 1 : 0;
}
