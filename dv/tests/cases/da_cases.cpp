#include "da_cases.h"

#include <algorithm>
#include <cmath>

namespace cases {

namespace {

uint32_t pack16(int low, int high) {
  return (static_cast<uint32_t>(low) & 0xffff) | ((static_cast<uint32_t>(high) & 0xffff) << 16);
}

// Signed 16-bit coefficient n of a matrix held two per word from word first.
void set_coefficient(da::Config& config, int first, int index, int value) {
  uint32_t& word = config.word[first + index / 2];
  if (index % 2 == 0) {
    word = (word & 0xffff0000u) | (static_cast<uint32_t>(value) & 0xffff);
  } else {
    word = (word & 0x0000ffffu) | ((static_cast<uint32_t>(value) & 0xffff) << 16);
  }
}

int coefficient(const da::Config& config, int first, int index) {
  uint32_t word = config.word[first + index / 2];
  return static_cast<int16_t>(index % 2 == 0 ? word & 0xffff : word >> 16);
}

double gaussian(tb::Random& random) {
  double first = std::max(random.uniform(), 1e-12);
  double second = random.uniform();
  return std::sqrt(-2.0 * std::log(first)) * std::cos(6.283185307179586 * second);
}

}  // namespace

void set_bases(da::Config& config, uint64_t y_base, uint64_t uv_base, uint32_t y_stride,
               uint32_t uv_stride) {
  config.word[kYBaseLo] = static_cast<uint32_t>(y_base);
  config.word[kYBaseHi] = static_cast<uint32_t>(y_base >> 32) & 0xff;
  config.word[kUvBaseLo] = static_cast<uint32_t>(uv_base);
  config.word[kUvBaseHi] = static_cast<uint32_t>(uv_base >> 32) & 0xff;
  config.word[kStride] = pack16(static_cast<int>(y_stride), static_cast<int>(uv_stride));
}

da::Config basic_config(const Geometry& geometry, uint64_t y_base, uint64_t uv_base) {
  da::Config config = da::Model::reset_config();
  config.word[kFrameSize] = pack16(geometry.width, geometry.height);
  config.word[kStagger] = static_cast<uint32_t>(geometry.d1 | (geometry.d2 << 8) | (geometry.cfa << 16) |
                                                (geometry.d3 << 24));
  config.word[kExposureCount] = static_cast<uint32_t>(geometry.exposures);
  uint32_t row_bytes = 2 * static_cast<uint32_t>(geometry.width);
  set_bases(config, y_base, uv_base, row_bytes, row_bytes);
  return config;
}

da::Config random_config(const Geometry& geometry, tb::Random& random) {
  da::Config config = basic_config(geometry, 0, 0);

  for (int word = 0; word < 6; word++) {
    config.word[kBlack + word] = pack16(random.range(0, 200), random.range(0, 200));
  }
  config.word[kWhite01] = pack16(random.range(3400, 4095), random.range(3400, 4095));
  config.word[kWhite2] = static_cast<uint32_t>(random.range(3400, 4095));
  config.word[kDpc] = static_cast<uint32_t>(random.range(100, 1200)) | 0x80000000u;
  int cell_x = random.range(0, 5);
  int cell_y = random.range(0, 5);
  config.word[kLsc] = static_cast<uint32_t>(cell_x | (cell_y << 8)) | 0x80000000u;

  // Ratio times the largest gain (2.0 in the random tables) stays at or below 256.
  int ratio1 = random.range(256, 2048);
  int ratio2 = random.range(ratio1, 8192);
  config.word[kMergeRatio] = pack16(ratio1, ratio2);
  config.word[kMergeKnee0] = pack16(random.range(1500, 4000), random.range(0, 3000));
  config.word[kMergeKnee1] = pack16(random.range(1500, 4000), random.range(0, 3000));
  config.word[kMergeCtrl] = 1;
  config.word[kSdnCtrl] = 1;

  for (int index = 0; index < 9; index++) {
    bool diagonal = index % 4 == 0;
    int value = diagonal ? 0x1000 + random.range(-0x300, 0x300) : random.range(-0x400, 0x400);
    set_coefficient(config, kCcm, index, value);
  }
  config.word[kCcmOff0] = pack16(random.range(-100, 100), random.range(-100, 100));
  config.word[kCcmOff1] = pack16(random.range(-100, 100), 0);
  config.word[kToneCtrl] = 1;

  for (int index = 0; index < 9; index++) {
    int value = coefficient(config, kYuv, index) + random.range(-300, 300);
    set_coefficient(config, kYuv, index, value);
  }
  config.word[kYuvOff0] = pack16(random.range(0, 40), random.range(490, 534));
  config.word[kYuvOff1] = static_cast<uint32_t>(random.range(490, 534));

  // Bases anywhere in the 40-bit space, strides with a random pad
  uint32_t row_bytes = 2 * static_cast<uint32_t>(geometry.width);
  uint32_t y_stride = row_bytes + 16 * random.below(9);
  uint32_t uv_stride = row_bytes + 16 * random.below(9);
  uint64_t y_base = (random.next() & ((uint64_t{1} << 38) - 1)) & ~uint64_t{15};
  uint64_t y_size = uint64_t{y_stride} * static_cast<uint64_t>(geometry.height);
  uint64_t uv_base = y_base + y_size + 16 * random.below(300);
  set_bases(config, y_base, uv_base, y_stride, uv_stride);

  // Exposure 3 and exposure 2's knee
  if (geometry.exposures == 4) {
    for (int word = 0; word < 2; word++) {
      config.word[kBlack3 + word] = pack16(random.range(0, 200), random.range(0, 200));
    }
    config.word[kWhite3] = static_cast<uint32_t>(random.range(3400, 4095));
    config.word[kMergeRatio3] = static_cast<uint32_t>(random.range(ratio2, 32768));
    config.word[kMergeKnee2] = pack16(random.range(1500, 4000), random.range(0, 3000));
  }
  return config;
}

// TABLES
std::vector<uint16_t> random_lsc_table(tb::Random& random) {
  std::vector<uint16_t> table(4 * 17 * 17);
  for (uint16_t& entry : table) entry = static_cast<uint16_t>(random.range(0x200, 0x800));
  return table;
}

std::vector<uint16_t> random_ghost_table(tb::Random& random, double ratio) {
  std::vector<uint16_t> table(32);
  for (int k = 0; k < 32; k++) {
    double sigma = std::sqrt(16.0 * ratio * ratio + std::ldexp(1.0, k - 12) * ratio);
    double value = 12.0 * sigma * (0.5 + random.uniform());
    table[k] = static_cast<uint16_t>(std::min(65535.0, std::floor(value + 0.5)));
  }
  return table;
}

std::vector<uint16_t> random_sdn_table(tb::Random& random) {
  std::vector<uint16_t> table(16);
  for (uint16_t& entry : table) entry = static_cast<uint16_t>(random.range(0, 160));
  return table;
}

std::vector<uint16_t> random_tone_table(tb::Random& random) {
  std::vector<double> steps(127);
  double total = 0;
  for (double& step : steps) {
    step = random.uniform();
    total += step;
  }
  double top = random.range(3000, 4095);
  std::vector<uint16_t> table(128);
  double level = 0;
  table[0] = 0;
  for (int node = 1; node < 128; node++) {
    level += steps[node - 1] * top / total;
    table[node] = static_cast<uint16_t>(std::min(4095.0, std::floor(level)));
  }
  return table;
}

// IMAGES
da::RawFrame random_frame(int width, int height, tb::Random& random, int exposures) {
  da::RawFrame frame;
  frame.width = width;
  frame.height = height;
  frame.exposures = exposures == 4 ? 4 : 3;
  for (int exposure = 0; exposure < frame.exposures; exposure++) {
    frame.raw[exposure].resize(static_cast<size_t>(width) * height);
    int scale = 4096 >> (2 * exposure);
    for (int y = 0; y < height; y++) {
      for (int x = 0; x < width; x++) {
        int smooth = (x * 37 + y * 91 + exposure * 500) % scale;
        int value = random.chance(0.3) ? static_cast<int>(random.below(4096))
                                       : smooth + random.range(-20, 20);
        frame.raw[exposure][static_cast<size_t>(y) * width + x] =
            static_cast<uint16_t>(std::clamp(value, 0, 4095));
      }
    }
  }
  return frame;
}

da::RawFrame hdr_scene(int width, int height, const SceneSettings& settings, tb::Random& random) {
  double ratio[da::kExposures] = {1.0, std::round(settings.ratio1 * 256) / 256,
                                 std::round(settings.ratio2 * 256) / 256,
                                 std::round(settings.ratio3 * 256) / 256};
  std::vector<double> radiance(static_cast<size_t>(width) * height);

  // Background
  for (int y = 0; y < height; y++) {
    for (int x = 0; x < width; x++) {
      double across = static_cast<double>(x) / (width - 1);
      double down = static_cast<double>(y) / (height - 1);
      double value = 0;
      switch (settings.kind) {
        case 1:
          value = 40.0 * across * (0.5 + 0.5 * down) + 3.0 * std::sin(0.7 * x) * std::sin(0.5 * y) + 3.0;
          break;
        case 2:
          value = 2000.0 * std::pow(settings.peak / 2000.0, across) * (0.7 + 0.3 * down);
          break;
        default:
          value = 0.5 * std::pow(settings.peak / 0.5, across) * (0.6 + 0.4 * std::cos(3.0 * down));
          if (x < width / 4 && y < height / 2) value = 12.0 * across * 4.0 + 0.25 * (y % 4);
          break;
      }
      radiance[static_cast<size_t>(y) * width + x] = std::max(0.0, value);
    }
  }

  // Highlight blob
  if (settings.kind != 1) {
    double centre_x = 0.7 * width;
    double centre_y = 0.3 * height;
    double size = std::max(3.0, 0.1 * std::min(width, height) + 2);
    for (int y = 0; y < height; y++) {
      for (int x = 0; x < width; x++) {
        double distance = std::hypot(x - centre_x, y - centre_y);
        if (distance < size) radiance[static_cast<size_t>(y) * width + x] = settings.peak;
      }
    }
  }

  da::RawFrame frame;
  frame.width = width;
  frame.height = height;
  frame.exposures = settings.exposures == 4 ? 4 : 3;
  int object_x = width / 3;
  int object_y = height / 2;
  int object_width = std::max(6, width / 16);
  int object_height = std::max(4, height / 4);
  for (int exposure = 0; exposure < frame.exposures; exposure++) {
    frame.raw[exposure].resize(radiance.size());
    int shift = settings.motion * exposure;
    for (int y = 0; y < height; y++) {
      for (int x = 0; x < width; x++) {
        double value = radiance[static_cast<size_t>(y) * width + x];
        bool on_object = settings.motion > 0 && x >= object_x + shift &&
                         x < object_x + shift + object_width && y >= object_y &&
                         y < object_y + object_height;
        if (on_object) value = settings.kind == 1 ? 200.0 : 2500.0;
        double code = value / ratio[exposure] + settings.black + settings.noise * gaussian(random);
        frame.raw[exposure][static_cast<size_t>(y) * width + x] =
            static_cast<uint16_t>(std::clamp(static_cast<int>(std::lround(code)), 0, 4095));
      }
    }
  }
  return frame;
}

da::Config scene_config(const Geometry& geometry, const SceneSettings& settings) {
  da::Config config = basic_config(geometry, 0x10000000, 0x18000000);
  for (int word = 0; word < 6; word++) config.word[kBlack + word] = pack16(settings.black, settings.black);
  config.word[kMergeRatio] = pack16(static_cast<int>(std::lround(settings.ratio1 * 256)),
                                    static_cast<int>(std::lround(settings.ratio2 * 256)));
  // Knees low enough that exposures 0 and 1 share mid-tones, so a moving
  // object meets the ghost check.
  config.word[kMergeKnee0] = pack16(1000, 0x200);
  config.word[kMergeKnee1] = pack16(1000, 0x200);
  config.word[kMergeCtrl] = settings.motion > 0 ? 1 : 0;
  if (settings.exposures == 4) {
    config.word[kExposureCount] = 4;
    config.word[kMergeRatio3] = static_cast<uint32_t>(std::lround(settings.ratio3 * 256));
    for (int word = 0; word < 2; word++) config.word[kBlack3 + word] = pack16(settings.black, settings.black);
    config.word[kMergeKnee2] = pack16(1000, 0x200);
  }
  return config;
}

da::RawFrame camera_scene(int width, int height, int camera, int index, tb::Random& random) {
  da::RawFrame frame;
  frame.width = width;
  frame.height = height;
  const int block_width = 24, block_height = std::min(12, height / 2);
  int block_x = (8 + (5 + 2 * camera) * index) % std::max(1, width - block_width);
  int block_y = (2 + index) % std::max(1, height - block_height);
  for (int exposure = 0; exposure < 3; exposure++) {
    frame.raw[exposure].resize(static_cast<size_t>(width) * height);
  }
  int scale[3] = {1, 4, 16};
  for (int y = 0; y < height; y++) {
    for (int x = 0; x < width; x++) {
      int level = 300 + (x * (7 + camera) + y * 13) % 400 + 150 * ((x / 9 + y / (5 + camera)) % 2);
      if (x >= block_x && x < block_x + block_width && y >= block_y && y < block_y + block_height) {
        level = 2600 + 90 * ((x - block_x) % 4);
      }
      for (int exposure = 0; exposure < 3; exposure++) {
        int code = level * 4 / scale[exposure] + static_cast<int>(random.below(9)) - 4;
        frame.raw[exposure][static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(std::clamp(code, 0, 4095));
      }
    }
  }
  return frame;
}

}  // namespace cases
