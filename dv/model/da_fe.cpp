#include <algorithm>
#include <map>

#include "da_model_internal.h"
#include "da_stages.h"

namespace da {

namespace {

constexpr uint32_t kPoison = (1u << 1) | (1u << 2) | (1u << 4) | (1u << 8) | (1u << 16);

// One exposure's rows as read back from the window RAMs
struct StoredRows {
  Plane<uint16_t> code;
  Plane<uint8_t> corrected;
  Plane<uint8_t> uncorrectable;
};

StoredRows store_rows(const Plane<uint16_t>& code, const Plane<uint8_t>& flag,
                      const std::map<std::pair<int, int>, uint64_t>& flips) {
  const int width = code.width;
  const int height = code.height;
  StoredRows rows{code, Plane<uint8_t>(width, height), Plane<uint8_t>(width, height)};

  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; x += 2) {
      bool flag0 = flag.at(y, x), flag1 = flag.at(y, x + 1);
      auto found = flips.find({y, x});
      if (!flag0 && !flag1 && found == flips.end()) continue;

      uint32_t a = secded_encode(code.at(y, x), 12) ^ (flag0 ? kPoison : 0);
      uint32_t b = secded_encode(code.at(y, x + 1), 12) ^ (flag1 ? kPoison : 0);
      uint64_t word = 0;
      for (int i = 0; i < 18; ++i) {
        word |= uint64_t((a >> i) & 1) << (2 * i);
        word |= uint64_t((b >> i) & 1) << (2 * i + 1);
      }
      if (found != flips.end()) word ^= found->second;

      auto decoded = pair_decode(word);
      for (int lane = 0; lane < 2; ++lane) {
        rows.code.at(y, x + lane) = decoded[lane].data;
        rows.corrected.at(y, x + lane) = decoded[lane].corrected;
        rows.uncorrectable.at(y, x + lane) = decoded[lane].uncorrectable;
      }
    }
  }
  return rows;
}

}  // namespace

// LENS SHADING
std::vector<uint32_t> lsc_gain(const Cfg& cfg, const std::vector<uint16_t>& table, int width,
                               int height) {
  std::vector<uint32_t> gain(size_t(width) * height, 65536);
  if (!cfg.lsc_enable) return gain;

  const int kx = cfg.lsc_cell_log2_x ? cfg.lsc_cell_log2_x : 8;
  const int ky = cfg.lsc_cell_log2_y ? cfg.lsc_cell_log2_y : 8;
  auto node = [&](int channel, int i, int j) -> int64_t {
    return table[289 * channel + 17 * j + i];
  };

  for (int y = 0; y < height; ++y) {
    int j = y >> ky;
    int fy = y - (j << ky);
    int j0 = std::min(j, 16), j1 = std::min(j + 1, 16);
    for (int x = 0; x < width; ++x) {
      int phase = 2 * (y & 1) + (x & 1);
      int channel = cfg.pattern == kPatternRgbIr4 ? channel_at(cfg, x, y) : phase ^ cfg.cfa;
      int i = x >> kx;
      int fx = x - (i << kx);
      int i0 = std::min(i, 16), i1 = std::min(i + 1, 16);

      // V is exact in u2.18; the gain is rounded once, to u2.16
      auto column = [&](int node_i) -> int64_t {
        int64_t sum = node(channel, node_i, j0) * ((1 << ky) - fy) + node(channel, node_i, j1) * fy;
        return sum * (1 << (8 - ky));
      };
      int64_t across = column(i0) * ((1 << kx) - fx) + column(i1) * fx;
      gain[size_t(y) * width + x] = uint32_t((across * (1 << (8 - kx)) + 512) >> 10);
    }
  }
  return gain;
}

// FRONT END
void front_end(const Cfg& cfg, const std::vector<uint16_t>& lsc_table,
               const Plane<uint16_t> (&code)[kExposures], const Plane<uint8_t> (&flag)[kExposures],
               const std::vector<WordFlip>& window_flips, FrameResult& result) {
  const int width = code[0].width;
  const int height = code[0].height;
  result.lsc_gain = lsc_gain(cfg, lsc_table, width, height);

  // Lane 3 of a three-exposure frame stores nothing, counts nothing and
  // hands on zero.
  for (int e = 0; e < kExposures; ++e) {
    if (e >= cfg.exposures) {
      result.fe_level[e].assign(size_t(width) * height, 0);
      result.fe_value[e].assign(size_t(width) * height, 0);
      result.fe_saturated[e].assign(size_t(width) * height, 0);
      continue;
    }
    std::map<std::pair<int, int>, uint64_t> flips;
    for (const WordFlip& flip : window_flips) {
      if (flip.exposure == e) flips[{flip.row, flip.col & ~1}] ^= flip.mask;
    }
    StoredRows stored = store_rows(code[e], flag[e], flips);

    std::vector<uint32_t>& level_out = result.fe_level[e];
    std::vector<uint32_t>& gained_out = result.fe_value[e];
    std::vector<uint8_t>& sat_out = result.fe_saturated[e];
    level_out.assign(size_t(width) * height, 0);
    gained_out.assign(size_t(width) * height, 0);
    sat_out.assign(size_t(width) * height, 0);

    const bool four_by_four = cfg.pattern == kPatternRgbIr4;
    for (int y = 0; y < height; ++y) {
      auto row_of = [&](int r) -> const uint16_t* {
        return r == y + 2 ? &code[e].at(r, 0) : &stored.code.at(r, 0);
      };
      for (int x = 0; x < width; ++x) {
        auto tap = [&](int dy, int col) -> int {
          int row = y + dy;
          if (four_by_four) four_by_four_tap(x, y, width, height, row, col);
          return row_of(mirror(row, height))[mirror(col, width)];
        };
        int centre = tap(0, x);
        int channel = channel_at(cfg, x, y);
        bool diagonal_only = four_by_four && (channel == kChannelR || channel == kChannelB);
        bool lost = flag[e].at(y, x) || stored.uncorrectable.at(y, x);
        if (stored.corrected.at(y, x)) ++result.events.count[kCntFeCorrected];
        if (stored.uncorrectable.at(y, x)) ++result.events.count[kCntFeUncorrectable];

        int replaced = centre;
        bool replace = lost;
        if (!replace && cfg.dpc_enable) {
          int max8 = -1, min8 = 1 << 30;
          for (int dy = -2; dy <= 2; dy += 2) {
            for (int dx = -2; dx <= 2; dx += 2) {
              if ((!dy || !dx) && (diagonal_only || (!dy && !dx))) continue;
              int value = tap(dy, x + dx);
              max8 = std::max(max8, value);
              min8 = std::min(min8, value);
            }
          }
          replace = centre > max8 + cfg.dpc_threshold || centre + cfg.dpc_threshold < min8;
        }
        if (replace) {
          replaced = diagonal_only
                         ? (tap(-2, x - 2) + tap(-2, x + 2) + tap(2, x - 2) + tap(2, x + 2) + 2) >> 2
                         : (tap(-2, x) + tap(2, x) + tap(0, x - 2) + tap(0, x + 2) + 2) >> 2;
          ++result.events.count[kCntDpcReplaced];
        }

        int slot = four_by_four ? channel : 2 * (y & 1) + (x & 1);
        int black = cfg.black[e][slot];
        size_t index = size_t(y) * width + x;
        sat_out[index] = replaced >= cfg.white[e];
        level_out[index] = replaced > black ? replaced - black : 0;
        gained_out[index] = level_out[index] * result.lsc_gain[index];
      }
    }
  }
}

}  // namespace da
