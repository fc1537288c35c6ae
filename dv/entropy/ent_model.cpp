// Bit-exact and floating-point models of the entropy estimator.
#include <svdpi.h>

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

namespace {

constexpr int kWindowBits = 256;
constexpr int kTableSize = 1024;
constexpr int kMaxOrders = 7;

double binary_entropy(double p) {
  if (p <= 0.0 || p >= 1.0) return 0.0;
  return -p * std::log2(p) - (1.0 - p) * std::log2(1.0 - p);
}

int window_bits(int m_code) { return m_code == 0 ? 64 : m_code == 1 ? 128 : 256; }

int clamp_n(int n) { return std::min(std::max(n, 4), 8); }

int log2_exact(int value) {
  int result = 0;
  while ((1 << result) < value) result++;
  return result;
}

uint32_t table_entry(int index) {
  if (index == 0) return 0;
  int band = index / 128;
  int mant = index % 128;
  double low, width;
  if (band == 0) {
    low = mant * std::ldexp(1.0, -13);
    width = std::ldexp(1.0, -13);
  } else {
    low = std::ldexp(1.0, band - 7) * (1.0 + mant / 128.0);
    width = std::ldexp(1.0, band - 14);
  }
  double mean = 0.5 * (binary_entropy(std::min(low, 0.5)) + binary_entropy(std::min(low + width, 0.5)));
  return static_cast<uint32_t>(std::floor(mean * 65536.0 + 0.5));
}

const std::vector<uint32_t>& table() {
  static std::vector<uint32_t> entries = [] {
    std::vector<uint32_t> t(kTableSize);
    for (int i = 0; i < kTableSize; i++) t[i] = table_entry(i);
    return t;
  }();
  return entries;
}

int table_index(uint32_t u) {
  if (u < 1024) return static_cast<int>(u / 8);
  int e = 0;
  while ((u >> (e + 1)) != 0) e++;
  return 128 * (e - 9) + static_cast<int>(u >> (e - 7)) - 128;
}

// u_k of the specification, the folded probability in units of 2^-16
uint32_t probability(int count, int m, int k) {
  int s = log2_exact(m);
  int size = m - k;
  uint32_t fold = static_cast<uint32_t>(std::min(count, size - count));
  return (fold << (16 - s)) + ((fold * k) << (16 - 2 * s)) + ((fold * k * k) >> (3 * s - 16));
}

// Ones in every derivative order, computed by the definition
std::vector<int> derivative_counts(const svBitVecVal* payload, int m, int orders) {
  std::vector<int> d(m);
  for (int j = 0; j < m; j++) {
    int bit = kWindowBits - 1 - j;
    d[j] = (payload[bit / 32] >> (bit % 32)) & 1;
  }
  std::vector<int> counts;
  for (int k = 0; k < orders; k++) {
    int ones = 0;
    for (int j = 0; j < m - k; j++) ones += d[j];
    counts.push_back(ones);
    for (int j = 0; j + 1 < m - k; j++) d[j] = d[j] ^ d[j + 1];
  }
  return counts;
}

uint32_t normalize(uint64_t sum, int len) {
  uint64_t q = 0;
  for (int j = 1; j <= 7; j++) q += (sum << 4) >> (j * len);
  return static_cast<uint32_t>((q + 8) >> 4);
}

}  // namespace

extern "C" {

void ent_model(const svBitVecVal* payload, int pay_bytes, int m_code, int n, int thr, int* value,
               int* invalid, int* low) {
  int m = window_bits(m_code);
  int len = clamp_n(n) - 1;
  if (8 * pay_bytes < m) {
    *value = 0xFFFF;
    *invalid = 1;
    *low = 0;
    return;
  }
  std::vector<int> counts = derivative_counts(payload, m, len);
  uint64_t sum = 0;
  for (int k = 0; k < len; k++) {
    sum += static_cast<uint64_t>(table()[table_index(probability(counts[k], m, k))]) << k;
  }
  uint32_t v = std::min<uint32_t>(normalize(sum, len), 0xFFFF);
  *value = static_cast<int>(v);
  *invalid = 0;
  *low = static_cast<int>(v) < thr;
}

double ent_float(const svBitVecVal* payload, int m_code, int n) {
  int m = window_bits(m_code);
  int len = clamp_n(n) - 1;
  std::vector<int> counts = derivative_counts(payload, m, len);
  double sum = 0.0;
  for (int k = 0; k < len; k++) sum += std::ldexp(binary_entropy(double(counts[k]) / (m - k)), k);
  return sum / (std::ldexp(1.0, len) - 1.0);
}

int ent_table(int index) { return static_cast<int>(table()[index]); }

// Largest |T[i_k] - H(p_k)| over every window size, order and count
double ent_term_bound() {
  double worst = 0.0;
  for (int m_code = 0; m_code < 3; m_code++) {
    int m = window_bits(m_code);
    for (int k = 0; k < kMaxOrders; k++) {
      for (int c = 0; c <= m - k; c++) {
        double entry = table()[table_index(probability(c, m, k))] / 65536.0;
        worst = std::max(worst, std::fabs(entry - binary_entropy(double(c) / (m - k))));
      }
    }
  }
  return worst;
}

// Largest error of normalization and saturation over every weighted sum
double ent_norm_bound() {
  double worst = 0.0;
  for (int len = 3; len <= 7; len++) {
    uint64_t divisor = (1u << len) - 1;
    for (uint64_t sum = 0; sum <= 65536 * divisor; sum++) {
      uint32_t v = std::min<uint32_t>(normalize(sum, len), 0xFFFF);
      worst = std::max(worst, std::fabs(v / 65536.0 - double(sum) / (65536.0 * divisor)));
    }
  }
  return worst;
}

// Largest value before saturation over every window size and derivative
// count. The normalization never falls as the sum grows, so the largest entry
// that each order can reach gives the largest value of any payload.
int ent_peak_value() {
  uint32_t peak = 0;
  for (int m_code = 0; m_code < 3; m_code++) {
    int m = window_bits(m_code);
    for (int len = 3; len <= 7; len++) {
      uint64_t sum = 0;
      for (int k = 0; k < len; k++) {
        uint32_t largest = 0;
        for (int c = 0; c <= m - k; c++) {
          largest = std::max(largest, table()[table_index(probability(c, m, k))]);
        }
        sum += static_cast<uint64_t>(largest) << k;
      }
      peak = std::max(peak, normalize(sum, len));
    }
  }
  return static_cast<int>(peak);
}

}  // extern "C"
