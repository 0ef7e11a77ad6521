#include "tb_rgbir.h"

#include <algorithm>
#include <cmath>

#include "tb_regs.h"

namespace tb {

namespace {

uint16_t clamp_code(double value) {
  return static_cast<uint16_t>(std::clamp(static_cast<int>(std::lround(value)), 0, 4095));
}

int cfa_of(const da::Config& config) { return static_cast<int>((config.word[cases::kStagger] >> 16) & 3); }

}  // namespace

void set_pattern(da::Config& config, const PatternSettings& settings, int width) {
  config.word[reg::kPattern] = static_cast<uint32_t>(settings.pattern & 3) | (static_cast<uint32_t>(settings.phase & 15) << 8);
  config.word[reg::kCcmIr0] = (static_cast<uint32_t>(settings.ir_column[0]) & 0xffffu) |
                              ((static_cast<uint32_t>(settings.ir_column[1]) & 0xffffu) << 16);
  config.word[reg::kCcmIr1] = static_cast<uint32_t>(settings.ir_column[2]) & 0xffffu;
  config.word[reg::kIrBaseLo] = static_cast<uint32_t>(settings.ir_base);
  config.word[reg::kIrBaseHi] = static_cast<uint32_t>(settings.ir_base >> 32) & 0xffu;
  uint32_t stride = settings.ir_stride ? settings.ir_stride : (static_cast<uint32_t>(width) + 15u) & ~15u;
  config.word[reg::kIrPlane] = (stride & 0xffffu) | (settings.ir_enable ? reg::kIrPlaneEnable : 0u);
}

int pattern_of(const da::Config& config) {
  int pattern = static_cast<int>(config.word[reg::kPattern] & 3);
  return pattern == 3 ? kPatternBayer : pattern;
}

int phase_of(const da::Config& config) {
  int phase = static_cast<int>((config.word[reg::kPattern] >> 8) & 15);
  return pattern_of(config) == kPatternRgbIr2 ? phase & 7 : phase;
}

int site_channel(const da::Config& config, int x, int y) {
  return da::site_channel(pattern_of(config), phase_of(config), cfa_of(config), x, y);
}

std::vector<uint16_t> ir_curve(Random& random) {
  double power = 0.45 + 0.5 * random.uniform();
  std::vector<uint16_t> table(DA_ISP_TBL_IR_ENTRIES);
  for (size_t entry = 0; entry < table.size(); entry++) {
    double x = static_cast<double>(entry) / static_cast<double>(table.size() - 1);
    table[entry] = clamp_code(4095.0 * std::pow(x, power));
  }
  return table;
}

void draw_ir_column(PatternSettings& settings, Random& random) {
  for (int& coefficient : settings.ir_column) coefficient = -random.range(0, 1600);
}

da::RawFrame with_ir(const da::RawFrame& frame, const da::Config& config, double factor, int black) {
  da::RawFrame result = frame;
  for (int exposure = 0; exposure < result.exposures; exposure++) {
    for (int y = 0; y < result.height; y++) {
      for (int x = 0; x < result.width; x++) {
        if (site_channel(config, x, y) != da::kChannelIr) continue;
        uint16_t& code = result.raw[exposure][static_cast<size_t>(y) * result.width + x];
        code = clamp_code(black + factor * (code - black));
      }
    }
  }
  return result;
}

da::RawFrame ir_over_green(const da::RawFrame& frame, const da::Config& config, double factor, int black) {
  da::RawFrame result = frame;
  const int width = frame.width;
  const int height = frame.height;
  for (int exposure = 0; exposure < result.exposures; exposure++) {
    const std::vector<uint16_t>& source = frame.raw[exposure];
    for (int y = 0; y < height; y++) {
      for (int x = 0; x < width; x++) {
        if (site_channel(config, x, y) != da::kChannelIr) continue;
        double sum = 0.0;
        int count = 0;
        for (int dy = -1; dy <= 1; dy++) {
          for (int dx = -1; dx <= 1; dx++) {
            int row = y + dy, col = x + dx;
            if (row < 0 || row >= height || col < 0 || col >= width) continue;
            if (site_channel(config, col, row) != da::kChannelG) continue;
            sum += source[static_cast<size_t>(row) * width + col];
            count++;
          }
        }
        double green = count ? sum / count : source[static_cast<size_t>(y) * width + x];
        result.raw[exposure][static_cast<size_t>(y) * width + x] = clamp_code(black + factor * (green - black));
      }
    }
  }
  return result;
}

da::RawFrame coloured(const da::RawFrame& grey, const da::Config& config, const double gain[4], int black) {
  da::RawFrame result = grey;
  for (int exposure = 0; exposure < result.exposures; exposure++) {
    for (int y = 0; y < result.height; y++) {
      for (int x = 0; x < result.width; x++) {
        uint16_t& code = result.raw[exposure][static_cast<size_t>(y) * result.width + x];
        code = clamp_code(black + gain[site_channel(config, x, y)] * (code - black));
      }
    }
  }
  return result;
}

}  // namespace tb
