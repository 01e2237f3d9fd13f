#include <algorithm>
#include <cmath>
#include <cstdint>

#include "rpa_model.h"

// Score value floor(value * 2^24), saturated to the score range.
extern "C" long long softmax_tb_fixed(double value) {
  const double limit = std::ldexp(1.0, rpa::kScoreWidth - 1);
  const double scaled = std::floor(std::ldexp(value, rpa::kScoreFracBits));
  return static_cast<long long>(std::clamp(scaled, -limit, limit - 1.0));
}

// Table entry T[j] of the reference model.
extern "C" uint32_t softmax_tb_exp2_entry(uint32_t index) { return rpa::exp2_entry(index); }
