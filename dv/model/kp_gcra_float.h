#pragma once

#include <cstdint>

namespace kp {

// Generic cell rate algorithm in double precision, times in ns
class FloatGcra {
 public:
  FloatGcra(double ns_per_byte, double tolerance_ns)
      : ns_per_byte_(ns_per_byte), tolerance_ns_(tolerance_ns) {}

  // Policer: true when the frame conforms, which charges it
  bool police(double now, unsigned length);
  // Pacer: release delay in ns, or a negative value when above the horizon
  double pace(double now, unsigned length);

 private:
  double ns_per_byte_;
  double tolerance_ns_;
  double tat_ = 0;
  bool started_ = false;
};

// Byte time word (MAN, EXP) nearest to a rate in bit/s, mantissa kept above 2^15
uint32_t byte_time_for_rate(double bits_per_second);
// Byte time in ns of a byte time word
double byte_time_ns(uint32_t byte_time_word);

}  // namespace kp
