#include <cmath>
#include <cstdint>
#include <cstring>

#include "svdpi.h"

namespace {

constexpr uint32_t kQuietNan = 0x7fc00000u;

float to_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

uint32_t to_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

uint64_t to_bits(double value) {
  uint64_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

double from_bits(uint64_t bits) {
  double value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

// Rounds x + y (both exact doubles) to FP32 through round-to-odd at double precision, which
// makes the double rounding exact. The host must round to nearest without flush-to-zero, the
// default for user code on x86-64 and AArch64.
uint32_t round_sum(double x, double y) {
  const double sum = x + y;
  const double back = sum - x;
  const double error = (x - (sum - back)) + (y - back);
  if (error == 0.0) {
    if (sum == 0.0) return 0;
    return to_bits(static_cast<float>(sum));
  }
  double truncated = sum;
  if ((error < 0.0) != (sum < 0.0)) truncated = std::nextafter(sum, 0.0);
  truncated = from_bits(to_bits(truncated) | 1u);
  return to_bits(static_cast<float>(truncated));
}

bool is_float_tie(double exact) {
  const float nearest = static_cast<float>(exact);
  if (static_cast<double>(nearest) == exact || std::isinf(nearest)) return false;
  const float below = std::nextafter(nearest, -INFINITY);
  const float above = std::nextafter(nearest, INFINITY);
  return exact == (static_cast<double>(nearest) + below) / 2 ||
         exact == (static_cast<double>(nearest) + above) / 2;
}

}  // namespace

extern "C" uint32_t arith_ref_fp32_mul(uint32_t a, uint32_t b) {
  const float x = to_float(a);
  const float y = to_float(b);
  const float product = x * y;
  if (std::isnan(product)) return kQuietNan;
  if (!std::isinf(product) && (x == 0.0f || y == 0.0f)) return 0;
  return to_bits(product);
}

extern "C" uint32_t arith_ref_scale_add(uint32_t a, uint32_t ka, uint32_t b, uint32_t kb) {
  const float x = to_float(a);
  const float y = to_float(b);
  if (std::isnan(x) || std::isnan(y)) return kQuietNan;
  if (std::isinf(x) && std::isinf(y) && std::signbit(x) != std::signbit(y)) return kQuietNan;
  if (std::isinf(x)) return a;
  if (std::isinf(y)) return b;
  return round_sum(std::ldexp(static_cast<double>(x), -static_cast<int>(ka)),
                   std::ldexp(static_cast<double>(y), -static_cast<int>(kb)));
}

// sign * magnitude * 2^exponent, magnitude below 2^53.
extern "C" uint32_t arith_ref_round(svBit sign, uint64_t magnitude, int exponent) {
  if (magnitude == 0) return 0;
  // Clamping keeps ldexp exact and changes no FP32 result.
  const int clamped = exponent > 300 ? 300 : (exponent < -600 ? -600 : exponent);
  const double value = std::ldexp(static_cast<double>(magnitude), clamped);
  return to_bits(static_cast<float>(sign ? -value : value));
}

extern "C" svBit arith_ref_mul_is_tie(uint32_t a, uint32_t b) {
  const double product = static_cast<double>(to_float(a)) * to_float(b);
  return std::isfinite(product) && is_float_tie(product);
}

extern "C" svBit arith_ref_scale_add_is_tie(uint32_t a, uint32_t ka, uint32_t b, uint32_t kb) {
  const float x = to_float(a);
  const float y = to_float(b);
  if (!std::isfinite(x) || !std::isfinite(y)) return 0;
  const double u = std::ldexp(static_cast<double>(x), -static_cast<int>(ka));
  const double v = std::ldexp(static_cast<double>(y), -static_cast<int>(kb));
  const double sum = u + v;
  const double back = sum - u;
  const double error = (u - (sum - back)) + (v - back);
  return error == 0.0 && is_float_tie(sum);
}
