#include <algorithm>
#include <cmath>
#include <map>
#include <set>
#include <stdexcept>
#include <utility>

#include "da_model_internal.h"
#include "da_stages.h"

namespace da {

namespace {

constexpr uint32_t kReleaseCacheFlaggedWord = 0x00800000;  // clean head and history, even parity failing
constexpr uint64_t kRecip[10] = {0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192, 7282};

int leading_one(uint32_t value) { return value ? 31 - __builtin_clz(value) : 0; }

// One reference tap as the denoiser sees it
struct RefTap {
  Sample sample;
  uint8_t history = 0;
  bool usable = false;     // column entry usable
  bool good = false;       // usable, neither broken nor flagged, not invalid
  bool corrected = false;  // head, mantissa or history corrected
  bool bad_word = false;   // broken or flagged
};

// Reference word under the rules in force
struct WordState {
  Sample sample;
  uint8_t history = 0;
  bool corrected = false;
  bool broken = false;
  bool flagged = false;
};

WordState decode_word(uint32_t word, const Rules& rules) {
  WordState state;
  RefDecode decoded = rules.release_1_0 ? ref_decode_release_1_0(word) : ref_decode(word);
  state.sample = decoded.prot.sample;
  state.history = decoded.history;
  state.corrected = decoded.corrected;
  state.broken = decoded.broken;
  state.flagged = decoded.flagged;
  return state;
}

// READ SIDE
// The words of the buffer as the read side received them, the tiles that
// fell back, and the flips that hit the tile cache afterwards. A cache flip
// is decoded from its error pattern alone, because the code is linear.
class ReferenceRead {
 public:
  ReferenceRead(const ReferenceFrame* reference, const Injection& injection, int width,
                int height, const Rules& rules, FrameResult& result)
      : width_(width), height_(height), tiles_(width / kTilePixels), rules_(rules) {
    result.tile_fallback.assign(size_t(height) * tiles_, 0);
    if (!reference) return;
    if (reference->width != width || reference->height != height ||
        reference->words.size() != size_t(width) * height) {
      throw std::invalid_argument("reference frame size differs from the frame");
    }
    used_ = true;
    words_ = reference->words;
    fallback_ = &result.tile_fallback;

    // DRAM flips land before the read
    for (const WordFlip& flip : injection.ref_dram) {
      if (flip.row < 0 || flip.row >= height || flip.col < 0 || flip.col >= width) continue;
      words_[size_t(flip.row) * width + flip.col] ^= uint32_t(flip.mask);
    }

    // Error beats and broken words make the tile fall back
    std::set<std::pair<int, int>> error_tiles;
    for (const TileError& error : injection.ref_read) {
      if (error.row < 0 || error.row >= height || error.tile < 0 || error.tile >= tiles_) continue;
      if (error.resp < 2) continue;
      error_tiles.insert({error.row, error.tile});
    }
    for (const auto& [row, tile] : error_tiles) {
      (*fallback_)[size_t(row) * tiles_ + tile] = 1;
      ++result.events.count[kCntRefReadError];
    }
    if (rules.broken_word_fallback) {
      for (int row = 0; row < height; ++row) {
        for (int x = 0; x < width; ++x) {
          if (decode_word(words_[size_t(row) * width + x], rules).broken) {
            (*fallback_)[size_t(row) * tiles_ + x / kTilePixels] = 1;
          }
        }
      }
    }
    for (uint8_t fell_back : *fallback_) result.events.count[kCntRefFallback] += fell_back;

    for (const WordFlip& flip : injection.ref_cache) {
      if (flip.row < 0 || flip.row >= height || flip.col < 0 || flip.col >= width) continue;
      cache_flips_[{flip.row, flip.col}].push_back({flip.mask & ((uint64_t(1) << kCacheWordBits) - 1), flip.from_row});
    }

    // A word that the cache code cannot correct counts once, at its last
    // read: the top row of output row r + 1, or the centre of the last row.
    if (rules.release_1_0) return;
    for (const auto& [where, unused] : cache_flips_) {
      auto [row, col] = where;
      if ((*fallback_)[size_t(row) * tiles_ + col / kTilePixels]) continue;
      int last_read = row + 1 < height ? row + 1 : height - 1;
      if (cache_decode(last_read, row, col).uncorrectable) ++result.events.count[kCntRefFlagged];
    }
  }

  bool used() const { return used_; }

  // Tap (row, col) of output row y, mirrored at the edges
  RefTap tap(int y, int row, int col) const {
    RefTap tap;
    if (!used_) return tap;
    int r = mirror(row, height_);
    int c = mirror(col, width_);
    if ((*fallback_)[size_t(r) * tiles_ + c / kTilePixels]) return tap;

    // Cache code ahead of the word's own codes
    uint32_t word = words_[size_t(r) * width_ + c];
    SecdedDecode cache = cache_decode(y, r, c);
    tap.usable = true;
    if (cache.uncorrectable && rules_.release_1_0) {
      word = kReleaseCacheFlaggedWord;
    } else if (cache.uncorrectable) {
      word = kCacheFlaggedWord;
      tap.usable = false;
    } else {
      word ^= cache.data;
    }

    WordState decoded = decode_word(word, rules_);
    tap.bad_word = decoded.broken || decoded.flagged;
    tap.corrected = decoded.corrected;
    tap.sample = decoded.sample;
    tap.history = decoded.history;
    tap.good = tap.usable && !tap.bad_word && tap.sample.cls != kClassInvalid;
    return tap;
  }

 private:
  // Error that the cache code passes on to output row y
  SecdedDecode cache_decode(int y, int row, int col) const {
    uint64_t error = 0;
    auto found = cache_flips_.find({row, col});
    if (found != cache_flips_.end()) {
      for (const auto& [mask, from_row] : found->second) {
        if (y >= from_row) error ^= mask;
      }
    }
    return secded_decode_wide(error, 32);
  }

  int width_;
  int height_;
  int tiles_;
  Rules rules_;
  bool used_ = false;
  std::vector<uint32_t> words_;
  std::vector<uint8_t>* fallback_ = nullptr;
  std::map<std::pair<int, int>, std::vector<std::pair<uint64_t, int>>> cache_flips_;
};

}  // namespace

uint16_t noise_default(int entry) {
  double value = std::round(16384.0 / std::sqrt(16.0 + std::ldexp(1.0, entry - 6)));
  return uint16_t(std::min(value, 65535.0));
}

// TEMPORAL DENOISE
void temporal_denoise(const Cfg& cfg, const std::vector<uint16_t>& noise_table,
                      const Plane<Sample>& input, const Injection& injection,
                      const ReferenceFrame* reference, const Rules& rules, FrameResult& result) {
  const int width = input.width;
  const int height = input.height;
  const size_t count = input.data.size();
  std::vector<uint16_t> noise = noise_table;
  if (noise.size() != size_t(kNoiseEntries)) {
    noise.resize(kNoiseEntries);
    for (int k = 0; k < kNoiseEntries; ++k) noise[k] = noise_default(k);
  }

  result.uses_reference = cfg.tnr_enable && reference != nullptr;
  result.writes_reference = cfg.tnr_enable;
  result.ref_write_base = cfg.ref_base[result.stamp.ref_write & 1];
  result.ref_read_base = cfg.ref_base[result.stamp.ref_read & 1];
  result.ref_stride = cfg.ref_stride;
  ReferenceRead read(result.uses_reference ? reference : nullptr, injection, width, height,
                     rules, result);

  // Two stored rows, read by the row below and the flushed row H
  StoreView stored = line_store(input, injection.tnr_store, result.events, kCntTnrCorrected, 2,
                                rules.release_1_0, &cfg);
  auto current = [&](int y, int row, int col) -> Tap {
    int r = mirror(row, height);
    int c = mirror(col, width);
    return (r == y + 1) ? tap_of(input.at(r, c)) : stored.at(y + 1, r, c);
  };

  result.tnr.resize(count);
  result.tnr_weight.assign(count, 0);
  result.tnr_history.assign(count, 0);
  result.ref_unusable.assign(count, 1);
  result.reference.resize(count);

  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      const size_t i = size_t(y) * width + x;
      const Tap centre = current(y, y, x);
      RefTap r = read.tap(y, y, x);

      if (r.usable) {
        if (r.bad_word) {
          ++result.events.count[kCntRefFlagged];
        } else if (r.corrected) {
          ++result.events.count[kCntRefCorrected];
        }
      }

      // Motion over the pairs with a good reference tap
      uint64_t sad = 0;
      int pairs = 0;
      for (int dy = -1; dy <= 1; ++dy) {
        for (int dx = -1; dx <= 1; ++dx) {
          RefTap tap = read.tap(y, y + dy, x + dx);
          const Tap c = current(y, y + dy, x + dx);
          if (!tap.good || c.cls == kClassInvalid) continue;
          int64_t difference = int64_t(c.lin()) - int64_t(tap.sample.lin());
          sad += uint64_t(difference < 0 ? -difference : difference);
          ++pairs;
        }
      }
      uint64_t q = std::min<uint64_t>((sad * kRecip[pairs]) >> 20, 65535);
      int k = leading_one(centre.lin());
      uint64_t motion = std::min<uint64_t>((q * noise[k]) >> 12, 65535);

      // Weight and history
      bool blend = cfg.tnr_enable && r.good && r.sample.cls != kClassSaturated &&
                   (centre.cls == kClassValid || centre.cls == kClassConcealed);
      int hist = std::min<int>(r.history, cfg.hist_max);
      uint64_t still = uint64_t(cfg.still);
      int ramp = 256;
      if (motion > still) {
        ramp = 256 - int(std::min<uint64_t>(((motion - still) * uint64_t(cfg.tnr_slope)) >> 8, 256));
      }
      int cap = (256 * hist) / (hist + 1);
      int weight = blend ? std::min(ramp, cap) : 0;
      int restart = rules.release_1_0 ? 0 : std::min(1, cfg.hist_max);
      int history = (blend && motion <= still) ? std::min(hist + 1, cfg.hist_max) : restart;

      // An unblended concealed centre leaves as the rounding of its W
      Sample out = centre.sample();
      if (weight > 0) {
        uint64_t v = (centre.wide * uint64_t(256 - weight) + r.sample.wide() * uint64_t(weight) + 128) >> 8;
        out = round_wide(v, centre.cls);
      }

      result.tnr[i] = out;
      result.tnr_weight[i] = uint16_t(weight);
      result.tnr_history[i] = uint8_t(history);
      result.ref_unusable[i] = !r.good;
      result.reference[i] = rules.release_1_0 ? ref_encode_release_1_0(out, uint8_t(history))
                                              : ref_encode(out, uint8_t(history));
    }
  }
  if (!result.writes_reference) result.reference.clear();
}

}  // namespace da
