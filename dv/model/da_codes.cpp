#include <algorithm>

#include "da_model.h"

namespace da {

// SAMPLE
namespace {

constexpr uint64_t kBinadeOne = uint64_t(1) << 19;  // W of e = 1, m = 0

struct SegmentTable {
  uint32_t base[kSegments + 1];
  uint32_t step[kSegments];
  uint32_t code_wide[2048];  // W of every exponent-0 code

  SegmentTable() {
    base[0] = 1u << 14;
    for (int s = 0; s < kSegments; ++s) {
      step[s] = uint32_t((uint64_t(base[s]) * 1944) >> 20);
      base[s + 1] = base[s] + kSegmentCodes * step[s];
    }
    for (int m = 0; m < 2048; ++m) {
      if (m < kLinearCodes) {
        code_wide[m] = 128u * m;
      } else {
        int j = m - kLinearCodes;
        code_wide[m] = base[j / kSegmentCodes] + (j % kSegmentCodes) * step[j / kSegmentCodes];
      }
    }
  }
};

const SegmentTable& segments() {
  static const SegmentTable table;
  return table;
}

}  // namespace

uint32_t segment_base(int segment) { return segments().base[segment]; }
uint32_t segment_step(int segment) { return segments().step[segment]; }

uint64_t Sample::wide() const {
  if (exponent == 0) return segments().code_wide[mantissa & 0x7FF];
  return uint64_t(2048u + (mantissa & 0x7FF)) << (exponent + 7);
}

uint32_t Sample::lin() const { return uint32_t((wide() + 128) >> 8); }

double Sample::value() const { return double(wide()) / 16384.0; }

uint32_t Sample::bits() const {
  return (uint32_t(cls & 3) << 15) | (uint32_t(exponent & 15) << 11) | (mantissa & 0x7FF);
}

Sample Sample::from_bits(uint32_t bits) {
  Sample sample;
  sample.cls = (bits >> 15) & 3;
  sample.exponent = (bits >> 11) & 15;
  sample.mantissa = bits & 0x7FF;
  return sample;
}

Sample round_wide(uint64_t wide, uint8_t cls) {
  wide &= (uint64_t(1) << 34) - 1;
  Sample sample;
  sample.cls = cls;

  // Exponent 0: the nearest of the two codes around the value
  if (wide < kBinadeOne) {
    const uint32_t* codes = segments().code_wide;
    const uint32_t* above = std::upper_bound(codes, codes + 2048, uint32_t(wide));
    int index = int(above - codes) - 1;
    uint64_t lower = codes[index];
    uint64_t upper = index + 1 < 2048 ? codes[index + 1] : kBinadeOne;
    if (wide - lower < upper - wide) {
      sample.mantissa = uint16_t(index);
    } else if (index + 1 < 2048) {
      sample.mantissa = uint16_t(index + 1);
    } else {
      sample.exponent = 1;
    }
    return sample;
  }

  // Binary float: round at the twelfth significant bit, which may carry
  if (wide >= kWideMax) {
    sample.exponent = 15;
    sample.mantissa = 2047;
    return sample;
  }
  int lead = 63 - __builtin_clzll(wide);
  uint64_t rounded = wide + (uint64_t(1) << (lead - 12));
  if ((rounded >> (lead + 1)) & 1) ++lead;
  if (lead >= 34) {
    sample.exponent = 15;
    sample.mantissa = 2047;
  } else {
    sample.exponent = uint8_t(lead - 18);
    sample.mantissa = uint16_t((rounded >> (lead - 11)) & 0x7FF);
  }
  return sample;
}

// SEC-DED
uint32_t secded_checks(int data_bits) {
  uint32_t checks = 1;
  while ((1u << checks) < data_bits + checks + 1) ++checks;
  return checks;
}

namespace {

bool is_power_of_two(uint32_t value) { return value && !(value & (value - 1)); }

// Hamming position of every data bit
struct Layout {
  int data_bits;
  int positions;  // k + r
  int position[kSecdedMaxData];
};

Layout make_layout(int data_bits) {
  Layout result{};
  result.data_bits = data_bits;
  result.positions = data_bits + secded_checks(data_bits);
  int index = 0;
  for (int position = 1; position <= result.positions; ++position) {
    if (!is_power_of_two(position)) result.position[index++] = position;
  }
  return result;
}

const Layout& layout(int data_bits) {
  static const struct Cache {
    Layout entry[kSecdedMaxData + 1];
    Cache() {
      for (int k = 1; k <= kSecdedMaxData; ++k) entry[k] = make_layout(k);
    }
  } cache;
  return cache.entry[data_bits];
}

int parity(uint64_t value) { return __builtin_popcountll(value) & 1; }

}  // namespace

uint64_t secded_encode_wide(uint64_t data, int data_bits) {
  const Layout& map = layout(data_bits);
  uint64_t code = 0;
  for (int i = 0; i < data_bits; ++i) {
    if ((data >> i) & 1) code |= uint64_t(1) << map.position[i];
  }

  for (int j = 0; (1 << j) <= map.positions; ++j) {
    int check = 0;
    for (int i = 0; i < data_bits; ++i) {
      if (((data >> i) & 1) && (map.position[i] & (1 << j))) check ^= 1;
    }
    if (check) code |= uint64_t(1) << (1 << j);
  }

  if (parity(code)) code |= 1;
  return code;
}

SecdedDecode secded_decode_wide(uint64_t codeword, int data_bits) {
  const Layout& map = layout(data_bits);
  uint32_t syndrome = 0;
  for (int position = 1; position <= map.positions; ++position) {
    if ((codeword >> position) & 1) syndrome ^= position;
  }
  int overall = parity(codeword & ((uint64_t(1) << (map.positions + 1)) - 1));

  SecdedDecode result;
  if (syndrome == 0 && overall == 0) {
  } else if (overall == 1 && syndrome <= uint32_t(map.positions)) {
    codeword ^= uint64_t(1) << syndrome;
    result.corrected = true;
  } else {
    result.uncorrectable = true;
  }

  for (int i = 0; i < data_bits; ++i) {
    if ((codeword >> map.position[i]) & 1) result.data |= 1u << i;
  }
  return result;
}

uint32_t secded_encode(uint32_t data, int data_bits) { return uint32_t(secded_encode_wide(data, data_bits)); }

SecdedDecode secded_decode(uint32_t codeword, int data_bits) { return secded_decode_wide(codeword, data_bits); }

// INTERLEAVED PAIR
uint64_t pair_encode(uint16_t data0, uint16_t data1) {
  uint32_t a = secded_encode(data0 & 0xFFF, 12);
  uint32_t b = secded_encode(data1 & 0xFFF, 12);
  uint64_t word = 0;
  for (int i = 0; i < 18; ++i) {
    word |= uint64_t((a >> i) & 1) << (2 * i);
    word |= uint64_t((b >> i) & 1) << (2 * i + 1);
  }
  return word;
}

std::array<SecdedDecode, 2> pair_decode(uint64_t word) {
  uint32_t a = 0, b = 0;
  for (int i = 0; i < 18; ++i) {
    a |= uint32_t((word >> (2 * i)) & 1) << i;
    b |= uint32_t((word >> (2 * i + 1)) & 1) << i;
  }
  return {secded_decode(a, 12), secded_decode(b, 12)};
}

// PROTECTED WORD
namespace {

constexpr int kEvenMantissaBit[6] = {1, 5, 9, 13, 17, 21};  // m0, m2, ... m10
constexpr int kOddMantissaBit[5] = {3, 7, 11, 15, 19};      // m1, m3, ... m9
constexpr int kParityOddBit = 22;
constexpr int kParityEvenBit = 23;

}  // namespace

uint32_t prot_encode(const Sample& sample) {
  uint32_t head = secded_encode((sample.exponent & 15) | ((sample.cls & 3) << 4), 6);
  uint32_t word = 0;
  for (int i = 0; i < 11; ++i) word |= ((head >> i) & 1) << (2 * i);

  int even = 0, odd = 0;
  for (int i = 0; i < 6; ++i) {
    uint32_t bit = (sample.mantissa >> (2 * i)) & 1;
    word |= bit << kEvenMantissaBit[i];
    even ^= bit;
  }
  for (int i = 0; i < 5; ++i) {
    uint32_t bit = (sample.mantissa >> (2 * i + 1)) & 1;
    word |= bit << kOddMantissaBit[i];
    odd ^= bit;
  }
  word |= uint32_t(odd) << kParityOddBit;
  word |= uint32_t(even) << kParityEvenBit;
  return word;
}

ProtDecode prot_decode(uint32_t word) {
  uint32_t head = 0;
  for (int i = 0; i < 11; ++i) head |= ((word >> (2 * i)) & 1) << i;
  SecdedDecode head_code = secded_decode(head, 6);

  uint16_t mantissa = 0;
  int even = (word >> kParityEvenBit) & 1;
  int odd = (word >> kParityOddBit) & 1;
  for (int i = 0; i < 6; ++i) {
    uint32_t bit = (word >> kEvenMantissaBit[i]) & 1;
    mantissa |= bit << (2 * i);
    even ^= bit;
  }
  for (int i = 0; i < 5; ++i) {
    uint32_t bit = (word >> kOddMantissaBit[i]) & 1;
    mantissa |= bit << (2 * i + 1);
    odd ^= bit;
  }

  ProtDecode result;
  result.sample.exponent = head_code.data & 15;
  result.sample.cls = (head_code.data >> 4) & 3;
  result.sample.mantissa = mantissa;
  result.corrected = head_code.corrected;
  result.head_fail = head_code.uncorrectable;
  result.mantissa_fail = even || odd;
  return result;
}

// REFERENCE WORD
// Columns of the mantissa-and-history code, bit 0 row E, bit 1 row O, bits 2
// to 6 check bits c[0] to c[4]
namespace {

constexpr uint8_t kMantissaColumn[11] = {0x0D, 0x26, 0x31, 0x2A, 0x45, 0x4A,
                                         0x19, 0x52, 0x61, 0x1A, 0x15};
constexpr uint8_t kHistoryColumn[3] = {0x64, 0x54, 0x38};
constexpr int kHistoryShift = 24;
constexpr int kCheckShift = 27;

// Seven row checks of the data bits alone
uint8_t reference_rows(uint16_t mantissa, uint8_t history) {
  uint8_t rows = 0;
  for (int i = 0; i < 11; ++i) {
    if ((mantissa >> i) & 1) rows ^= kMantissaColumn[i];
  }
  for (int i = 0; i < 3; ++i) {
    if ((history >> i) & 1) rows ^= kHistoryColumn[i];
  }
  return rows;
}

}  // namespace

uint32_t ref_encode(const Sample& sample, uint8_t history) {
  uint32_t word = prot_encode(sample);
  uint8_t rows = reference_rows(sample.mantissa & 0x7FF, history & 7);
  word |= uint32_t(history & 7) << kHistoryShift;
  word |= uint32_t(rows >> 2) << kCheckShift;
  return word;
}

RefDecode ref_decode(uint32_t word) {
  RefDecode result;
  result.prot = prot_decode(word & 0xFFFFFF);
  uint16_t mantissa = result.prot.sample.mantissa;
  uint8_t history = (word >> kHistoryShift) & 7;

  // Syndrome: the rows as read against the rows of the data as read
  uint8_t read_rows = uint8_t(((word >> kParityEvenBit) & 1) | (((word >> kParityOddBit) & 1) << 1) |
                              (((word >> kCheckShift) & 0x1F) << 2));
  uint8_t syndrome = read_rows ^ reference_rows(mantissa, history);

  bool code_corrected = false;
  if (syndrome != 0) {
    bool found = false;
    for (int i = 0; i < 11 && !found; ++i) {
      if (syndrome == kMantissaColumn[i]) {
        mantissa ^= uint16_t(1u << i);
        found = true;
      }
    }
    for (int i = 0; i < 3 && !found; ++i) {
      if (syndrome == kHistoryColumn[i]) {
        history ^= uint8_t(1u << i);
        found = true;
      }
    }
    if (!found && !(syndrome & (syndrome - 1))) found = true;  // a check bit
    code_corrected = found;
    result.flagged = !found;
  }

  result.prot.sample.mantissa = mantissa;
  result.prot.mantissa_fail = result.flagged;
  result.history = history;
  result.broken = result.prot.head_fail;
  result.corrected = result.prot.corrected || code_corrected;
  return result;
}

// Reference word of release 1.0: the protected word and the (8,4) codeword
// of a 4-bit history in [31:24]
uint32_t ref_encode_release_1_0(const Sample& sample, uint8_t history) {
  return prot_encode(sample) | (secded_encode(history & 15, 4) << 24);
}

RefDecode ref_decode_release_1_0(uint32_t word) {
  RefDecode result;
  result.prot = prot_decode(word & 0xFFFFFF);
  SecdedDecode history = secded_decode(word >> 24, 4);
  result.history = uint8_t(history.data & 15);
  result.corrected = result.prot.corrected || history.corrected;
  result.broken = result.prot.head_fail || history.uncorrectable;
  result.flagged = !result.broken && result.prot.mantissa_fail;
  return result;
}

}  // namespace da
