#pragma once

#include <cstdint>

#include "kt_model.h"

namespace kt {

// Result of one statistics step
struct StatsStep {
  Stats stats;
  StatsReal real;
  bool exp_phase = false;  // the length feature used r = 2^-k
  bool range_fault = false;  // an intermediate left the range the hardware has room for
};

// Rounding dither: reset value and the word of one update, which also
// advances the generator
constexpr uint64_t kDitherSeed = 0x9E3779B97F4A7C15ull;
uint64_t dither_take(uint64_t &state);

// First packet of a flow
StatsStep stats_first(uint16_t length);

// Packet of an existing flow. count is the flow's packet count before it,
// dither the word that the update takes.
StatsStep stats_update(const Stats &prior, const StatsReal &prior_real, uint16_t count,
                       uint16_t length, uint16_t iat, unsigned wexp, uint64_t dither);

// One feature, bit-exact. samples is c, the samples seen before this one;
// mean_dither has 12 bits and var_dither 8.
void feature_update(uint64_t &mean, uint32_t &variance, int samples, uint16_t x, unsigned k,
                    uint32_t mean_dither, uint32_t var_dither, bool &range_fault);
void feature_update_real(double &mean, double &variance, int samples, uint16_t x, unsigned k);

// Reciprocal of m (2 to 65536) as mantissa R and exponent Lr, r = R * 2^(Lr - 15)
void reciprocal(uint32_t m, uint32_t &mantissa, int &exponent);
uint32_t reciprocal_seed(unsigned index);

// Tree feature codes
uint16_t mean_code(uint64_t mean);
uint16_t var_code(uint32_t variance);

// Stored formats as real numbers
double mean_value(uint64_t mean);
double var_value(uint32_t variance);

// Accuracy bound against the double-precision recurrence
bool within_accuracy(double exact, double reference);

}  // namespace kt
