#include <cstdint>

#include "rpa_model.h"
#include "svdpi.h"

// Packs a decoded element as {sign, nan, inf, 13'b0, exp[8:0], sig[7:0]} for the testbench.
extern "C" unsigned int score_ref_decode(unsigned int element, unsigned int fmt) {
  const rpa::Decoded value = fmt == 0 ? rpa::decode_fp8(static_cast<uint8_t>(element))
                                      : rpa::decode_bf16(static_cast<uint16_t>(element));
  uint32_t bits = value.sig & 0xffu;
  bits |= (static_cast<uint32_t>(value.exp) & 0x1ffu) << 8;
  bits |= value.inf ? 1u << 29 : 0u;
  bits |= value.nan ? 1u << 30 : 0u;
  bits |= value.sign ? 1u << 31 : 0u;
  return bits;
}
