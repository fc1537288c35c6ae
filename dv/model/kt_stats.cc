#include "kt_stats.h"

#include <cmath>
#include <cstdlib>

namespace kt {

namespace {

const uint32_t kSeed[64] = {
    4064, 4000, 3936, 3872, 3824, 3776, 3712, 3648, 3616, 3568, 3520, 3456, 3456, 3328, 3328, 3328,
    3200, 3200, 3200, 3136, 3104, 3068, 3040, 3008, 2944, 2944, 2944, 2816, 2816, 2816, 2816, 2688,
    2688, 2688, 2688, 2624, 2624, 2576, 2558, 2528, 2496, 2496, 2432, 2432, 2432, 2368, 2368, 2336,
    2336, 2308, 2288, 2272, 2240, 2240, 2208, 2192, 2175, 2160, 2144, 2120, 2104, 2088, 2072, 2056};

constexpr int kMeanFraction = 17;
constexpr uint32_t kVarMantissaMask = 0xFFFFF;

int lead(uint64_t value) {
  int position = -1;
  while (value) {
    value >>= 1;
    ++position;
  }
  return position;
}

// floor(value * 2^shift) for value >= 0
uint64_t scale(uint64_t value, int shift) {
  if (shift >= 0) return shift >= 64 ? 0 : value << shift;
  return -shift >= 64 ? 0 : value >> -shift;
}

unsigned clamp_k(unsigned wexp) { return wexp < 8 ? 8 : (wexp > 12 ? 12 : wexp); }

// 16-bit mantissa of |v| with its lead, exact for lead <= 15
void normalize(uint64_t a, int &position, uint64_t &mantissa) {
  position = lead(a);
  mantissa = scale(a, 15 - position);
}

}  // namespace

uint32_t reciprocal_seed(unsigned index) { return kSeed[index & 63]; }

uint64_t dither_take(uint64_t &state) {
  const uint64_t word = state;
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return word;
}

void reciprocal(uint32_t m, uint32_t &mantissa, int &exponent) {
  const int lm = lead(m);
  const uint64_t n = scale(m, 15 - lm);
  const unsigned i = unsigned(n >> 9) - 64;
  const uint64_t z = kSeed[i];
  const uint64_t e = n * z;
  const uint64_t t = (uint64_t(1) << 28) - e;
  const uint64_t w = z * t;
  const int lw = lead(w) - 39;
  mantissa = uint32_t(scale(w, -(24 + lw)));
  exponent = lw - lm;
}

void feature_update(uint64_t &mean, uint32_t &variance, int samples, uint16_t x, unsigned k,
                    uint32_t mean_dither, uint32_t var_dither, bool &range_fault) {
  const int64_t target = int64_t(x) << kMeanFraction;

  // first sample
  if (samples <= 0) {
    mean = uint64_t(target);
    variance = 0;
    return;
  }

  // weight
  uint32_t R;
  int Lr;
  if (samples >= (1 << k)) {
    R = 1u << 15;
    Lr = -int(k);
  } else {
    reciprocal(uint32_t(samples) + 1, R, Lr);
  }

  // MEAN
  const int64_t D = target - int64_t(mean);
  uint64_t mean_next = mean;
  int ld = 0;
  uint64_t d = 0;
  if (D != 0) {
    normalize(uint64_t(std::llabs(D)), ld, d);
    const uint64_t Pm = d * R;
    const int64_t Y = int64_t(scale(Pm, ld + Lr - 18));
    const int64_t fine = int64_t(mean) * 4096 + int64_t(mean_dither & 0xFFF);
    const int64_t numerator = D > 0 ? fine + Y : fine - Y;
    if (numerator < 0) range_fault = true;
    mean_next = uint64_t(numerator < 0 ? 0 : numerator / 4096);
  }

  // PRODUCT OF THE DELTAS
  const int64_t D2 = target - int64_t(mean_next);
  const bool p_zero = D == 0 || D2 == 0;
  uint64_t Pp = 0;
  int Lp = 0;
  int Lx = 0;
  if (!p_zero) {
    int ld2;
    uint64_t d2;
    normalize(uint64_t(std::llabs(D2)), ld2, d2);
    Pp = d * d2;
    Lp = ld + ld2 - 33;
    Lx = Pp >= (uint64_t(1) << 31) ? Lp : Lp - 1;
  }

  // VARIANCE UPDATE
  const uint32_t e = variance >> 20;
  const uint64_t f = variance & kVarMantissaMask;
  const int A = int(e > 1 ? e : 1) - 32;
  const int L = (!p_zero && Lp > A) ? Lp : A;
  const uint64_t pa = p_zero ? 0 : scale(Pp, -(16 + L - Lp));
  const uint64_t va = scale(f, -(4 + L - A));
  if (pa >= (1u << 16) || va >= (1u << 16)) range_fault = true;
  const int64_t dd = int64_t(pa) - int64_t(va);
  const uint64_t magnitude = uint64_t(dd < 0 ? -dd : dd);
  if (magnitude >= (1u << 16)) range_fault = true;
  const uint64_t Q = uint64_t(R) * magnitude;
  const int T = p_zero ? A + 1 : std::max(A + 1, Lr + Lx + 2);
  const int G = T - 19;
  const uint64_t vg = scale(f, A - 11 - G);
  const uint64_t qg = scale(Q, Lr + L - 22 - G);
  const int64_t V = int64_t(var_dither & 0xFF);
  const int64_t S = dd >= 0 ? int64_t(vg) + V + int64_t(qg) : int64_t(vg) + V - int64_t(qg);
  if (S < 0) range_fault = true;
  const uint64_t N = S < 0 ? 0 : uint64_t(S) / 256;
  if (N >= (1u << 20)) range_fault = true;

  // NORMALIZE
  uint32_t variance_next = 0;
  if (N != 0) {
    const int s = std::min(19 - lead(N), G + 50);
    if (s > 3) range_fault = true;
    const uint64_t fn = scale(N, s);
    const int en = fn >= (1u << 19) ? G + 51 - s : 0;
    if (en > 63)
      variance_next = (63u << 20) | kVarMantissaMask;
    else
      variance_next = uint32_t(en) << 20 | uint32_t(fn & kVarMantissaMask);
  }

  mean = mean_next;
  variance = variance_next;
}

void feature_update_real(double &mean, double &variance, int samples, uint16_t x, unsigned k) {
  if (samples <= 0) {
    mean = x;
    variance = 0.0;
    return;
  }
  const double r = samples >= (1 << k) ? std::ldexp(1.0, -int(k)) : 1.0 / (samples + 1);
  const double delta = x - mean;
  mean += delta * r;
  const double delta2 = x - mean;
  variance += (delta * delta2 - variance) * r;
}

StatsStep stats_first(uint16_t length) {
  StatsStep step;
  step.stats.len_mean = uint64_t(length) << kMeanFraction;
  step.real.len_mean = length;
  return step;
}

StatsStep stats_update(const Stats &prior, const StatsReal &prior_real, uint16_t count,
                       uint16_t length, uint16_t iat, unsigned wexp, uint64_t dither) {
  StatsStep step;
  step.stats = prior;
  step.real = prior_real;
  const unsigned k = clamp_k(wexp);
  const int length_samples = count;
  const int iat_samples = int(count) - 1;
  feature_update(step.stats.len_mean, step.stats.len_var, length_samples, length, k,
                 uint32_t(dither >> 52), uint32_t(dither >> 44), step.range_fault);
  feature_update(step.stats.iat_mean, step.stats.iat_var, iat_samples, iat, k,
                 uint32_t(dither >> 32), uint32_t(dither >> 24), step.range_fault);
  feature_update_real(step.real.len_mean, step.real.len_var, length_samples, length, k);
  feature_update_real(step.real.iat_mean, step.real.iat_var, iat_samples, iat, k);
  step.exp_phase = length_samples >= (1 << k);
  return step;
}

uint16_t mean_code(uint64_t mean) { return uint16_t(mean >> kMeanFraction); }

uint16_t var_code(uint32_t variance) {
  const uint32_t e = (variance >> 20) & 63;
  const uint32_t f = variance & kVarMantissaMask;
  return uint16_t(e << 10 | ((f >> 9) & 1023));
}

double mean_value(uint64_t mean) { return std::ldexp(double(mean), -kMeanFraction); }

double var_value(uint32_t variance) {
  const int e = int((variance >> 20) & 63);
  const double f = double(variance & kVarMantissaMask);
  return e >= 1 ? std::ldexp(f, e - 51) : std::ldexp(f, -50);
}

bool within_accuracy(double exact, double reference) {
  return std::fabs(exact - reference) <= std::max(0.005 * std::fabs(reference), std::ldexp(1.0, -17));
}

}  // namespace kt
