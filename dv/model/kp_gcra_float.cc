#include "kp_gcra_float.h"

#include <algorithm>
#include <cmath>

#include "kp_model.h"

namespace kp {

bool FloatGcra::police(double now, unsigned length) {
  if (!started_) {
    tat_ = now;
    started_ = true;
  }
  if (tat_ - now > tolerance_ns_) return false;
  tat_ = std::max(tat_, now) + ns_per_byte_ * length;
  return true;
}

double FloatGcra::pace(double now, unsigned length) {
  if (!started_) {
    tat_ = now;
    started_ = true;
  }
  const double release = std::max(tat_, now);
  if (release - now > tolerance_ns_) return -1.0;
  tat_ = release + ns_per_byte_ * length;
  return release - now;
}

uint32_t byte_time_for_rate(double bits_per_second) {
  const double ns_per_byte = 8e9 / bits_per_second;
  for (unsigned exponent = 0; exponent < 32; ++exponent) {
    const double mantissa = std::round(ns_per_byte * std::ldexp(1.0, 24 - int(exponent)));
    if (mantissa < 65536.0) return byte_time(unsigned(mantissa), exponent);
  }
  return byte_time(0xFFFF, 31);
}

double byte_time_ns(uint32_t byte_time_word) {
  return double(byte_time_word & 0xFFFF) * std::ldexp(1.0, int((byte_time_word >> 16) & 0x1F) - 24);
}

}  // namespace kp
