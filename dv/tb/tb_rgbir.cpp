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

constexpr uint32_t kTnrOn = 0x401;  // enable, HMAX 4

uint64_t y_base(int camera) { return 0x0100000000ull + 0x0100000000ull * static_cast<uint64_t>(camera); }
uint64_t uv_base(int camera) { return y_base(camera) + 0x01000000ull; }
uint64_t ir_base(int camera) { return y_base(camera) + 0x02000000ull; }
uint64_t reference_base(int camera, int buffer) {
  return 0x0800000000ull + 0x0100000000ull * static_cast<uint64_t>(camera) +
         0x0040000000ull * static_cast<uint64_t>(buffer);
}
uint32_t ref_stride(int width) { return (4u * static_cast<uint32_t>(width) + 255u) & ~255u; }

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

PatternSettings pattern(int kind, int phase, int camera) {
  PatternSettings settings;
  settings.pattern = kind;
  settings.phase = phase;
  settings.ir_base = ir_base(camera);
  return settings;
}

da::Config rgbir_config(const cases::Geometry& geometry, const cases::SceneSettings& scene,
                        const PatternSettings& settings, int camera) {
  da::Config config = cases::scene_config(geometry, scene);
  uint32_t row_bytes = 2 * static_cast<uint32_t>(geometry.width);
  cases::set_bases(config, y_base(camera), uv_base(camera), row_bytes, row_bytes);
  set_pattern(config, settings, geometry.width);
  return config;
}

void set_reference(da::Config& config, int width, int camera) {
  config.word[reg::kTnrCtrl] = kTnrOn;
  for (int buffer = 0; buffer < 2; buffer++) {
    uint64_t base = reference_base(camera, buffer);
    config.word[reg::kRefBase0Lo + 2 * buffer] = static_cast<uint32_t>(base);
    config.word[reg::kRefBase0Hi + 2 * buffer] = static_cast<uint32_t>(base >> 32);
  }
  config.word[reg::kRefStride] = ref_stride(width);
}

std::string pattern_name(int kind, int phase) {
  return std::string(kind == kPatternRgbIr2 ? "2x2" : kind == kPatternRgbIr4 ? "4x4" : "bayer") + " phase " +
         std::to_string(phase);
}

void expect_ir_plane(Bench& bench, const da::FrameResult& expected, bool written, const std::string& name) {
  bench.check(expected.stamp.ir_plane == written,
              "test error: the model's stamp of " + name + (written ? " has no" : " has an") + " IR plane");
  bench.check(written == !expected.ir_rows().empty(), "test error: the model's IR rows of " + name);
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

da::RawFrame rgbir_scene(const cases::Geometry& geometry, const cases::SceneSettings& scene, const da::Config& config,
                         Random& random, double ir_factor) {
  da::RawFrame grey = cases::hdr_scene(geometry.width, geometry.height, scene, random);
  return with_ir(grey, config, ir_factor, scene.black);
}

}  // namespace tb
