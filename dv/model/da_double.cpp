#include <algorithm>
#include <cmath>

#include "da_model_internal.h"
#include "da_stages.h"

namespace da {

namespace {

constexpr double kLinMaxValue = 4095.0 * 256.0;

double clamp_value(double value) { return std::clamp(value, 0.0, kLinMaxValue); }

std::vector<double> gain_double(const Cfg& cfg, const std::vector<uint16_t>& table, int width,
                                int height) {
  std::vector<double> gain(size_t(width) * height, 1.0);
  if (!cfg.lsc_enable) return gain;

  const int kx = cfg.lsc_cell_log2_x ? cfg.lsc_cell_log2_x : 8;
  const int ky = cfg.lsc_cell_log2_y ? cfg.lsc_cell_log2_y : 8;
  const double cell_x = 1 << kx, cell_y = 1 << ky;
  for (int y = 0; y < height; ++y) {
    int j = y >> ky;
    double fy = (y - (j << ky)) / cell_y;
    int j0 = std::min(j, 16), j1 = std::min(j + 1, 16);
    for (int x = 0; x < width; ++x) {
      int channel = cfg.pattern == kPatternRgbIr4 ? channel_at(cfg, x, y) : (2 * (y & 1) + (x & 1)) ^ cfg.cfa;
      int i = x >> kx;
      double fx = (x - (i << kx)) / cell_x;
      int i0 = std::min(i, 16), i1 = std::min(i + 1, 16);
      auto node = [&](int ni, int nj) { return table[289 * channel + 17 * nj + ni] / 1024.0; };
      double left = node(i0, j0) * (1 - fy) + node(i0, j1) * fy;
      double right = node(i1, j0) * (1 - fy) + node(i1, j1) * fy;
      gain[size_t(y) * width + x] = left * (1 - fx) + right * fx;
    }
  }
  return gain;
}

double tone_double(const std::vector<uint16_t>& table, double value) {
  double v = value * 64.0;
  int segment;
  double fraction;
  if (v < 2048) {
    segment = std::min(int(v / 256), 7);
    fraction = v - 256.0 * segment;
  } else {
    int exponent = std::min(int(std::floor(std::log2(v))), 25) - 10;
    double w = v / std::ldexp(1.0, exponent - 1);
    int top = std::min(int(w / 256), 15);
    segment = 8 * exponent + top - 8;
    fraction = w - 256.0 * top;
  }
  double n0 = table[segment];
  double n1 = table[std::min(segment + 1, kToneEntries - 1)];
  return n0 + (n1 - n0) * fraction / 256.0;
}

// RGB-IR demosaic on the fixed model's tap choices, the means in double.
// ir_sample holds the linear IR samples in plane order.
void rgbir_double(const Cfg& cfg, const FrameResult& fixed, const std::vector<double>& filtered,
                  std::vector<double> (&rgb)[3], std::vector<double>& ir_estimate,
                  std::vector<double>& ir_sample) {
  const int width = fixed.width;
  const int height = fixed.height;
  ir_estimate.assign(filtered.size(), 0.0);
  ir_sample.assign(size_t(width / 2) * (height / 2), 0.0);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      auto index = [&](int dy, int dx) {
        return size_t(mirror(y + dy, height)) * width + mirror(x + dx, width);
      };
      auto invalid = [&](int dy, int dx) { return fixed.sdn[index(dy, dx)].cls == kClassInvalid; };
      auto value = [&](int dy, int dx) { return int64_t(fixed.sdn[index(dy, dx)].lin()); };
      const int own = channel_at(cfg, x, y);
      const size_t i = size_t(y) * width + x;
      double estimate[4];
      for (int k = 0; k < 4; ++k) {
        if (k == own) {
          estimate[k] = filtered[i];
          continue;
        }
        Offset taps[8];
        int n = rgbir_taps(cfg, x, y, width, height, k, invalid, value, taps);
        double sum = 0;
        for (int t = 0; t < n; ++t) sum += filtered[index(taps[t].dy, taps[t].dx)];
        estimate[k] = n ? sum / n : 0.0;
      }
      rgb[0][i] = estimate[kChannelR];
      rgb[1][i] = estimate[kChannelG];
      rgb[2][i] = estimate[kChannelB];
      ir_estimate[i] = estimate[kChannelIr];
      if (own == kChannelIr) ir_sample[size_t(y / 2) * (width / 2) + x / 2] = filtered[i];
    }
  }
}

}  // namespace

DoubleResult Model::compute_double(const Config& config, const Tables& tables,
                                   const RawFrame& frame, const FrameResult* fixed_result,
                                   const ReferenceFrame* reference,
                                   const std::vector<double>* grid) {
  FrameResult own;
  if (!fixed_result) own = compute(config, tables, Stamp{}, frame);
  const FrameResult& fixed = fixed_result ? *fixed_result : own;
  Cfg cfg = decode_config(config);
  const int width = frame.width;
  const int height = frame.height;
  const size_t count = size_t(width) * height;

  DoubleResult result;
  result.width = width;
  result.height = height;

  // Merge with the integer decisions of the fixed model
  std::vector<double> gain = gain_double(cfg, tables.lsc, width, height);
  result.merged.resize(count);
  result.saturated.resize(count);
  for (size_t i = 0; i < count; ++i) {
    MergeInput in;
    for (int e = 0; e < kExposures; ++e) {
      in.sat[e] = fixed.fe_saturated[e][i];
      in.level[e] = fixed.fe_level[e][i];
      in.gained[e] = fixed.fe_value[e][i];
    }
    MergeDecision decision = merge_decide(cfg, tables.ghost, in);
    double sum = 0;
    for (int e = 0; e < kExposures; ++e) {
      double normalized = in.level[e] * gain[i] * cfg.ratio[e] / 256.0;
      sum += decision.weight[e] * std::min(normalized, kLinMaxValue);
    }
    result.merged[i] = sum / 4096.0;
    result.saturated[i] = fixed.merged[i].cls == kClassSaturated;
  }

  // Temporal blend on the fixed model's weights. A reference without
  // double values falls back to the stored samples.
  result.tnr = result.merged;
  for (size_t i = 0; i < count; ++i) {
    int weight = fixed.tnr_weight.empty() ? 0 : fixed.tnr_weight[i];
    if (!weight) continue;
    double previous = 0;
    if (reference && reference->value.size() == count) {
      previous = reference->value[i];
    } else if (reference && reference->words.size() == count) {
      previous = ref_decode(reference->words[i]).prot.sample.value();
    }
    result.tnr[i] = (result.merged[i] * (256 - weight) + previous * weight) / 256.0;
  }

  // Spatial denoise on the fixed model's direction and strength
  Plane<Sample> temporal_fixed(width, height, fixed.tnr);
  std::vector<SdnChoice> choices;
  StoreView clean;
  clean.base = &temporal_fixed;
  sdn_filter(cfg, tables.sdn, temporal_fixed, clean, &choices);
  std::vector<double> filtered(count);
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      size_t i = size_t(y) * width + x;
      double c = result.tnr[i];
      if (choices[i].direction < 0) {
        filtered[i] = c;
        continue;
      }
      const int* pair = kSdnPair[choices[i].direction];
      double tap[2];
      for (int k = 0; k < 2; ++k) {
        int r = y + pair[2 * k], col = x + pair[2 * k + 1];
        if (cfg.pattern == kPatternRgbIr4) four_by_four_tap(x, y, width, height, r, col);
        r = mirror(r, height);
        col = mirror(col, width);
        size_t j = size_t(r) * width + col;
        tap[k] = fixed.tnr[j].cls == kClassInvalid ? c : result.tnr[j];
      }
      filtered[i] = c + choices[i].strength * (tap[0] + tap[1] - 2 * c) / 256.0;
    }
  }

  // Demosaic and colour matrix
  std::vector<double> rgb[3];
  for (auto& plane : rgb) plane.resize(count);
  std::vector<double> ir_estimate;
  if (rgb_ir(cfg)) rgbir_double(cfg, fixed, filtered, rgb, ir_estimate, result.ir);
  for (int y = 0; y < height && !rgb_ir(cfg); ++y) {
    auto tap = [&](int dy, int dx) {
      return filtered[size_t(mirror(y + dy, height)) * width + mirror(dx, width)];
    };
    for (int x = 0; x < width; ++x) {
      double c = tap(0, x);
      double h1 = tap(0, x - 1) + tap(0, x + 1);
      double v1 = tap(-1, x) + tap(1, x);
      double h2 = tap(0, x - 2) + tap(0, x + 2);
      double v2 = tap(-2, x) + tap(2, x);
      double d1 = tap(-1, x - 1) + tap(-1, x + 1) + tap(1, x - 1) + tap(1, x + 1);
      double f_g = clamp_value((8 * c + 4 * (h1 + v1) - 2 * (h2 + v2)) / 16);
      double f_row = clamp_value((10 * c + 8 * h1 - 2 * h2 - 2 * d1 + v2) / 16);
      double f_col = clamp_value((10 * c + 8 * v1 - 2 * v2 - 2 * d1 + h2) / 16);
      double f_diag = clamp_value((12 * c + 4 * d1 - 3 * (h2 + v2)) / 16);
      double out[3];
      switch (bayer_colour(cfg.cfa, x, y)) {
        case 0: out[0] = c, out[1] = f_g, out[2] = f_diag; break;
        case 3: out[0] = f_diag, out[1] = f_g, out[2] = c; break;
        case 1: out[0] = f_row, out[1] = c, out[2] = f_col; break;
        default: out[0] = f_col, out[1] = c, out[2] = f_row; break;
      }
      size_t i = size_t(y) * width + x;
      for (int k = 0; k < 3; ++k) rgb[k][i] = out[k];
    }
  }

  std::vector<double> linear[3];
  for (auto& plane : linear) plane.resize(count);
  for (size_t i = 0; i < count; ++i) {
    for (int row = 0; row < 3; ++row) {
      double value = cfg.ccm_offset[row];
      for (int col = 0; col < 3; ++col) value += cfg.ccm[row][col] / 4096.0 * rgb[col][i];
      if (!ir_estimate.empty() && cfg.ccm_ir[row]) {
        value += cfg.ccm_ir[row] / 4096.0 * ir_estimate[i];
        if (fixed.demosaic_ir_saturated[i]) value = kLinMaxValue;
      }
      linear[row][i] = clamp_value(value);
    }
  }

  // Zone gains T * N / Y for the next frame
  result.zone_gain.assign(kZones, 1.0);
  {
    std::vector<double> ysum(kZones, 0.0), pixels(kZones, 0.0);
    for (int y = 0; y < height; ++y) {
      for (int x = 0; x < width; ++x) {
        size_t i = size_t(y) * width + x;
        int z = 16 * std::min(y >> cfg.zone_log2_y, 15) + std::min(x >> cfg.zone_log2_x, 15);
        double luminance = (linear[0][i] + 2 * linear[1][i] + linear[2][i]) / 4;
        ysum[z] += std::min(luminance, 65535.0);
        pixels[z] += 1;
      }
    }
    double low = cfg.ltm_min / 256.0, high = cfg.ltm_max / 256.0;
    for (int zy = 0; zy < cfg.zones_y; ++zy) {
      for (int zx = 0; zx < cfg.zones_x; ++zx) {
        int z = 16 * zy + zx;
        double gain = ysum[z] > 0 ? cfg.ltm_target * pixels[z] / ysum[z] : high;
        result.zone_gain[z] = std::clamp(gain, low, high);
      }
    }
  }

  // Local gain, bilinear between the zone centres
  if (grid) {
    auto axis = [](int position, int log2_size, int nodes, int* first, int* second) {
      double size = 1 << log2_size;
      double offset = position - size / 2;
      if (offset < 0) {
        *first = *second = 0;
        return 0.0;
      }
      int node = int(offset / size);
      if (node >= nodes - 1) {
        *first = *second = nodes - 1;
        return 0.0;
      }
      *first = node;
      *second = node + 1;
      return (offset - node * size) / size;
    };
    constexpr double kTop = ((1 << 26) - 1) / 64.0;
    for (int y = 0; y < height; ++y) {
      int j0, j1;
      double fy = axis(y, cfg.zone_log2_y, cfg.zones_y, &j0, &j1);
      for (int x = 0; x < width; ++x) {
        int i0, i1;
        double fx = axis(x, cfg.zone_log2_x, cfg.zones_x, &i0, &i1);
        auto node = [&](int j, int i) { return (*grid)[16 * j + i]; };
        double h0 = node(j0, i0) * (1 - fx) + node(j0, i1) * fx;
        double h1 = node(j1, i0) * (1 - fx) + node(j1, i1) * fx;
        double gain = h0 * (1 - fy) + h1 * fy;
        size_t i = size_t(y) * width + x;
        for (auto& plane : linear) plane[i] = std::min(plane[i] * gain, kTop);
      }
    }
  }

  // IR curve on the IR plane samples, 10-bit scale
  if (!result.ir.empty()) {
    const std::vector<uint16_t> fallback(kToneDefault, kToneDefault + kToneEntries);
    const std::vector<uint16_t>& curve = tables.ir.size() == size_t(kToneEntries) ? tables.ir : fallback;
    for (double& value : result.ir) {
      double y = cfg.tone_enable ? tone_double(curve, value) : std::min(value, 4095.0);
      value = std::clamp(y / 4.0, 0.0, 1023.0);
    }
  }

  std::vector<double> display[3];
  for (auto& plane : display) plane.resize(count);
  for (size_t i = 0; i < count; ++i) {
    for (int row = 0; row < 3; ++row) {
      double value = linear[row][i];
      display[row][i] = cfg.tone_enable ? tone_double(tables.tone, value)
                                        : std::min(value, 4095.0);
    }
  }

  // YUV and 4:2:0
  std::vector<double> yuv[3];
  for (auto& plane : yuv) plane.resize(count);
  for (size_t i = 0; i < count; ++i) {
    for (int component = 0; component < 3; ++component) {
      double acc = 0;
      for (int j = 0; j < 3; ++j) acc += cfg.yuv[component][j] * display[j][i];
      yuv[component][i] = std::clamp(cfg.yuv_offset[component] + acc / 32768.0, 0.0, 1023.0);
    }
  }
  result.y = yuv[0];
  const int pairs = width / 2;
  result.u.resize(size_t(pairs) * (height / 2));
  result.v.resize(size_t(pairs) * (height / 2));
  for (int r = 0; r < height / 2; ++r) {
    for (int k = 0; k < pairs; ++k) {
      size_t top = size_t(2 * r) * width + 2 * k, bottom = top + width;
      size_t out = size_t(r) * pairs + k;
      result.u[out] = (yuv[1][top] + yuv[1][top + 1] + yuv[1][bottom] + yuv[1][bottom + 1]) / 4;
      result.v[out] = (yuv[2][top] + yuv[2][top + 1] + yuv[2][bottom] + yuv[2][bottom + 1]) / 4;
    }
  }
  return result;
}

// Merge accuracy as the merge chapter defines it
RedStats merge_accuracy(const DoubleResult& reference, const FrameResult& fixed) {
  std::vector<double> measured(fixed.merged.size());
  std::vector<uint8_t> mask(fixed.merged.size());
  for (size_t i = 0; i < measured.size(); ++i) {
    measured[i] = fixed.merged[i].value();
    mask[i] = !reference.saturated[i];
  }
  return red(reference.merged, measured, mask);
}

}  // namespace da
