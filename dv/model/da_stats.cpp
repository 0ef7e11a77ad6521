#include <algorithm>

#include "da_model_internal.h"
#include "da_stages.h"

namespace da {

// HISTOGRAM AND ZONE GAIN
int histogram_bin(uint32_t luminance) {
  if (luminance < 32) return int(luminance >> 1);
  int lead = 31 - __builtin_clz(luminance);
  return 16 * (lead - 4) + int((luminance >> (lead - 4)) & 15);
}

uint32_t zone_rcp(int fraction) {
  uint32_t divisor = 128 + uint32_t(fraction);
  return ((1u << 23) + divisor) / (2 * divisor);
}

uint16_t zone_gain(uint32_t ysum, uint32_t pixels, uint32_t target, uint32_t gain_min,
                   uint32_t gain_max) {
  if (ysum == 0) return uint16_t(gain_max);
  int lead = 31 - __builtin_clz(ysum);
  int fraction = int(((uint64_t(ysum) << 7) >> lead) & 127);
  uint64_t q = uint64_t(target) * std::min<uint32_t>(pixels, 65535);
  uint64_t raw = (q * zone_rcp(fraction) + (uint64_t(1) << (lead + 6))) >> (lead + 7);
  return uint16_t(std::min<uint64_t>(std::max<uint64_t>(raw, gain_min), gain_max));
}

// CRC
uint32_t crc32_ieee(const uint8_t* data, size_t size, uint32_t crc) {
  crc = ~crc;
  for (size_t i = 0; i < size; ++i) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; ++bit) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1)));
  }
  return ~crc;
}

// STATISTICS
void collect_statistics(const Cfg& cfg, const std::vector<Rgb>& input, FrameResult& result) {
  const int width = result.width;
  const int height = result.height;
  FrameStats& stats = result.stats;
  stats = FrameStats{};

  struct Sums {
    uint32_t r = 0, g = 0, b = 0, awb = 0, y = 0, pixels = 0;
  };
  std::vector<Sums> sums(kZones);

  for (int y = 0; y < height; ++y) {
    int zy = std::min(y >> cfg.zone_log2_y, 15);
    for (int x = 0; x < width; ++x) {
      const Rgb& pixel = input[size_t(y) * width + x];
      uint32_t luminance = (pixel.r + 2 * pixel.g + pixel.b) >> 8;
      uint32_t r = pixel.r >> 6, g = pixel.g >> 6, b = pixel.b >> 6;
      bool awb = r < cfg.awb_level && g < cfg.awb_level && b < cfg.awb_level;

      stats.hist[histogram_bin(luminance)] += 1;

      Sums& zone = sums[16 * zy + std::min(x >> cfg.zone_log2_x, 15)];
      if (awb) {
        zone.r += r;
        zone.g += g;
        zone.b += b;
        zone.awb += 1;
      }
      zone.y += std::min<uint32_t>(luminance, 65535);
      zone.pixels += 1;
    }
  }
  for (uint32_t& count : stats.hist) count &= 0x7FFFFF;

  result.zone_gain.assign(kZones, kUnityGain);
  for (int zy = 0; zy < cfg.zones_y; ++zy) {
    for (int zx = 0; zx < cfg.zones_x; ++zx) {
      int z = 16 * zy + zx;
      const Sums& zone = sums[z];
      uint32_t* word = &stats.zones[size_t(z) * kZoneWords];
      word[kZoneRsum] = zone.r;
      word[kZoneGsum] = zone.g;
      word[kZoneBsum] = zone.b;
      word[kZoneAwbCount] = zone.awb & 0x1FFFF;
      word[kZoneYsum] = zone.y;
      word[kZonePixels] = zone.pixels & 0x1FFFF;
      uint16_t gain = zone_gain(word[kZoneYsum], word[kZonePixels], cfg.ltm_target, cfg.ltm_min,
                                cfg.ltm_max);
      word[kZoneGain] = gain;
      result.zone_gain[z] = gain;
    }
  }
}

// LOCAL TONE MAPPING
namespace {

// Nodes and weight along one axis
struct Span {
  int first, second, fraction;
};

Span span(int position, int log2_size, int nodes) {
  int size = 1 << log2_size;
  int offset = position - size / 2;
  if (offset < 0) return {0, 0, 0};
  if ((offset >> log2_size) >= nodes - 1) return {nodes - 1, nodes - 1, 0};
  int first = offset >> log2_size;
  return {first, first + 1, offset & (size - 1)};
}

}  // namespace

uint32_t ltm_pixel_gain(const Cfg& cfg, const std::vector<uint16_t>& grid, int x, int y) {
  const int a = cfg.zone_log2_x, b = cfg.zone_log2_y;
  const uint32_t zone_w = 1u << a, zone_h = 1u << b;
  Span column = span(x, a, cfg.zones_x);
  Span row = span(y, b, cfg.zones_y);
  auto node = [&](int j, int i) { return uint32_t(grid[16 * j + i]); };
  auto across = [&](int j) {
    return (node(j, column.first) * (zone_w - column.fraction) +
            node(j, column.second) * uint32_t(column.fraction) + zone_w / 2) >> a;
  };
  uint32_t h0 = across(row.first), h1 = across(row.second);
  return (h0 * (zone_h - row.fraction) + h1 * uint32_t(row.fraction) + zone_h / 2) >> b;
}

std::vector<Rgb> local_gain(const Cfg& cfg, const std::vector<uint16_t>& grid,
                            const std::vector<Rgb>& input) {
  const int width = cfg.width;
  std::vector<Rgb> output(input.size());
  constexpr uint64_t kTop = (uint64_t(1) << 26) - 1;
  for (size_t i = 0; i < input.size(); ++i) {
    uint64_t gain = ltm_pixel_gain(cfg, grid, int(i % width), int(i / width));
    auto apply = [&](uint32_t value) {
      return uint32_t(std::min<uint64_t>((uint64_t(value) * gain + 128) >> 8, kTop));
    };
    output[i] = {apply(input[i].r), apply(input[i].g), apply(input[i].b)};
  }
  return output;
}

}  // namespace da
