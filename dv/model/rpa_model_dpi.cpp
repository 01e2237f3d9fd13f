#include <cstdint>

#include "rpa_model.h"
#include "svdpi.h"

namespace {

constexpr uint32_t kPageTokens = 16;
constexpr uint32_t kMaxDim = 128;
constexpr uint32_t kProbSigBits = rpa::kProbSigBits;
constexpr uint32_t kProbExpBits = 8;
constexpr uint32_t kProbBits = 1 + kProbExpBits + kProbSigBits;  // zero, nexp, sig
constexpr uint32_t kLaneSigBits = 32;
constexpr uint32_t kLaneExpBits = 12;
constexpr uint32_t kScoreValueBits = rpa::kScoreWidth;
constexpr uint32_t kScoreBits = kScoreValueBits + 2;  // poison, neg_inf, value

// Reads width bits (at most 32) from lsb of a packed DPI vector.
uint32_t field(const svBitVecVal *vec, uint32_t lsb, uint32_t width) {
  const uint32_t word = lsb / 32;
  const uint32_t offset = lsb % 32;
  uint64_t bits = vec[word] >> offset;
  if (offset + width > 32) bits |= uint64_t{vec[word + 1]} << (32 - offset);
  return width == 32 ? static_cast<uint32_t>(bits) : static_cast<uint32_t>(bits & ((uint64_t{1} << width) - 1));
}

uint64_t field64(const svBitVecVal *vec, uint32_t lsb, uint32_t width) {
  const uint64_t low = field(vec, lsb, width > 32 ? 32 : width);
  if (width <= 32) return low;
  return low | uint64_t{field(vec, lsb + 32, width - 32)} << 32;
}

void set_field(svBitVecVal *vec, uint32_t lsb, uint32_t width, uint64_t value) {
  for (uint32_t i = 0; i < width; ++i) {
    const uint32_t bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      vec[bit / 32] |= mask;
    } else {
      vec[bit / 32] &= ~mask;
    }
  }
}

rpa::Prob prob_field(const svBitVecVal *probs, uint32_t token) {
  const uint64_t bits = field64(probs, kProbBits * token, kProbBits);
  rpa::Prob prob;
  prob.zero = ((bits >> (kProbBits - 1)) & 1u) != 0;
  prob.nexp = (bits >> kProbSigBits) & ((1u << kProbExpBits) - 1);
  prob.sig = bits & ((1u << kProbSigBits) - 1);
  return prob;
}

uint64_t prob_bits(const rpa::Prob &prob) {
  const uint64_t zero = prob.zero ? uint64_t{1} << (kProbBits - 1) : 0u;
  const uint64_t nexp = uint64_t{prob.nexp & ((1u << kProbExpBits) - 1)} << kProbSigBits;
  return zero | nexp | (prob.sig & ((1u << kProbSigBits) - 1));
}

rpa::Fmt format(uint32_t fmt) { return fmt == 0 ? rpa::Fmt::Fp8 : rpa::Fmt::Bf16; }

// A score travels as {poison, neg_inf, value} with value in two's complement.
rpa::Score score_field(const svBitVecVal *scores, uint32_t token) {
  const uint64_t bits = field64(scores, kScoreBits * token, kScoreBits);
  const uint64_t sign_bit = uint64_t{1} << (kScoreValueBits - 1);
  const uint64_t value = bits & ((uint64_t{1} << kScoreValueBits) - 1);
  rpa::Score score;
  score.poison = ((bits >> (kScoreBits - 1)) & 1u) != 0;
  score.neg_inf = ((bits >> (kScoreBits - 2)) & 1u) != 0;
  score.value = static_cast<int64_t>(value ^ sign_bit) - static_cast<int64_t>(sign_bit);
  return score;
}

uint64_t score_bits(const rpa::Score &score) {
  const uint64_t value = static_cast<uint64_t>(score.value) & ((uint64_t{1} << kScoreValueBits) - 1);
  const uint64_t poison = score.poison ? uint64_t{1} << (kScoreBits - 1) : 0;
  const uint64_t neg_inf = score.neg_inf ? uint64_t{1} << (kScoreBits - 2) : 0;
  return poison | neg_inf | value;
}

}  // namespace

extern "C" {

// FP32 OPERATIONS
unsigned int rpa_dpi_fp32_mul(unsigned int a, unsigned int b) { return rpa::fp32_mul(a, b); }

unsigned int rpa_dpi_scale_add(unsigned int a, unsigned int ka, unsigned int b, unsigned int kb) {
  return rpa::fp32_scale_add(a, ka, b, kb);
}

unsigned int rpa_dpi_recip(unsigned int a) { return rpa::fp32_recip(a); }

unsigned short rpa_dpi_bf16_product(unsigned int acc, unsigned int w) {
  return rpa::bf16_from_product(acc, w);
}

unsigned short rpa_dpi_bf16_weighted(unsigned int acc, unsigned int scale, unsigned int recip) {
  return rpa::bf16_weighted(acc, scale, recip);
}

// Flags {nan, infinite, zero, sign} in bits 3 to 0
void rpa_dpi_weight(unsigned int scale, unsigned int recip, unsigned int *flags, unsigned int *sig, int *exp) {
  const rpa::Weight w = rpa::weight_product(scale, recip);
  *flags = (w.nan ? 8u : 0u) | (w.inf ? 4u : 0u) | (!w.nan && !w.inf && w.sig == 0 ? 2u : 0u) | (w.sign ? 1u : 0u);
  *sig = w.sig;
  *exp = w.exp;
}

// SCORES
// Only the first head_dim elements of the query and key vectors are read.
void rpa_dpi_score(const svBitVecVal *query, const svBitVecVal *key, unsigned int fmt, unsigned int head_dim,
                   unsigned int k_scale, svBitVecVal *score) {
  const uint32_t dim = head_dim > kMaxDim ? kMaxDim : head_dim;
  const uint32_t key_bytes_used = format(fmt) == rpa::Fmt::Fp8 ? dim : 2 * dim;
  uint16_t query_elems[kMaxDim] = {};
  uint8_t key_bytes[2 * kMaxDim] = {};
  for (uint32_t j = 0; j < dim; ++j) query_elems[j] = static_cast<uint16_t>(field(query, 16 * j, 16));
  for (uint32_t j = 0; j < key_bytes_used; ++j) key_bytes[j] = static_cast<uint8_t>(field(key, 8 * j, 8));
  const rpa::Score result =
      rpa::score(query_elems, key_bytes, format(fmt), dim, rpa::score_constant(k_scale, head_dim));
  set_field(score, 0, kScoreBits, score_bits(result));
}

// SOFTMAX
// Scores are packed 43 bits a token, probabilities 33 bits a token (zero, nexp, sig) and attended
// bits one a token.
void rpa_dpi_softmax_page_attended(svBit *empty, svBit *poison, int *runmax, unsigned int *sum,
                                   const svBitVecVal *scores, svBitVecVal *probs, svBitVecVal *attended,
                                   unsigned int *shift, svBit *fresh) {
  rpa::HeadState state;
  state.empty = *empty != 0;
  state.poison = *poison != 0;
  state.runmax = *runmax;
  state.sum = *sum;

  rpa::Score page_scores[kPageTokens];
  for (uint32_t t = 0; t < kPageTokens; ++t) page_scores[t] = score_field(scores, t);

  rpa::Prob page_probs[kPageTokens];
  uint32_t page_shift = 0;
  bool page_fresh = false;
  rpa::softmax_page(state, page_scores, page_probs, page_shift, page_fresh);

  *empty = state.empty ? 1 : 0;
  *poison = state.poison ? 1 : 0;
  *runmax = state.runmax;
  *sum = state.sum;
  for (uint32_t t = 0; t < kPageTokens; ++t) {
    set_field(probs, kProbBits * t, kProbBits, prob_bits(page_probs[t]));
    if (attended != nullptr) set_field(attended, t, 1, page_probs[t].attended ? 1 : 0);
  }
  *shift = page_shift;
  *fresh = page_fresh ? 1 : 0;
}

void rpa_dpi_softmax_page(svBit *empty, svBit *poison, int *runmax, unsigned int *sum,
                          const svBitVecVal *scores, svBitVecVal *probs, unsigned int *shift,
                          svBit *fresh) {
  rpa_dpi_softmax_page_attended(empty, poison, runmax, sum, scores, probs, nullptr, shift, fresh);
}

// VALUE PARTIAL
unsigned int rpa_dpi_value_partial_attended(const svBitVecVal *probs, const svBitVecVal *attended,
                                            const svBitVecVal *values, unsigned int fmt) {
  rpa::Prob page_probs[kPageTokens];
  uint8_t value_bytes[kPageTokens][2];
  const uint8_t *value_elems[kPageTokens];
  for (uint32_t t = 0; t < kPageTokens; ++t) {
    page_probs[t] = prob_field(probs, t);
    page_probs[t].attended = attended == nullptr ? !page_probs[t].zero : field(attended, t, 1) != 0;
    const uint32_t elem = field(values, 16 * t, 16);
    value_bytes[t][0] = static_cast<uint8_t>(elem);
    value_bytes[t][1] = static_cast<uint8_t>(elem >> 8);
    value_elems[t] = value_bytes[t];
  }
  return rpa::value_partial(page_probs, value_elems, format(fmt));
}

// Without attended bits every zero probability is taken as a token that is not attended, which
// leaves out only the underflow rule.
unsigned int rpa_dpi_value_partial(const svBitVecVal *probs, const svBitVecVal *values, unsigned int fmt) {
  return rpa_dpi_value_partial_attended(probs, nullptr, values, fmt);
}

// ALIGNED SUM
unsigned int rpa_dpi_align_sum16(const svBitVecVal *sign, const svBitVecVal *sig, const svBitVecVal *exp,
                                 const svBitVecVal *nan, const svBitVecVal *inf, unsigned int frac) {
  rpa::Lane lanes[kPageTokens];
  for (uint32_t i = 0; i < kPageTokens; ++i) {
    const uint32_t exp_bits = field(exp, kLaneExpBits * i, kLaneExpBits);
    lanes[i].sign = field(sign, i, 1) != 0;
    lanes[i].nan = field(nan, i, 1) != 0;
    lanes[i].inf = field(inf, i, 1) != 0;
    lanes[i].sig = field(sig, kLaneSigBits * i, kLaneSigBits);
    lanes[i].exp = static_cast<int32_t>(exp_bits) - ((exp_bits & 0x800u) != 0 ? 4096 : 0);
  }
  return rpa::align_sum(lanes, kPageTokens, frac);
}

}  // extern "C"
