#include <algorithm>
#include <cstdlib>

#include "da_model_internal.h"
#include "da_stages.h"

namespace da {

const int kSdnPair[4][4] = {
    {0, -2, 0, 2},    // horizontal
    {-2, 0, 2, 0},    // vertical
    {-2, -2, 2, 2},   // down-right
    {-2, 2, 2, -2},   // up-right
};

std::vector<Sample> sdn_filter(const Cfg& cfg, const std::vector<uint16_t>& table,
                               const Plane<Sample>& input, const StoreView& stored,
                               std::vector<SdnChoice>* choices) {
  const int width = input.width;
  const int height = input.height;
  std::vector<Sample> output(input.data.size());
  if (choices) choices->assign(input.data.size(), SdnChoice{});

  // Row y + 2 is the incoming row, the rest come from the line store
  const bool four_by_four = cfg.pattern == kPatternRgbIr4;
  auto tap = [&](int y, int x, int dy, int dx) -> Tap {
    int r = y + dy, c = x + dx;
    if (four_by_four) four_by_four_tap(x, y, width, height, r, c);
    r = mirror(r, height);
    c = mirror(c, width);
    return (r == y + 2) ? tap_of(input.at(r, c)) : stored.at(y + 2, r, c);
  };

  // A concealed centre need not be a sample. Its exponent and a bypassed
  // output are those of the rounding of its W.
  for (int y = 0; y < height; ++y) {
    for (int x = 0; x < width; ++x) {
      const Tap centre = stored.at(y + 2, y, x);
      Sample& out = output[size_t(y) * width + x];
      int64_t strength = std::min<int64_t>(table[centre.sample().exponent & 15], 128);
      if (!cfg.sdn_enable || strength == 0 || centre.cls == kClassSaturated ||
          centre.cls == kClassInvalid) {
        out = centre.sample();
        continue;
      }

      int64_t c = centre.lin();
      int64_t best_gradient = -1;
      int64_t best_sum = 0;
      int best_direction = 0;
      int channel = channel_at(cfg, x, y);
      bool diagonal_only = four_by_four && (channel == kChannelR || channel == kChannelB);
      for (int direction = diagonal_only ? 2 : 0; direction < 4; ++direction) {
        const int* pair = kSdnPair[direction];
        const Tap pa = tap(y, x, pair[0], pair[1]);
        const Tap pb = tap(y, x, pair[2], pair[3]);
        int64_t a = pa.cls == kClassInvalid ? c : int64_t(pa.lin());
        int64_t b = pb.cls == kClassInvalid ? c : int64_t(pb.lin());
        int64_t gradient = std::llabs(a - c) + std::llabs(b - c);
        if (best_gradient < 0 || gradient < best_gradient) {
          best_gradient = gradient;
          best_sum = a + b;
          best_direction = direction;
        }
      }

      if (choices) (*choices)[size_t(y) * width + x] = {best_direction, int(strength)};
      int64_t v = 256 * c + strength * (best_sum - 2 * c);
      out = round_wide(uint64_t(v), centre.cls);
    }
  }
  return output;
}

}  // namespace da
