#pragma once

#include <cstdint>

namespace alu {

constexpr int kMeanFrac = 17;
constexpr int kGuard = 8;  // bits below the variance result grid
constexpr int kSeedBits = 12;
constexpr int kSeedIndexBits = 6;
constexpr int kMeanDitherBits = 12;
constexpr uint64_t kDitherSeed = 0x9E3779B97F4A7C15ull;

// Variance as stored: exponent over a 20-bit mantissa
struct Var {
  uint32_t exp = 0;
  uint32_t man = 0;
  uint32_t packed() const { return (exp << 20) | man; }
  static Var unpack(uint32_t word) { return Var{(word >> 20) & 0x3F, word & 0xFFFFF}; }
  bool operator==(const Var &other) const { return exp == other.exp && man == other.man; }
  double value() const;
};

struct Feature {
  uint64_t mean = 0;  // u16.17
  Var var;
  bool operator==(const Feature &other) const {
    return mean == other.mean && var == other.var;
  }
};

enum Kind { kPass = 0, kInit = 1, kUpdate = 2 };

// Rounding dither of one feature: 12 bits for the mean, 8 for the variance
struct FeatureDither {
  uint32_t mean = 0;
  uint32_t var = 0;
};

// One 64-bit word per update op, from a xorshift generator that reset sets
// to kDitherSeed
class Dither {
 public:
  uint64_t take();  // the current word, then one step
  void reset() { state_ = kDitherSeed; }

 private:
  uint64_t state_ = kDitherSeed;
};

FeatureDither len_dither(uint64_t word);
FeatureDither iat_dither(uint64_t word);

struct Stats {
  Feature len;
  Feature iat;
  bool operator==(const Stats &other) const { return len == other.len && iat == other.iat; }
};

// Reciprocal of m (2 to 65536) as r = man * 2^(lead - 15), man in [2^15, 2^16)
struct Recip {
  uint32_t man = 0;
  int lead = 0;
};

uint32_t seed(unsigned index);
Recip reciprocal(uint32_t m);

// One feature, c samples before this one, switch exponent k (clamped to 8..12)
Feature update(const Feature &prior, uint16_t sample, int64_t count_before, unsigned k,
               const FeatureDither &dither);

// The whole op as the ALU applies it; count is the flow's packets before the op.
// An update takes one word from the dither.
Stats apply(Kind kind, const Stats &prior, uint16_t len, uint16_t iat, uint32_t count,
            unsigned wexp, Dither &dither);

uint16_t mean_code(uint64_t mean);
uint16_t var_code(const Var &var);

// Same algorithm in double precision with exact reciprocals
struct RealFeature {
  double mean = 0;
  double var = 0;
};
RealFeature update_real(const RealFeature &prior, double sample, int64_t count_before,
                        unsigned k);

}  // namespace alu
