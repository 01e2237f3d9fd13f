#include <algorithm>
#include <cstdarg>
#include <cfenv>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <fstream>
#include <limits>
#include <map>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "rpa_model.h"
#include "svdpi.h"

extern "C" {
unsigned int rpa_dpi_fp32_mul(unsigned int a, unsigned int b);
unsigned int rpa_dpi_scale_add(unsigned int a, unsigned int ka, unsigned int b, unsigned int kb);
unsigned int rpa_dpi_recip(unsigned int a);
unsigned short rpa_dpi_bf16_product(unsigned int acc, unsigned int w);
unsigned short rpa_dpi_bf16_weighted(unsigned int acc, unsigned int scale, unsigned int recip);
void rpa_dpi_score(const svBitVecVal *query, const svBitVecVal *key, unsigned int fmt, unsigned int head_dim,
                   unsigned int k_scale, svBitVecVal *score);
void rpa_dpi_softmax_page(svBit *empty, svBit *poison, int *runmax, unsigned int *sum,
                          const svBitVecVal *scores, svBitVecVal *probs, unsigned int *shift, svBit *fresh);
void rpa_dpi_softmax_page_attended(svBit *empty, svBit *poison, int *runmax, unsigned int *sum,
                                   const svBitVecVal *scores, svBitVecVal *probs, svBitVecVal *attended,
                                   unsigned int *shift, svBit *fresh);
unsigned int rpa_dpi_value_partial(const svBitVecVal *probs, const svBitVecVal *values, unsigned int fmt);
unsigned int rpa_dpi_value_partial_attended(const svBitVecVal *probs, const svBitVecVal *attended,
                                            const svBitVecVal *values, unsigned int fmt);
unsigned int rpa_dpi_align_sum16(const svBitVecVal *sign, const svBitVecVal *sig, const svBitVecVal *exp,
                                 const svBitVecVal *nan, const svBitVecVal *inf, unsigned int frac);
}

namespace {

using rpa::Burst;
using rpa::Descriptor;
using rpa::Fmt;
using rpa::JobResult;

constexpr uint64_t kAddrMask = (uint64_t{1} << 40) - 1;
constexpr uint32_t kFp32Nan = 0x7fc00000u;
constexpr uint32_t kNegInf = 0xff800000u;
constexpr uint32_t kPosInf = 0x7f800000u;

// CHECK BOOKKEEPING
struct Tally {
  uint64_t passed = 0;
  uint64_t failed = 0;
  std::map<std::string, uint64_t> failures;
};

Tally tally;

bool check(bool ok, const std::string &group, const char *format = nullptr, ...)
    __attribute__((format(printf, 3, 4)));

bool check(bool ok, const std::string &group, const char *format, ...) {
  if (ok) {
    ++tally.passed;
    return true;
  }
  ++tally.failed;
  if (tally.failures[group]++ < 8 && format != nullptr) {
    char text[512];
    va_list args;
    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    std::printf("FAIL %s: %s\n", group.c_str(), text);
  }
  return false;
}

// HOST FLOAT HELPERS
float as_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

uint32_t as_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

bool fp32_is_nan(uint32_t bits) { return (bits & 0x7f800000u) == 0x7f800000u && (bits & 0x7fffffu) != 0; }

bool fp32_is_zero(uint32_t bits) { return (bits & 0x7fffffffu) == 0; }

double fp8_value(uint8_t bits) {
  const double sign = (bits & 0x80) ? -1.0 : 1.0;
  const int field = (bits >> 3) & 0xf;
  const int fraction = bits & 7;
  if (field == 0) return sign * std::ldexp(fraction / 8.0, -6);
  return sign * std::ldexp(1.0 + fraction / 8.0, field - 7);
}

uint16_t bf16_encode(double value) {
  const uint32_t bits = as_bits(static_cast<float>(value));
  return static_cast<uint16_t>((bits + 0x7fffu + ((bits >> 16) & 1u)) >> 16);
}

uint8_t fp8_encode(double value) {
  static const std::vector<std::pair<double, uint8_t>> grid = [] {
    std::vector<std::pair<double, uint8_t>> codes;
    for (int code = 0; code < 0x7f; ++code) codes.push_back({fp8_value(static_cast<uint8_t>(code)), code});
    return codes;
  }();
  const double magnitude = std::min(std::fabs(value), 448.0);
  uint8_t best = 0;
  double best_distance = 1e300;
  for (const auto &[grid_value, code] : grid) {
    const double distance = std::fabs(grid_value - magnitude);
    if (distance < best_distance || (distance == best_distance && (code & 1) == 0)) {
      best = code;
      best_distance = distance;
    }
  }
  return static_cast<uint8_t>(best | (value < 0 ? 0x80 : 0));
}

// Rounds a double holding an exact product to BF16 with the host's RNE.
uint16_t bf16_host_round(double value, bool exact_zero) {
  if (std::isnan(value)) return 0x7fc0;
  if (std::isinf(value)) return value < 0 ? 0xff80 : 0x7f80;
  if (value == 0.0) return exact_zero ? 0 : (std::signbit(value) ? 0x8000 : 0);
  const int quantum = std::max(std::ilogb(value) - 7, -133);
  const double rounded = std::ldexp(std::nearbyint(std::ldexp(value, -quantum)), quantum);
  if (std::fabs(rounded) >= std::ldexp(1.0, 128)) return rounded < 0 ? 0xff80 : 0x7f80;
  return static_cast<uint16_t>(as_bits(static_cast<float>(rounded)) >> 16);
}

// EXACT DYADIC ARITHMETIC
// Signed big integer in sign and magnitude, 32-bit limbs, little-endian.
struct BigInt {
  bool negative = false;
  std::vector<uint32_t> limbs;

  bool zero() const {
    return std::all_of(limbs.begin(), limbs.end(), [](uint32_t limb) { return limb == 0; });
  }
  int msb() const {
    for (size_t i = limbs.size(); i-- > 0;) {
      if (limbs[i] != 0) return static_cast<int>(32 * i) + 31 - __builtin_clz(limbs[i]);
    }
    return -1;
  }
  bool bit(int index) const {
    if (index < 0 || static_cast<size_t>(index / 32) >= limbs.size()) return false;
    return ((limbs[index / 32] >> (index % 32)) & 1u) != 0;
  }
  bool any_below(int index) const {
    for (int i = 0; i < index; ++i) {
      if (bit(i)) return true;
    }
    return false;
  }
};

BigInt big_from(uint64_t magnitude, int shift, bool negative) {
  BigInt value;
  value.negative = negative;
  value.limbs.assign(static_cast<size_t>(shift / 32 + 4), 0);
  for (int i = 0; i < 64; ++i) {
    if ((magnitude >> i) & 1u) {
      const int position = i + shift;
      value.limbs[position / 32] |= 1u << (position % 32);
    }
  }
  return value;
}

int compare_magnitude(const BigInt &a, const BigInt &b) {
  const size_t size = std::max(a.limbs.size(), b.limbs.size());
  for (size_t i = size; i-- > 0;) {
    const uint32_t x = i < a.limbs.size() ? a.limbs[i] : 0;
    const uint32_t y = i < b.limbs.size() ? b.limbs[i] : 0;
    if (x != y) return x < y ? -1 : 1;
  }
  return 0;
}

BigInt big_add(const BigInt &a, const BigInt &b) {
  const size_t size = std::max(a.limbs.size(), b.limbs.size()) + 1;
  BigInt result;
  result.limbs.assign(size, 0);
  const auto limb = [](const BigInt &v, size_t i) -> int64_t { return i < v.limbs.size() ? v.limbs[i] : 0; };
  if (a.negative == b.negative) {
    result.negative = a.negative;
    uint64_t carry = 0;
    for (size_t i = 0; i < size; ++i) {
      const uint64_t sum = static_cast<uint64_t>(limb(a, i)) + static_cast<uint64_t>(limb(b, i)) + carry;
      result.limbs[i] = static_cast<uint32_t>(sum);
      carry = sum >> 32;
    }
    return result;
  }
  const bool a_larger = compare_magnitude(a, b) >= 0;
  const BigInt &large = a_larger ? a : b;
  const BigInt &small = a_larger ? b : a;
  result.negative = large.negative;
  int64_t borrow = 0;
  for (size_t i = 0; i < size; ++i) {
    int64_t difference = limb(large, i) - limb(small, i) - borrow;
    borrow = difference < 0 ? 1 : 0;
    if (difference < 0) difference += int64_t{1} << 32;
    result.limbs[i] = static_cast<uint32_t>(difference);
  }
  return result;
}

// Rounds value * 2^exp to FP32 (RNE, subnormals, overflow to infinity, exact zero to +0).
uint32_t big_round_fp32(const BigInt &value, int exp) {
  if (value.zero()) return 0;
  const uint32_t sign = value.negative ? 0x80000000u : 0;
  const int msb = value.msb();
  int quantum = std::max(exp + msb - 23, -149);
  const int drop = quantum - exp;
  uint64_t sig = 0;
  for (int i = 23; i >= 0; --i) sig = (sig << 1) | (value.bit(drop + i) ? 1u : 0u);
  if (drop > 0) {
    const bool half = value.bit(drop - 1);
    const bool sticky = value.any_below(drop - 1);
    if (half && (sticky || (sig & 1u))) ++sig;
  }
  if (sig >> 24) {
    sig >>= 1;
    ++quantum;
  }
  if (sig < (1u << 23)) return sign | static_cast<uint32_t>(sig);
  const int biased = quantum + 150;
  if (biased >= 255) return sign | kPosInf;
  return sign | static_cast<uint32_t>(biased) << 23 | static_cast<uint32_t>(sig & 0x7fffffu);
}

struct Parts {
  bool negative;
  uint32_t sig;
  int exp;
};

Parts fp32_parts(uint32_t bits) {
  const uint32_t field = (bits >> 23) & 0xffu;
  const uint32_t fraction = bits & 0x7fffffu;
  if (field == 0) return {(bits >> 31) != 0, fraction, -149};
  return {(bits >> 31) != 0, fraction | 1u << 23, static_cast<int>(field) - 150};
}

uint32_t exact_scale_add(uint32_t a, uint32_t ka, uint32_t b, uint32_t kb) {
  const Parts x = fp32_parts(a);
  const Parts y = fp32_parts(b);
  const int ex = x.exp - static_cast<int>(ka);
  const int ey = y.exp - static_cast<int>(kb);
  const int base = std::min(ex, ey);
  return big_round_fp32(big_add(big_from(x.sig, ex - base, x.negative), big_from(y.sig, ey - base, y.negative)),
                        base);
}

// RANDOM OPERANDS
std::mt19937_64 rng(0x5250413131ull);

uint32_t random_u32() { return static_cast<uint32_t>(rng()); }

uint32_t random_below(uint32_t limit) { return static_cast<uint32_t>(rng() % limit); }

// FP32 operands biased towards specials, subnormals, range edges and short significands.
uint32_t random_fp32() {
  const uint32_t sign = random_u32() & 0x80000000u;
  const uint32_t kind = random_below(16);
  uint32_t fraction = random_u32() & 0x7fffffu;
  if (kind < 4) fraction &= ~((1u << random_below(23)) - 1);
  switch (kind) {
    case 0:
      return sign;
    case 1:
      return sign | kPosInf;
    case 2:
      return kPosInf | (random_u32() & 0x7fffffu) | 1u;
    case 3:
    case 4:
      return sign | fraction;
    case 5:
    case 6:
      return sign | (1 + random_below(30)) << 23 | fraction;
    case 7:
    case 8:
      return sign | (225 + random_below(30)) << 23 | fraction;
    case 9:
      return sign | (127 << 23) | fraction;
    default:
      return sign | (1 + random_below(254)) << 23 | fraction;
  }
}

uint32_t random_scale(int low, int high) {
  const double mantissa = 1.0 + random_below(1 << 20) / double(1 << 20);
  return as_bits(static_cast<float>(std::ldexp(mantissa, low + static_cast<int>(random_below(high - low + 1)))));
}

uint32_t random_finite_fp32() {
  uint32_t bits = random_fp32();
  while ((bits & 0x7f800000u) == 0x7f800000u) bits = random_fp32();
  return bits;
}

// ARITHMETIC CHECKS
void check_decoders() {
  for (uint32_t bits = 0; bits < 0x10000; ++bits) {
    const rpa::Decoded decoded = rpa::decode_bf16(static_cast<uint16_t>(bits));
    const float host = as_float(bits << 16);
    if (std::isnan(host)) {
      check(decoded.nan && !decoded.inf, "decode_bf16", "0x%04x not NaN", bits);
    } else if (std::isinf(host)) {
      check(decoded.inf && !decoded.nan && decoded.sign == (host < 0), "decode_bf16", "0x%04x not infinity", bits);
    } else {
      const double value = (decoded.sign ? -1.0 : 1.0) * std::ldexp(decoded.sig, decoded.exp);
      check(!decoded.nan && !decoded.inf && decoded.sig < 256 && value == host &&
                decoded.sign == std::signbit(host),
            "decode_bf16",
            "0x%04x gives %g, host %g", bits, value, host);
    }
  }

  for (uint32_t bits = 0; bits < 0x100; ++bits) {
    const rpa::Decoded decoded = rpa::decode_fp8(static_cast<uint8_t>(bits));
    if ((bits & 0x7f) == 0x7f) {
      check(decoded.nan && !decoded.inf, "decode_fp8", "0x%02x not NaN", bits);
      continue;
    }
    const double value = (decoded.sign ? -1.0 : 1.0) * std::ldexp(decoded.sig, decoded.exp);
    check(!decoded.nan && !decoded.inf && decoded.sig < 256 && value == fp8_value(static_cast<uint8_t>(bits)), "decode_fp8",
          "0x%02x gives %g, expected %g", bits, value, fp8_value(static_cast<uint8_t>(bits)));
  }
  check(fp8_value(0x7e) == 448.0 && fp8_value(0x01) == std::ldexp(1.0, -9), "decode_fp8", "grid anchors");
}

void check_fp32_ops() {
  for (int i = 0; i < 1000000; ++i) {
    const uint32_t a = random_fp32();
    const uint32_t b = random_fp32();
    const float host = as_float(a) * as_float(b);
    const uint32_t got = rpa::fp32_mul(a, b);
    uint32_t expected = as_bits(host);
    if (std::isnan(host)) expected = kFp32Nan;
    if (host == 0.0f && (fp32_is_zero(a) || fp32_is_zero(b))) expected = 0;
    check(got == expected, "fp32_mul", "0x%08x * 0x%08x = 0x%08x, expected 0x%08x", a, b, got, expected);
  }

  for (int i = 0; i < 1000000; ++i) {
    const uint32_t a = random_fp32();
    const float host = 1.0f / as_float(a);
    const uint32_t got = rpa::fp32_recip(a);
    uint32_t expected = as_bits(host);
    if (std::isnan(host)) expected = kFp32Nan;
    if (host == 0.0f && std::isinf(as_float(a))) expected = 0;
    check(got == expected, "fp32_recip", "1 / 0x%08x = 0x%08x, expected 0x%08x", a, got, expected);
  }

  // Unshifted sums against the host adder
  for (int i = 0; i < 1000000; ++i) {
    const uint32_t a = random_fp32();
    const uint32_t b = random_fp32();
    const float host = as_float(a) + as_float(b);
    const uint32_t got = rpa::fp32_scale_add(a, 0, b, 0);
    uint32_t expected = as_bits(host);
    if (std::isnan(host)) expected = kFp32Nan;
    if (host == 0.0f) expected = 0;
    check(got == expected, "scale_add host", "0x%08x + 0x%08x = 0x%08x, expected 0x%08x", a, b, got, expected);
  }

  // Shifted sums against exact dyadic arithmetic
  for (int i = 0; i < 300000; ++i) {
    const uint32_t a = random_finite_fp32();
    uint32_t b = random_finite_fp32();
    if (random_below(4) == 0) b = (a ^ 0x80000000u) + random_below(5) - 2;
    if ((b & 0x7f800000u) == 0x7f800000u) b = a ^ 0x80000000u;
    const uint32_t mode = random_below(4);
    uint32_t ka = random_below(512);
    uint32_t kb = random_below(512);
    if (mode == 0) kb = std::min<uint32_t>(511, ka + random_below(100));
    if (mode == 1) ka = random_below(4);
    if (mode == 2) kb = random_below(4);
    const uint32_t got = rpa::fp32_scale_add(a, ka, b, kb);
    const uint32_t expected = exact_scale_add(a, ka, b, kb);
    check(got == expected, "scale_add exact", "(0x%08x, %u, 0x%08x, %u) = 0x%08x, expected 0x%08x", a, ka, b, kb,
          got, expected);
  }

  // Specials of scale_add
  check(rpa::fp32_scale_add(kPosInf, 3, 0xff800000u, 0) == kFp32Nan, "scale_add special", "inf - inf");
  check(rpa::fp32_scale_add(kPosInf, 511, 0x3f800000u, 0) == kPosInf, "scale_add special", "inf survives");
  check(rpa::fp32_scale_add(0x80000000u, 0, 0x80000000u, 0) == 0, "scale_add special", "-0 + -0 is +0");
  check(rpa::fp32_scale_add(0x00000001u, 1, 0, 0) == 0, "scale_add special", "half of min subnormal ties to +0");
  check(rpa::fp32_scale_add(0x00000003u, 1, 0, 0) == 2, "scale_add special", "1.5 ulp ties to 2");
}

void check_bf16_product() {
  for (int i = 0; i < 1000000; ++i) {
    const uint32_t a = random_fp32();
    uint32_t b = random_fp32();
    if (random_below(2) == 0) b = (random_below(120) + 4) << 23 | (random_u32() & 0x807fffffu);
    const double product = static_cast<double>(as_float(a)) * static_cast<double>(as_float(b));
    const bool exact_zero = !std::isnan(product) && (fp32_is_zero(a) || fp32_is_zero(b));
    const uint16_t expected = bf16_host_round(product, exact_zero);
    const uint16_t got = rpa::bf16_from_product(a, b);
    check(got == expected, "bf16_product", "0x%08x * 0x%08x = 0x%04x, expected 0x%04x", a, b, got, expected);
  }
}

// w = scale * recip keeps 24 significant bits whatever its exponent, so a subnormal V_SCALE or a
// weight beyond the FP32 range loses nothing before the one BF16 rounding.
void check_bf16_weighted() {
  for (int i = 0; i < 1000000; ++i) {
    const uint32_t acc = random_fp32();
    uint32_t scale = random_fp32();
    uint32_t recip = random_fp32();
    if (random_below(2) == 0) scale = (random_u32() & 0x807fffffu) >> random_below(23);
    if (random_below(2) == 0) recip = (random_below(40) + 100) << 23 | (random_u32() & 0x807fffffu);
    const double exact_weight = static_cast<double>(as_float(scale)) * static_cast<double>(as_float(recip));
    double weight = exact_weight;
    if (std::isfinite(exact_weight) && exact_weight != 0.0) {
      const int quantum = std::ilogb(exact_weight) - 23;
      weight = std::ldexp(std::nearbyint(std::ldexp(exact_weight, -quantum)), quantum);
    }
    const double product = static_cast<double>(as_float(acc)) * weight;
    const bool exact_zero = !std::isnan(product) && (fp32_is_zero(acc) || weight == 0.0);
    const uint16_t expected = bf16_host_round(product, exact_zero);
    const uint16_t got = rpa::bf16_weighted(acc, scale, recip);
    check(got == expected, "bf16_weighted", "0x%08x * 0x%08x * 0x%08x = 0x%04x, expected 0x%04x", acc, scale, recip,
          got, expected);
  }

  // The smallest V_SCALE and l = 2 give w = 2^-150, which FP32 would round to zero
  check(rpa::bf16_weighted(0x7b800000u, 0x00000001u, 0x3f000000u) == 0x3080, "bf16_weighted", "w = 2^-150");
  check(rpa::bf16_weighted(0x3f800000u, 0x3f800000u, 0x00000001u) == 0x0000, "bf16_weighted", "w = 2^-149");
}

void check_exp2_table() {
  for (uint32_t j = 0; j < 64; ++j) {
    const double exact = std::ldexp(std::exp2(j / 64.0), 27);
    const auto expected = static_cast<uint32_t>(std::floor(exact + 0.5));
    check(rpa::exp2_entry(j) == expected, "exp2 table", "T[%u] = %u, expected %u", j, rpa::exp2_entry(j), expected);
    check(std::fabs(exact - std::floor(exact) - 0.5) > 1e-6, "exp2 table", "T[%u] too close to a tie", j);
  }
}

void check_ceiling() {
  for (int i = 0; i < 200000; ++i) {
    uint32_t bits = random_fp32();
    if (random_below(2) == 0) bits = as_bits(static_cast<float>(std::ldexp(static_cast<double>(random_u32()) - 2147483648.0, -int(random_below(30)))));
    if (fp32_is_nan(bits)) continue;
    const double value = std::ceil(static_cast<double>(as_float(bits)));
    const auto expected = static_cast<int32_t>(std::clamp(value, -32768.0, 32767.0));
    const auto got = static_cast<int32_t>(rpa::fp32_ceil_saturated(bits));
    check(got == expected, "ceiling", "ceil(0x%08x) = %d, expected %d", bits, got, expected);
  }
}

// Random finite lanes spread over the given exponent range below the top lane
std::vector<rpa::Lane> random_lanes(size_t count, uint32_t sig_bits, int spread) {
  std::vector<rpa::Lane> lanes(count);
  const int top = static_cast<int>(random_below(200)) - 120;
  for (auto &lane : lanes) {
    lane.sign = random_below(2) != 0;
    lane.sig = random_below(8) == 0 ? 0 : random_u32() & ((1u << sig_bits) - 1);
    lane.exp = top - static_cast<int>(random_below(static_cast<uint32_t>(spread) + 1));
  }
  return lanes;
}

// Lane significand widths of the score, page sum and value partial
uint32_t random_lane_width() {
  const uint32_t widths[3] = {16, 22, 30};
  return widths[random_below(3)];
}

void check_align_sum() {
  // Lanes within F of the top exponent lose nothing, so the sum is the exactly rounded value
  for (int i = 0; i < 200000; ++i) {
    const uint32_t frac = random_below(2) != 0 ? 4 : 15;
    const std::vector<rpa::Lane> lanes = random_lanes(16, random_lane_width(), static_cast<int>(frac));
    double exact = 0.0;
    for (const auto &lane : lanes) exact += (lane.sign ? -1.0 : 1.0) * std::ldexp(lane.sig, lane.exp);
    uint32_t expected = as_bits(static_cast<float>(exact));
    if (exact == 0.0) expected = 0;
    const uint32_t got = rpa::align_sum(lanes.data(), lanes.size(), frac);
    check(got == expected, "align_sum exact", "got 0x%08x, expected 0x%08x", got, expected);
  }

  // Wider spreads stay within the truncation bound of one unit per lane
  for (int i = 0; i < 100000; ++i) {
    const uint32_t frac = random_below(2) != 0 ? 4 : 15;
    const std::vector<rpa::Lane> lanes = random_lanes(16, random_lane_width(), 40);
    double exact = 0.0;
    int exp_max = -100000;
    for (const auto &lane : lanes) {
      exact += (lane.sign ? -1.0 : 1.0) * std::ldexp(lane.sig, lane.exp);
      if (lane.sig != 0) exp_max = std::max(exp_max, lane.exp);
    }
    const double got = as_float(rpa::align_sum(lanes.data(), lanes.size(), frac));
    const double bound = 16 * std::ldexp(1.0, exp_max - static_cast<int>(frac)) +
                         std::ldexp(std::fabs(exact), -23) + std::ldexp(1.0, -149);
    check(std::fabs(got - exact) <= bound, "align_sum bound", "got %a, exact %a", got, exact);
  }

  // A lane below one unit is dropped, which turns a round-down into a tie that rounds to even
  rpa::Lane truncated[3];
  truncated[0].sig = (1u << 23) + 1;
  truncated[0].exp = 10;
  truncated[1].sig = 1;
  truncated[1].exp = 9;
  truncated[2].sign = true;
  truncated[2].sig = 15;
  truncated[2].exp = 2;
  check(rpa::align_sum(truncated, 3, 4) == 0x50000002u, "align_sum truncation", "got 0x%08x",
        rpa::align_sum(truncated, 3, 4));

  // Specials
  std::vector<rpa::Lane> lanes = random_lanes(16, 24, 4);
  lanes[3].inf = true;
  lanes[3].sign = false;
  check(rpa::align_sum(lanes.data(), 16, 4) == kPosInf, "align_sum special", "+inf");
  lanes[5].inf = true;
  lanes[5].sign = true;
  check(rpa::align_sum(lanes.data(), 16, 4) == kFp32Nan, "align_sum special", "+inf and -inf");
  lanes[5].inf = false;
  lanes[7].nan = true;
  check(rpa::align_sum(lanes.data(), 16, 4) == kFp32Nan, "align_sum special", "NaN");
  for (auto &lane : lanes) lane = rpa::Lane{};
  check(rpa::align_sum(lanes.data(), 16, 4) == 0, "align_sum special", "all zero");

  // Product rule
  const rpa::Decoded inf = rpa::decode_bf16(0xff80);
  const rpa::Decoded zero = rpa::decode_bf16(0x0000);
  const rpa::Decoded one = rpa::decode_bf16(0x3f80);
  check(rpa::lane_product(inf, zero).nan, "product rule", "inf * 0");
  check(rpa::lane_product(inf, one).inf && rpa::lane_product(inf, one).sign, "product rule", "-inf * 1");
}

// SCORE REFERENCE
// The reference takes S through doubles, C_sig through long double and the final rounding through
// BigInt bits, where the model works in 128-bit integers.
constexpr int64_t kScoreUnit = int64_t{1} << 24;
constexpr int64_t kScoreTop = (int64_t{1} << 40) - 1;
constexpr int64_t kScoreBottom = -(int64_t{1} << 40);
constexpr long double kLog2e = 1.442695040888963407359924681001892137L;

struct Element {
  bool negative = false;
  bool nan = false;
  bool inf = false;
  uint32_t sig = 0;
  int exp = 0;
};

Element element_bf16(uint16_t bits) {
  Element element;
  element.negative = (bits >> 15) != 0;
  const int field = (bits >> 7) & 0xff;
  const uint32_t fraction = bits & 0x7fu;
  if (field == 0xff) {
    element.nan = fraction != 0;
    element.inf = fraction == 0;
  } else if (field == 0) {
    element.sig = fraction;
    element.exp = -133;
  } else {
    element.sig = 128 + fraction;
    element.exp = field - 134;
  }
  return element;
}

Element element_fp8(uint8_t bits) {
  Element element;
  element.negative = (bits >> 7) != 0;
  const int field = (bits >> 3) & 0xf;
  const uint32_t fraction = bits & 7u;
  if (field == 15 && fraction == 7) {
    element.nan = true;
  } else if (field == 0) {
    element.sig = 16 * fraction;
    element.exp = -13;
  } else {
    element.sig = 16 * (8 + fraction);
    element.exp = field - 14;
  }
  return element;
}

Element element_fp32(uint32_t bits) {
  Element element;
  element.negative = (bits >> 31) != 0;
  if ((bits & 0x7f800000u) == 0x7f800000u) {
    element.nan = (bits & 0x7fffffu) != 0;
    element.inf = !element.nan;
    return element;
  }
  const Parts parts = fp32_parts(bits);
  element.sig = parts.sig;
  element.exp = parts.exp;
  return element;
}

Element key_element(const uint8_t *key, Fmt fmt, uint32_t j) {
  if (fmt == Fmt::Fp8) return element_fp8(key[j]);
  return element_bf16(static_cast<uint16_t>(key[2 * j] | key[2 * j + 1] << 8));
}

// c_d significand and exponent. d = 16 and 32 serve reduced score arrays, at twice c_64 and c_128.
void scale_of(uint32_t dim, uint64_t &sig, int &exp) {
  sig = dim == 16 || dim == 64 ? 0xb8aa3b29u : 0x8293edecu;
  exp = dim <= 32 ? -33 : -34;
}

uint64_t constant_sig(uint32_t scale_sig, uint64_t c_sig) {
  return static_cast<uint64_t>(std::floor(std::ldexp(static_cast<long double>(scale_sig) * c_sig, -24) + 0.5L));
}

// K_SCALE with a subnormal significand moved up to bit 23
Element normalized(Element element) {
  while (element.sig != 0 && element.sig < (1u << 23)) {
    element.sig <<= 1;
    --element.exp;
  }
  return element;
}

// value * 2^shift rounded to the nearest integer, ties up, saturated to the score range
int64_t big_round_score(const BigInt &value, int shift) {
  if (value.zero()) return 0;
  const int msb = value.msb();
  if (msb + shift >= 40) return value.negative ? kScoreBottom : kScoreTop;
  int64_t whole = 0;
  for (int i = msb; i >= std::max(0, -shift); --i) whole = 2 * whole + (value.bit(i) ? 1 : 0);
  if (shift > 0) whole *= int64_t{1} << shift;
  const bool half = shift < 0 && value.bit(-shift - 1);
  const bool below = shift < -1 && value.any_below(-shift - 1);
  if (!value.negative) return std::min(whole + (half ? 1 : 0), kScoreTop);
  return -whole - (half && below ? 1 : 0);
}

struct RawScore {
  bool nan = false;
  bool plus_inf = false;
  bool minus_inf = false;
  int64_t sum = 0;      // S
  int emax = 0;
  double largest = 0;   // largest finite lane magnitude
  long double exact = 0;
};

RawScore raw_score(const uint16_t *query, const uint8_t *key, Fmt fmt, uint32_t dim) {
  RawScore raw;
  std::vector<Element> products;
  for (uint32_t j = 0; j < dim; ++j) {
    const Element q = element_bf16(query[j]);
    const Element k = key_element(key, fmt, j);
    const bool negative = q.negative != k.negative;
    if (q.nan || k.nan || (q.inf && !k.inf && k.sig == 0) || (k.inf && !q.inf && q.sig == 0)) {
      raw.nan = true;
    } else if (q.inf || k.inf) {
      (negative ? raw.minus_inf : raw.plus_inf) = true;
    } else if (q.sig * k.sig != 0) {
      Element product;
      product.negative = negative;
      product.sig = q.sig * k.sig;
      product.exp = q.exp + k.exp;
      products.push_back(product);
    }
  }
  raw.nan |= raw.plus_inf && raw.minus_inf;
  if (products.empty()) return raw;

  // Each aligned lane is below 2^31 and the sum below 2^38, so every double step is exact
  raw.emax = products.front().exp;
  for (const Element &product : products) raw.emax = std::max(raw.emax, product.exp);
  for (const Element &product : products) {
    const auto aligned = static_cast<int64_t>(std::floor(std::ldexp(double(product.sig), 15 - (raw.emax - product.exp))));
    raw.sum += product.negative ? -aligned : aligned;
    const long double value = std::ldexp(static_cast<long double>(product.sig), product.exp);
    raw.exact += product.negative ? -value : value;
    raw.largest = std::max(raw.largest, static_cast<double>(value));
  }
  return raw;
}

rpa::Score spec_score(const uint16_t *query, const uint8_t *key, Fmt fmt, uint32_t dim, uint32_t k_scale) {
  const RawScore raw = raw_score(query, key, fmt, dim);
  const Element scale = normalized(element_fp32(k_scale));
  rpa::Score result;

  // Special rules
  const bool raw_inf = !raw.nan && (raw.plus_inf || raw.minus_inf);
  const bool raw_zero = !raw.nan && !raw_inf && raw.sum == 0;
  const bool scale_zero = !scale.nan && !scale.inf && scale.sig == 0;
  if (raw.nan || scale.nan || (raw_inf && scale_zero) || (raw_zero && scale.inf)) {
    result.poison = true;
    return result;
  }
  if (raw_inf || scale.inf) {
    const bool negative = (raw_inf ? raw.minus_inf : raw.sum < 0) != scale.negative;
    (negative ? result.neg_inf : result.poison) = true;
    return result;
  }
  if (raw_zero) return result;

  // V with C_sig split in halves, so that each partial product fits 64 bits
  uint64_t c_sig = 0;
  int c_exp = 0;
  scale_of(dim, c_sig, c_exp);
  const uint64_t job_sig = constant_sig(scale.sig, c_sig);
  const bool negative = (raw.sum < 0) != scale.negative;
  const auto magnitude = static_cast<uint64_t>(raw.sum < 0 ? -raw.sum : raw.sum);
  const BigInt product =
      big_add(big_from(magnitude * (job_sig >> 16), 16, negative), big_from(magnitude * (job_sig & 0xffffu), 0, negative));
  const int shift = dim <= 32 ? raw.emax + scale.exp : raw.emax + scale.exp - 1;
  result.value = big_round_score(product, shift);
  return result;
}

bool same_score(const rpa::Score &a, const rpa::Score &b) {
  return a.poison == b.poison && a.neg_inf == b.neg_inf && a.value == b.value;
}

// Query and key rows with the given leading elements and zeros after them
struct ScoreRows {
  std::vector<uint16_t> query;
  std::vector<uint8_t> key;
};

ScoreRows score_rows(Fmt fmt, uint32_t dim, const std::vector<std::pair<uint16_t, uint16_t>> &elements) {
  ScoreRows rows;
  rows.query.assign(dim, 0);
  rows.key.assign(2 * dim, 0);
  for (size_t j = 0; j < elements.size(); ++j) {
    rows.query[j] = elements[j].first;
    if (fmt == Fmt::Fp8) {
      rows.key[j] = static_cast<uint8_t>(elements[j].second);
    } else {
      rows.key[2 * j] = static_cast<uint8_t>(elements[j].second);
      rows.key[2 * j + 1] = static_cast<uint8_t>(elements[j].second >> 8);
    }
  }
  return rows;
}

uint16_t random_score_element(std::normal_distribution<double> &normal, bool specials) {
  if (specials) {
    switch (random_below(40)) {
      case 0:
        return 0x7fc1;
      case 1:
        return static_cast<uint16_t>(0x7f80 | random_below(2) << 15);
      case 2:
        return static_cast<uint16_t>(random_below(2) << 15);
      case 3:
        return static_cast<uint16_t>(random_below(0x80) | random_below(2) << 15);
      case 4:
        return static_cast<uint16_t>(random_below(0x7f80));
      default:
        break;
    }
  }
  return bf16_encode(normal(rng));
}

void check_score() {
  static_assert(std::numeric_limits<long double>::digits >= 64, "long double must hold M_K * c_sig exactly");

  // c_d is log2(e) / sqrt(d) rounded to 32 significant bits
  for (const uint32_t dim : {16u, 32u, 64u, 128u}) {
    uint64_t sig = 0;
    int exp = 0;
    scale_of(dim, sig, exp);
    const long double exact = kLog2e / std::sqrt(static_cast<long double>(dim));
    check((sig >> 31) == 1 && std::fabs(std::ldexp(static_cast<long double>(sig), exp) - exact) <= std::ldexp(1.0L, exp - 1),
          "score constant", "c_%u", dim);
  }

  // Job constant
  const rpa::ScoreConstant one64 = rpa::score_constant(0x3f800000u, 64);
  const rpa::ScoreConstant least64 = rpa::score_constant(0x00000001u, 64);
  const rpa::ScoreConstant least128 = rpa::score_constant(0x80000001u, 128);
  check(!one64.sign && one64.sig == 0x5c551d95u && one64.exp == -33, "score constant", "K_SCALE 1, d 64");
  check(least64.sig == 0x5c551d95u && least64.exp == -182 && !least64.sign, "score constant", "K_SCALE 2^-149, d 64");
  check(least128.sig == 0x4149f6f6u && least128.exp == -182 && least128.sign, "score constant",
        "K_SCALE -2^-149, d 128");
  const std::vector<uint32_t> directed_scales = {0x3f800000u, 0xbf800000u, 0, 0x80000000u, 1, 0x80000001u,
                                                 0x007fffffu, 0x00800000u, 0x7f7fffffu, kPosInf, kNegInf,
                                                 kFp32Nan, 0xffc00001u};
  for (int i = 0; i < 200000; ++i) {
    const uint32_t k_scale = i < static_cast<int>(directed_scales.size()) ? directed_scales[i] : random_fp32();
    for (const uint32_t dim : {16u, 32u, 64u, 128u}) {
      const rpa::ScoreConstant got = rpa::score_constant(k_scale, dim);
      const Element scale = normalized(element_fp32(k_scale));
      bool ok = got.nan == scale.nan && got.inf == scale.inf && got.sign == scale.negative;
      if (!scale.nan && !scale.inf) {
        uint64_t c_sig = 0;
        int c_exp = 0;
        scale_of(dim, c_sig, c_exp);
        ok &= got.sig == constant_sig(scale.sig, c_sig) && got.exp == scale.exp - (dim <= 32 ? 9 : 10) &&
              (got.sig == 0) == (scale.sig == 0);
      }
      check(ok, "score constant", "K_SCALE 0x%08x, d %u", k_scale, dim);
    }
  }

  // Worked scores
  struct Worked {
    const char *name;
    Fmt fmt;
    uint32_t dim;
    std::vector<std::pair<uint16_t, uint16_t>> elements;
    uint32_t k_scale;
    bool poison;
    bool neg_inf;
    int64_t value;
  };
  const std::vector<Worked> worked = {
      {"1 * 1, d 64", Fmt::Bf16, 64, {{0x3f80, 0x3f80}}, 0x3f800000u, false, false, 3025551},
      {"1 * 1, d 64, K_SCALE -1", Fmt::Bf16, 64, {{0x3f80, 0x3f80}}, 0xbf800000u, false, false, -3025551},
      {"1 * 1, d 128", Fmt::Bf16, 128, {{0x3f80, 0x3f80}}, 0x3f800000u, false, false, 2139387},
      {"1 * 1, d 128, K_SCALE -1", Fmt::Bf16, 128, {{0x3f80, 0x3f80}}, 0xbf800000u, false, false, -2139387},
      {"1 * 1, d 16", Fmt::Bf16, 16, {{0x3f80, 0x3f80}}, 0x3f800000u, false, false, 6051102},
      {"1 * 1, d 32", Fmt::Bf16, 32, {{0x3f80, 0x3f80}}, 0x3f800000u, false, false, 4278775},
      {"1 * 1, FP8 key", Fmt::Fp8, 64, {{0x3f80, 0x38}}, 0x3f800000u, false, false, 3025551},
      {"lane 29 below kept", Fmt::Bf16, 64, {{0x3f80, 0x3f80}, {0x3100, 0x3f80}}, 0x48800000u, false, false,
       793129988037},
      {"lane 30 below dropped", Fmt::Bf16, 64, {{0x3f80, 0x3f80}, {0x3080, 0x3f80}}, 0x48800000u, false, false,
       793129986560},
      {"K_SCALE 2^-149", Fmt::Bf16, 64, {{0x7180, 0x5d80}}, 0x00000001u, false, false, 6196328020},
      {"saturated top", Fmt::Bf16, 64, {{0x7180, 0x7180}}, 0x3f800000u, false, false, kScoreTop},
      {"saturated bottom", Fmt::Bf16, 128, {{0x7180, 0xf180}}, 0x3f800000u, false, false, kScoreBottom},
      {"tiny positive", Fmt::Bf16, 64, {{0x0001, 0x0001}}, 0x00000001u, false, false, 0},
      {"tiny negative", Fmt::Bf16, 64, {{0x0001, 0x8001}}, 0x00000001u, false, false, 0},
      {"zero raw", Fmt::Bf16, 64, {}, 0x3f800000u, false, false, 0},
      {"zero raw, K_SCALE -1", Fmt::Bf16, 64, {}, 0xbf800000u, false, false, 0},
      {"finite raw, K_SCALE -0", Fmt::Bf16, 64, {{0x3f80, 0x3f80}}, 0x80000000u, false, false, 0},
      {"zero raw, K_SCALE +inf", Fmt::Bf16, 64, {}, kPosInf, true, false, 0},
      {"cancelled raw, K_SCALE -inf", Fmt::Bf16, 64, {{0x3f80, 0x3f80}, {0x3f80, 0xbf80}}, kNegInf, true, false, 0},
      {"NaN query, K_SCALE 0", Fmt::Bf16, 64, {{0x7fc1, 0x3f80}}, 0, true, false, 0},
      {"K_SCALE NaN", Fmt::Bf16, 64, {{0x3f80, 0x3f80}}, kFp32Nan, true, false, 0},
      {"-inf raw, K_SCALE NaN", Fmt::Bf16, 64, {{0xff80, 0x3f80}}, 0xffc00001u, true, false, 0},
      {"+inf raw", Fmt::Bf16, 64, {{0x7f80, 0x3f80}}, 0x3f800000u, true, false, 0},
      {"+inf raw, K_SCALE -1", Fmt::Bf16, 64, {{0x7f80, 0x3f80}}, 0xbf800000u, false, true, 0},
      {"+inf raw, K_SCALE +0", Fmt::Bf16, 64, {{0x7f80, 0x3f80}}, 0, true, false, 0},
      {"+inf raw, K_SCALE -0", Fmt::Bf16, 64, {{0x7f80, 0x3f80}}, 0x80000000u, true, false, 0},
      {"+inf raw, K_SCALE 2^-149", Fmt::Bf16, 64, {{0x7f80, 0x3f80}}, 0x00000001u, true, false, 0},
      {"-inf raw", Fmt::Bf16, 64, {{0xff80, 0x3f80}}, 0x3f800000u, false, true, 0},
      {"-inf raw, K_SCALE +inf", Fmt::Bf16, 64, {{0x3f80, 0xff80}}, kPosInf, false, true, 0},
      {"-inf raw, K_SCALE -inf", Fmt::Bf16, 64, {{0xff80, 0x3f80}}, kNegInf, true, false, 0},
      {"inf times zero", Fmt::Bf16, 64, {{0x7f80, 0x0000}}, 0x3f800000u, true, false, 0},
      {"+inf and -inf lanes", Fmt::Bf16, 64, {{0x7f80, 0x3f80}, {0x7f80, 0xbf80}}, 0x3f800000u, true, false, 0},
      {"finite raw, K_SCALE +inf", Fmt::Bf16, 64, {{0x3f80, 0x3f80}}, kPosInf, true, false, 0},
      {"finite raw, K_SCALE -inf", Fmt::Bf16, 64, {{0x3f80, 0x3f80}}, kNegInf, false, true, 0},
      {"negative raw, K_SCALE -inf", Fmt::Bf16, 64, {{0x3f80, 0xbf80}}, kNegInf, true, false, 0},
      {"FP8 NaN key", Fmt::Fp8, 64, {{0x3f80, 0x7f}}, 0x3f800000u, true, false, 0},
      {"FP8 negative NaN key", Fmt::Fp8, 128, {{0x3f80, 0xff}}, 0x3f800000u, true, false, 0},
  };
  for (const Worked &test : worked) {
    const ScoreRows rows = score_rows(test.fmt, test.dim, test.elements);
    rpa::Score expected;
    expected.poison = test.poison;
    expected.neg_inf = test.neg_inf;
    expected.value = test.value;
    const rpa::Score got = rpa::score(rows.query.data(), rows.key.data(), test.fmt, test.dim,
                                      rpa::score_constant(test.k_scale, test.dim));
    check(same_score(got, expected), "score worked", "%s: got %d %d %lld", test.name, got.poison, got.neg_inf,
          static_cast<long long>(got.value));
    check(same_score(spec_score(rows.query.data(), rows.key.data(), test.fmt, test.dim, test.k_scale), expected),
          "score reference", "%s", test.name);
  }

  // Random rows against the reference, and finite scores against the real product
  int saturated = 0;
  int specials = 0;
  for (int i = 0; i < 30000; ++i) {
    const uint32_t dims[4] = {16, 32, 64, 128};
    const uint32_t dim = dims[random_below(4)];
    const Fmt fmt = random_below(2) != 0 ? Fmt::Fp8 : Fmt::Bf16;
    const bool with_specials = random_below(8) == 0;
    std::normal_distribution<double> normal(0.0, std::ldexp(1.0, static_cast<int>(random_below(40)) - 20));
    std::vector<uint16_t> query(dim);
    std::vector<uint8_t> key(2 * dim);
    for (uint32_t j = 0; j < dim; ++j) {
      query[j] = random_score_element(normal, with_specials);
      if (fmt == Fmt::Fp8) {
        key[j] = random_below(4) == 0 ? static_cast<uint8_t>(random_u32()) : fp8_encode(normal(rng));
        if (!with_specials && (key[j] & 0x7f) == 0x7f) key[j] = 0;
      } else {
        const uint16_t bits = random_score_element(normal, with_specials);
        key[2 * j] = static_cast<uint8_t>(bits);
        key[2 * j + 1] = static_cast<uint8_t>(bits >> 8);
      }
    }
    uint32_t k_scale = random_scale(-40, 40) | (random_below(2) << 31);
    if (random_below(3) == 0) k_scale = random_fp32();

    const rpa::Score got = rpa::score(query.data(), key.data(), fmt, dim, rpa::score_constant(k_scale, dim));
    const rpa::Score expected = spec_score(query.data(), key.data(), fmt, dim, k_scale);
    check(same_score(got, expected), "score random", "d %u K_SCALE 0x%08x: got %d %d %lld, expected %d %d %lld", dim,
          k_scale, got.poison, got.neg_inf, static_cast<long long>(got.value), expected.poison, expected.neg_inf,
          static_cast<long long>(expected.value));
    if (got.poison || got.neg_inf) {
      ++specials;
      continue;
    }

    // Alignment, constant and rounding errors
    const RawScore raw = raw_score(query.data(), key.data(), fmt, dim);
    const Element scale = normalized(element_fp32(k_scale));
    uint64_t c_sig = 0;
    int c_exp = 0;
    scale_of(dim, c_sig, c_exp);
    const long double k_value = std::ldexp(static_cast<long double>(scale.sig), scale.exp) * (scale.negative ? -1 : 1);
    const long double c_true = kLog2e / std::sqrt(static_cast<long double>(dim));
    const long double real = raw.exact * k_value * c_true;
    const uint64_t job_sig = constant_sig(scale.sig, c_sig);
    const long double constant_error = job_sig == 0 ? 0.0L : std::ldexp(1.0L, -32) + 0.5L / job_sig;
    const long double bound = dim * static_cast<long double>(raw.largest) * std::ldexp(1.0L, -15) * std::fabs(k_value) * c_true * 1.01L +
                              std::fabs(real) * (constant_error + std::ldexp(1.0L, -50)) + std::ldexp(1.0L, -25);
    const long double value = std::ldexp(static_cast<long double>(got.value), -24);
    if (got.value == kScoreTop || got.value == kScoreBottom) {
      ++saturated;
      check(got.value == kScoreTop ? real >= 65536 - bound : real <= -65536 + bound, "score real", "saturated %La", real);
    } else {
      check(std::fabs(value - real) <= bound, "score real", "score %La, real %La, bound %La", value, real, bound);
    }
  }
  check(saturated > 100 && specials > 100, "score random", "%d saturated, %d special", saturated, specials);
}

// PROBABILITY REFERENCE
uint32_t table_entry(uint32_t j) { return static_cast<uint32_t>(std::floor(std::ldexp(std::exp2(j / 64.0), 27) + 0.5)); }

rpa::Prob spec_probability(int64_t value, int32_t runmax) {
  rpa::Prob prob;
  prob.attended = true;
  const int64_t x = std::min<int64_t>(value - int64_t{runmax} * kScoreUnit, 0);
  if (x < -254 * kScoreUnit) return prob;
  const auto n = static_cast<int64_t>(std::floor(static_cast<long double>(x) / kScoreUnit));
  const auto f = static_cast<uint64_t>(x - n * kScoreUnit);
  const uint64_t j = f / 262144;
  const uint64_t r = f % 262144;
  const uint64_t h = r / 512;
  const uint64_t q = 134217728 + r * 11629080 / 2097152 + r * r * 15743 / (uint64_t{1} << 37) +
                     h * h * h * 227 / (uint64_t{1} << 30);
  prob.zero = false;
  prob.nexp = static_cast<uint32_t>(-n);
  prob.sig = static_cast<uint32_t>(std::min<uint64_t>(
      (table_entry(static_cast<uint32_t>(j)) * q + (uint64_t{1} << 30)) / (uint64_t{1} << 31), (1u << 24) - 1));
  return prob;
}

int32_t spec_ceiling(int64_t value) {
  const long double ceiling = std::ceil(static_cast<long double>(value) / kScoreUnit);
  return static_cast<int32_t>(std::clamp(ceiling, -32768.0L, 32767.0L));
}

double prob_value(const rpa::Prob &prob) {
  return prob.zero ? 0.0 : std::ldexp(prob.sig, -static_cast<int>(prob.nexp) - 23);
}

bool same_prob(const rpa::Prob &a, const rpa::Prob &b) {
  return a.zero == b.zero && a.attended == b.attended && a.nexp == b.nexp && a.sig == b.sig;
}

// 2^(x / 2^24) within the table and polynomial error
bool near_exponential(const rpa::Prob &prob, int64_t x) {
  const long double exact = std::exp2(static_cast<long double>(x) / kScoreUnit);
  return std::fabs(static_cast<long double>(prob_value(prob)) - exact) <= exact * std::ldexp(1.0L, -23);
}

rpa::Score finite_score(int64_t value) {
  rpa::Score score;
  score.value = value;
  return score;
}

rpa::Score flagged_score(bool poison) {
  rpa::Score score;
  (poison ? score.poison : score.neg_inf) = true;
  return score;
}

rpa::Score random_page_score(int32_t center) {
  const uint32_t kind = random_below(40);
  if (kind < 10) return flagged_score(false);
  if (kind == 10) return flagged_score(true);
  if (kind == 11) return finite_score(random_below(2) != 0 ? kScoreTop : kScoreBottom);
  if (kind == 12) {
    const int64_t edge = (int64_t{center} - 254) * kScoreUnit;
    return finite_score(edge + static_cast<int64_t>(random_below(5)) - 2);
  }
  if (kind == 13) {
    const int64_t top = (random_below(2) != 0 ? int64_t{32767} : int64_t{-32768}) * kScoreUnit;
    return finite_score(top + static_cast<int64_t>(random_below(1u << 26)) - (int64_t{1} << 25));
  }
  std::normal_distribution<double> normal(center, 1.0 + random_below(100));
  const int64_t value = std::llround(std::ldexp(normal(rng), 24)) + static_cast<int64_t>(random_below(1u << 12));
  return finite_score(std::clamp(value, kScoreBottom, kScoreTop));
}

void check_softmax() {
  // Ceiling
  const std::vector<std::pair<int64_t, int32_t>> ceilings = {
      {0, 0},
      {1, 1},
      {-1, 0},
      {kScoreUnit, 1},
      {kScoreUnit + 1, 2},
      {-kScoreUnit, -1},
      {-kScoreUnit - 1, -1},
      {-kScoreUnit + 1, 0},
      {32767 * kScoreUnit, 32767},
      {32767 * kScoreUnit + 1, 32767},
      {-32768 * kScoreUnit, -32768},
      {-32768 * kScoreUnit - 1, -32768},
      {-32769 * kScoreUnit, -32768},
      {kScoreTop, 32767},
      {kScoreBottom, -32768},
  };
  for (const auto &[value, expected] : ceilings) {
    check(rpa::score_ceiling(value) == expected && spec_ceiling(value) == expected, "softmax ceiling",
          "ceil(%lld) = %d, expected %d", static_cast<long long>(value), rpa::score_ceiling(value), expected);
  }

  // Worked page: X = 0, -1, j 5 r 12345, -254 * 2^24, one below it, j 40 r 200000, -7
  {
    rpa::Score page[16];
    for (auto &score : page) score = flagged_score(false);
    const int64_t values[7] = {0, -1, -kScoreUnit + (5 << 18) + 12345, -254 * kScoreUnit, -254 * kScoreUnit - 1,
                               -3 * kScoreUnit + (40 << 18) + 200000, -7};
    for (int t = 0; t < 7; ++t) page[t] = finite_score(values[t]);
    page[8] = flagged_score(true);
    const uint32_t nexp[7] = {0, 1, 1, 254, 0, 3, 1};
    const uint32_t sig[7] = {8388608, 16777215, 8859911, 8388608, 0, 13044343, 16777211};
    rpa::HeadState state;
    rpa::Prob probs[16];
    uint32_t shift = 7;
    bool fresh = false;
    rpa::softmax_page(state, page, probs, shift, fresh);
    bool same = fresh && shift == 0 && state.runmax == 0 && !state.empty && state.poison;
    for (int t = 0; t < 7; ++t) {
      same &= probs[t].attended && probs[t].zero == (t == 4) && probs[t].nexp == nexp[t] && probs[t].sig == sig[t];
      same &= same_prob(probs[t], spec_probability(values[t], 0));
    }
    for (int t = 7; t < 16; ++t) same &= !probs[t].attended && probs[t].zero;
    check(same, "softmax worked", "first page");

    // The running maximum jumps by 1024, so the shift saturates and the old sum vanishes
    for (auto &score : page) score = flagged_score(false);
    page[3] = finite_score(1024 * kScoreUnit);
    rpa::softmax_page(state, page, probs, shift, fresh);
    check(!fresh && shift == 511 && state.runmax == 1024 && state.sum == 0x3f800000u && probs[3].nexp == 0 &&
              probs[3].sig == 8388608,
          "softmax worked", "saturated shift %u, sum 0x%08x", shift, state.sum);
  }

  // Scores above the saturated running maximum give X > 0, which counts as X = 0
  {
    rpa::Score page[16];
    for (auto &score : page) score = flagged_score(false);
    page[0] = finite_score(kScoreTop);
    page[1] = finite_score(40000 * kScoreUnit + 5);
    page[2] = finite_score(32766 * kScoreUnit);
    rpa::HeadState state;
    rpa::Prob probs[16];
    uint32_t shift = 0;
    bool fresh = false;
    rpa::softmax_page(state, page, probs, shift, fresh);
    check(state.runmax == 32767 && probs[0].nexp == 0 && probs[0].sig == 8388608 && probs[1].nexp == 0 &&
              probs[1].sig == 8388608 && probs[2].nexp == 1 && probs[2].sig == 8388608,
          "softmax worked", "saturated running maximum");

    // A page whose maximum lies below -32768 - 254 underflows every token but still starts the head
    rpa::HeadState low;
    for (auto &score : page) score = flagged_score(false);
    page[5] = finite_score(kScoreBottom);
    rpa::softmax_page(low, page, probs, shift, fresh);
    check(fresh && !low.empty && low.runmax == -32768 && low.sum == 0 && probs[5].attended && probs[5].zero,
          "softmax worked", "page below the running maximum range");
  }

  // A page of masked and poisoned tokens leaves the state alone
  {
    rpa::Score page[16];
    for (uint32_t t = 0; t < 16; ++t) page[t] = flagged_score(t % 3 == 1);
    page[2].value = 5;  // ignored under a flag
    rpa::HeadState state;
    state.empty = false;
    state.runmax = 12;
    state.sum = 0x40000000u;
    rpa::Prob probs[16];
    uint32_t shift = 9;
    bool fresh = true;
    rpa::softmax_page(state, page, probs, shift, fresh);
    bool none = state.poison && !state.empty && state.runmax == 12 && state.sum == 0x40000000u && !fresh && shift == 0;
    for (const rpa::Prob &prob : probs) none &= !prob.attended && prob.zero;
    check(none, "softmax masked page", "state or probabilities changed");
  }

  // Every fraction f of X = -2^24 + f, against the formula and the exponential
  {
    rpa::Score page[16];
    page[0] = finite_score(0);
    long double worst = 0;
    uint32_t top_sig = 0;
    bool all_same = true;
    bool all_near = true;
    for (int64_t f = 0; f < kScoreUnit; f += 15) {
      for (int t = 1; t < 16; ++t) page[t] = finite_score(std::min<int64_t>(-kScoreUnit + f + t - 1, -1));
      rpa::HeadState state;
      rpa::Prob probs[16];
      uint32_t shift = 0;
      bool fresh = false;
      rpa::softmax_page(state, page, probs, shift, fresh);
      for (int t = 1; t < 16; ++t) {
        const int64_t x = page[t].value;
        all_same &= same_prob(probs[t], spec_probability(x, 0));
        all_near &= near_exponential(probs[t], x);
        const long double exact = std::exp2(static_cast<long double>(x) / kScoreUnit);
        worst = std::max(worst, std::fabs(static_cast<long double>(prob_value(probs[t])) - exact) / exact);
        top_sig = std::max(top_sig, probs[t].sig);
      }
    }
    check(all_same, "softmax fraction sweep", "probability differs from the formula");
    check(all_near, "softmax fraction sweep", "probability beyond 2^-23 of the exponential");
    check(top_sig == (1u << 24) - 1, "softmax fraction sweep", "largest significand %u", top_sig);
    std::printf("probability error against 2^(X / 2^24): at most 2^%.2f\n", static_cast<double>(std::log2(worst)));
  }

  // Random pages
  for (int i = 0; i < 100000; ++i) {
    rpa::HeadState state;
    state.empty = random_below(3) == 0;
    state.poison = random_below(10) == 0;
    state.runmax = static_cast<int32_t>(random_below(64)) - 32;
    if (random_below(20) == 0) state.runmax = random_below(2) != 0 ? 32767 : -32768;
    state.sum = as_bits(static_cast<float>(1.0 + random_below(1000) / 100.0));
    const rpa::HeadState before = state;

    const int32_t center = state.runmax + static_cast<int32_t>(random_below(40)) - 20;
    rpa::Score scores[16];
    for (auto &score : scores) score = random_page_score(center);

    rpa::Prob probs[16];
    uint32_t shift = 0;
    bool fresh = false;
    rpa::softmax_page(state, scores, probs, shift, fresh);

    // Poison and page maximum
    bool poison = before.poison;
    bool any = false;
    int64_t page_max = 0;
    for (const rpa::Score &score : scores) {
      poison |= score.poison;
      if (score.poison || score.neg_inf) continue;
      page_max = any ? std::max(page_max, score.value) : score.value;
      any = true;
    }
    check(state.poison == poison, "softmax poison", "poison bit");
    if (!any) {
      bool masked = !fresh && shift == 0 && state.empty == before.empty && state.runmax == before.runmax &&
                    state.sum == before.sum;
      for (const rpa::Prob &prob : probs) masked &= !prob.attended && prob.zero;
      check(masked, "softmax masked page", "state changed");
      continue;
    }

    // Running maximum
    const int32_t ceiling = spec_ceiling(page_max);
    const int32_t runmax = before.empty ? ceiling : std::max(before.runmax, ceiling);
    check(!state.empty && state.runmax == runmax && fresh == before.empty, "softmax running max",
          "runmax %d expected %d", state.runmax, runmax);
    check(shift == (before.empty ? 0u : static_cast<uint32_t>(std::min(runmax - before.runmax, 511))),
          "softmax shift", "shift %u", shift);

    // Probabilities
    double page_sum = 0.0;
    for (int t = 0; t < 16; ++t) {
      const rpa::Score &score = scores[t];
      const double got = prob_value(probs[t]);
      page_sum += got;
      if (score.poison || score.neg_inf) {
        check(!probs[t].attended && probs[t].zero, "softmax attended", "masked token %d attended", t);
        continue;
      }
      const rpa::Prob expected = spec_probability(score.value, runmax);
      const int64_t x = std::min<int64_t>(score.value - int64_t{runmax} * kScoreUnit, 0);
      check(same_prob(probs[t], expected), "softmax probability", "value %lld runmax %d: %u %u, expected %u %u",
            static_cast<long long>(score.value), runmax, probs[t].nexp, probs[t].sig, expected.nexp, expected.sig);
      check(expected.zero ? x < -254 * kScoreUnit : near_exponential(expected, x), "softmax exponential",
            "X %lld", static_cast<long long>(x));
    }
    const double previous = before.empty ? 0.0 : std::ldexp(as_float(before.sum), -static_cast<int>(shift));
    const double expected_sum = previous + page_sum;
    const double bound = page_sum * std::ldexp(1.0, -23) + expected_sum * std::ldexp(1.0, -22) + std::ldexp(1.0, -149);
    check(std::fabs(as_float(state.sum) - expected_sum) <= bound, "softmax sum", "sum %a expected %a",
          static_cast<double>(as_float(state.sum)), expected_sum);
  }
}

// BF16 VALUE HALVES
struct HalvesSum {
  uint32_t bits = 0;
  int64_t aligned = 0;  // S, zero when a special decides the sum
};

// Value partial of BF16 values in exact integers. With halves set, P * (M >> 4) and P * (M mod 16)
// are aligned apart, and otherwise P * M is aligned as one number.
HalvesSum bf16_partial_exact(const rpa::Prob probs[16], const uint16_t values[16], bool halves) {
  bool nan = false;
  bool plus_inf = false;
  bool minus_inf = false;
  bool live[16] = {};
  bool negative[16] = {};
  int64_t sig[16] = {};
  int exp[16] = {};
  int top = 0;
  bool any = false;

  // Lanes
  for (int t = 0; t < 16; ++t) {
    if (!probs[t].attended) continue;
    const int field = (values[t] >> 7) & 0xff;
    const int fraction = values[t] & 0x7f;
    negative[t] = (values[t] >> 15) != 0;
    if (field == 0xff) {
      if (fraction != 0) {
        nan = true;
      } else {
        (negative[t] ? minus_inf : plus_inf) = true;
      }
      continue;
    }
    sig[t] = field == 0 ? fraction : 128 + fraction;
    if (probs[t].zero || sig[t] == 0) continue;
    exp[t] = (field == 0 ? -133 : field - 134) - static_cast<int>(probs[t].nexp) - 23;
    top = any ? std::max(top, exp[t]) : exp[t];
    any = live[t] = true;
  }
  if (nan || (plus_inf && minus_inf)) return {kFp32Nan, 0};
  if (plus_inf) return {kPosInf, 0};
  if (minus_inf) return {kNegInf, 0};
  if (!any) return {0, 0};

  // Aligned sum with F = 4
  int64_t total = 0;
  for (int t = 0; t < 16; ++t) {
    if (!live[t]) continue;
    const int shift = top - exp[t];
    const auto cut = [shift](int64_t part) { return shift >= 40 ? 0 : (part << 4) >> shift; };
    const int64_t prob = probs[t].sig;
    const int64_t aligned =
        halves ? cut((prob * (sig[t] >> 4)) << 4) + cut(prob * (sig[t] & 15)) : cut(prob * sig[t]);
    total += negative[t] ? -aligned : aligned;
  }
  const uint64_t magnitude = static_cast<uint64_t>(total < 0 ? -total : total);
  return {big_round_fp32(big_from(magnitude, 0, total < 0), top - 4), total};
}

void check_value_partial() {
  uint64_t bf16_pages = 0;
  uint64_t carry_pages = 0;
  uint64_t rounding_pages = 0;
  for (int i = 0; i < 50000; ++i) {
    const Fmt fmt = random_below(2) != 0 ? Fmt::Fp8 : Fmt::Bf16;
    rpa::Prob probs[16];
    uint8_t bytes[16][2];
    uint16_t bf16_bits[16] = {};
    const uint8_t *elems[16];
    double exact = 0.0;
    double magnitude = 0.0;
    for (int t = 0; t < 16; ++t) {
      probs[t].zero = random_below(5) == 0;
      const bool underflowed = probs[t].zero && random_below(2) == 0;
      probs[t].attended = !probs[t].zero || underflowed;
      probs[t].nexp = random_below(20);
      probs[t].sig = (1u << 23) + random_below(1u << 23);
      std::normal_distribution<double> normal(0.0, 2.0);
      double value = 0.0;
      if (fmt == Fmt::Fp8) {
        bytes[t][0] = fp8_encode(normal(rng));
        if (!probs[t].attended && random_below(2) == 0) bytes[t][0] = 0x7f;
        value = (bytes[t][0] & 0x7f) == 0x7f ? 0.0 : fp8_value(bytes[t][0]);
      } else {
        const uint16_t bits = random_below(2) == 0 && !probs[t].attended ? 0x7fc1 : bf16_encode(normal(rng));
        bytes[t][0] = static_cast<uint8_t>(bits);
        bytes[t][1] = static_cast<uint8_t>(bits >> 8);
        bf16_bits[t] = bits;
        value = probs[t].zero ? 0.0 : as_float(uint32_t{bits} << 16);
      }
      elems[t] = bytes[t];
      exact += prob_value(probs[t]) * value;
      magnitude = std::max(magnitude, std::fabs(prob_value(probs[t]) * value));
    }
    const uint32_t got_bits = rpa::value_partial(probs, elems, fmt);
    const double got = as_float(got_bits);
    const double bound = 16 * magnitude * std::ldexp(1.0, -33) + std::ldexp(std::fabs(exact), -23) + 1e-40;
    check(std::fabs(got - exact) <= bound, "value partial", "got %a, exact %a", got, exact);

    // BF16 pages bit for bit, counting those where the halves rule drops a carry
    if (fmt == Fmt::Bf16) {
      const HalvesSum halves = bf16_partial_exact(probs, bf16_bits, true);
      const HalvesSum whole = bf16_partial_exact(probs, bf16_bits, false);
      check(got_bits == halves.bits, "value halves random", "page %d: 0x%08x, expected 0x%08x", i, got_bits,
            halves.bits);
      ++bf16_pages;
      if (halves.aligned != whole.aligned) ++carry_pages;
      if (halves.bits != whole.bits) ++rounding_pages;
    }
  }
  std::printf("value halves: %llu BF16 pages, %llu drop a carry, %llu of them change the FP32 result\n",
              static_cast<unsigned long long>(bf16_pages), static_cast<unsigned long long>(carry_pages),
              static_cast<unsigned long long>(rounding_pages));
  check(carry_pages > 0, "value halves random", "no page dropped a carry");
  check(rounding_pages > 0, "value halves random", "no dropped carry changed the FP32 result");

  rpa::Prob probs[16];
  uint8_t nan_byte = 0x7f;
  const uint8_t *elems[16];
  for (auto &elem : elems) elem = &nan_byte;
  check(rpa::value_partial(probs, elems, Fmt::Fp8) == 0, "value partial special", "zero probabilities mask NaN");
  probs[2].zero = false;
  probs[2].attended = true;
  probs[2].sig = 10240000;
  check(rpa::value_partial(probs, elems, Fmt::Fp8) == kFp32Nan, "value partial special", "NaN value");

  // A token that is not attended is a zero lane even with a probability
  probs[2].attended = false;
  check(rpa::value_partial(probs, elems, Fmt::Fp8) == 0, "value partial special", "unattended probability");
}

// Pages worked out in exact integers. Most cases put +1 and -1 in tokens 0 and 2, so the sum is
// the shifted token alone and a dropped carry shows in the FP32 result. A case marked as differing
// gives another result when P * M is aligned as one number.
void check_value_halves() {
  struct Token {
    bool attended;
    bool zero;
    uint32_t nexp;
    uint32_t sig;
    uint16_t value;
  };
  struct Case {
    const char *name;
    uint32_t expected;
    bool differs;
    std::vector<Token> tokens;
  };
  const Token one = {true, false, 0, 0x800000, 0x3f80};
  const Token minus_one = {true, false, 0, 0x800000, 0xbf80};
  const Token carry = {true, false, 0, 0xffffff, 0x39ff};  // shift 12, both halves drop bits
  const std::vector<Case> cases = {
      {"carry dropped", 0x3a7efffeu, true, {one, carry, minus_one}},
      {"carry dropped, negative value", 0xba7efffeu, true, {one, {true, false, 0, 0xffffff, 0xb9ff}, minus_one}},
      {"three carries dropped", 0x3b3f3ffeu, true, {one, carry, carry, carry, minus_one}},
      {"shift within F", 0x3e7effffu, false, {one, {true, false, 0, 0xffffff, 0x3dff}, minus_one}},
      {"bits dropped without carry", 0x3a2a0000u, false, {one, {true, false, 0, 0xaaaaab, 0x39ff}, minus_one}},
      {"high half only, shift 33", 0x2f800000u, true, {one, {true, false, 0, 0xaaaaaa, 0x2f7f}, minus_one}},
      {"high half only, shift 34", 0x2f000000u, true, {one, {true, false, 0, 0xc0c0c4, 0x2eff}, minus_one}},
      {"shift 33 without carry", 0x2fa00000u, false, {one, {true, false, 0, 0xaaaaab, 0x2f7f}, minus_one}},
      {"past the window, shift 36", 0x00000000u, false, {one, {true, false, 0, 0xaaaaaa, 0xadff}, minus_one}},
      {"subnormal value, low half only", 0x000001e0u, false,
       {{true, false, 0, 0x800000, 0x0010}, {true, false, 12, 0xffffff, 0x000f}, {true, false, 0, 0x800000, 0x8010}}},
      {"value without low half", 0x3a6fffffu, false, {one, {true, false, 0, 0xffffff, 0x39f0}, minus_one}},
      {"zero values", 0x087effffu, false,
       {{true, false, 0, 0x800000, 0x0000}, {true, false, 0, 0x800000, 0x8000}, {true, false, 100, 0xffffff, 0x39ff}}},
      {"underflowed finite values", 0x3a7efffeu, true,
       {one, carry, minus_one, {true, true, 0, 0, 0x7f7f}, {true, true, 0, 0, 0xff7f}}},
      {"underflowed infinity", kNegInf, false, {one, carry, minus_one, {true, true, 0, 0, 0xff80}}},
      {"NaN value", kFp32Nan, false, {one, carry, minus_one, {true, false, 0, 0x800000, 0xffc1}}},
      {"infinity not attended", 0x3a7efffeu, true, {one, carry, minus_one, {false, false, 0, 0x800000, 0x7f80}}},
  };

  for (const Case &test : cases) {
    rpa::Prob probs[16];
    uint16_t values[16];
    uint8_t bytes[16][2];
    const uint8_t *elems[16];

    // Tokens past the listed ones are not attended and hold a NaN
    for (size_t t = 0; t < 16; ++t) {
      values[t] = 0x7fc1;
      if (t < test.tokens.size()) {
        const Token &token = test.tokens[t];
        probs[t].attended = token.attended;
        probs[t].zero = token.zero;
        probs[t].nexp = token.nexp;
        probs[t].sig = token.sig;
        values[t] = token.value;
      }
      bytes[t][0] = static_cast<uint8_t>(values[t]);
      bytes[t][1] = static_cast<uint8_t>(values[t] >> 8);
      elems[t] = bytes[t];
    }

    const uint32_t got = rpa::value_partial(probs, elems, Fmt::Bf16);
    const HalvesSum halves = bf16_partial_exact(probs, values, true);
    const HalvesSum whole = bf16_partial_exact(probs, values, false);
    check(got == test.expected, "value halves directed", "%s: 0x%08x, expected 0x%08x", test.name, got,
          test.expected);
    check(halves.bits == test.expected, "value halves directed", "%s: exact sum gives 0x%08x", test.name,
          halves.bits);
    check((halves.aligned != whole.aligned) == test.differs && (halves.bits != whole.bits) == test.differs,
          "value halves directed", "%s: one alignment gives 0x%08x", test.name, whole.bits);
  }
}

// Attended tokens whose probability underflowed, against hand-worked sums. Token 0 has the
// probability 1 and value 1 in every case, so a finite result is exactly 1.
void check_underflow_rule() {
  struct Case {
    const char *name;
    Fmt fmt;
    uint16_t elems[3];   // values of tokens 1 to 3
    bool attended[3];
    uint32_t expected;
  };
  const uint32_t one = 0x3f800000u;
  const std::vector<Case> cases = {
      {"fp8 NaN", Fmt::Fp8, {0x7f, 0x38, 0x38}, {true, true, true}, kFp32Nan},
      {"fp8 negative NaN", Fmt::Fp8, {0x38, 0xff, 0x38}, {true, true, true}, kFp32Nan},
      {"fp8 NaN not attended", Fmt::Fp8, {0x7f, 0xff, 0x38}, {false, false, true}, one},
      {"fp8 finite", Fmt::Fp8, {0x7e, 0xfe, 0x01}, {true, true, true}, one},
      {"bf16 NaN", Fmt::Bf16, {0x3f80, 0xffc1, 0x0000}, {true, true, true}, kFp32Nan},
      {"bf16 plus infinity", Fmt::Bf16, {0x7f80, 0x3f80, 0x7f7f}, {true, true, true}, kPosInf},
      {"bf16 minus infinity", Fmt::Bf16, {0x0001, 0xff80, 0xff7f}, {true, true, true}, kNegInf},
      {"bf16 both infinities", Fmt::Bf16, {0x7f80, 0xff80, 0x3f80}, {true, true, true}, kFp32Nan},
      {"bf16 infinity not attended", Fmt::Bf16, {0x7f80, 0xff80, 0x7fc0}, {false, true, false}, kNegInf},
      {"bf16 nothing attended", Fmt::Bf16, {0x7f80, 0xff80, 0x7fc0}, {false, false, false}, one},
      {"bf16 zero and subnormal", Fmt::Bf16, {0x8000, 0x0001, 0x8001}, {true, true, true}, one},
  };
  for (const Case &test : cases) {
    rpa::Prob probs[16];
    uint8_t bytes[16][2] = {};
    const uint8_t *elems[16];
    probs[0].zero = false;
    probs[0].attended = true;
    probs[0].nexp = 0;
    probs[0].sig = 1u << 23;
    const uint16_t unit = test.fmt == Fmt::Fp8 ? 0x38 : 0x3f80;
    bytes[0][0] = static_cast<uint8_t>(unit);
    bytes[0][1] = static_cast<uint8_t>(unit >> 8);
    for (int t = 1; t <= 3; ++t) {
      probs[t].attended = test.attended[t - 1];
      bytes[t][0] = static_cast<uint8_t>(test.elems[t - 1]);
      bytes[t][1] = static_cast<uint8_t>(test.elems[t - 1] >> 8);
    }

    // Tokens 4 to 15 are masked and hold a NaN
    for (int t = 4; t < 16; ++t) {
      bytes[t][0] = test.fmt == Fmt::Fp8 ? 0x7f : 0xc0;
      bytes[t][1] = 0x7f;
    }
    for (int t = 0; t < 16; ++t) elems[t] = bytes[t];
    const uint32_t got = rpa::value_partial(probs, elems, test.fmt);
    check(got == test.expected, "value underflow rule", "%s: 0x%08x, expected 0x%08x", test.name, got,
          test.expected);
  }

  // Through the softmax: token 1 scores 300 below token 0 and underflows
  rpa::Score scores[16];
  for (rpa::Score &score : scores) score.neg_inf = true;
  scores[0] = finite_score(10 * kScoreUnit);
  scores[1] = finite_score(-290 * kScoreUnit);
  scores[2] = finite_score(-240 * kScoreUnit);
  rpa::HeadState state;
  rpa::Prob probs[16];
  uint32_t shift = 0;
  bool fresh = false;
  rpa::softmax_page(state, scores, probs, shift, fresh);
  check(probs[1].zero && probs[1].attended && !probs[2].zero && !probs[15].attended, "value underflow rule",
        "softmax bits of an underflowed token");
  uint8_t bytes[16][2] = {};
  const uint8_t *elems[16];
  for (int t = 0; t < 16; ++t) elems[t] = bytes[t];
  bytes[1][0] = 0xc5;
  bytes[1][1] = 0xff;
  check(rpa::value_partial(probs, elems, Fmt::Bf16) == kFp32Nan, "value underflow rule", "NaN after softmax");
  bytes[1][0] = 0x80;
  check(rpa::value_partial(probs, elems, Fmt::Bf16) == kNegInf, "value underflow rule", "infinity after softmax");
  bytes[1][1] = 0x3f;
  check(rpa::value_partial(probs, elems, Fmt::Bf16) == 0, "value underflow rule", "finite after softmax");
}

// DPI PACKING
void pack(std::vector<svBitVecVal> &vec, uint32_t lsb, uint32_t width, uint64_t value) {
  for (uint32_t i = 0; i < width; ++i) {
    if ((value >> i) & 1u) vec[(lsb + i) / 32] |= 1u << ((lsb + i) % 32);
  }
}

uint64_t unpack(const std::vector<svBitVecVal> &vec, uint32_t lsb, uint32_t width) {
  uint64_t value = 0;
  for (uint32_t i = 0; i < width; ++i) value |= uint64_t{(vec[(lsb + i) / 32] >> ((lsb + i) % 32)) & 1u} << i;
  return value;
}

void check_dpi() {
  for (int i = 0; i < 20000; ++i) {
    const uint32_t a = random_fp32();
    const uint32_t b = random_fp32();
    const uint32_t ka = random_below(512);
    const uint32_t kb = random_below(512);
    check(rpa_dpi_fp32_mul(a, b) == rpa::fp32_mul(a, b) && rpa_dpi_recip(a) == rpa::fp32_recip(a) &&
              rpa_dpi_scale_add(a, ka, b, kb) == rpa::fp32_scale_add(a, ka, b, kb) &&
              rpa_dpi_bf16_product(a, b) == rpa::bf16_from_product(a, b) &&
              rpa_dpi_bf16_weighted(a, b, ka) == rpa::bf16_weighted(a, b, ka),
          "dpi scalar", "operands 0x%08x 0x%08x", a, b);
  }

  // Score packing {poison, neg_inf, value}, worked
  {
    const auto dpi_score = [](const ScoreRows &rows, Fmt fmt, uint32_t dim, uint32_t k_scale) {
      std::vector<svBitVecVal> query(64, 0);
      std::vector<svBitVecVal> key(64, 0);
      for (uint32_t j = 0; j < dim; ++j) pack(query, 16 * j, 16, rows.query[j]);
      for (uint32_t j = 0; j < 2 * dim; ++j) pack(key, 8 * j, 8, rows.key[j]);
      std::vector<svBitVecVal> out(2, 0xffffffffu);
      rpa_dpi_score(query.data(), key.data(), fmt == Fmt::Fp8 ? 0 : 1, dim, k_scale, out.data());
      return unpack(out, 0, 43);
    };
    const ScoreRows one = score_rows(Fmt::Bf16, 64, {{0x3f80, 0x3f80}});
    const ScoreRows minus_one = score_rows(Fmt::Bf16, 64, {{0x3f80, 0xbf80}});
    const ScoreRows plus_inf = score_rows(Fmt::Bf16, 64, {{0x7f80, 0x3f80}});
    const ScoreRows bottom = score_rows(Fmt::Bf16, 128, {{0x7180, 0xf180}});
    const ScoreRows reduced = score_rows(Fmt::Fp8, 16, {{0x3f80, 0x38}});
    check(dpi_score(one, Fmt::Bf16, 64, 0x3f800000u) == 3025551, "dpi score", "positive value");
    check(dpi_score(minus_one, Fmt::Bf16, 64, 0x34800000u) == (uint64_t{1} << 41) - 1, "dpi score", "value -1");
    check(dpi_score(bottom, Fmt::Bf16, 128, 0x3f800000u) == uint64_t{1} << 40, "dpi score", "value -2^40");
    check(dpi_score(plus_inf, Fmt::Bf16, 64, 0x3f800000u) == uint64_t{1} << 42, "dpi score", "poison");
    check(dpi_score(plus_inf, Fmt::Bf16, 64, 0xbf800000u) == uint64_t{1} << 41, "dpi score", "neg_inf");
    check(dpi_score(reduced, Fmt::Fp8, 16, 0x3f800000u) == 6051102, "dpi score", "d 16");
  }

  for (int i = 0; i < 4000; ++i) {
    const uint32_t dims[4] = {16, 32, 64, 128};
    const uint32_t dim = dims[random_below(4)];
    const uint32_t fmt = random_below(2);
    std::vector<svBitVecVal> query(64, 0);
    std::vector<svBitVecVal> key(64, 0);
    std::vector<uint16_t> query_elems(128);
    std::vector<uint8_t> key_bytes(256);
    const int exponent = static_cast<int>(random_below(20)) - 10;
    for (uint32_t j = 0; j < 128; ++j) {
      query_elems[j] = bf16_encode(std::ldexp(static_cast<double>(random_u32()) - 2147483648.0, exponent - 31));
      pack(query, 16 * j, 16, query_elems[j]);
    }
    for (uint32_t j = 0; j < 256; ++j) {
      key_bytes[j] = static_cast<uint8_t>(random_below(0x7f) | (random_below(2) << 7));
      if (fmt == 1 && j % 2 == 1) key_bytes[j] = static_cast<uint8_t>(0x3c + random_below(8) + (random_below(2) << 7));
      pack(key, 8 * j, 8, key_bytes[j]);
    }
    const uint32_t k_scale = random_below(2) != 0 ? random_fp32() : random_scale(-10, 20) | random_below(2) << 31;
    const rpa::Score expected = rpa::score(query_elems.data(), key_bytes.data(), fmt == 0 ? Fmt::Fp8 : Fmt::Bf16,
                                           dim, rpa::score_constant(k_scale, dim));
    std::vector<svBitVecVal> out(2, random_u32());
    rpa_dpi_score(query.data(), key.data(), fmt, dim, k_scale, out.data());
    const uint64_t bits = unpack(out, 0, 43);
    const int64_t value = static_cast<int64_t>((bits & ((uint64_t{1} << 41) - 1)) ^ (uint64_t{1} << 40)) -
                          (int64_t{1} << 40);
    check(((bits >> 42) & 1) == expected.poison && ((bits >> 41) & 1) == expected.neg_inf && value == expected.value,
          "dpi score", "d %u fmt %u K_SCALE 0x%08x", dim, fmt, k_scale);
  }

  for (int i = 0; i < 20000; ++i) {
    rpa::HeadState state;
    state.empty = random_below(2) != 0;
    state.poison = random_below(8) == 0;
    state.runmax = static_cast<int32_t>(random_below(200)) - 100;
    state.sum = as_bits(static_cast<float>(1.0 + random_below(100)));
    rpa::Score scores[16];
    std::vector<svBitVecVal> packed_scores(22, 0);
    for (uint32_t t = 0; t < 16; ++t) {
      scores[t] = random_page_score(state.runmax);
      const uint64_t value = static_cast<uint64_t>(scores[t].value) & ((uint64_t{1} << 41) - 1);
      pack(packed_scores, 43 * t, 43,
           uint64_t{scores[t].poison} << 42 | uint64_t{scores[t].neg_inf} << 41 | value);
    }
    svBit empty = state.empty;
    svBit poison = state.poison;
    int runmax = state.runmax;
    unsigned int sum = state.sum;
    std::vector<svBitVecVal> packed_probs(16, 0xa5a5a5a5u);
    unsigned int shift = 99;
    svBit fresh = 1;
    rpa_dpi_softmax_page(&empty, &poison, &runmax, &sum, packed_scores.data(), packed_probs.data(), &shift, &fresh);

    // The attended export gives the same page and the attended bits
    svBit empty_att = state.empty;
    svBit poison_att = state.poison;
    int runmax_att = state.runmax;
    unsigned int sum_att = state.sum;
    std::vector<svBitVecVal> probs_att(16, 0x5a5a5a5au);
    svBitVecVal attended_bits = 0xffff0000u | random_below(65536);
    unsigned int shift_att = 77;
    svBit fresh_att = 0;
    rpa_dpi_softmax_page_attended(&empty_att, &poison_att, &runmax_att, &sum_att, packed_scores.data(),
                                  probs_att.data(), &attended_bits, &shift_att, &fresh_att);

    rpa::Prob probs[16];
    uint32_t expected_shift = 0;
    bool expected_fresh = false;
    rpa::softmax_page(state, scores, probs, expected_shift, expected_fresh);
    bool same = empty == state.empty && poison == state.poison && runmax == state.runmax && sum == state.sum &&
                shift == expected_shift && (fresh != 0) == expected_fresh;
    for (uint32_t t = 0; t < 16; ++t) {
      const uint64_t bits = unpack(packed_probs, 33 * t, 33);
      same &= ((bits >> 32) != 0) == probs[t].zero && ((bits >> 24) & 0xff) == probs[t].nexp &&
              (bits & 0xffffff) == probs[t].sig;
    }
    check(same, "dpi softmax", "page %d", i);
    bool same_attended = empty_att == empty && poison_att == poison && runmax_att == runmax && sum_att == sum &&
                         shift_att == shift && fresh_att == fresh && (attended_bits >> 16) == 0xffffu;
    for (uint32_t t = 0; t < 16; ++t) {
      same_attended &= unpack(probs_att, 33 * t, 33) == unpack(packed_probs, 33 * t, 33) &&
                       (((attended_bits >> t) & 1u) != 0) == probs[t].attended;
    }
    check(same_attended, "dpi softmax attended", "page %d", i);

    const uint32_t fmt = random_below(2);
    std::vector<svBitVecVal> values(8, 0);
    uint8_t value_bytes[16][2];
    const uint8_t *value_elems[16];
    for (uint32_t t = 0; t < 16; ++t) {
      const uint32_t elem = fmt == 0 ? random_below(256) : random_below(65536);
      value_bytes[t][0] = static_cast<uint8_t>(elem);
      value_bytes[t][1] = static_cast<uint8_t>(elem >> 8);
      value_elems[t] = value_bytes[t];
      pack(values, 16 * t, 16, elem);
    }
    check(rpa_dpi_value_partial_attended(packed_probs.data(), &attended_bits, values.data(), fmt) ==
              rpa::value_partial(probs, value_elems, fmt == 0 ? Fmt::Fp8 : Fmt::Bf16),
          "dpi value partial", "page %d", i);

    // Without attended bits a zero probability is a token that is not attended
    rpa::Prob plain[16];
    for (uint32_t t = 0; t < 16; ++t) {
      plain[t] = probs[t];
      plain[t].attended = !probs[t].zero;
    }
    check(rpa_dpi_value_partial(packed_probs.data(), values.data(), fmt) ==
              rpa::value_partial(plain, value_elems, fmt == 0 ? Fmt::Fp8 : Fmt::Bf16),
          "dpi value partial", "page %d without attended bits", i);
  }

  for (int i = 0; i < 20000; ++i) {
    std::vector<svBitVecVal> sign(1, 0), sig(16, 0), exp(6, 0), nan(1, 0), inf(1, 0);
    rpa::Lane lanes[16];
    const int top = static_cast<int>(random_below(4000)) - 2000;
    for (uint32_t lane = 0; lane < 16; ++lane) {
      lanes[lane].sign = random_below(2) != 0;
      lanes[lane].nan = random_below(200) == 0;
      lanes[lane].inf = random_below(200) == 0;
      lanes[lane].sig = random_u32();
      lanes[lane].exp = std::clamp(top - static_cast<int>(random_below(40)), -2048, 2047);
      pack(sign, lane, 1, lanes[lane].sign);
      pack(nan, lane, 1, lanes[lane].nan);
      pack(inf, lane, 1, lanes[lane].inf);
      pack(sig, 32 * lane, 32, lanes[lane].sig);
      pack(exp, 12 * lane, 12, static_cast<uint32_t>(lanes[lane].exp) & 0xfffu);
    }
    const uint32_t frac = random_below(2) != 0 ? 4 : 15;
    check(rpa_dpi_align_sum16(sign.data(), sig.data(), exp.data(), nan.data(), inf.data(), frac) ==
              rpa::align_sum(lanes, 16, frac),
          "dpi align sum", "set %d", i);
  }
}

// SPARSE MEMORY
// Bytes never written read as a fixed hash of their address, NaN codes included, so a job that
// uses a byte it should not read sees noise.
class Memory {
 public:
  void write(uint64_t addr, const uint8_t *bytes, size_t len) {
    for (size_t i = 0; i < len; ++i) {
      const uint64_t at = (addr + i) & kAddrMask;
      page(at)[at & 4095] = bytes[i];
    }
  }
  void write(uint64_t addr, const std::vector<uint8_t> &bytes) { write(addr, bytes.data(), bytes.size()); }
  void write32(uint64_t addr, uint32_t value) {
    const uint8_t bytes[4] = {static_cast<uint8_t>(value), static_cast<uint8_t>(value >> 8),
                              static_cast<uint8_t>(value >> 16), static_cast<uint8_t>(value >> 24)};
    write(addr, bytes, 4);
  }
  void read(uint64_t addr, uint8_t *dst, size_t len) const {
    for (size_t i = 0; i < len; ++i) {
      const uint64_t at = (addr + i) & kAddrMask;
      const auto found = pages_.find(at >> 12);
      dst[i] = found == pages_.end() ? noise(at) : found->second[at & 4095];
    }
  }
  std::vector<uint8_t> read(uint64_t addr, size_t len) const {
    std::vector<uint8_t> bytes(len);
    read(addr, bytes.data(), len);
    return bytes;
  }

 private:
  static uint8_t noise(uint64_t addr) {
    uint64_t mixed = (addr + 0x9e3779b97f4a7c15ull) * 0xbf58476d1ce4e5b9ull;
    mixed ^= mixed >> 31;
    return static_cast<uint8_t>(mixed | ((mixed >> 8) % 7 == 0 ? 0x7f : 0));
  }
  std::vector<uint8_t> &page(uint64_t addr) {
    auto &bytes = pages_[addr >> 12];
    if (bytes.empty()) {
      bytes.resize(4096);
      for (uint64_t i = 0; i < 4096; ++i) bytes[i] = noise((addr & ~uint64_t{4095}) + i);
    }
    return bytes;
  }
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
};

// Runs a job and checks that every byte the model used lies inside a listed burst.
JobResult run_checked(const Descriptor &desc, const Memory &memory, const std::string &name) {
  std::vector<std::pair<uint64_t, size_t>> fetched;
  const rpa::MemRead reader = [&](uint64_t addr, uint8_t *dst, size_t len) {
    fetched.push_back({addr, len});
    memory.read(addr, dst, len);
  };
  JobResult result = rpa::run_job(desc, reader);

  std::unordered_set<uint64_t> beats;
  bool shape_ok = true;
  for (const Burst &burst : result.reads) {
    shape_ok &= burst.beats >= 1 && burst.beats <= 8 && burst.addr % 32 == 0 && burst.addr <= kAddrMask &&
                burst.addr % 256 + 32 * burst.beats <= 256;
    for (uint32_t beat = 0; beat < burst.beats; ++beat) beats.insert(burst.addr + 32 * beat);
  }
  check(shape_ok, "read shape", "%s: burst out of shape", name.c_str());
  bool covered = true;
  for (const auto &[addr, len] : fetched) {
    for (uint64_t at = addr & ~uint64_t{31}; at < addr + len; at += 32) covered &= beats.count(at & kAddrMask) != 0;
  }
  check(covered, "read coverage", "%s: model used bytes outside its read list", name.c_str());
  return result;
}

// JOB GENERATION
struct JobData {
  Fmt fmt = Fmt::Fp8;
  uint32_t dim = 64;
  uint32_t heads = 1;
  uint32_t k_scale = 0x3f800000u;
  uint32_t v_scale = 0x3f800000u;
  uint32_t tok_begin = 0;
  uint32_t tok_end = 0;
  uint32_t win_begin = 0;
  std::vector<uint8_t> query;
  std::map<uint32_t, std::vector<uint8_t>> keys;    // attended token to row bytes
  std::map<uint32_t, std::vector<uint8_t>> values;

  uint32_t elem_bytes() const { return fmt == Fmt::Fp8 ? 1 : 2; }
  uint32_t row_bytes() const { return dim * elem_bytes(); }
  uint32_t first() const { return std::max(tok_begin, win_begin); }
};

struct Placement {
  uint64_t bt_addr = 0;
  uint64_t k_base = 0;
  uint64_t v_base = 0;
  uint32_t page_stride = 0;
  uint64_t q_addr = 0;
  uint64_t out_addr = 0;
  std::map<uint32_t, uint32_t> physical;  // logical page to physical page
};

std::vector<uint8_t> random_row(Fmt fmt, uint32_t dim, double mean, double sigma) {
  std::normal_distribution<double> normal(mean, sigma);
  std::vector<uint8_t> row;
  for (uint32_t j = 0; j < dim; ++j) {
    if (fmt == Fmt::Fp8) {
      row.push_back(fp8_encode(normal(rng)));
    } else {
      const uint16_t bits = bf16_encode(normal(rng));
      row.push_back(static_cast<uint8_t>(bits));
      row.push_back(static_cast<uint8_t>(bits >> 8));
    }
  }
  return row;
}

JobData random_job(uint32_t tokens) {
  JobData job;
  job.fmt = random_below(2) != 0 ? Fmt::Fp8 : Fmt::Bf16;
  job.dim = random_below(2) != 0 ? 64 : 128;
  job.heads = 1 + random_below(8);
  job.tok_begin = random_below(2) != 0 ? random_below(40) : random_below(5000);
  job.tok_end = job.tok_begin + tokens;
  if (random_below(3) == 0) job.win_begin = job.tok_begin + random_below(tokens);
  if (random_below(6) == 0) job.tok_begin = job.tok_begin >= 100 ? job.tok_begin - 100 : 0;

  // Score spread from nearly flat to sharply peaked
  const double score_sigma = std::ldexp(1.0, static_cast<int>(random_below(7)) - 3);
  const double key_sigma = job.fmt == Fmt::Fp8 ? std::ldexp(1.0, static_cast<int>(random_below(6))) : 1.0;
  job.k_scale = as_bits(static_cast<float>(score_sigma / key_sigma * (0.75 + random_below(512) / 1024.0)));
  job.v_scale = random_scale(-6, 6);
  const double value_mean = random_below(3) == 0 ? 0.5 : 0.0;
  const double value_sigma = job.fmt == Fmt::Fp8 ? std::ldexp(1.0, static_cast<int>(random_below(5))) : 1.0;

  std::normal_distribution<double> normal(0.0, 1.0);
  for (uint32_t i = 0; i < job.heads * job.dim; ++i) {
    const uint16_t bits = bf16_encode(normal(rng));
    job.query.push_back(static_cast<uint8_t>(bits));
    job.query.push_back(static_cast<uint8_t>(bits >> 8));
  }
  for (uint32_t t = job.first(); t < job.tok_end; ++t) {
    job.keys[t] = random_row(job.fmt, job.dim, 0.0, key_sigma);
    job.values[t] = random_row(job.fmt, job.dim, value_mean * value_sigma, value_sigma);
  }
  return job;
}

uint64_t random_addr(uint64_t align) { return (rng() & kAddrMask) / align * align; }

Placement random_placement(const JobData &job) {
  Placement place;
  const uint32_t page_bytes = 16 * job.row_bytes();
  place.page_stride = page_bytes + 256 * random_below(4);
  const uint64_t region = uint64_t{1} << 37;
  const uint64_t base = random_addr(256);
  place.k_base = base;
  place.v_base = (base + region) & kAddrMask;
  place.bt_addr = (base + 2 * region) & kAddrMask;
  place.q_addr = (base + 3 * region + 128 * random_below(2)) & kAddrMask;
  place.out_addr = (base + 4 * region + 256 * random_below(4)) & kAddrMask;

  if (job.first() < job.tok_end) {
    std::vector<uint32_t> used;
    for (uint32_t page = job.first() / 16; page <= (job.tok_end - 1) / 16; ++page) {
      uint32_t physical = random_below(4096);
      if (!used.empty() && random_below(10) == 0) physical = used[random_below(static_cast<uint32_t>(used.size()))];
      used.push_back(physical);
      place.physical[page] = physical;
    }
  }
  return place;
}

// Moves a placement so that the block table or the query wraps past 2^40, and the page numbers
// are near 2^32 so that n * PAGE_STRIDE overflows 40 bits and lands below the bases.
Placement wrapped_placement(const Placement &original, bool table_wraps) {
  Placement place = original;
  place.k_base = uint64_t{1} << 20;
  place.v_base = uint64_t{1} << 21;
  place.bt_addr = table_wraps ? kAddrMask + 1 - 512 : uint64_t{1} << 22;
  place.q_addr = table_wraps ? (uint64_t{1} << 22) + 128 : kAddrMask + 1 - 128;
  place.out_addr = uint64_t{1} << 23;
  std::map<uint32_t, uint32_t> renamed;
  for (auto &[page, physical] : place.physical) {
    if (renamed.count(physical) == 0) {
      const auto next = static_cast<uint32_t>(renamed.size());
      renamed[physical] = 0xffffffffu - next;
    }
    physical = renamed[physical];
  }
  return place;
}

Descriptor place_job(Memory &memory, const JobData &job, const Placement &place, rpa::Op op) {
  Descriptor desc;
  desc.cfg = static_cast<uint32_t>(op) | static_cast<uint32_t>(job.fmt) << 4 | job.dim << 8 | job.heads << 16;
  desc.tok_begin = job.tok_begin;
  desc.tok_end = job.tok_end;
  desc.win_begin = job.win_begin;
  desc.bt_addr = place.bt_addr;
  desc.k_base = place.k_base;
  desc.v_base = place.v_base;
  desc.page_stride = place.page_stride;
  desc.k_scale = job.k_scale;
  desc.v_scale = job.v_scale;
  desc.q_addr = place.q_addr;
  desc.out_addr = place.out_addr;

  memory.write(place.q_addr, job.query);
  for (const auto &[page, physical] : place.physical) memory.write32(place.bt_addr + 4 * uint64_t{page}, physical);
  for (const auto &[token, row] : job.keys) {
    const uint64_t offset = uint64_t{place.physical.at(token / 16)} * place.page_stride + (token % 16) * job.row_bytes();
    memory.write(place.k_base + offset, row);
    memory.write(place.v_base + offset, job.values.at(token));
  }
  return desc;
}

// Rows as the job finds them in memory (two logical pages can share one physical page).
std::vector<uint8_t> attended_rows(const Memory &memory, const JobData &job, const Placement &place, bool values) {
  std::vector<uint8_t> rows;
  for (uint32_t t = job.first(); t < job.tok_end; ++t) {
    const uint64_t offset = uint64_t{place.physical.at(t / 16)} * place.page_stride + (t % 16) * job.row_bytes();
    const std::vector<uint8_t> row = memory.read((values ? place.v_base : place.k_base) + offset, job.row_bytes());
    rows.insert(rows.end(), row.begin(), row.end());
  }
  return rows;
}

std::string hex(const std::vector<uint8_t> &bytes) {
  static const char digits[] = "0123456789abcdef";
  std::string text;
  text.reserve(2 * bytes.size());
  for (const uint8_t byte : bytes) {
    text.push_back(digits[byte >> 4]);
    text.push_back(digits[byte & 15]);
  }
  return text;
}

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

void write_record(std::ofstream &out, const std::string &name, const JobData &job, const std::vector<uint8_t> &keys,
                  const std::vector<uint8_t> &values, const std::vector<uint8_t> &output) {
  out << "{\"name\": \"" << name << "\", \"fmt\": \"" << (job.fmt == Fmt::Fp8 ? "fp8" : "bf16")
      << "\", \"d\": " << job.dim << ", \"g\": " << job.heads << ", \"k_scale\": \"" << hex32(job.k_scale)
      << "\", \"v_scale\": \"" << hex32(job.v_scale) << "\", \"query\": \"" << hex(job.query)
      << "\", \"keys\": \"" << hex(keys) << "\", \"values\": \"" << hex(values) << "\", \"out\": \""
      << hex(output) << "\"}\n";
}

// DIRECTED JOB CHECKS
Descriptor valid_descriptor(rpa::Op op) {
  Descriptor desc;
  desc.cfg = static_cast<uint32_t>(op) | 1u << 4 | 128u << 8 | 4u << 16;
  desc.tok_begin = 10;
  desc.tok_end = 20;
  desc.bt_addr = 0x1000;
  desc.k_base = 0x100000;
  desc.v_base = 0x200000;
  desc.page_stride = 0x1000;
  desc.q_addr = 0x3080;
  desc.out_addr = op == rpa::Op::AttnPartial ? 0x4100 : 0x4080;
  desc.part_addr = 0x5000;
  desc.part_count = 3;
  desc.part_stride = 0x1100;
  return desc;
}

void check_descriptors() {
  using rpa::Op;
  for (const Op op : {Op::AttnNorm, Op::AttnPartial, Op::Merge}) {
    const bool attention = op != Op::Merge;
    const Descriptor base = valid_descriptor(op);
    check(rpa::descriptor_ok(base), "descriptor", "valid base op %d refused", static_cast<int>(op));

    struct Mutation {
      const char *name;
      void (*apply)(Descriptor &);
      bool fails;
    };
    const std::vector<Mutation> mutations = {
        {"op 3", [](Descriptor &d) { d.cfg |= 3u; }, true},
        {"fmt 2", [](Descriptor &d) { d.cfg = (d.cfg & ~0x30u) | 0x20u; }, true},
        {"fmt 3", [](Descriptor &d) { d.cfg |= 0x30u; }, true},
        {"fmt 0", [](Descriptor &d) { d.cfg &= ~0x30u; }, false},
        {"d 96", [](Descriptor &d) { d.cfg = (d.cfg & ~0xff00u) | 96u << 8; }, true},
        {"d 64", [](Descriptor &d) { d.cfg = (d.cfg & ~0xff00u) | 64u << 8; }, false},
        {"G 0", [](Descriptor &d) { d.cfg &= ~0xf0000u; }, true},
        {"G 9", [](Descriptor &d) { d.cfg = (d.cfg & ~0xf0000u) | 9u << 16; }, true},
        {"G 8", [](Descriptor &d) { d.cfg = (d.cfg & ~0xf0000u) | 8u << 16; }, false},
        {"irq", [](Descriptor &d) { d.cfg |= 1u << 24; }, false},
        {"end below begin", [](Descriptor &d) { d.tok_end = 9; }, attention},
        {"empty range", [](Descriptor &d) { d.tok_end = 10; }, false},
        {"bt 128", [](Descriptor &d) { d.bt_addr += 128; }, attention},
        {"k base 64", [](Descriptor &d) { d.k_base += 64; }, attention},
        {"v base 32", [](Descriptor &d) { d.v_base += 32; }, attention},
        {"stride 128", [](Descriptor &d) { d.page_stride += 128; }, attention},
        {"q 64", [](Descriptor &d) { d.q_addr += 64; }, attention},
        {"out 64", [](Descriptor &d) { d.out_addr += 64; }, true},
        {"out 128", [](Descriptor &d) { d.out_addr = 0x4080; }, op == Op::AttnPartial},
        {"count 0", [](Descriptor &d) { d.part_count = 0; }, !attention},
        {"count 17", [](Descriptor &d) { d.part_count = 17; }, !attention},
        {"count 16", [](Descriptor &d) { d.part_count = 16; }, false},
        {"part addr 128", [](Descriptor &d) { d.part_addr += 128; }, !attention},
        {"part stride 64", [](Descriptor &d) { d.part_stride += 64; }, !attention},
    };
    for (const Mutation &mutation : mutations) {
      Descriptor desc = base;
      mutation.apply(desc);
      check(rpa::descriptor_ok(desc) != mutation.fails, "descriptor", "op %d, %s", static_cast<int>(op),
            mutation.name);
      if (mutation.fails) {
        Memory memory;
        const JobResult result = rpa::run_job(desc, [&](uint64_t addr, uint8_t *dst, size_t len) {
          memory.read(addr, dst, len);
        });
        check(result.err == rpa::Err::Desc && result.reads.empty() && result.out_bytes.empty(), "descriptor",
              "op %d, %s: error job touched memory", static_cast<int>(op), mutation.name);
      }
    }
  }
}

bool same_reads(const std::vector<Burst> &got, const std::vector<Burst> &expected) {
  if (got.size() != expected.size()) return false;
  for (size_t i = 0; i < got.size(); ++i) {
    if (got[i].addr != expected[i].addr || got[i].beats != expected[i].beats) return false;
  }
  return true;
}

void check_read_lists() {
  // Attention over pages 63 and 64, which sit in two table blocks
  Memory memory;
  Descriptor desc;
  desc.cfg = 0u | 0u << 4 | 64u << 8 | 2u << 16;
  desc.tok_begin = 1020;
  desc.tok_end = 1030;
  desc.bt_addr = 0x10000;
  desc.k_base = 0x100000;
  desc.v_base = 0x200000;
  desc.page_stride = 0x1000;
  desc.k_scale = 0x3f800000u;
  desc.v_scale = 0x3f800000u;
  desc.q_addr = 0x20080;
  desc.out_addr = 0x30000;
  memory.write32(0x10000 + 4 * 63, 5);
  memory.write32(0x10000 + 4 * 64, 9);
  const std::vector<Burst> attention = {{0x10000, 8},  {0x20080, 4},  {0x20100, 4},  {0x105300, 8},
                                        {0x205300, 8}, {0x10100, 8},  {0x109000, 8}, {0x109100, 8},
                                        {0x209000, 8}, {0x209100, 8}};
  check(same_reads(run_checked(desc, memory, "read list").reads, attention), "read list", "attention bursts");

  // Window trims the first page, and BF16 d = 128 rows are a whole piece each
  desc.cfg = 1u | 1u << 4 | 128u << 8 | 1u << 16;
  desc.tok_begin = 0;
  desc.win_begin = 1021;
  desc.tok_end = 1023;
  desc.out_addr = 0x30100;
  const std::vector<Burst> windowed = {{0x10000, 8}, {0x20080, 4}, {0x20100, 4},
                                       {0x105d00, 8}, {0x105e00, 8}, {0x205d00, 8}, {0x205e00, 8}};
  check(same_reads(run_checked(desc, memory, "read list").reads, windowed), "read list", "windowed bursts");

  // An empty range reads the query only
  desc.win_begin = 2000;
  const JobResult empty = run_checked(desc, memory, "read list");
  check(same_reads(empty.reads, {{0x20080, 4}, {0x20100, 4}}), "read list", "empty job bursts");

  // Merge headers come before the bodies
  Descriptor merge;
  merge.cfg = 2u | 64u << 8 | 1u << 16;
  merge.out_addr = 0x50080;
  merge.part_addr = 0x40000;
  merge.part_count = 2;
  merge.part_stride = 0x1000;
  const std::vector<Burst> merged = {{0x40000, 2}, {0x41000, 2}, {0x40100, 8}, {0x41100, 8}};
  check(same_reads(run_checked(merge, memory, "read list").reads, merged), "read list", "merge bursts");
}

void check_special_jobs() {
  Memory memory;
  JobData job;
  job.fmt = Fmt::Bf16;
  job.dim = 64;
  job.heads = 3;
  job.tok_begin = 5;
  job.tok_end = 40;
  job.v_scale = 0x40000000u;
  std::normal_distribution<double> normal(0.0, 1.0);
  for (uint32_t i = 0; i < job.heads * job.dim; ++i) {
    const uint16_t bits = bf16_encode(normal(rng));
    job.query.push_back(static_cast<uint8_t>(bits));
    job.query.push_back(static_cast<uint8_t>(bits >> 8));
  }
  for (uint32_t t = job.first(); t < job.tok_end; ++t) {
    job.keys[t] = random_row(job.fmt, job.dim, 0.0, 1.0);
    job.values[t] = random_row(job.fmt, job.dim, 0.0, 1.0);
  }

  // A NaN query element of head 1 poisons that head only
  job.query[2 * (1 * job.dim + 7) + 1] = 0x7f;
  job.query[2 * (1 * job.dim + 7)] = 0xc1;
  const Placement place = random_placement(job);
  Descriptor desc = place_job(memory, job, place, rpa::Op::AttnNorm);
  JobResult result = run_checked(desc, memory, "poison");
  bool head1_nan = true;
  bool others_finite = true;
  for (uint32_t h = 0; h < job.heads; ++h) {
    for (uint32_t j = 0; j < job.dim; ++j) {
      const uint16_t bits = static_cast<uint16_t>(result.out_bytes[2 * (h * job.dim + j)] |
                                                  result.out_bytes[2 * (h * job.dim + j) + 1] << 8);
      if (h == 1) head1_nan &= bits == 0x7fc0;
      if (h != 1) others_finite &= (bits & 0x7f80) != 0x7f80;
    }
  }
  check(head1_nan && others_finite && result.nan_seen, "special jobs", "poisoned head");

  desc.cfg = (desc.cfg & ~3u) | 1u;
  desc.out_addr = (desc.out_addr + 255) / 256 * 256;
  result = run_checked(desc, memory, "poison partial");
  const auto word = [&](size_t offset) {
    return uint32_t{result.out_bytes[offset]} | uint32_t{result.out_bytes[offset + 1]} << 8 |
           uint32_t{result.out_bytes[offset + 2]} << 16 | uint32_t{result.out_bytes[offset + 3]} << 24;
  };
  check(result.out_bytes.size() == 256 + 4 * job.heads * job.dim, "special jobs", "partial size");
  check(word(4) == kFp32Nan && word(36) == kFp32Nan && word(256 + 4 * job.dim) == kFp32Nan && result.nan_seen,
        "special jobs", "poisoned partial head");
  check(word(0) != kFp32Nan && word(32) != kFp32Nan && !fp32_is_zero(word(32)), "special jobs", "clean partial head");
  bool unused_heads = true;
  for (uint32_t h = job.heads; h < 8; ++h) unused_heads &= word(4 * h) == kNegInf && word(32 + 4 * h) == 0;
  for (uint32_t offset = 64; offset < 256; offset += 4) unused_heads &= word(offset) == 0;
  check(unused_heads, "special jobs", "partial header beyond G");

  // Empty range
  desc.win_begin = desc.tok_end;
  result = run_checked(desc, memory, "empty partial");
  bool empty_ok = !result.nan_seen;
  for (uint32_t h = 0; h < 8; ++h) empty_ok &= word(4 * h) == kNegInf && word(32 + 4 * h) == 0;
  for (size_t offset = 256; offset < result.out_bytes.size(); offset += 4) empty_ok &= word(offset) == 0;
  check(empty_ok, "special jobs", "empty partial record");
  desc.cfg &= ~3u;
  result = run_checked(desc, memory, "empty normalized");
  check(std::all_of(result.out_bytes.begin(), result.out_bytes.end(), [](uint8_t b) { return b == 0; }) &&
            result.out_bytes.size() == 2 * job.heads * job.dim,
        "special jobs", "empty normalized output");

  // A NaN value row of an attended token reaches every head
  Memory nan_memory;
  job.query[2 * (1 * job.dim + 7) + 1] = 0x3f;
  job.values[20][2 * 9] = 0xc0;
  job.values[20][2 * 9 + 1] = 0xff;
  desc = place_job(nan_memory, job, place, rpa::Op::AttnNorm);
  result = run_checked(desc, nan_memory, "NaN value");
  bool column_nan = true;
  for (uint32_t h = 0; h < job.heads; ++h)
    column_nan &= result.out_bytes[2 * (h * job.dim + 9)] == 0xc0 && result.out_bytes[2 * (h * job.dim + 9) + 1] == 0x7f;
  check(column_nan && result.nan_seen, "special jobs", "NaN value element");
}

// RANDOM JOBS
std::vector<uint8_t> merged_output(Memory &memory, const JobData &job, const Placement &place, uint32_t parts,
                                   const std::string &name) {
  std::vector<uint32_t> split = {job.first(), job.tok_end};
  for (uint32_t i = 1; i < parts; ++i) split.push_back(job.first() + random_below(job.tok_end - job.first() + 1));
  std::sort(split.begin(), split.end());

  const uint64_t part_addr = (place.out_addr + (uint64_t{1} << 36)) & kAddrMask & ~uint64_t{255};
  const uint32_t part_stride = (256 + 4 * job.heads * job.dim) + 256 * random_below(3);
  for (uint32_t i = 0; i < parts; ++i) {
    JobData part = job;
    part.tok_begin = split[i];
    part.tok_end = split[i + 1];
    Placement part_place = place;
    part_place.out_addr = (part_addr + uint64_t{i} * part_stride) & kAddrMask;
    Descriptor desc = place_job(memory, part, part_place, rpa::Op::AttnPartial);
    const JobResult partial = run_checked(desc, memory, name + "-part");
    check(partial.err == rpa::Err::None, "random jobs", "%s: partial job refused", name.c_str());
    memory.write(partial.out_addr, partial.out_bytes);
  }

  Descriptor merge;
  merge.cfg = 2u | static_cast<uint32_t>(job.fmt) << 4 | job.dim << 8 | job.heads << 16;
  merge.out_addr = (place.out_addr + 128) & kAddrMask;
  merge.part_addr = part_addr;
  merge.part_count = parts;
  merge.part_stride = part_stride;
  const JobResult result = run_checked(merge, memory, name + "-merge");
  check(result.err == rpa::Err::None && result.out_bytes.size() == 2 * job.heads * job.dim, "random jobs",
        "%s: merge refused", name.c_str());
  return result.out_bytes;
}

// Two tokens whose values cancel. Their keys differ by one BF16 ulp, so the output lies
// 2^-12 to 2^-10 of the value scale from zero.
void write_cancelling_jobs(std::ofstream &out) {
  for (const uint32_t k_scale : {0x3e800000u, 0x3fc23055u}) {
    JobData job;
    job.fmt = Fmt::Bf16;
    job.dim = 64;
    job.heads = 1;
    job.tok_end = 2;
    job.k_scale = k_scale;
    job.query.assign(2 * job.dim, 0);
    job.query[1] = 0x3f;
    job.query[0] = 0x80;
    for (uint32_t t = 0; t < 2; ++t) {
      job.keys[t].assign(2 * job.dim, 0);
      job.values[t].assign(2 * job.dim, 0);
      job.keys[t][0] = t == 0 ? 0x80 : 0x81;
      job.keys[t][1] = 0x3f;
      job.values[t][0] = 0x80;
      job.values[t][1] = t == 0 ? 0x3f : 0xbf;
    }
    Memory memory;
    const Placement place = random_placement(job);
    const Descriptor desc = place_job(memory, job, place, rpa::Op::AttnNorm);
    const JobResult result = run_checked(desc, memory, "cancel");
    write_record(out, "cancel-" + hex32(k_scale), job, attended_rows(memory, job, place, false),
                 attended_rows(memory, job, place, true), result.out_bytes);
  }
}

// One token scores far above the rest, so the other tokens of its page and of later pages
// underflow. Their NaN and infinite values must still reach the output, and the NaN rows of the
// masked tail of the last page must not. A score gap of 2,000 also underflows the float64
// weights of the accuracy check.
void write_underflow_jobs(std::ofstream &out) {
  struct Gap {
    const char *name;
    double score;
  };
  for (const Gap gap : {Gap{"underflow-gap400", 400.0}, Gap{"underflow-gap2000", 2000.0}}) {
    JobData job;
    job.fmt = Fmt::Bf16;
    job.dim = 64;
    job.heads = 2;
    job.tok_end = 40;
    job.k_scale = as_bits(static_cast<float>(gap.score / (64 * 512.0 * M_LOG2E / 8)));
    job.v_scale = 0x3fc00000u;
    for (uint32_t h = 0; h < job.heads; ++h) {
      for (uint32_t j = 0; j < job.dim; ++j) {
        job.query.push_back(0x80);
        job.query.push_back(h == 0 ? 0x3f : 0x3e);
      }
    }
    for (uint32_t t = 0; t < job.tok_end; ++t) {
      job.keys[t] = random_row(job.fmt, job.dim, 0.0, 1.0);
      job.values[t] = random_row(job.fmt, job.dim, 0.0, 1.0);
    }
    for (uint32_t j = 0; j < job.dim; ++j) {
      job.keys[5][2 * j] = 0x00;
      job.keys[5][2 * j + 1] = 0x44;
    }
    const auto set_value = [&](uint32_t token, uint32_t elem, uint16_t bits) {
      job.values[token][2 * elem] = static_cast<uint8_t>(bits);
      job.values[token][2 * elem + 1] = static_cast<uint8_t>(bits >> 8);
    };
    set_value(20, 3, 0xffc3);
    set_value(7, 4, 0x7f80);
    set_value(9, 5, 0xff80);
    set_value(11, 6, 0x7f80);
    set_value(12, 6, 0xff80);

    Memory memory;
    const Placement place = random_placement(job);
    Descriptor desc = place_job(memory, job, place, rpa::Op::AttnNorm);
    const std::vector<uint8_t> nan_row(job.row_bytes(), 0x7f);
    for (uint32_t t = 40; t < 48; ++t) {
      const uint64_t offset = uint64_t{place.physical.at(t / 16)} * place.page_stride + (t % 16) * job.row_bytes();
      memory.write(place.k_base + offset, nan_row);
      memory.write(place.v_base + offset, nan_row);
    }
    const JobResult result = run_checked(desc, memory, gap.name);
    bool pattern = result.nan_seen && result.out_bytes.size() == 2 * job.heads * job.dim;
    for (uint32_t h = 0; pattern && h < job.heads; ++h) {
      for (uint32_t j = 0; j < job.dim; ++j) {
        const size_t at = 2 * (h * job.dim + j);
        const uint16_t bits = static_cast<uint16_t>(result.out_bytes[at] | result.out_bytes[at + 1] << 8);
        if (j == 3 || j == 6) {
          pattern &= bits == 0x7fc0;
        } else if (j == 4) {
          pattern &= bits == 0x7f80;
        } else if (j == 5) {
          pattern &= bits == 0xff80;
        } else {
          pattern &= (bits & 0x7f80) != 0x7f80;
        }
      }
    }
    check(pattern, "underflow jobs", "%s: NaN and infinity pattern", gap.name);
    write_record(out, gap.name, job, attended_rows(memory, job, place, false), attended_rows(memory, job, place, true),
                 result.out_bytes);

    // The partial record carries the same pattern in FP32
    desc.cfg = (desc.cfg & ~3u) | 1u;
    desc.out_addr = (desc.out_addr + 255) / 256 * 256;
    const JobResult partial = run_checked(desc, memory, std::string(gap.name) + "-partial");
    const auto word = [&](size_t at) {
      return uint32_t{partial.out_bytes[at]} | uint32_t{partial.out_bytes[at + 1]} << 8 |
             uint32_t{partial.out_bytes[at + 2]} << 16 | uint32_t{partial.out_bytes[at + 3]} << 24;
    };
    const auto body = [&](uint32_t h, uint32_t j) { return word(256 + 4 * (h * job.dim + j)); };
    bool record = partial.nan_seen && partial.out_bytes.size() == 256 + 4 * job.heads * job.dim;
    for (uint32_t h = 0; record && h < job.heads; ++h) {
      record &= body(h, 3) == kFp32Nan && body(h, 4) == kPosInf && body(h, 5) == kNegInf && body(h, 6) == kFp32Nan;
      record &= !fp32_is_nan(word(4 * h)) && !fp32_is_nan(word(32 + 4 * h)) && !fp32_is_zero(word(32 + 4 * h));
    }
    check(record, "underflow jobs", "%s: partial record", gap.name);
  }

  // FP8: a NaN in every element of an underflowed token poisons every output of the head
  JobData job;
  job.fmt = Fmt::Fp8;
  job.dim = 128;
  job.heads = 1;
  job.tok_begin = 3;
  job.tok_end = 37;
  job.k_scale = as_bits(static_cast<float>(500.0 / (128 * 448.0 * M_LOG2E / std::sqrt(128.0))));
  for (uint32_t j = 0; j < job.dim; ++j) {
    job.query.push_back(0x80);
    job.query.push_back(0x3f);
  }
  for (uint32_t t = job.first(); t < job.tok_end; ++t) {
    job.keys[t] = random_row(job.fmt, job.dim, 0.0, 0.5);
    job.values[t] = random_row(job.fmt, job.dim, 0.0, 4.0);
  }
  job.keys[18].assign(job.dim, 0x7e);
  job.values[30].assign(job.dim, 0xff);
  Memory memory;
  const Placement place = random_placement(job);
  const Descriptor desc = place_job(memory, job, place, rpa::Op::AttnNorm);
  const JobResult result = run_checked(desc, memory, "underflow-fp8-nan");
  bool all_nan = result.nan_seen;
  for (size_t at = 0; at < result.out_bytes.size(); at += 2)
    all_nan &= result.out_bytes[at] == 0xc0 && result.out_bytes[at + 1] == 0x7f;
  check(all_nan, "underflow jobs", "FP8 NaN in an underflowed token");
  write_record(out, "underflow-fp8-nan", job, attended_rows(memory, job, place, false),
               attended_rows(memory, job, place, true), result.out_bytes);
}

void run_random_jobs(const std::string &path) {
  std::ofstream out(path);
  if (!check(out.good(), "random jobs", "cannot write %s", path.c_str())) return;
  write_cancelling_jobs(out);
  write_underflow_jobs(out);

  JobData empty = random_job(1);
  empty.win_begin = empty.tok_end;
  empty.keys.clear();
  empty.values.clear();
  Memory empty_memory;
  const Placement empty_place = random_placement(empty);
  const JobResult empty_result =
      run_checked(place_job(empty_memory, empty, empty_place, rpa::Op::AttnNorm), empty_memory, "empty");
  write_record(out, "empty", empty, {}, {}, empty_result.out_bytes);

  constexpr int kJobs = 160;
  for (int index = 0; index < kJobs; ++index) {
    const uint32_t tokens = index % 8 == 0 ? 1 + random_below(16) : 1 + random_below(300);
    const JobData job = random_job(tokens);
    const std::string name = "job" + std::to_string(index);

    Memory memory;
    const Placement place = random_placement(job);
    const Descriptor desc = place_job(memory, job, place, rpa::Op::AttnNorm);
    const JobResult result = run_checked(desc, memory, name);
    check(result.err == rpa::Err::None && result.out_bytes.size() == 2 * job.heads * job.dim, "random jobs",
          "%s: bad result", name.c_str());
    const std::vector<uint8_t> keys = attended_rows(memory, job, place, false);
    const std::vector<uint8_t> values = attended_rows(memory, job, place, true);
    write_record(out, name, job, keys, values, result.out_bytes);

    // The same job placed elsewhere, across the top of the address space, gives the same bytes
    if (index % 4 == 1) {
      Memory moved;
      const Placement wrapped = wrapped_placement(place, index % 8 == 1);
      const Descriptor moved_desc = place_job(moved, job, wrapped, rpa::Op::AttnNorm);
      check(attended_rows(moved, job, wrapped, false) == keys && attended_rows(moved, job, wrapped, true) == values,
            "placement", "%s: moved rows differ", name.c_str());
      check(run_checked(moved_desc, moved, name + "-moved").out_bytes == result.out_bytes, "placement",
            "%s: output depends on placement", name.c_str());
    }

    if (index % 3 == 0) {
      const uint32_t parts = 1 + random_below(6);
      write_record(out, name + "-merge" + std::to_string(parts), job, keys, values,
                   merged_output(memory, job, place, parts, name));
    }
  }
  check(out.good(), "random jobs", "write to %s failed", path.c_str());
}

}  // namespace

int main(int argc, char **argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: %s JOBS.jsonl\n", argv[0]);
    return 2;
  }
  std::fesetround(FE_TONEAREST);

  check_decoders();
  check_fp32_ops();
  check_bf16_product();
  check_bf16_weighted();
  check_exp2_table();
  check_ceiling();
  check_align_sum();
  check_score();
  check_softmax();
  check_value_partial();
  check_value_halves();
  check_underflow_rule();
  check_descriptors();
  check_read_lists();
  check_special_jobs();
  check_dpi();
  run_random_jobs(argv[1]);

  for (const auto &[group, count] : tally.failures) std::printf("group %s: %llu failed\n", group.c_str(), static_cast<unsigned long long>(count));
  std::printf("model self-test: %llu passed, %llu failed\n", static_cast<unsigned long long>(tally.passed),
              static_cast<unsigned long long>(tally.failed));
  return tally.failed == 0 ? 0 : 1;
}
