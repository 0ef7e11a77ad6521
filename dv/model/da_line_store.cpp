#include <algorithm>
#include <map>

#include "da_model_internal.h"
#include "da_stages.h"

namespace da {

namespace {

constexpr int kWordPixels = 4;  // two beats per RAM word

struct Flip {
  uint32_t mask;
  int from_row;
};

enum Kind { kNone = -1, kCorrected = 0, kConcealed = 1, kInvalid = 2 };

}  // namespace

int store_seen_from(int row, int col, int reads) {
  int first_ram_reader = col < kWordPixels ? row + 2 : row + 1;
  return first_ram_reader + std::max(reads, 0);
}

Tap StoreView::at(int reading_row, int row, int col) const {
  if (!affected.data.empty() && affected.at(row, col)) {
    auto found = overrides.find({reading_row, row, col});
    if (found != overrides.end()) return found->second;
  }
  return tap_of(base->at(row, col));
}

StoreView line_store(const Plane<Sample>& input, const std::vector<WordFlip>& flips,
                     Events& events, int first_counter, int rows, bool invalid_serves,
                     const Cfg* cfg) {
  StoreView view;
  view.base = &input;
  if (flips.empty()) return view;

  const int width = input.width;
  const int height = input.height;
  view.affected = Plane<uint8_t>(width, height);

  std::map<std::pair<int, int>, std::vector<Flip>> flips_of;
  for (const WordFlip& flip : flips) {
    if (flip.row < 0 || flip.row >= height || flip.col < 0 || flip.col >= width) continue;
    int from_row = flip.reads >= 0 ? store_seen_from(flip.row, flip.col, flip.reads) : flip.from_row;
    flips_of[{flip.row, flip.col}].push_back({uint32_t(flip.mask) & 0xFFFFFF, from_row});
    view.affected.at(flip.row, flip.col) = 1;
  }

  // Pixel as decoded by one reading row. Word 0 of the row directly above
  // comes from the flop copy taken at the write, so no RAM flip reaches it.
  auto decode = [&](int reading_row, int row, int col) -> ProtDecode {
    const Sample& stored = input.at(row, col);
    auto found = flips_of.find({row, col});
    uint32_t mask = 0;
    if (found != flips_of.end() && !(reading_row == row + 1 && col < kWordPixels)) {
      for (const Flip& flip : found->second) {
        if (reading_row >= flip.from_row) mask ^= flip.mask;
      }
    }
    if (!mask) return ProtDecode{stored, false, false, false};
    return prot_decode(prot_encode(stored) ^ mask);
  };
  auto good = [](const ProtDecode& decoded) {
    return !decoded.head_fail && !decoded.mantissa_fail;
  };
  auto serves = [&](const ProtDecode& decoded) {
    return good(decoded) && (invalid_serves || decoded.sample.cls != kClassInvalid);
  };

  // Every read from distance 1 to rows corrects and conceals. A pixel counts
  // at most once as corrected and once as lost, at the first read of each.
  for (const auto& [where, unused] : flips_of) {
    auto [row, col] = where;
    int last_reader = std::min(row + rows, height + rows / 2 - 1);
    bool counted_corrected = false;
    bool counted_lost = false;
    for (int reader = row + 1; reader <= last_reader; ++reader) {
      ProtDecode own = decode(reader, row, col);
      Tap output;
      Kind kind = kNone;
      if (good(own)) {
        output = tap_of(own.sample);
        if (own.corrected) kind = kCorrected;
      } else {
        // R and B of a 4x4 frame sit four columns apart
        int reach = 2;
        if (cfg && cfg->pattern == kPatternRgbIr4) {
          int channel = channel_at(*cfg, col, row);
          if (channel == kChannelR || channel == kChannelB) reach = 4;
        }
        int left_col = col - reach, right_col = col + reach;
        if (left_col < 0) left_col = right_col;
        if (right_col >= width) right_col = left_col;
        ProtDecode left = decode(reader, row, left_col);
        ProtDecode right = decode(reader, row, right_col);
        if (serves(left) && serves(right)) {
          output = Tap{kClassConcealed, (left.sample.wide() + right.sample.wide()) >> 1};
          kind = kConcealed;
        } else if (serves(left) || serves(right)) {
          output = Tap{kClassConcealed, (serves(left) ? left : right).sample.wide()};
          kind = kConcealed;
        } else {
          output = Tap{kClassInvalid, 0};
          kind = kInvalid;
        }
      }
      if (kind == kCorrected && !counted_corrected) {
        ++events.count[first_counter + kind];
        counted_corrected = true;
      } else if ((kind == kConcealed || kind == kInvalid) && !counted_lost) {
        ++events.count[first_counter + kind];
        counted_lost = true;
      }
      view.overrides[{reader, row, col}] = output;
    }
  }
  return view;
}

}  // namespace da
