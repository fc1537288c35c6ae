#include <cstdint>

#include "alu_model.h"

namespace {

// Follows the ALU's own generator: one word per update op in issue order
alu::Dither dither;

alu::Stats unpack(int64_t len_mean, int32_t len_var, int64_t iat_mean, int32_t iat_var) {
  alu::Stats s;
  s.len.mean = uint64_t(len_mean);
  s.len.var = alu::Var::unpack(uint32_t(len_var));
  s.iat.mean = uint64_t(iat_mean);
  s.iat.var = alu::Var::unpack(uint32_t(iat_var));
  return s;
}

}  // namespace

extern "C" {

void alu_model_apply(int kind, int64_t len_mean, int32_t len_var, int64_t iat_mean,
                     int32_t iat_var, int32_t len, int32_t iat, int32_t count, int32_t wexp,
                     int64_t *new_len_mean, int32_t *new_len_var, int64_t *new_iat_mean,
                     int32_t *new_iat_var) {
  alu::Stats prior = unpack(len_mean, len_var, iat_mean, iat_var);
  alu::Stats next = alu::apply(alu::Kind(kind), prior, uint16_t(len), uint16_t(iat),
                               uint32_t(count), unsigned(wexp), dither);
  *new_len_mean = int64_t(next.len.mean);
  *new_len_var = int32_t(next.len.var.packed());
  *new_iat_mean = int64_t(next.iat.mean);
  *new_iat_var = int32_t(next.iat.var.packed());
}

void alu_model_reset() { dither.reset(); }

int32_t alu_model_mean_code(int64_t mean) { return alu::mean_code(uint64_t(mean)); }

int32_t alu_model_var_code(int32_t var) { return alu::var_code(alu::Var::unpack(uint32_t(var))); }

int32_t alu_model_seed(int32_t index) { return int32_t(alu::seed(unsigned(index))); }
}
