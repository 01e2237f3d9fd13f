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

// Aligned sum of 16 lanes by the numerics specification, rounded by the host.
extern "C" uint32_t arith_ref_align_sum16(const svBitVecVal *sign, const svBitVecVal *sig,
                                          const svBitVecVal *exp, const svBitVecVal *nan,
                                          const svBitVecVal *inf, uint32_t frac) {
  constexpr int kLanes = 16;
  bool any_nan = false;
  bool pos_inf = false;
  bool neg_inf = false;
  bool any_finite = false;
  int max_exp = 0;
  uint32_t lane_sig[kLanes];
  int lane_exp[kLanes];
  bool lane_sign[kLanes];
  bool lane_present[kLanes];
  for (int lane = 0; lane < kLanes; ++lane) {
    svBitVecVal word = 0;
    svGetPartselBit(&word, sig, 32 * lane, 32);
    lane_sig[lane] = word;
    svGetPartselBit(&word, exp, 12 * lane, 12);
    lane_exp[lane] = static_cast<int>(word << 20) >> 20;
    lane_sign[lane] = svGetBitselBit(sign, lane);
    const bool lane_nan = svGetBitselBit(nan, lane);
    const bool lane_inf = svGetBitselBit(inf, lane);
    any_nan |= lane_nan;
    pos_inf |= lane_inf && !lane_sign[lane];
    neg_inf |= lane_inf && lane_sign[lane];
    lane_present[lane] = !lane_nan && !lane_inf && lane_sig[lane] != 0;
    if (lane_present[lane] && (!any_finite || lane_exp[lane] > max_exp)) max_exp = lane_exp[lane];
    any_finite |= lane_present[lane];
  }
  if (any_nan || (pos_inf && neg_inf)) return kQuietNan;
  if (pos_inf) return 0x7f800000u;
  if (neg_inf) return 0xff800000u;

  int64_t total = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    if (!lane_present[lane]) continue;
    const int distance = max_exp - lane_exp[lane];
    const uint64_t widened = static_cast<uint64_t>(lane_sig[lane]) << frac;
    const int64_t aligned = distance >= 64 ? 0 : static_cast<int64_t>(widened >> distance);
    total += lane_sign[lane] ? -aligned : aligned;
  }
  const bool negative = total < 0;
  return arith_ref_round(negative, static_cast<uint64_t>(negative ? -total : total),
                         max_exp - static_cast<int>(frac));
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
