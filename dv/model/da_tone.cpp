#include <algorithm>

#include "da_model_internal.h"
#include "da_stages.h"

namespace da {

const uint16_t kToneDefault[kToneEntries] = {
    0,    108,  182,  247,  306,  362,  415,  466,  515,  562,  609,  654,  698,  741,  783,
    825,  866,  906,  946,  985,  1024, 1062, 1100, 1137, 1174, 1210, 1246, 1282, 1318, 1353,
    1388, 1422, 1456, 1490, 1524, 1558, 1591, 1624, 1657, 1689, 1722, 1754, 1786, 1818, 1849,
    1881, 1912, 1943, 1974, 2005, 2035, 2066, 2096, 2126, 2156, 2186, 2216, 2245, 2275, 2304,
    2334, 2363, 2392, 2421, 2449, 2478, 2506, 2535, 2563, 2591, 2620, 2648, 2675, 2703, 2731,
    2759, 2786, 2814, 2841, 2868, 2895, 2923, 2950, 2977, 3003, 3030, 3057, 3083, 3110, 3136,
    3163, 3189, 3215, 3242, 3268, 3294, 3320, 3346, 3371, 3397, 3423, 3449, 3474, 3500, 3525,
    3551, 3576, 3601, 3626, 3651, 3677, 3702, 3727, 3752, 3776, 3801, 3826, 3851, 3875, 3900,
    3925, 3949, 3973, 3998, 4022, 4047, 4071, 4095};

void tone_segment(uint32_t value, int* segment, int* fraction) {
  value &= (1u << 26) - 1;
  uint32_t w = value;
  int exponent = 0;
  if (value >= 2048) {
    int lead = 31 - __builtin_clz(value);
    exponent = lead - 10;
    w = value >> (exponent - 1);
  }
  *segment = 8 * exponent + ((w >> 8) & 7);
  *fraction = w & 0xFF;
}

uint16_t tone_curve(const std::vector<uint16_t>& table, uint32_t value) {
  int segment = 0, fraction = 0;
  tone_segment(value, &segment, &fraction);
  int32_t n0 = table[segment];
  int32_t n1 = table[std::min(segment + 1, kToneEntries - 1)];
  int32_t step = (n1 - n0) * fraction + 128;
  return uint16_t(n0 + (step >> 8));
}

static uint32_t tone_channel(const Cfg& cfg, const std::vector<uint16_t>& table,
                             uint32_t value) {
  if (!cfg.tone_enable) return std::min<uint32_t>(value >> 6, 4095);
  return tone_curve(table, value);
}

// IR CURVE
// The IR sample takes no local gain and leaves as a 10-bit value. A Tables
// filled without an IR table takes the reset curve, as the register model's
// banks hold it.
void ir_curve(const Cfg& cfg, const std::vector<uint16_t>& table, FrameResult& result) {
  const std::vector<uint16_t> fallback(kToneDefault, kToneDefault + kToneEntries);
  const std::vector<uint16_t>& curve = table.size() == size_t(kToneEntries) ? table : fallback;
  result.ir_display.resize(result.ir_sample.size());
  result.ir.resize(result.ir_sample.size());
  for (size_t i = 0; i < result.ir_sample.size(); ++i) {
    uint32_t y = tone_channel(cfg, curve, result.ir_sample[i]);
    result.ir_display[i] = uint16_t(y);
    result.ir[i] = uint16_t(std::min<uint32_t>((y + 2) >> 2, 1023));
  }
}

std::vector<Rgb> tone_map(const Cfg& cfg, const std::vector<uint16_t>& table,
                          const std::vector<Rgb>& input) {
  std::vector<Rgb> output(input.size());
  for (size_t i = 0; i < input.size(); ++i) {
    output[i].r = tone_channel(cfg, table, input[i].r);
    output[i].g = tone_channel(cfg, table, input[i].g);
    output[i].b = tone_channel(cfg, table, input[i].b);
  }
  return output;
}

}  // namespace da
