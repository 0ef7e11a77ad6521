#include <algorithm>

#include "da_model_internal.h"
#include "da_stages.h"

namespace da {

namespace {

enum Colour { kRed, kGreenRed, kGreenBlue, kBlue };

// Bayer colour of a pixel, greens split by the colour of their row
Colour colour_at(int cfa, int x, int y) {
  static const char kOrder[4][4] = {
      {'R', 'G', 'G', 'B'}, {'G', 'R', 'B', 'G'}, {'G', 'B', 'R', 'G'}, {'B', 'G', 'G', 'R'}};
  char colour = kOrder[cfa & 3][2 * (y & 1) + (x & 1)];
  if (colour == 'R') return kRed;
  if (colour == 'B') return kBlue;
  char row_other = kOrder[cfa & 3][2 * (y & 1) + ((x + 1) & 1)];
  return row_other == 'R' ? kGreenRed : kGreenBlue;
}

int64_t floor_shift(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

uint32_t clamp_lin(int64_t value) {
  if (value < 0) return 0;
  if (value > int64_t(kLinMax)) return kLinMax;
  return uint32_t(value);
}

}  // namespace

int bayer_colour(int cfa, int x, int y) { return colour_at(cfa, x, y); }

const Offset kRingOffsets[24] = {
    {-1, 0},  {0, -1},  {0, 1},   {1, 0},                                          // 1
    {-1, -1}, {-1, 1},  {1, -1},  {1, 1},                                          // 2
    {-2, 0},  {0, -2},  {0, 2},   {2, 0},                                          // 4
    {-2, -1}, {-2, 1},  {-1, -2}, {-1, 2}, {1, -2}, {1, 2}, {2, -1}, {2, 1},      // 5
    {-2, -2}, {-2, 2},  {2, -2},  {2, 2}};                                         // 8
const int kRingStart[6] = {0, 4, 8, 12, 20, 24};

namespace {

// Mean of n taps: Q[n] = 2^27 / n with 1/3 rounded up for n up to 4, and
// R[n] = 2^29 / n rounded up for the five to eight G taps of ring 5
uint32_t tap_mean(uint64_t sum, int n) {
  static const uint64_t kQ[5] = {0, uint64_t(1) << 27, uint64_t(1) << 26, 44739243, uint64_t(1) << 25};
  static const uint64_t kR[9] = {0, 0, 0, 0, 0, 107374183, 89478486, 76695845, uint64_t(1) << 26};
  if (n > 4) return uint32_t((sum * kR[n] + (uint64_t(1) << 28)) >> 29);
  return uint32_t((sum * kQ[n] + (uint64_t(1) << 26)) >> 27);
}

void rgbir_demosaic(const Cfg& cfg, const Plane<Sample>& input, const StoreView& stored,
                    std::vector<Rgb>& output, IrPlanes* ir) {
  const int width = input.width;
  const int height = input.height;
  if (ir) {
    ir->estimate.assign(input.data.size(), 0);
    ir->saturated.assign(input.data.size(), 0);
    ir->sample.assign(size_t(width / 2) * (height / 2), 0);
  }

  for (int y = 0; y < height; ++y) {
    // Row y + 2 as it arrived, the others from the line store; the edge
    // mirror keeps the channel in 2x2 frames and leaves 4x4 taps inside
    auto tap = [&](int row, int col) -> Tap {
      row = mirror(row, height);
      col = mirror(col, width);
      return row == y + 2 ? tap_of(input.at(row, col)) : stored.at(y + 2, row, col);
    };

    for (int x = 0; x < width; ++x) {
      Tap window[5][5];
      for (int dy = -2; dy <= 2; ++dy) {
        for (int dx = -2; dx <= 2; ++dx) window[dy + 2][dx + 2] = tap(y + dy, x + dx);
      }
      auto invalid = [&](int dy, int dx) { return window[dy + 2][dx + 2].cls == kClassInvalid; };
      auto value = [&](int dy, int dx) { return int64_t(window[dy + 2][dx + 2].lin()); };

      const Tap& centre = window[2][2];
      const int own = channel_at(cfg, x, y);
      uint32_t estimate[4] = {};
      bool ir_saturated = false;
      for (int k = 0; k < 4; ++k) {
        if (k == own) {
          estimate[k] = centre.lin();
          if (k == kChannelIr) ir_saturated = centre.cls == kClassSaturated;
          continue;
        }
        Offset taps[8];
        int n = rgbir_taps(cfg, x, y, width, height, k, invalid, value, taps);
        uint64_t sum = 0;
        for (int i = 0; i < n; ++i) {
          const Tap& read = window[taps[i].dy + 2][taps[i].dx + 2];
          sum += read.lin();
          if (k == kChannelIr && read.cls == kClassSaturated) ir_saturated = true;
        }
        estimate[k] = n ? tap_mean(sum, n) : 0;
      }

      size_t index = size_t(y) * width + x;
      output[index] = {estimate[kChannelR], estimate[kChannelG], estimate[kChannelB]};
      if (!ir) continue;
      ir->estimate[index] = estimate[kChannelIr];
      ir->saturated[index] = ir_saturated;
      if (own == kChannelIr) ir->sample[size_t(y / 2) * (width / 2) + x / 2] = centre.lin();
    }
  }
}

}  // namespace

std::vector<Rgb> demosaic(const Cfg& cfg, const Plane<Sample>& input, const StoreView& stored,
                          IrPlanes* ir) {
  const int width = input.width;
  const int height = input.height;
  std::vector<Rgb> output(input.data.size());
  if (rgb_ir(cfg)) {
    rgbir_demosaic(cfg, input, stored, output, ir);
    return output;
  }
  if (ir) {
    ir->estimate.assign(input.data.size(), 0);
    ir->saturated.assign(input.data.size(), 0);
    ir->sample.clear();
  }

  for (int y = 0; y < height; ++y) {
    // Rows of the window after mirroring, row y + 2 as it arrived
    int rows[5];
    for (int dy = -2; dy <= 2; ++dy) rows[dy + 2] = mirror(y + dy, height);
    auto tap = [&](int dy, int col) -> int64_t {
      int row = rows[dy + 2];
      int c = mirror(col, width);
      return row == y + 2 ? input.at(row, c).lin() : stored.at(y + 2, row, c).lin();
    };

    for (int x = 0; x < width; ++x) {
      int64_t c = tap(0, x);
      int64_t h1 = tap(0, x - 1) + tap(0, x + 1);
      int64_t v1 = tap(-1, x) + tap(1, x);
      int64_t h2 = tap(0, x - 2) + tap(0, x + 2);
      int64_t v2 = tap(-2, x) + tap(2, x);
      int64_t d1 = tap(-1, x - 1) + tap(-1, x + 1) + tap(1, x - 1) + tap(1, x + 1);

      auto channel = [](int64_t filter) { return clamp_lin(floor_shift(filter + 8, 4)); };
      uint32_t centre = uint32_t(c);
      uint32_t f_g = channel(8 * c + 4 * (h1 + v1) - 2 * (h2 + v2));
      uint32_t f_row = channel(10 * c + 8 * h1 - 2 * h2 - 2 * d1 + v2);
      uint32_t f_col = channel(10 * c + 8 * v1 - 2 * v2 - 2 * d1 + h2);
      uint32_t f_diag = channel(12 * c + 4 * d1 - 3 * (h2 + v2));

      Rgb& out = output[size_t(y) * width + x];
      switch (colour_at(cfg.cfa, x, y)) {
        case kRed: out = {centre, f_g, f_diag}; break;
        case kBlue: out = {f_diag, f_g, centre}; break;
        case kGreenRed: out = {f_row, centre, f_col}; break;
        case kGreenBlue: out = {f_col, centre, f_row}; break;
      }
    }
  }
  return output;
}

std::vector<Rgb> colour_matrix(const Cfg& cfg, const std::vector<Rgb>& input,
                               const IrPlanes* ir) {
  const bool ir_column = rgb_ir(cfg) && ir && !ir->estimate.empty();
  std::vector<Rgb> output(input.size());
  for (size_t i = 0; i < input.size(); ++i) {
    const int64_t x[3] = {input[i].r, input[i].g, input[i].b};
    uint32_t y[3];
    for (int row = 0; row < 3; ++row) {
      int64_t total = int64_t(cfg.ccm_offset[row]) * (int64_t(1) << 18);
      for (int col = 0; col < 3; ++col) total += int64_t(cfg.ccm[row][col]) * x[col];
      if (ir_column) {
        total += int64_t(cfg.ccm_ir[row]) * ir->estimate[i];
        if (ir->saturated[i] && cfg.ccm_ir[row]) {
          y[row] = kLinMax;
          continue;
        }
      }
      y[row] = clamp_lin(floor_shift(total + (1 << 11), 12));
    }
    output[i] = {y[0], y[1], y[2]};
  }
  return output;
}

}  // namespace da
