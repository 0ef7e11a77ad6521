#include "da_resilience_case.h"

#include <algorithm>

#include "tb_regs.h"

namespace cases {

namespace reg = tb::reg;

Geometry resilience_geometry(tb::Random& random) {
  Geometry geometry{256, 64, 2, 6, 0};
  geometry.cfa = random.range(0, 3);
  return geometry;
}

SceneSettings resilience_scene(bool all_units) {
  SceneSettings scene;
  if (all_units) scene.motion = 4;  // ghost detection on
  return scene;
}

da::Config resilience_config(const Geometry& geometry, const SceneSettings& scene, bool all_units) {
  da::Config config = scene_config(geometry, scene);
  config.word[kLsc] = 0x80000404u;  // cells of 16 x 16, enabled
  config.word[kSdnCtrl] = 1;
  config.word[kToneCtrl] = 1;
  config.word[kDpc] = 0x80000000u | 800u;
  if (all_units) all_units_config(config, geometry.width);
  return config;
}

void all_units_config(da::Config& config, int width) {
  config.word[kToneCtrl] = 3;
  config.word[reg::kToneGrid] = 0;  // zones of 32 x 32
  const int ccm[9] = {0x1300, -0x200, -0x100, -0x180, 0x1300, -0x180, -0x100, -0x280, 0x1380};
  for (int index = 0; index < 9; index += 2) {
    uint32_t high = index + 1 < 9 ? static_cast<uint32_t>(ccm[index + 1]) & 0xffffu : 0u;
    config.word[kCcm + index / 2] = (static_cast<uint32_t>(ccm[index]) & 0xffffu) | (high << 16);
  }
  config.word[reg::kTnrCtrl] = 0x401;  // enable, HMAX 4
  config.word[reg::kRefBase0Lo] = static_cast<uint32_t>(kResilienceRefBase0);
  config.word[reg::kRefBase0Hi] = static_cast<uint32_t>(kResilienceRefBase0 >> 32);
  config.word[reg::kRefBase1Lo] = static_cast<uint32_t>(kResilienceRefBase1);
  config.word[reg::kRefBase1Hi] = static_cast<uint32_t>(kResilienceRefBase1 >> 32);
  config.word[reg::kRefStride] = (4u * static_cast<uint32_t>(width) + 255u) & ~255u;
}

std::vector<uint16_t> smooth_lsc_table() {
  std::vector<uint16_t> table(4 * 17 * 17);
  for (int channel = 0; channel < 4; channel++) {
    for (int j = 0; j < 17; j++) {
      for (int i = 0; i < 17; i++) {
        double dx = (i - 8) / 8.0;
        double dy = (j - 8) / 8.0;
        double gain = 1.0 + 0.3 * (dx * dx + dy * dy) / 2.0 + 0.05 * channel * dx;
        table[289 * channel + 17 * j + i] = static_cast<uint16_t>(gain * 1024 + 0.5);
      }
    }
  }
  return table;
}

da::RawFrame still_scene(const Geometry& geometry, const SceneSettings& scene, tb::Random& random) {
  SceneSettings still = scene;
  still.noise = 0.0;
  return hdr_scene(geometry.width + kPanMargin, geometry.height, still, random);
}

da::RawFrame panned_frame(const da::RawFrame& wide, int width, int index, tb::Random& random) {
  da::RawFrame frame;
  frame.width = width;
  frame.height = wide.height;
  frame.exposures = wide.exposures;
  for (int exposure = 0; exposure < wide.exposures; exposure++) {
    frame.raw[exposure].resize(static_cast<size_t>(width) * wide.height);
    for (int y = 0; y < wide.height; y++) {
      int shift = y >= wide.height / 2 ? std::min(kPanMargin, 3 * index) : 0;
      for (int x = 0; x < width; x++) {
        int code = wide.raw[exposure][static_cast<size_t>(y) * wide.width + x + shift];
        code += static_cast<int>(random.below(5)) - 2;
        frame.raw[exposure][static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(std::clamp(code, 0, 4095));
      }
    }
  }
  return frame;
}

da::Injection reference_flips(tb::Random& random, int width, int height, double single, double adjacent_double) {
  da::Injection injection;
  for (int row = 0; row < height; row++) {
    for (int col = 0; col < width; col++) {
      double draw = random.uniform();
      if (draw < single) {
        injection.ref_dram.push_back({0, row, col, 1ull << random.below(32), 0});
      } else if (draw < single + adjacent_double) {
        injection.ref_dram.push_back({0, row, col, 3ull << random.below(31), 0});
      }
    }
  }
  return injection;
}

}  // namespace cases
