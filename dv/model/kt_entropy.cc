#include "kt_entropy.h"

#include <cmath>
#include <vector>

namespace kt {

namespace {

constexpr unsigned kOrders = 7;
constexpr unsigned kTableSize = 1024;

unsigned window_bits(unsigned ent_m) { return 64u << (ent_m > 2 ? 2 : ent_m); }

unsigned clamp_n(unsigned ent_n) { return ent_n < 4 ? 4 : (ent_n > 8 ? 8 : ent_n); }

double binary_entropy(double p) {
  if (p <= 0.0 || p >= 1.0) return 0.0;
  return -p * std::log2(p) - (1.0 - p) * std::log2(1.0 - p);
}

std::vector<uint8_t> window(const std::array<uint8_t, 32> &payload, unsigned m) {
  std::vector<uint8_t> bits(m);
  for (unsigned j = 0; j < m; ++j) bits[j] = (payload[j / 8] >> (7 - j % 8)) & 1;
  return bits;
}

// ones in each derivative order, over m - k bits
std::array<unsigned, kOrders> derivative_counts(std::vector<uint8_t> bits) {
  std::array<unsigned, kOrders> counts{};
  const size_t m = bits.size();
  for (unsigned k = 0; k < kOrders; ++k) {
    unsigned ones = 0;
    for (size_t j = 0; j < m - k; ++j) ones += bits[j];
    counts[k] = ones;
    for (size_t j = 0; j + 1 < m - k; ++j) bits[j] = bits[j] ^ bits[j + 1];
  }
  return counts;
}

struct Table {
  std::array<uint32_t, kTableSize> entry{};
  Table() {
    for (unsigned i = 0; i < kTableSize; ++i) {
      if (i == 0) continue;
      if (i > 768) {
        entry[i] = 65536;
        continue;
      }
      const unsigned a = i / 128;
      const unsigned b = i % 128;
      double lo;
      double width;
      if (a == 0) {
        lo = b * std::ldexp(1.0, -13);
        width = std::ldexp(1.0, -13);
      } else {
        lo = std::ldexp(1.0, int(a) - 7) * (1.0 + b / 128.0);
        width = std::ldexp(1.0, int(a) - 14);
      }
      const double h = binary_entropy(std::fmin(lo, 0.5)) + binary_entropy(std::fmin(lo + width, 0.5));
      entry[i] = uint32_t(std::floor(65536.0 * h / 2.0 + 0.5));
    }
  }
};

const Table &table() {
  static const Table instance;
  return instance;
}

unsigned floor_log2(uint32_t value) {
  unsigned e = 0;
  while (value >>= 1) ++e;
  return e;
}

}  // namespace

uint32_t entropy_table(unsigned index) { return index < kTableSize ? table().entry[index] : 65536; }

EntropyResult entropy_estimate(const std::array<uint8_t, 32> &payload, unsigned pay_bytes,
                               unsigned ent_m, unsigned ent_n, uint16_t threshold) {
  EntropyResult result;
  const unsigned m = window_bits(ent_m);
  const unsigned s = floor_log2(m);
  const unsigned levels = clamp_n(ent_n) - 1;

  // validity
  if (8 * pay_bytes < m) return result;

  const auto counts = derivative_counts(window(payload, m));

  // weighted table sum
  uint64_t sum = 0;
  for (unsigned k = 0; k < levels; ++k) {
    const uint64_t bits = m - k;
    const uint64_t fold = counts[k] < bits - counts[k] ? counts[k] : bits - counts[k];
    const uint64_t probability = (fold << (16 - s)) + ((fold * k) << (16 - 2 * s)) +
                                 ((fold * k * k) >> (3 * s - 16));
    unsigned index;
    if (probability < 1024) {
      index = unsigned(probability / 8);
    } else {
      const unsigned e = floor_log2(uint32_t(probability));
      index = 128 * (e - 9) + unsigned(probability >> (e - 7)) - 128;
    }
    sum += uint64_t(entropy_table(index)) << k;
  }

  // normalization by 2^L - 1
  uint64_t q = 0;
  for (unsigned j = 1; j <= 7; ++j) q += (16 * sum) >> (j * levels);
  const uint64_t v = (q + 8) / 16;

  result.invalid = false;
  result.value = uint16_t(v > 0xFFFF ? 0xFFFF : v);
  result.low = result.value < threshold;
  return result;
}

double entropy_formula(const std::array<uint8_t, 32> &payload, unsigned pay_bytes, unsigned ent_m,
                       unsigned ent_n) {
  const unsigned m = window_bits(ent_m);
  const unsigned levels = clamp_n(ent_n) - 1;
  if (8 * pay_bytes < m) return -1.0;
  const auto counts = derivative_counts(window(payload, m));
  double sum = 0.0;
  for (unsigned k = 0; k < levels; ++k) sum += std::ldexp(binary_entropy(double(counts[k]) / (m - k)), int(k));
  return sum / (std::ldexp(1.0, int(levels)) - 1.0);
}

}  // namespace kt
