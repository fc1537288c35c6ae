#pragma once

#include <array>
#include <cstdint>

namespace kt {

struct EntropyResult {
  uint16_t value = 0xFFFF;  // Q0.16
  bool invalid = true;
  bool low = false;
};

// Fixed-point estimate, bit-exact
EntropyResult entropy_estimate(const std::array<uint8_t, 32> &payload, unsigned pay_bytes,
                               unsigned ent_m, unsigned ent_n, uint16_t threshold);

// H_approx in double precision, negative when the payload is too short
double entropy_formula(const std::array<uint8_t, 32> &payload, unsigned pay_bytes, unsigned ent_m,
                       unsigned ent_n);

// Table entry T[i], Q1.16
uint32_t entropy_table(unsigned index);

}  // namespace kt
