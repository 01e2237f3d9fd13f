#include "rpa_model.h"

#include <algorithm>
#include <array>

namespace rpa {
namespace {

using u128 = unsigned __int128;
using i128 = __int128;

// CONSTANTS
constexpr uint32_t kFp32Nan = 0x7fc00000u;
constexpr uint32_t kFp32One = 0x3f800000u;
constexpr uint32_t kFp32PosInf = 0x7f800000u;
constexpr uint32_t kFp32NegInf = 0xff800000u;
constexpr uint16_t kBf16Nan = 0x7fc0u;
constexpr uint64_t kScaleSig64 = 0xb8aa3b29u;   // log2(e) / 8 * 2^34
constexpr uint64_t kScaleSig128 = 0x8293edecu;  // log2(e) / sqrt(128) * 2^34
constexpr int32_t kScaleExp = -34;
constexpr uint64_t kAddrMask = (uint64_t{1} << 40) - 1;
constexpr uint32_t kPageTokens = 16;
constexpr uint32_t kMaxHeads = 8;
constexpr uint32_t kShiftMax = 511;
constexpr int32_t kRunMaxMin = -32768;
constexpr int32_t kRunMaxMax = 32767;
constexpr uint32_t kScoreFrac = 15;
constexpr uint32_t kPageFrac = 4;
constexpr int64_t kScoreMax = (int64_t{1} << (kScoreWidth - 1)) - 1;
constexpr int64_t kScoreMin = -(int64_t{1} << (kScoreWidth - 1));
constexpr int kRemainderBits = 18;
constexpr int kTableFracBits = 27;
constexpr int32_t kProbExpOffset = kProbSigBits - 1;
constexpr uint64_t kProbSigMax = (uint64_t{1} << kProbSigBits) - 1;
constexpr int kExpMin = 254;
constexpr uint32_t kBlockBytes = 256;
constexpr uint32_t kBeatBytes = 32;
constexpr uint32_t kHeaderReadBytes = 64;
constexpr uint32_t kHeaderBytes = 256;

// FP32 FIELDS
struct Fp32 {
  bool sign = false;
  bool nan = false;
  bool inf = false;
  uint32_t sig = 0;
  int32_t exp = 0;
};

Fp32 unpack(uint32_t bits) {
  Fp32 value;
  value.sign = (bits >> 31) != 0;
  const uint32_t field = (bits >> 23) & 0xffu;
  const uint32_t fraction = bits & 0x7fffffu;
  if (field == 0xffu) {
    value.nan = fraction != 0;
    value.inf = fraction == 0;
  } else if (field == 0) {
    value.sig = fraction;
    value.exp = -149;
  } else {
    value.sig = fraction | (1u << 23);
    value.exp = static_cast<int32_t>(field) - 150;
  }
  return value;
}

bool is_nan(uint32_t bits) { return (bits & 0x7f800000u) == 0x7f800000u && (bits & 0x7fffffu) != 0; }

bool is_bf16_nan(uint16_t bits) { return (bits & 0x7f80u) == 0x7f80u && (bits & 0x7fu) != 0; }

uint32_t infinity(bool sign) { return sign ? kFp32NegInf : kFp32PosInf; }

int msb_index(u128 value) {
  const auto high = static_cast<uint64_t>(value >> 64);
  if (high != 0) return 127 - __builtin_clzll(high);
  return 63 - __builtin_clzll(static_cast<uint64_t>(value));
}

// ROUNDING
// Rounds (-1)^sign * magnitude * 2^exp by RNE to a binary format with 8 exponent bits and
// fraction_bits fraction bits (23 for FP32, 7 for BF16). A nonzero value that rounds to zero
// keeps its sign, and only an exact zero gives +0.
uint32_t round_binary(bool sign, u128 magnitude, int exp, int fraction_bits) {
  if (magnitude == 0) return 0;

  const int quantum_min = -126 - fraction_bits;
  const int msb = msb_index(magnitude);
  int quantum = std::max(exp + msb - fraction_bits, quantum_min);
  u128 sig = 0;
  if (quantum <= exp) {
    sig = magnitude << (exp - quantum);
  } else {
    const int drop = quantum - exp;
    if (drop <= msb + 1) {
      sig = drop >= 128 ? 0 : magnitude >> drop;
      const u128 rest = drop >= 128 ? magnitude : magnitude & ((u128{1} << drop) - 1);
      const u128 half = u128{1} << (drop - 1);
      if (rest > half || (rest == half && (sig & 1) != 0)) sig += 1;
    }
  }

  if ((sig >> (fraction_bits + 1)) != 0) {
    sig >>= 1;
    quantum += 1;
  }

  const uint32_t sign_bit = static_cast<uint32_t>(sign) << (fraction_bits + 8);
  const u128 hidden = u128{1} << fraction_bits;
  if (sig < hidden) return sign_bit | static_cast<uint32_t>(sig);
  const int biased = quantum - quantum_min + 1;
  if (biased >= 255) return sign_bit | (0xffu << fraction_bits);
  return sign_bit | (static_cast<uint32_t>(biased) << fraction_bits) |
         static_cast<uint32_t>(sig - hidden);
}

uint32_t round_fp32(bool sign, u128 magnitude, int exp) { return round_binary(sign, magnitude, exp, 23); }

uint32_t round_signed_fp32(i128 value, int exp) {
  if (value < 0) return round_fp32(true, static_cast<u128>(-value), exp);
  return round_fp32(false, static_cast<u128>(value), exp);
}

// SMALL UNSIGNED BIGNUM
using Big = std::vector<uint32_t>;

Big big_multiply(const Big &a, const Big &b) {
  Big product(a.size() + b.size(), 0);
  for (size_t i = 0; i < a.size(); ++i) {
    uint64_t carry = 0;
    for (size_t k = 0; k < b.size(); ++k) {
      const uint64_t term = uint64_t{a[i]} * b[k] + product[i + k] + carry;
      product[i + k] = static_cast<uint32_t>(term);
      carry = term >> 32;
    }
    product[i + b.size()] = static_cast<uint32_t>(carry);
  }
  while (!product.empty() && product.back() == 0) product.pop_back();
  return product;
}

Big big_power_of_two(uint32_t exponent) {
  Big value(exponent / 32 + 1, 0);
  value.back() = 1u << (exponent % 32);
  return value;
}

int big_compare(const Big &a, const Big &b) {
  if (a.size() != b.size()) return a.size() < b.size() ? -1 : 1;
  for (size_t i = a.size(); i-- > 0;) {
    if (a[i] != b[i]) return a[i] < b[i] ? -1 : 1;
  }
  return 0;
}

// T[j] is the largest k with k - 1/2 <= 2^(27 + j/64), found by comparing (2k - 1)^64 with
// 2^(64 * 28 + j). An odd number is never a power of two, so no entry is a tie.
uint32_t exp2_search(uint32_t j) {
  const Big limit = big_power_of_two(64 * (kTableFracBits + 1) + j);
  uint32_t low = 1u << kTableFracBits;
  uint32_t high = 1u << (kTableFracBits + 1);
  while (high - low > 1) {
    const uint32_t middle = low + (high - low) / 2;
    Big power{2 * middle - 1};
    for (int square = 0; square < 6; ++square) power = big_multiply(power, power);
    if (big_compare(power, limit) <= 0) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return low;
}

const std::array<uint32_t, 64> &exp2_table() {
  static const std::array<uint32_t, 64> table = [] {
    std::array<uint32_t, 64> entries{};
    for (uint32_t j = 0; j < 64; ++j) entries[j] = exp2_search(j);
    return entries;
  }();
  return table;
}

// EXACT CONVERSIONS
// (-1)^negative * magnitude * 2^shift rounded to the nearest integer, ties up, saturated to the
// score range
int64_t round_saturated(bool negative, u128 magnitude, int64_t shift) {
  if (magnitude == 0) return 0;
  const u128 limit = u128{1} << (kScoreWidth - 1);
  if (shift >= 0) {
    if (shift >= kScoreWidth || (magnitude << shift) >= limit) return negative ? kScoreMin : kScoreMax;
    const auto whole = static_cast<int64_t>(magnitude << shift);
    return negative ? -whole : whole;
  }

  // A positive half rounds up and a negative one toward zero
  const int64_t drop = -shift;
  const u128 whole = drop >= 128 ? 0 : magnitude >> drop;
  const bool half = drop <= 128 && ((magnitude >> (drop - 1)) & 1) != 0;
  const bool below = drop > 128 || (drop > 1 && (magnitude & ((u128{1} << (drop - 1)) - 1)) != 0);
  if (!negative) {
    const u128 up = whole + (half ? 1 : 0);
    return up > static_cast<u128>(kScoreMax) ? kScoreMax : static_cast<int64_t>(up);
  }
  const u128 down = whole + (half && below ? 1 : 0);
  return down >= limit ? kScoreMin : -static_cast<int64_t>(down);
}

uint32_t fp32_from_int(int32_t value) {
  if (value < 0) return round_fp32(true, static_cast<u128>(-static_cast<int64_t>(value)), 0);
  return round_fp32(false, static_cast<u128>(value), 0);
}

// LANE ALIGNMENT
// Aligned sum before its rounding: NaN, an infinity, or the finite part sum * 2^exp.
struct ExactSum {
  bool nan = false;
  bool inf = false;
  bool sign = false;  // sign of the infinity
  i128 sum = 0;       // S
  int32_t exp = 0;    // Emax - F
};

// A lane with a low part aligns sig - low and low apart, and each part drops its own
// shifted-out bits. Without low parts every lane is aligned as one number.
ExactSum align_exact(const Lane *lanes, const uint32_t *low_parts, size_t count, uint32_t frac) {
  ExactSum result;
  bool plus_inf = false;
  bool minus_inf = false;
  bool any_finite = false;
  int32_t exp_max = 0;
  for (size_t i = 0; i < count; ++i) {
    const Lane &lane = lanes[i];
    result.nan |= lane.nan;
    if (lane.nan) continue;
    if (lane.inf) {
      (lane.sign ? minus_inf : plus_inf) = true;
      continue;
    }
    if (lane.sig == 0) continue;
    exp_max = any_finite ? std::max(exp_max, lane.exp) : lane.exp;
    any_finite = true;
  }
  result.nan |= plus_inf && minus_inf;
  result.inf = !result.nan && (plus_inf || minus_inf);
  result.sign = minus_inf;
  if (result.nan || result.inf || !any_finite) return result;

  for (size_t i = 0; i < count; ++i) {
    const Lane &lane = lanes[i];
    if (lane.nan || lane.inf || lane.sig == 0) continue;
    const int64_t shift = int64_t{exp_max} - lane.exp;
    const auto align = [&](uint32_t part) { return shift >= 96 ? u128{0} : (u128{part} << frac) >> shift; };
    const uint32_t low = low_parts == nullptr ? 0 : low_parts[i];
    const u128 aligned = align(lane.sig - low) + align(low);
    result.sum += lane.sign ? -static_cast<i128>(aligned) : static_cast<i128>(aligned);
  }
  result.exp = exp_max - static_cast<int32_t>(frac);
  return result;
}

uint32_t align_parts(const Lane *lanes, const uint32_t *low_parts, size_t count, uint32_t frac) {
  const ExactSum total = align_exact(lanes, low_parts, count, frac);
  if (total.nan) return kFp32Nan;
  if (total.inf) return infinity(total.sign);
  return round_signed_fp32(total.sum, total.exp);
}

// MEMORY ACCESS
std::vector<uint8_t> fetch(const MemRead &mem, uint64_t addr, size_t len) {
  std::vector<uint8_t> bytes(len);
  size_t done = 0;
  while (done < len) {
    const uint64_t at = (addr + done) & kAddrMask;
    const size_t piece = static_cast<size_t>(std::min<uint64_t>(len - done, kAddrMask + 1 - at));
    mem(at, bytes.data() + done, piece);
    done += piece;
  }
  return bytes;
}

uint32_t load32(const uint8_t *bytes) {
  return uint32_t{bytes[0]} | uint32_t{bytes[1]} << 8 | uint32_t{bytes[2]} << 16 |
         uint32_t{bytes[3]} << 24;
}

uint16_t load16(const uint8_t *bytes) {
  return static_cast<uint16_t>(bytes[0] | bytes[1] << 8);
}

void store32(std::vector<uint8_t> &bytes, size_t offset, uint32_t value) {
  for (int i = 0; i < 4; ++i) bytes[offset + i] = static_cast<uint8_t>(value >> (8 * i));
}

void store16(std::vector<uint8_t> &bytes, size_t offset, uint16_t value) {
  bytes[offset] = static_cast<uint8_t>(value);
  bytes[offset + 1] = static_cast<uint8_t>(value >> 8);
}

// Splits a byte range into bursts of up to 8 beats that end at 256-byte boundaries.
void add_bursts(std::vector<Burst> &reads, uint64_t addr, uint64_t bytes) {
  uint64_t at = addr & kAddrMask;
  while (bytes > 0) {
    const uint64_t piece = std::min<uint64_t>(bytes, kBlockBytes - at % kBlockBytes);
    reads.push_back({at, static_cast<uint32_t>(piece / kBeatBytes)});
    at = (at + piece) & kAddrMask;
    bytes -= piece;
  }
}

// OUTPUT ELEMENT
uint16_t normalized_element(bool poisoned, bool zero, uint32_t acc, uint32_t scale, uint32_t recip) {
  if (poisoned) return kBf16Nan;
  if (zero) return 0;
  return bf16_weighted(acc, scale, recip);
}

// ATTENTION JOB
void run_attention(const Descriptor &desc, const MemRead &mem, JobResult &result) {
  const uint32_t dim = desc.head_dim();
  const uint32_t heads = desc.heads();
  const Fmt fmt = static_cast<Fmt>(desc.fmt_field());
  const uint32_t elem_bytes = fmt == Fmt::Fp8 ? 1 : 2;
  const uint32_t row_bytes = dim * elem_bytes;
  const uint64_t first_token = std::max(desc.tok_begin, desc.win_begin);
  const uint64_t end_token = desc.tok_end;
  const bool any_token = first_token < end_token;
  const uint64_t bt_addr = desc.bt_addr & kAddrMask;
  const uint64_t q_addr = desc.q_addr & kAddrMask;

  // Query
  const uint64_t first_page = first_token / kPageTokens;
  const uint64_t last_page = any_token ? (end_token - 1) / kPageTokens : 0;
  uint64_t table_block = first_page / (kBlockBytes / 4);
  if (any_token) add_bursts(result.reads, bt_addr + table_block * kBlockBytes, kBlockBytes);
  add_bursts(result.reads, q_addr, 2 * heads * dim);
  const std::vector<uint8_t> query_bytes = fetch(mem, q_addr, 2 * heads * dim);
  std::vector<uint16_t> query(heads * dim);
  for (size_t i = 0; i < query.size(); ++i) query[i] = load16(&query_bytes[2 * i]);

  // Head state
  const ScoreConstant constant = score_constant(desc.k_scale, dim);
  std::vector<HeadState> state(heads);
  std::vector<uint32_t> acc(heads * dim, 0);

  // Pages
  for (uint64_t page = first_page; any_token && page <= last_page; ++page) {
    const uint64_t block = page / (kBlockBytes / 4);
    if (block != table_block) {
      table_block = block;
      add_bursts(result.reads, bt_addr + block * kBlockBytes, kBlockBytes);
    }
    const uint32_t physical = load32(fetch(mem, bt_addr + 4 * page, 4).data());
    const uint64_t page_offset = uint64_t{physical} * desc.page_stride;
    const uint64_t k_page = (desc.k_base + page_offset) & kAddrMask;
    const uint64_t v_page = (desc.v_base + page_offset) & kAddrMask;

    const uint64_t page_token = page * kPageTokens;
    const uint32_t row_first = static_cast<uint32_t>(std::max(first_token, page_token) - page_token);
    const uint32_t row_last =
        static_cast<uint32_t>(std::min(end_token - 1, page_token + kPageTokens - 1) - page_token);
    const uint32_t piece_first = row_first * row_bytes / kBlockBytes;
    const uint32_t piece_last = (row_last * row_bytes + row_bytes - 1) / kBlockBytes;
    for (uint32_t piece = piece_first; piece <= piece_last; ++piece)
      add_bursts(result.reads, k_page + piece * kBlockBytes, kBlockBytes);
    for (uint32_t piece = piece_first; piece <= piece_last; ++piece)
      add_bursts(result.reads, v_page + piece * kBlockBytes, kBlockBytes);

    const size_t span = (row_last - row_first + 1) * row_bytes;
    const std::vector<uint8_t> keys = fetch(mem, k_page + row_first * row_bytes, span);
    const std::vector<uint8_t> values = fetch(mem, v_page + row_first * row_bytes, span);

    for (uint32_t head = 0; head < heads; ++head) {
      Score scores[kPageTokens];
      for (uint32_t row = 0; row < kPageTokens; ++row) {
        scores[row].neg_inf = true;
        if (row < row_first || row > row_last) continue;
        scores[row] = score(&query[head * dim], &keys[(row - row_first) * row_bytes], fmt, dim, constant);
      }

      const bool was_empty = state[head].empty;
      Prob probs[kPageTokens];
      uint32_t shift = 0;
      bool fresh = false;
      softmax_page(state[head], scores, probs, shift, fresh);
      if (was_empty && !fresh) continue;

      for (uint32_t elem = 0; elem < dim; ++elem) {
        const uint8_t *value_elems[kPageTokens];
        for (uint32_t row = 0; row < kPageTokens; ++row) {
          // Rows outside the attended range carry zero probability, so any byte serves.
          const uint32_t held = std::clamp(row, row_first, row_last) - row_first;
          value_elems[row] = &values[held * row_bytes + elem * elem_bytes];
        }
        const uint32_t partial = value_partial(probs, value_elems, fmt);
        uint32_t &slot = acc[head * dim + elem];
        slot = fresh ? partial : fp32_scale_add(slot, shift, partial, 0);
      }
    }
  }

  // Output
  bool nan_seen = false;
  if (desc.op() == Op::AttnNorm) {
    result.out_bytes.assign(2 * heads * dim, 0);
    for (uint32_t head = 0; head < heads; ++head) {
      const HeadState &head_state = state[head];
      const bool zero = head_state.empty || head_state.sum == 0;
      const uint32_t recip = fp32_recip(head_state.sum);
      for (uint32_t elem = 0; elem < dim; ++elem) {
        const uint16_t out =
            normalized_element(head_state.poison, zero, acc[head * dim + elem], desc.v_scale, recip);
        nan_seen |= is_bf16_nan(out);
        store16(result.out_bytes, 2 * (head * dim + elem), out);
      }
    }
  } else {
    result.out_bytes.assign(kHeaderBytes + 4 * heads * dim, 0);
    for (uint32_t head = 0; head < kMaxHeads; ++head) {
      uint32_t m_bits = kFp32NegInf;
      uint32_t l_bits = 0;
      if (head < heads && state[head].poison) {
        m_bits = kFp32Nan;
        l_bits = kFp32Nan;
      } else if (head < heads && !state[head].empty) {
        m_bits = fp32_from_int(state[head].runmax);
        l_bits = state[head].sum;
      }
      nan_seen |= is_nan(m_bits) || is_nan(l_bits);
      store32(result.out_bytes, 4 * head, m_bits);
      store32(result.out_bytes, 32 + 4 * head, l_bits);
    }
    for (uint32_t head = 0; head < heads; ++head) {
      for (uint32_t elem = 0; elem < dim; ++elem) {
        uint32_t body = 0;
        if (state[head].poison) {
          body = kFp32Nan;
        } else if (!state[head].empty) {
          body = fp32_mul(acc[head * dim + elem], desc.v_scale);
        }
        nan_seen |= is_nan(body);
        store32(result.out_bytes, kHeaderBytes + 4 * (head * dim + elem), body);
      }
    }
  }
  result.nan_seen = nan_seen;
}

// MERGE JOB
void run_merge(const Descriptor &desc, const MemRead &mem, JobResult &result) {
  const uint32_t dim = desc.head_dim();
  const uint32_t heads = desc.heads();
  const uint32_t count = desc.part_count & 0x1fu;
  const uint64_t body_bytes = 4 * heads * dim;

  std::vector<uint64_t> record_addr(count);
  for (uint32_t i = 0; i < count; ++i)
    record_addr[i] = ((desc.part_addr & kAddrMask) + uint64_t{i} * desc.part_stride) & kAddrMask;
  for (uint32_t i = 0; i < count; ++i) add_bursts(result.reads, record_addr[i], kHeaderReadBytes);
  for (uint32_t i = 0; i < count; ++i) add_bursts(result.reads, record_addr[i] + kHeaderBytes, body_bytes);

  std::vector<std::vector<uint8_t>> header(count);
  std::vector<std::vector<uint8_t>> body(count);
  for (uint32_t i = 0; i < count; ++i) {
    header[i] = fetch(mem, record_addr[i], kHeaderReadBytes);
    body[i] = fetch(mem, record_addr[i] + kHeaderBytes, body_bytes);
  }

  bool nan_seen = false;
  result.out_bytes.assign(2 * heads * dim, 0);
  for (uint32_t head = 0; head < heads; ++head) {
    bool poisoned = false;
    std::vector<uint32_t> contributors;
    std::vector<int32_t> ceiling(count, 0);
    int32_t merged_max = kRunMaxMin;
    for (uint32_t i = 0; i < count; ++i) {
      const uint32_t m_bits = load32(&header[i][4 * head]);
      const uint32_t l_bits = load32(&header[i][32 + 4 * head]);
      if (is_nan(m_bits) || is_nan(l_bits)) {
        poisoned = true;
        continue;
      }
      if ((l_bits & 0x7fffffffu) == 0) continue;
      ceiling[i] = static_cast<int32_t>(fp32_ceil_saturated(m_bits));
      merged_max = contributors.empty() ? ceiling[i] : std::max(merged_max, ceiling[i]);
      contributors.push_back(i);
    }

    uint32_t total = 0;
    std::vector<uint32_t> acc(dim, 0);
    for (const uint32_t i : contributors) {
      const auto shift = static_cast<uint32_t>(std::min<int32_t>(merged_max - ceiling[i], kShiftMax));
      total = fp32_scale_add(total, 0, load32(&header[i][32 + 4 * head]), shift);
      for (uint32_t elem = 0; elem < dim; ++elem)
        acc[elem] = fp32_scale_add(acc[elem], 0, load32(&body[i][4 * (head * dim + elem)]), shift);
    }

    const uint32_t recip = fp32_recip(total);
    for (uint32_t elem = 0; elem < dim; ++elem) {
      const uint16_t out = normalized_element(poisoned, contributors.empty(), acc[elem], kFp32One, recip);
      nan_seen |= is_bf16_nan(out);
      store16(result.out_bytes, 2 * (head * dim + elem), out);
    }
  }
  result.nan_seen = nan_seen;
}

}  // namespace

// DECODING
Decoded decode_bf16(uint16_t bits) {
  Decoded value;
  value.sign = (bits >> 15) != 0;
  const uint32_t field = (bits >> 7) & 0xffu;
  const uint32_t fraction = bits & 0x7fu;
  if (field == 0xffu) {
    value.nan = fraction != 0;
    value.inf = fraction == 0;
  } else if (field == 0) {
    value.sig = fraction;
    value.exp = -133;
  } else {
    value.sig = 128 + fraction;
    value.exp = static_cast<int32_t>(field) - 134;
  }
  return value;
}

Decoded decode_fp8(uint8_t bits) {
  Decoded value;
  value.sign = (bits >> 7) != 0;
  const uint32_t field = (bits >> 3) & 0xfu;
  const uint32_t fraction = bits & 0x7u;
  if (field == 0xfu && fraction == 0x7u) {
    value.nan = true;
  } else if (field == 0) {
    value.sig = 16 * fraction;
    value.exp = -13;
  } else {
    value.sig = 16 * (8 + fraction);
    value.exp = static_cast<int32_t>(field) - 14;
  }
  return value;
}

// FP32 OPERATIONS
uint32_t fp32_mul(uint32_t a, uint32_t b) {
  const Fp32 x = unpack(a);
  const Fp32 y = unpack(b);
  const bool sign = x.sign != y.sign;
  if (x.nan || y.nan) return kFp32Nan;
  if ((x.inf && !y.inf && y.sig == 0) || (y.inf && !x.inf && x.sig == 0)) return kFp32Nan;
  if (x.inf || y.inf) return infinity(sign);
  return round_fp32(sign, u128{uint64_t{x.sig} * y.sig}, x.exp + y.exp);
}

uint32_t fp32_scale_add(uint32_t a, uint32_t ka, uint32_t b, uint32_t kb) {
  // Shifts past 1024 are clamped. Any such term is either zero or far below half an ulp of the
  // other term and of the smallest subnormal, so the rounded result does not change.
  constexpr uint32_t kShiftClamp = 1024;
  constexpr int kExactSpan = 87;  // 111-bit aligned sum

  Fp32 x = unpack(a);
  Fp32 y = unpack(b);
  if (x.nan || y.nan) return kFp32Nan;
  if (x.inf && y.inf && x.sign != y.sign) return kFp32Nan;
  if (x.inf) return infinity(x.sign);
  if (y.inf) return infinity(y.sign);

  x.exp -= static_cast<int32_t>(std::min(ka, kShiftClamp));
  y.exp -= static_cast<int32_t>(std::min(kb, kShiftClamp));
  if (x.sig == 0 && y.sig == 0) return 0;
  if (y.sig == 0) return round_fp32(x.sign, x.sig, x.exp);
  if (x.sig == 0) return round_fp32(y.sign, y.sig, y.exp);

  // Larger exponent first
  if (y.exp > x.exp) std::swap(x, y);
  const int span = x.exp - y.exp;
  if (span <= kExactSpan) {
    const i128 high = static_cast<i128>(x.sig) << span;
    const i128 sum = (x.sign ? -high : high) + (y.sign ? -i128{y.sig} : i128{y.sig});
    return round_signed_fp32(sum, y.exp);
  }

  // Past the exact span the small term is nearer the large one than any rounding boundary is.
  // One unit at 2^-65 of the large significand, with the small term's sign, rounds the same way.
  const u128 shifted = u128{x.sig} << 65;
  const u128 magnitude = x.sign == y.sign ? shifted + 1 : shifted - 1;
  return round_fp32(x.sign, magnitude, x.exp - 65);
}

uint32_t fp32_recip(uint32_t a) {
  const Fp32 x = unpack(a);
  if (x.nan) return kFp32Nan;
  if (x.inf) return 0;
  if (x.sig == 0) return infinity(x.sign);

  // Quotient carries at least 40 bits, and the remainder folds into a sticky bit
  const u128 numerator = u128{1} << 64;
  const u128 quotient = numerator / x.sig;
  const bool sticky = numerator % x.sig != 0;
  return round_fp32(x.sign, (quotient << 1) | static_cast<u128>(sticky), -65 - x.exp);
}

uint16_t bf16_from_product(uint32_t acc, uint32_t w) { return bf16_weighted(acc, kFp32One, w); }

Weight weight_product(uint32_t scale, uint32_t recip) {
  const Fp32 x = unpack(scale);
  const Fp32 y = unpack(recip);
  Weight w;
  w.sign = x.sign != y.sign;
  w.nan = x.nan || y.nan || (x.inf && !y.inf && y.sig == 0) || (y.inf && !x.inf && x.sig == 0);
  w.inf = !w.nan && (x.inf || y.inf);
  if (w.nan || w.inf || x.sig == 0 || y.sig == 0) return w;

  u128 sig = u128{uint64_t{x.sig} * y.sig};
  int32_t exp = x.exp + y.exp;
  const int drop = msb_index(sig) - 23;
  if (drop > 0) {
    const u128 rest = sig & ((u128{1} << drop) - 1);
    const u128 half = u128{1} << (drop - 1);
    sig >>= drop;
    exp += drop;
    if (rest > half || (rest == half && (sig & 1) != 0)) sig += 1;
  } else {
    sig <<= -drop;
    exp += drop;
  }
  if ((sig >> 24) != 0) {
    sig >>= 1;
    ++exp;
  }
  w.sig = static_cast<uint32_t>(sig);
  w.exp = exp;
  return w;
}

uint16_t bf16_weighted(uint32_t acc, uint32_t scale, uint32_t recip) {
  const Fp32 a = unpack(acc);
  const Weight w = weight_product(scale, recip);
  const bool sign = a.sign != w.sign;
  if (a.nan || w.nan) return kBf16Nan;
  if ((a.inf && !w.inf && w.sig == 0) || (w.inf && !a.inf && a.sig == 0)) return kBf16Nan;
  if (a.inf || w.inf) return sign ? 0xff80u : 0x7f80u;
  return static_cast<uint16_t>(round_binary(sign, u128{uint64_t{a.sig} * w.sig}, a.exp + w.exp, 7));
}

uint32_t fp32_ceil_saturated(uint32_t bits) {
  const Fp32 value = unpack(bits);
  int64_t ceiling = 0;
  if (value.inf) {
    ceiling = value.sign ? kRunMaxMin : kRunMaxMax;
  } else if (value.exp >= 0) {
    ceiling = value.exp > 20 ? kRunMaxMax + 1 : int64_t{value.sig} << value.exp;
    if (value.sign) ceiling = -ceiling;
  } else {
    const int drop = -value.exp;
    const uint64_t whole = drop >= 32 ? 0 : value.sig >> drop;
    const bool fraction = drop >= 32 ? value.sig != 0 : (value.sig & ((uint64_t{1} << drop) - 1)) != 0;
    ceiling = value.sign ? -static_cast<int64_t>(whole) : static_cast<int64_t>(whole) + (fraction ? 1 : 0);
  }
  return static_cast<uint32_t>(static_cast<int32_t>(std::clamp<int64_t>(ceiling, kRunMaxMin, kRunMaxMax)));
}

// ALIGNED SUM
Lane lane_product(const Decoded &a, const Decoded &b) {
  Lane lane;
  lane.sign = a.sign != b.sign;
  if (a.nan || b.nan || (a.inf && !b.inf && b.sig == 0) || (b.inf && !a.inf && a.sig == 0)) {
    lane.nan = true;
  } else if (a.inf || b.inf) {
    lane.inf = true;
  } else {
    lane.sig = a.sig * b.sig;
    lane.exp = a.exp + b.exp;
  }
  return lane;
}

Lane prob_lane(const Prob &prob) {
  Lane lane;
  if (prob.zero) return lane;
  lane.sig = prob.sig;
  lane.exp = -static_cast<int32_t>(prob.nexp) - kProbExpOffset;
  return lane;
}

uint32_t align_sum(const Lane *lanes, size_t count, uint32_t frac) {
  return align_parts(lanes, nullptr, count, frac);
}

// SCORES
ScoreConstant score_constant(uint32_t k_scale, uint32_t head_dim) {
  const Fp32 scale = unpack(k_scale);
  ScoreConstant constant;
  constant.sign = scale.sign;
  constant.nan = scale.nan;
  constant.inf = scale.inf;
  if (scale.nan || scale.inf) return constant;

  // d = 16 and 32 serve the reduced score arrays. Their constants are c_64 and c_128 doubled.
  const bool reduced = head_dim == 16 || head_dim == 32;
  const uint64_t scale_sig = head_dim == 16 || head_dim == 64 ? kScaleSig64 : kScaleSig128;
  const int32_t scale_exp = reduced ? kScaleExp + 1 : kScaleExp;
  // A subnormal K_SCALE is normalized first, so C_sig keeps 31 or 32 significant bits.
  uint32_t sig = scale.sig;
  int32_t exp = scale.exp;
  while (sig != 0 && sig < (1u << 23)) {
    sig <<= 1;
    --exp;
  }
  constant.sig = static_cast<uint32_t>((uint64_t{sig} * scale_sig + (uint64_t{1} << 23)) >> 24);
  constant.exp = exp + scale_exp + 24;
  return constant;
}

Score score(const uint16_t *query, const uint8_t *key_row, Fmt fmt, uint32_t head_dim,
            const ScoreConstant &constant) {
  std::vector<Lane> lanes(head_dim);
  for (uint32_t j = 0; j < head_dim; ++j) {
    const Decoded key = fmt == Fmt::Fp8 ? decode_fp8(key_row[j]) : decode_bf16(load16(&key_row[2 * j]));
    lanes[j] = lane_product(decode_bf16(query[j]), key);
  }
  const ExactSum raw = align_exact(lanes.data(), nullptr, lanes.size(), kScoreFrac);

  // Special values
  Score result;
  const bool raw_zero = !raw.nan && !raw.inf && raw.sum == 0;
  const bool constant_zero = !constant.nan && !constant.inf && constant.sig == 0;
  if (raw.nan || constant.nan || (raw.inf && constant_zero) || (raw_zero && constant.inf)) {
    result.poison = true;
    return result;
  }
  if (raw.inf || constant.inf) {
    const bool raw_sign = raw.inf ? raw.sign : raw.sum < 0;
    (raw_sign != constant.sign ? result.neg_inf : result.poison) = true;
    return result;
  }

  // Finite value in steps of 2^-24
  const bool negative = (raw.sum < 0) != constant.sign;
  const u128 magnitude = static_cast<u128>(raw.sum < 0 ? -raw.sum : raw.sum) * constant.sig;
  const int64_t shift = int64_t{raw.exp} + constant.exp + kScoreFracBits;
  result.value = round_saturated(negative, magnitude, shift);
  return result;
}

// SOFTMAX
uint32_t exp2_entry(uint32_t j) { return exp2_table()[j & 63u]; }

int32_t score_ceiling(int64_t value) {
  const int64_t ceiling = -((-value) >> kScoreFracBits);
  return static_cast<int32_t>(std::clamp<int64_t>(ceiling, kRunMaxMin, kRunMaxMax));
}

void softmax_page(HeadState &state, const Score scores[16], Prob probs[16], uint32_t &shift,
                  bool &fresh) {
  // Poison
  bool live[kPageTokens];
  for (uint32_t t = 0; t < kPageTokens; ++t) {
    state.poison |= scores[t].poison;
    live[t] = !scores[t].poison && !scores[t].neg_inf;
    probs[t] = Prob{};
  }

  // Page maximum
  bool any_live = false;
  int64_t page_max = 0;
  for (uint32_t t = 0; t < kPageTokens; ++t) {
    if (!live[t]) continue;
    page_max = any_live ? std::max(page_max, scores[t].value) : scores[t].value;
    any_live = true;
  }
  shift = 0;
  fresh = false;
  if (!any_live) return;

  // Running maximum
  const int32_t ceiling = score_ceiling(page_max);
  int32_t runmax = ceiling;
  if (state.empty) {
    fresh = true;
  } else {
    runmax = std::max(state.runmax, ceiling);
    shift = static_cast<uint32_t>(std::min<int32_t>(runmax - state.runmax, kShiftMax));
  }
  state.empty = false;
  state.runmax = runmax;

  // Probabilities
  Lane lanes[kPageTokens];
  const int64_t one = int64_t{1} << kScoreFracBits;
  for (uint32_t t = 0; t < kPageTokens; ++t) {
    if (!live[t]) continue;
    probs[t].attended = true;
    const int64_t x = std::min<int64_t>(scores[t].value - int64_t{runmax} * one, 0);
    if (x < -kExpMin * one) continue;
    const int64_t n = x >> kScoreFracBits;
    const auto f = static_cast<uint32_t>(x - n * one);
    const uint32_t j = f >> kRemainderBits;
    const uint64_t r = f & ((1u << kRemainderBits) - 1);
    const uint64_t h = r >> 9;
    const uint64_t q = (uint64_t{1} << 27) + ((r * 11629080) >> 21) + ((r * r * 15743) >> 37) +
                       ((h * h * h * 227) >> 30);
    const u128 product = u128{exp2_entry(j)} * q;
    const uint64_t p = std::min<uint64_t>(static_cast<uint64_t>((product + (u128{1} << 30)) >> 31), kProbSigMax);
    probs[t].zero = false;
    probs[t].nexp = static_cast<uint32_t>(-n);
    probs[t].sig = static_cast<uint32_t>(p);
    lanes[t] = prob_lane(probs[t]);
  }

  // Page and running sum
  const uint32_t page_sum = align_sum(lanes, kPageTokens, kPageFrac);
  state.sum = fresh ? page_sum : fp32_scale_add(state.sum, shift, page_sum, 0);
}

// VALUE PARTIAL
uint32_t value_partial(const Prob probs[16], const uint8_t *value_elems[16], Fmt fmt) {
  Lane lanes[kPageTokens];
  uint32_t low_halves[kPageTokens] = {};
  for (uint32_t t = 0; t < kPageTokens; ++t) {
    if (!probs[t].attended) continue;
    const uint8_t *elem = value_elems[t];
    const Decoded value = fmt == Fmt::Fp8 ? decode_fp8(elem[0]) : decode_bf16(load16(elem));

    // Underflowed probability
    if (probs[t].zero) {
      lanes[t].sign = value.sign;
      lanes[t].nan = value.nan;
      lanes[t].inf = value.inf;
      continue;
    }

    Decoded prob;
    prob.sig = probs[t].sig;
    prob.exp = -static_cast<int32_t>(probs[t].nexp) - kProbExpOffset;
    lanes[t] = lane_product(prob, value);

    // An FP8 significand is a multiple of 16, so its low half is zero and the lane aligns as one
    // product.
    if (!lanes[t].nan && !lanes[t].inf) low_halves[t] = prob.sig * (value.sig & 15u);
  }
  return align_parts(lanes, low_halves, kPageTokens, kPageFrac);
}

// JOBS
bool descriptor_ok(const Descriptor &desc) {
  const Op op = desc.op();
  const auto misaligned = [](uint64_t addr, uint64_t align) { return (addr & kAddrMask) % align != 0; };

  if (op == Op::Reserved) return false;
  if (desc.fmt_field() > 1) return false;
  if (desc.head_dim() != 64 && desc.head_dim() != 128) return false;
  if (desc.heads() == 0 || desc.heads() > kMaxHeads) return false;

  if (op == Op::AttnNorm || op == Op::AttnPartial) {
    if (desc.tok_end < desc.tok_begin) return false;
    if (misaligned(desc.bt_addr, 256) || misaligned(desc.k_base, 256) || misaligned(desc.v_base, 256))
      return false;
    if (desc.page_stride % 256 != 0) return false;
    if (misaligned(desc.q_addr, 128)) return false;
  }
  if ((op == Op::AttnNorm || op == Op::Merge) && misaligned(desc.out_addr, 128)) return false;
  if (op == Op::AttnPartial && misaligned(desc.out_addr, 256)) return false;
  if (op == Op::Merge) {
    const uint32_t count = desc.part_count & 0x1fu;
    if (count == 0 || count > 16) return false;
    if (misaligned(desc.part_addr, 256) || desc.part_stride % 256 != 0) return false;
  }
  return true;
}

JobResult run_job(const Descriptor &desc, const MemRead &mem) {
  JobResult result;
  if (!descriptor_ok(desc)) {
    result.err = Err::Desc;
    return result;
  }
  result.out_addr = desc.out_addr & kAddrMask;
  if (desc.op() == Op::Merge) {
    run_merge(desc, mem, result);
  } else {
    run_attention(desc, mem, result);
  }
  return result;
}

}  // namespace rpa
