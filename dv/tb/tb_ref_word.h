#pragma once

#include <cstdint>

namespace tb {

// Reference word as the interface specification lays it out, decoded by the
// bench on its own so that tracing and history checks do not lean on the model
struct RefWord {
  uint8_t exponent = 0;
  uint8_t cls = 0;
  uint16_t mantissa = 0;
  uint8_t history = 0;
  bool corrected = false;
  bool broken = false;   // head uncorrectable
  bool flagged = false;  // mantissa and history uncorrectable
};

// Rows of the mantissa-and-history code, bit 0 row E, bit 1 row O, bits 2 to 6 rows 0 to 4
constexpr uint8_t kRefMantissaColumn[11] = {0x0d, 0x26, 0x31, 0x2a, 0x45, 0x4a, 0x19, 0x52, 0x61, 0x1a, 0x15};
constexpr uint8_t kRefHistoryColumn[3] = {0x64, 0x54, 0x38};

inline int ref_mantissa_bit(int index) { return index % 2 ? 4 * (index / 2) + 3 : 4 * (index / 2) + 1; }

inline RefWord decode_reference_word(uint32_t word) {
  RefWord decoded;

  // Head, (11,6) at the even bits
  uint32_t head = 0;
  for (int index = 0; index < 11; index++) head |= ((word >> (2 * index)) & 1u) << index;
  uint32_t syndrome = 0, parity = 0;
  for (int position = 0; position < 11; position++) {
    if (!((head >> position) & 1u)) continue;
    syndrome ^= static_cast<uint32_t>(position);
    parity ^= 1u;
  }
  if (parity && syndrome <= 10) {
    head ^= 1u << syndrome;
    decoded.corrected = true;
  } else if (syndrome != 0 || parity) {
    decoded.broken = true;
  }
  const int head_data[6] = {3, 5, 6, 7, 9, 10};
  uint32_t head_bits = 0;
  for (int index = 0; index < 6; index++) head_bits |= ((head >> head_data[index]) & 1u) << index;
  decoded.exponent = static_cast<uint8_t>(head_bits & 15u);
  decoded.cls = static_cast<uint8_t>(head_bits >> 4);

  // Mantissa and history under one code
  uint32_t mantissa = 0;
  for (int index = 0; index < 11; index++) mantissa |= ((word >> ref_mantissa_bit(index)) & 1u) << index;
  uint32_t history = (word >> 24) & 7u;
  uint8_t rows = static_cast<uint8_t>(((word >> 23) & 1u) | (((word >> 22) & 1u) << 1) | (((word >> 27) & 31u) << 2));
  for (int index = 0; index < 11; index++) {
    if ((mantissa >> index) & 1u) rows ^= kRefMantissaColumn[index];
  }
  for (int index = 0; index < 3; index++) {
    if ((history >> index) & 1u) rows ^= kRefHistoryColumn[index];
  }
  if (rows != 0) {
    bool fixed = (rows & (rows - 1)) == 0;
    for (int index = 0; index < 11 && !fixed; index++) {
      if (rows != kRefMantissaColumn[index]) continue;
      mantissa ^= 1u << index;
      fixed = true;
    }
    for (int index = 0; index < 3 && !fixed; index++) {
      if (rows != kRefHistoryColumn[index]) continue;
      history ^= 1u << index;
      fixed = true;
    }
    decoded.corrected |= fixed;
    decoded.flagged = !fixed;
  }
  decoded.mantissa = static_cast<uint16_t>(mantissa);
  decoded.history = static_cast<uint8_t>(history);
  return decoded;
}

// hdr_t packing {cls, exponent, mantissa}
inline uint32_t reference_sample_bits(const RefWord& word) {
  return (static_cast<uint32_t>(word.cls) << 15) | (static_cast<uint32_t>(word.exponent) << 11) | word.mantissa;
}

}  // namespace tb
