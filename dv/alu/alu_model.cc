#include "alu_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <set>

namespace alu {

namespace {

void check(bool condition, const char *what) {
  if (!condition) {
    std::fprintf(stderr, "alu model: %s\n", what);
    std::abort();
  }
}

int lead(uint64_t value) { return 63 - __builtin_clzll(value); }

// Shift left for positive amounts, right (floor) for negative ones
uint64_t scale(uint64_t value, int amount) {
  if (amount >= 0) {
    check(amount < 64 && (amount == 0 || (value >> (64 - amount)) == 0), "shift overflow");
    return value << amount;
  }
  return (-amount >= 64) ? 0 : value >> -amount;
}

// Magnitude of a sample minus a mean, normalized to a 16-bit mantissa
struct Delta {
  bool zero = true;
  bool negative = false;
  int lead = 0;  // of the magnitude, in units of 2^-17
  uint32_t man = 0;
};

Delta normalize(uint16_t sample, uint64_t mean) {
  Delta d;
  int64_t diff = (int64_t(sample) << kMeanFrac) - int64_t(mean);
  if (diff == 0) {
    return d;
  }
  uint64_t mag = diff < 0 ? uint64_t(-diff) : uint64_t(diff);
  d.zero = false;
  d.negative = diff < 0;
  d.lead = lead(mag);
  d.man = uint32_t(scale(mag, 15 - d.lead));
  return d;
}

std::set<uint32_t> three_term_values() {
  std::set<uint32_t> values;
  for (int a = 0; a <= kSeedBits; a++) {
    for (int b = a; b <= kSeedBits; b++) {
      for (int c = b; c <= kSeedBits; c++) {
        for (int signs = 0; signs < 8; signs++) {
          int64_t terms[3] = {int64_t(1) << a, int64_t(1) << b, int64_t(1) << c};
          for (int n = 1; n <= 3; n++) {
            int64_t sum = 0;
            for (int t = 0; t < n; t++) {
              sum += ((signs >> t) & 1) ? -terms[t] : terms[t];
            }
            if (sum > 0) {
              values.insert(uint32_t(sum));
            }
          }
        }
      }
    }
  }
  return values;
}

}  // namespace

double Var::value() const {
  return exp == 0 ? std::ldexp(double(man), -50) : std::ldexp(double(man), int(exp) - 51);
}

uint64_t Dither::take() {
  uint64_t word = state_;
  state_ ^= state_ << 13;
  state_ ^= state_ >> 7;
  state_ ^= state_ << 17;
  return word;
}

FeatureDither len_dither(uint64_t word) {
  return FeatureDither{uint32_t(word >> 52) & 0xFFF, uint32_t(word >> 44) & 0xFF};
}

FeatureDither iat_dither(uint64_t word) {
  return FeatureDither{uint32_t(word >> 32) & 0xFFF, uint32_t(word >> 24) & 0xFF};
}

uint32_t seed(unsigned index) {
  static uint32_t table[1 << kSeedIndexBits];
  static bool ready = false;
  if (!ready) {
    std::set<uint32_t> values = three_term_values();
    for (unsigned i = 0; i < (1u << kSeedIndexBits); i++) {
      // nearest to 128 / (129 + 2i) in units of 2^-12, ties to the smaller
      int64_t den = 129 + 2 * int64_t(i);
      int64_t target = int64_t(128) << kSeedBits;
      uint32_t best = 0;
      int64_t best_err = INT64_MAX;
      for (uint32_t z : values) {
        int64_t err = std::llabs(int64_t(z) * den - target);
        if (err < best_err) {
          best_err = err;
          best = z;
        }
      }
      table[i] = best;
    }
    ready = true;
  }
  return table[index];
}

Recip reciprocal(uint32_t m) {
  check(m >= 2 && m <= 65536, "reciprocal range");
  int lm = lead(m);
  uint64_t mn = scale(m, 15 - lm);
  unsigned index = (mn >> 9) & 0x3F;
  uint64_t z = seed(index);
  uint64_t e = mn * z;  // m r0 in units of 2^-27
  check(e < (uint64_t(1) << 28), "newton product");
  uint64_t t = (uint64_t(1) << 28) - e;  // 2 - m r0
  uint64_t r1 = z * t;  // units of 2^-39
  int lr = lead(r1) - 39;
  check(lr >= -2 && lr <= 0, "newton result");
  Recip r;
  r.man = uint32_t(r1 >> (24 + lr));
  r.lead = lr - lm;
  return r;
}

Feature update(const Feature &prior, uint16_t sample, int64_t count_before, unsigned k,
               const FeatureDither &dither) {
  k = std::clamp(k, 8u, 12u);
  Feature next;
  if (count_before <= 0) {
    next.mean = uint64_t(sample) << kMeanFrac;
    return next;
  }

  Recip r;
  if (count_before < (int64_t(1) << k)) {
    r = reciprocal(uint32_t(count_before + 1));
  } else {
    r.man = 1u << 15;
    r.lead = -int(k);
  }
  check(r.lead <= -1, "r above one half");

  // MEAN
  Delta d = normalize(sample, prior.mean);
  uint64_t mean = prior.mean;
  if (!d.zero) {
    uint64_t product = uint64_t(d.man) * r.man;
    int shift = 30 - d.lead - r.lead;
    uint64_t step = scale(product, kMeanDitherBits - shift);  // units of 2^-29
    uint64_t fine = scale(prior.mean, kMeanDitherBits) + dither.mean;
    check(!d.negative || step <= fine, "mean below zero");
    mean = (d.negative ? fine - step : fine + step) >> kMeanDitherBits;
  }
  next.mean = mean;

  // PRODUCT OF THE DELTAS
  Delta d2 = normalize(sample, mean);
  check(d2.zero || d.zero || d2.negative == d.negative, "delta2 sign");
  bool p_zero = d.zero || d2.zero;
  uint64_t p_man = p_zero ? 0 : uint64_t(d.man) * d2.man;
  int p_lead = d.lead + d2.lead - 33;  // p < 2^(p_lead + 1)

  // VARIANCE
  int a = int(std::max(prior.var.exp, 1u)) - 32;  // var < 2^(a + 1)
  int l = (!p_zero && p_lead > a) ? p_lead : a;
  uint64_t p_al = p_zero ? 0 : scale(p_man, -(16 + l - p_lead));
  uint64_t v_al = scale(prior.var.man, -(4 + l - a));
  int64_t diff = int64_t(p_al) - int64_t(v_al);
  uint64_t q_man = uint64_t(diff < 0 ? -diff : diff) * r.man;

  int t = a + 1;
  if (!p_zero) {
    int p_exact = (p_man >> 31) ? p_lead : p_lead - 1;
    t = std::max(t, r.lead + p_exact + 2);
  }
  int g = t - 19;
  int64_t v_g = int64_t(scale(prior.var.man, (a - 19) - (g - kGuard)));
  int64_t q_g = int64_t(scale(q_man, (r.lead + l - 30) - (g - kGuard)));
  int64_t sum = v_g + int64_t(dither.var) + (diff < 0 ? -q_g : q_g);
  check(sum >= 0, "negative variance");
  uint64_t n = uint64_t(sum) >> kGuard;
  check(n < (uint64_t(1) << 20), "variance grid overflow");

  if (n != 0) {
    int s = std::min(19 - lead(n), g + 50);
    check(s <= 3, "variance normalization beyond three places");
    uint32_t man = uint32_t(n << s);
    int exp = (man >> 19) ? g + 51 - s : 0;
    check(exp <= 63, "variance exponent overflow");
    next.var = Var{uint32_t(exp), man};
  }
  return next;
}

Stats apply(Kind kind, const Stats &prior, uint16_t len, uint16_t iat, uint32_t count,
            unsigned wexp, Dither &dither) {
  Stats next;
  switch (kind) {
    case kPass:
      return prior;
    case kInit:
      next.len.mean = uint64_t(len) << kMeanFrac;
      return next;
    case kUpdate: {
      uint64_t word = dither.take();
      next.len = update(prior.len, len, int64_t(count), wexp, len_dither(word));
      next.iat = update(prior.iat, iat, int64_t(count) - 1, wexp, iat_dither(word));
      return next;
    }
  }
  return next;
}

uint16_t mean_code(uint64_t mean) { return uint16_t(mean >> kMeanFrac); }

uint16_t var_code(const Var &var) { return uint16_t((var.exp << 10) | ((var.man >> 9) & 0x3FF)); }

RealFeature update_real(const RealFeature &prior, double sample, int64_t count_before,
                        unsigned k) {
  k = std::clamp(k, 8u, 12u);
  RealFeature next;
  if (count_before <= 0) {
    next.mean = sample;
    return next;
  }
  double r = count_before < (int64_t(1) << k) ? 1.0 / double(count_before + 1)
                                              : std::ldexp(1.0, -int(k));
  double delta = sample - prior.mean;
  next.mean = prior.mean + delta * r;
  double delta2 = sample - next.mean;
  next.var = prior.var + (delta * delta2 - prior.var) * r;
  return next;
}

}  // namespace alu
