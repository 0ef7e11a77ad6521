#pragma once

#include <cstdint>
#include <map>
#include <tuple>
#include <utility>
#include <vector>

#include "da_model_internal.h"

namespace da {

template <typename T>
struct Plane {
  int width = 0;
  int height = 0;
  std::vector<T> data;

  Plane() = default;
  Plane(int w, int h) : width(w), height(h), data(size_t(w) * h) {}
  Plane(int w, int h, std::vector<T> values) : width(w), height(h), data(std::move(values)) {}
  T& at(int row, int col) { return data[size_t(row) * width + col]; }
  const T& at(int row, int col) const { return data[size_t(row) * width + col]; }
};

// Reflection about the edge pixel, without repeating it
inline int mirror(int index, int size) {
  if (index < 0) return -index;
  if (index >= size) return 2 * size - 2 - index;
  return index;
}

inline bool in_frame(int row, int col, int width, int height) {
  return row >= 0 && row < height && col >= 0 && col < width;
}

// Read position of a 4x4 tap at (row, col) of centre (x, y). A tap outside
// the frame takes its partner through the centre, and near a corner, where
// that lies outside too, the tap mirrored about the centre in its outside
// coordinate. Both keep the channel, which the edge mirror would not.
inline void four_by_four_tap(int x, int y, int width, int height, int& row, int& col) {
  if (in_frame(row, col, width, height)) return;
  const int partner_row = 2 * y - row, partner_col = 2 * x - col;
  if (in_frame(partner_row, partner_col, width, height)) {
    row = partner_row;
    col = partner_col;
    return;
  }
  if (row < 0 || row >= height) row = partner_row;
  if (col < 0 || col >= width) col = partner_col;
}

// Decoded pixel as the line store hands it on: class and W. A concealed
// pixel carries the mean of its neighbours, which need not be a sample.
struct Tap {
  uint8_t cls = kClassValid;
  uint64_t wide = 0;

  uint32_t lin() const { return uint32_t((wide + 128) >> 8); }
  Sample sample() const { return round_wide(wide, cls); }
  bool operator==(const Tap& other) const { return cls == other.cls && wide == other.wide; }
  bool operator!=(const Tap& other) const { return !(*this == other); }
};

inline Tap tap_of(const Sample& sample) { return Tap{sample.cls, sample.wide()}; }

// Direction and strength of a filtered pixel, direction -1 where bypassed
struct SdnChoice {
  int direction = -1;
  int strength = 0;
};

extern const int kSdnPair[4][4];  // dy, dx of tap a, then of tap b
struct StoreView;
std::vector<Sample> sdn_filter(const Cfg& cfg, const std::vector<uint16_t>& table,
                               const Plane<Sample>& input, const StoreView& stored,
                               std::vector<SdnChoice>* choices = nullptr);

}  // namespace da

namespace da {

int bayer_colour(int cfa, int x, int y);  // 0 R, 1 Gr, 2 Gb, 3 B

// RGB-IR demosaic result of one pixel, and the IR sample of each beat of
// the rows that hold IR sites, in IR plane order
struct IrPlanes {
  std::vector<uint32_t> estimate;
  std::vector<uint8_t> saturated;
  std::vector<uint32_t> sample;
};

std::vector<Rgb> demosaic(const Cfg& cfg, const Plane<Sample>& input, const StoreView& stored,
                          IrPlanes* ir = nullptr);
std::vector<Rgb> colour_matrix(const Cfg& cfg, const std::vector<Rgb>& input,
                               const IrPlanes* ir = nullptr);

// RGB-IR CANDIDATES
// Offsets of the 5 x 5 window by ring (squared distance 1, 2, 4, 5, 8), each
// ring in (dy, dx) order
struct Offset {
  int dy, dx;
};
extern const Offset kRingOffsets[24];
extern const int kRingStart[6];

// Taps that form the estimate of channel k at (x, y) of an RGB-IR frame:
// up to eight window offsets after the position rule (ring 5 of a 4x4 R, B
// or IR site holds eight G sites), so each names the tap
// that is read. invalid(dy, dx) and value(dy, dx) read the tap at such an
// offset, after the edge mirror in 2x2 frames. Returns the count, 0 where no
// ring is left.
template <typename Invalid, typename Value>
int rgbir_taps(const Cfg& cfg, int x, int y, int width, int height, int k,
               const Invalid& invalid, const Value& value, Offset taps[8]) {
  const bool four_by_four = cfg.pattern == kPatternRgbIr4;
  for (int ring = 0; ring < 5; ++ring) {
    Offset site[8];
    int sites = 0;
    for (int i = kRingStart[ring]; i < kRingStart[ring + 1]; ++i) {
      const Offset& offset = kRingOffsets[i];
      if (channel_at(cfg, x + offset.dx, y + offset.dy) == k) site[sites++] = offset;
    }
    if (!sites) continue;

    int left = 0;
    for (int i = 0; i < sites; ++i) {
      Offset read = site[i];
      int row = y + read.dy, col = x + read.dx;
      if (four_by_four && !in_frame(row, col, width, height)) {
        int partner_row = y - read.dy, partner_col = x - read.dx;
        if (!in_frame(partner_row, partner_col, width, height)) continue;
        if (channel_at(cfg, partner_col, partner_row) != k) continue;
        read = {-read.dy, -read.dx};
      }
      if (invalid(read.dy, read.dx)) continue;
      taps[left++] = read;
    }
    if (!left) continue;

    // Two whole pairs through the centre: the flatter pair, the first on a tie
    bool two_pairs = sites == 4 && left == 4;
    for (int i = 0; two_pairs && i < 4; ++i) {
      bool paired = false;
      for (int j = 0; j < 4; ++j) {
        paired |= site[j].dy == -site[i].dy && site[j].dx == -site[i].dx;
      }
      two_pairs = paired;
    }
    if (two_pairs) {
      int partner = 1;
      while (site[partner].dy != -site[0].dy || site[partner].dx != -site[0].dx) ++partner;
      Offset first[2] = {taps[0], taps[partner]};
      Offset second[2];
      for (int i = 1, n = 0; i < 4; ++i) {
        if (i != partner) second[n++] = taps[i];
      }
      auto spread = [&](const Offset* pair) {
        auto a = value(pair[0].dy, pair[0].dx), b = value(pair[1].dy, pair[1].dx);
        return a > b ? a - b : b - a;
      };
      const Offset* chosen = spread(second) < spread(first) ? second : first;
      taps[0] = chosen[0];
      taps[1] = chosen[1];
      return 2;
    }
    return left;
  }
  return 0;
}

}  // namespace da

namespace da {

uint16_t noise_default(int entry);

// The frame's temporal stage. reference is nullptr when the frame uses none.
void temporal_denoise(const Cfg& cfg, const std::vector<uint16_t>& noise_table,
                      const Plane<Sample>& input, const Injection& injection,
                      const ReferenceFrame* reference, const Rules& rules, FrameResult& result);

}  // namespace da

namespace da {

extern const uint16_t kToneDefault[kToneEntries];
void tone_segment(uint32_t value, int* segment, int* fraction);
uint16_t tone_curve(const std::vector<uint16_t>& table, uint32_t value);
std::vector<Rgb> tone_map(const Cfg& cfg, const std::vector<uint16_t>& table,
                          const std::vector<Rgb>& input);
// ir_display and ir from ir_sample through the IR curve
void ir_curve(const Cfg& cfg, const std::vector<uint16_t>& table, FrameResult& result);

// Gain of pixel (x, y) interpolated from a grid of 256 zone gains, u4.8
uint32_t ltm_pixel_gain(const Cfg& cfg, const std::vector<uint16_t>& grid, int x, int y);
std::vector<Rgb> local_gain(const Cfg& cfg, const std::vector<uint16_t>& grid,
                            const std::vector<Rgb>& input);
// Histogram, zone records and the gains built from them
void collect_statistics(const Cfg& cfg, const std::vector<Rgb>& input, FrameResult& result);

}  // namespace da

namespace da {

std::vector<uint32_t> lsc_gain(const Cfg& cfg, const std::vector<uint16_t>& table, int width,
                               int height);
void front_end(const Cfg& cfg, const std::vector<uint16_t>& lsc_table,
               const Plane<uint16_t> (&code)[kExposures], const Plane<uint8_t> (&flag)[kExposures],
               const std::vector<WordFlip>& window_flips, FrameResult& result);

}  // namespace da

namespace da {

extern const uint16_t kGhostDefault[kGhostEntries];

struct MergeInput {
  bool sat[kExposures];
  uint32_t level[kExposures];
  uint32_t gained[kExposures];
};

struct MergeDecision {
  uint64_t fine[kExposures];        // u20.16, for the blend
  uint64_t normalized[kExposures];  // u20.14, for the ghost check
  bool clip[kExposures];
  uint32_t weight[kExposures];      // after the ghost check
  bool ghost = false;
  uint8_t cls = kClassValid;
};

MergeDecision merge_decide(const Cfg& cfg, const std::vector<uint16_t>& ghost_table,
                           const MergeInput& in);
Sample merge_pixel(const MergeDecision& decision);
std::vector<Sample> merge(const Cfg& cfg, const std::vector<uint16_t>& ghost_table,
                          FrameResult& result);

}  // namespace da

namespace da {

void yuv_convert(const Cfg& cfg, const std::vector<Rgb>& display, FrameResult& result);
void chroma_subsample(const std::vector<WordFlip>& flips, FrameResult& result);

}  // namespace da

namespace da {

// Stored rows as each reading row sees them through a protected line store.
// Only pixels with flips differ from the input plane.
struct StoreView {
  const Plane<Sample>* base = nullptr;
  Plane<uint8_t> affected;
  std::map<std::tuple<int, int, int>, Tap> overrides;  // reading row, row, col

  Tap at(int reading_row, int row, int col) const;
};

// Counts go to first_counter (corrected), + 1 (concealed) and + 2 (invalid).
// A stored row is read by each of the next rows rows, of which the last
// rows / 2 of a frame are generated after it. invalid_serves keeps the rule
// of release 1.0, in which every good neighbour served. cfg gives the
// pattern, nullptr for Bayer.
StoreView line_store(const Plane<Sample>& input, const std::vector<WordFlip>& flips,
                     Events& events, int first_counter, int rows = 4,
                     bool invalid_serves = false, const Cfg* cfg = nullptr);

void align_pool(const RawFrame& frame, int exposures, const std::vector<WordFlip>& flips,
                Plane<uint16_t> (&code)[kExposures], Plane<uint8_t> (&flag)[kExposures],
                FrameResult& result);

}  // namespace da
