#include <algorithm>
#include <cmath>
#include <cstdint>
#include <set>
#include <vector>

#include "rpa_model.h"

extern "C" int tb_mem_read32(long long addr);

namespace {

constexpr uint64_t AddrMask = (uint64_t{1} << 40) - 1;
constexpr uint32_t PageTokens = 16;
constexpr int32_t ShiftMax = 511;
constexpr int32_t ShiftWide = 150;

constexpr int FactShiftWide = 1;
constexpr int FactSharedPage = 2;
constexpr int FactMaskedNanValue = 4;
constexpr int FactUnderflowSpecialValue = 8;

uint32_t read32(uint64_t addr) { return static_cast<uint32_t>(tb_mem_read32(static_cast<long long>(addr & AddrMask))); }

void read_bytes(uint64_t addr, uint8_t *dst, size_t count) {
  for (size_t i = 0; i < count; i += 4) {
    const uint32_t word = read32(addr + i);
    for (size_t b = 0; b < 4 && i + b < count; ++b) dst[i + b] = static_cast<uint8_t>(word >> (8 * b));
  }
}

// NaN and plus infinity poison the head and count as minus infinity.
double page_score(const rpa::Score &score) {
  if (score.poison || score.neg_inf) return -INFINITY;
  return std::ldexp(static_cast<double>(score.value), -rpa::kScoreFracBits);
}

// Element kinds of a stored row: 1 for a NaN, 2 for a NaN or an infinity
int row_specials(const uint8_t *row, uint32_t dim, rpa::Fmt fmt) {
  int kinds = 0;
  for (uint32_t j = 0; j < dim; ++j) {
    if (fmt == rpa::Fmt::Fp8) {
      if ((row[j] & 0x7f) == 0x7f) kinds |= 3;
      continue;
    }
    const uint32_t bits = row[2 * j] | (row[2 * j + 1] << 8);
    if (((bits >> 7) & 0xff) != 0xff) continue;
    kinds |= (bits & 0x7f) != 0 ? 3 : 2;
  }
  return kinds;
}

int64_t score_value(double score) {
  return static_cast<int64_t>(std::ldexp(score, rpa::kScoreFracBits));
}

}  // namespace

// Softmax shifts, shared physical pages, NaN values of masked rows and
// special values of underflowed tokens of an attention job, read from the
// testbench memory when the job is rung.
extern "C" int rpa_cover_job_facts(int cfg, int tok_begin, int tok_end, int win_begin, long long bt_addr,
                                   long long k_base, long long v_base, int page_stride, int k_scale,
                                   long long q_addr) {
  const auto fmt = static_cast<rpa::Fmt>((cfg >> 4) & 3);
  const uint32_t dim = (static_cast<uint32_t>(cfg) >> 8) & 0xff;
  const uint32_t heads = (static_cast<uint32_t>(cfg) >> 16) & 0xf;
  const uint32_t first = std::max(static_cast<uint32_t>(tok_begin), static_cast<uint32_t>(win_begin));
  const uint32_t end = static_cast<uint32_t>(tok_end);
  if (first >= end) return 0;

  // Queries
  std::vector<uint8_t> query_bytes(2 * heads * dim);
  read_bytes(static_cast<uint64_t>(q_addr), query_bytes.data(), query_bytes.size());
  std::vector<uint16_t> query(heads * dim);
  for (size_t i = 0; i < query.size(); ++i)
    query[i] = static_cast<uint16_t>(query_bytes[2 * i] | (query_bytes[2 * i + 1] << 8));

  // Pages in token order
  const uint32_t row_bytes = dim * (fmt == rpa::Fmt::Bf16 ? 2 : 1);
  const rpa::ScoreConstant constant = rpa::score_constant(static_cast<uint32_t>(k_scale), dim);
  std::vector<bool> empty(heads, true);
  std::vector<int32_t> runmax(heads, 0);
  std::vector<uint8_t> row_data(row_bytes);
  std::vector<double> scores(PageTokens * heads);
  std::vector<int> value_kinds(PageTokens);
  std::set<uint32_t> physical_seen;
  int facts = 0;

  for (uint32_t page = first / PageTokens; page <= (end - 1) / PageTokens; ++page) {
    const uint32_t physical = read32(static_cast<uint64_t>(bt_addr) + 4ull * page);
    if (!physical_seen.insert(physical).second) facts |= FactSharedPage;
    const uint64_t page_offset = uint64_t{physical} * static_cast<uint32_t>(page_stride);
    const uint64_t key_page = static_cast<uint64_t>(k_base) + page_offset;
    const uint64_t value_page = static_cast<uint64_t>(v_base) + page_offset;

    std::vector<double> page_max(heads, -INFINITY);
    for (uint32_t row = 0; row < PageTokens; ++row) {
      const uint64_t token = uint64_t{page} * PageTokens + row;
      const bool attended = token >= first && token < end;
      read_bytes(value_page + uint64_t{row} * row_bytes, row_data.data(), row_bytes);
      value_kinds[row] = row_specials(row_data.data(), dim, fmt);
      if (!attended && (value_kinds[row] & 1) != 0) facts |= FactMaskedNanValue;
      for (uint32_t h = 0; h < heads; ++h) scores[row * heads + h] = -INFINITY;
      if (!attended) continue;

      read_bytes(key_page + uint64_t{row} * row_bytes, row_data.data(), row_bytes);
      for (uint32_t h = 0; h < heads; ++h) {
        const double score = page_score(rpa::score(&query[h * dim], row_data.data(), fmt, dim, constant));
        scores[row * heads + h] = score;
        page_max[h] = std::max(page_max[h], score);
      }
    }

    // Running maximum and shift
    for (uint32_t h = 0; h < heads; ++h) {
      if (page_max[h] == -INFINITY) continue;
      const int32_t ceiling = rpa::score_ceiling(score_value(page_max[h]));
      if (!empty[h]) {
        const int32_t raised = std::max(runmax[h], ceiling);
        if (std::min(raised - runmax[h], ShiftMax) > ShiftWide) facts |= FactShiftWide;
        runmax[h] = raised;
      } else {
        runmax[h] = ceiling;
        empty[h] = false;
      }

      // A finite score below m - 254 gives a probability that underflows to zero.
      for (uint32_t row = 0; row < PageTokens; ++row) {
        const double score = scores[row * heads + h];
        const bool underflow = score != -INFINITY && score < static_cast<double>(runmax[h]) - 254.0;
        if (underflow && (value_kinds[row] & 2) != 0) facts |= FactUnderflowSpecialValue;
      }
    }
  }
  return facts;
}
