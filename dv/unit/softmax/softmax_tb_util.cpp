#include <cstdint>
#include <cstring>

#include "rpa_model.h"

// Nearest FP32 of a double, for building score patterns.
extern "C" uint32_t softmax_tb_fp32(double value) {
  const float narrowed = static_cast<float>(value);
  uint32_t bits;
  std::memcpy(&bits, &narrowed, sizeof bits);
  return bits;
}

// Table entry T[j] of the reference model.
extern "C" uint32_t softmax_tb_exp2_entry(uint32_t index) { return rpa::exp2_entry(index); }
