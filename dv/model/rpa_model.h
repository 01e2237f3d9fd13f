// Bit-exact transaction-level model of the attention engine.
#pragma once

#include <cstddef>
#include <cstdint>
#include <functional>
#include <vector>

namespace rpa {

enum class Op : uint8_t { AttnNorm = 0, AttnPartial = 1, Merge = 2, Reserved = 3 };
enum class Fmt : uint8_t { Fp8 = 0, Bf16 = 1 };
enum class Err : uint8_t { None = 0, Desc = 1, Read = 2, Write = 3 };

// Descriptor as software writes it (raw register values).
struct Descriptor {
  uint32_t cfg = 0;
  uint32_t tok_begin = 0;
  uint32_t tok_end = 0;
  uint32_t win_begin = 0;
  uint64_t bt_addr = 0;
  uint64_t k_base = 0;
  uint64_t v_base = 0;
  uint32_t page_stride = 0;
  uint32_t k_scale = 0;  // FP32 bits
  uint32_t v_scale = 0;  // FP32 bits
  uint64_t q_addr = 0;
  uint64_t out_addr = 0;
  uint64_t part_addr = 0;
  uint32_t part_count = 0;
  uint32_t part_stride = 0;

  Op op() const { return static_cast<Op>(cfg & 3u); }
  uint32_t fmt_field() const { return (cfg >> 4) & 3u; }
  uint32_t head_dim() const { return (cfg >> 8) & 0xffu; }
  uint32_t heads() const { return (cfg >> 16) & 0xfu; }
  bool irq_enable() const { return ((cfg >> 24) & 1u) != 0; }
};

// Reads len bytes of memory at addr (addresses wrap modulo 2^40).
using MemRead = std::function<void(uint64_t addr, uint8_t *dst, size_t len)>;

// One read burst as the engine must issue it.
struct Burst {
  uint64_t addr;
  uint32_t beats;  // 1 to 8
};

struct JobResult {
  Err err = Err::None;             // None or Desc; bus errors are the memory's doing
  bool nan_seen = false;
  uint64_t out_addr = 0;
  std::vector<uint8_t> out_bytes;  // expected bytes from out_addr (empty for Desc)
  std::vector<Burst> reads;        // every burst of the job, in issue order
};

// Descriptor checks of the interface specification.
bool descriptor_ok(const Descriptor &desc);

// Runs one job against memory. Merge jobs read the records that memory holds.
JobResult run_job(const Descriptor &desc, const MemRead &mem);

// ARITHMETIC STEPS (for unit testbenches)

struct Decoded {
  bool sign = false;
  bool nan = false;
  bool inf = false;
  uint32_t sig = 0;  // 8-bit significand M
  int32_t exp = 0;   // exponent E of M's least significant bit
};

Decoded decode_bf16(uint16_t bits);
Decoded decode_fp8(uint8_t bits);

struct Prob {
  bool zero = true;
  bool attended = false;  // score not minus infinity after the poison step
  uint32_t nexp = 0;      // probability = sig * 2^(-nexp - 23)
  uint32_t sig = 0;
};

struct HeadState {
  bool empty = true;
  bool poison = false;
  int32_t runmax = 0;
  uint32_t sum = 0;  // FP32 bits
};

uint32_t fp32_mul(uint32_t a, uint32_t b);
uint32_t fp32_scale_add(uint32_t a, uint32_t ka, uint32_t b, uint32_t kb);
uint32_t fp32_recip(uint32_t a);
uint16_t bf16_from_product(uint32_t acc, uint32_t w);

// Output weight w = scale * recip rounded to 24 significant bits with no exponent limit: a
// normalized sig (bit 23 set) times 2^exp, zero with sig 0, or NaN or an infinity.
struct Weight {
  bool sign = false;
  bool nan = false;
  bool inf = false;
  uint32_t sig = 0;
  int32_t exp = 0;
};

Weight weight_product(uint32_t scale, uint32_t recip);

// Normalized output element: acc times w rounded once to BF16. A merge passes scale 1.0.
uint16_t bf16_weighted(uint32_t acc, uint32_t scale, uint32_t recip);

// A score as the softmax takes it. A finite score is value * 2^-24 with value from -2^40 to
// 2^40 - 1. Poison stands for NaN and plus infinity, neg_inf for minus infinity, and value is zero
// with either flag.
struct Score {
  bool poison = false;
  bool neg_inf = false;
  int64_t value = 0;
};

constexpr int kScoreFracBits = 24;
constexpr int kScoreWidth = 41;
constexpr int kProbSigBits = 24;

// Job constant C = (-1)^sign * sig * 2^exp, or NaN or an infinity of that sign when K_SCALE is.
struct ScoreConstant {
  bool sign = false;
  bool nan = false;
  bool inf = false;
  uint32_t sig = 0;  // C_sig
  int32_t exp = 0;
};

// c_d times K_SCALE for head_dim 64 or 128. A reduced score array also runs head_dim 16 and 32,
// with twice the constant of 64 and 128.
ScoreConstant score_constant(uint32_t k_scale, uint32_t head_dim);

// Dot product of one query row (BF16) and one key row (fmt) over head_dim elements, kept exact
// and scaled by the job constant.
Score score(const uint16_t *query, const uint8_t *key_row, Fmt fmt, uint32_t head_dim,
            const ScoreConstant &constant);

// ceil(value * 2^-24) saturated to the running maximum range.
int32_t score_ceiling(int64_t value);

// One page of one head: updates the head state and returns the 16 probabilities with their
// attended bits, the accumulator shift and the fresh bit. Masked tokens carry minus infinity.
void softmax_page(HeadState &state, const Score scores[16], Prob probs[16], uint32_t &shift,
                  bool &fresh);

// Value partial of one element: the aligned sum of 16 probability times value lanes. A token
// that is not attended is a zero lane, and an attended token whose probability underflowed
// passes only a NaN or an infinity of its value. With BF16 values the probability times the high
// and the low four bits of the value significand are aligned apart.
uint32_t value_partial(const Prob probs[16], const uint8_t *value_elems[16], Fmt fmt);

// LANES AND TABLES

// One lane of an aligned sum: (-1)^sign * sig * 2^exp, or NaN, or an infinity of that sign.
struct Lane {
  bool sign = false;
  bool nan = false;
  bool inf = false;
  uint32_t sig = 0;
  int32_t exp = 0;
};

Lane lane_product(const Decoded &a, const Decoded &b);
Lane prob_lane(const Prob &prob);
uint32_t align_sum(const Lane *lanes, size_t count, uint32_t frac);

// T[j] of the probability step, j = 0 to 63.
uint32_t exp2_entry(uint32_t j);

// ceil of an FP32 value saturated to the running maximum range (merge records)
uint32_t fp32_ceil_saturated(uint32_t bits);

}  // namespace rpa
