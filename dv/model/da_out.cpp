#include <algorithm>
#include <map>

#include "da_model_internal.h"
#include "da_stages.h"

namespace da {

const uint32_t kYuvReset[5] = {0x16E306CE, 0xFC55024F, 0x1000F3AB, 0xF1781000, 0x0000FE88};

namespace {

int64_t floor_shift(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value + (int64_t(1) << shift) - 1) >> shift);
}

}  // namespace

void yuv_convert(const Cfg& cfg, const std::vector<Rgb>& display, FrameResult& result) {
  size_t count = display.size();
  result.y.resize(count);
  result.u_full.resize(count);
  result.v_full.resize(count);
  std::vector<uint16_t>* plane[3] = {&result.y, &result.u_full, &result.v_full};

  for (size_t i = 0; i < count; ++i) {
    const int64_t rgb[3] = {display[i].r, display[i].g, display[i].b};
    for (int component = 0; component < 3; ++component) {
      int64_t acc = 0;
      for (int j = 0; j < 3; ++j) acc += int64_t(cfg.yuv[component][j]) * rgb[j];
      int64_t q = cfg.yuv_offset[component] + floor_shift(acc + 16384, 15);
      (*plane[component])[i] = uint16_t(std::clamp<int64_t>(q, 0, 1023));
    }
  }
}

void chroma_subsample(const std::vector<WordFlip>& flips, FrameResult& result) {
  const int width = result.width;
  const int pairs = width / 2;
  const int rows = result.height / 2;
  result.u.assign(size_t(pairs) * rows, 0);
  result.v.assign(size_t(pairs) * rows, 0);

  std::map<std::pair<int, int>, uint64_t> flip_of;
  for (const WordFlip& flip : flips) flip_of[{flip.row, flip.col}] ^= flip.mask;

  for (int r = 0; r < rows; ++r) {
    for (int k = 0; k < pairs; ++k) {
      size_t even = size_t(2 * r) * width + 2 * k;
      size_t odd = even + width;
      uint32_t hu_even = result.u_full[even] + result.u_full[even + 1];
      uint32_t hv_even = result.v_full[even] + result.v_full[even + 1];
      uint32_t hu_odd = result.u_full[odd] + result.u_full[odd + 1];
      uint32_t hv_odd = result.v_full[odd] + result.v_full[odd + 1];

      auto found = flip_of.find({r, k});
      if (found != flip_of.end()) {
        uint32_t a = secded_encode(hu_even, 11);
        uint32_t b = secded_encode(hv_even, 11);
        uint32_t word = 0;
        for (int i = 0; i < 16; ++i) {
          word |= ((a >> i) & 1) << (2 * i);
          word |= ((b >> i) & 1) << (2 * i + 1);
        }
        word ^= uint32_t(found->second);
        a = b = 0;
        for (int i = 0; i < 16; ++i) {
          a |= ((word >> (2 * i)) & 1) << i;
          b |= ((word >> (2 * i + 1)) & 1) << i;
        }

        SecdedDecode decoded[2] = {secded_decode(a, 11), secded_decode(b, 11)};
        uint32_t* stored[2] = {&hu_even, &hv_even};
        uint32_t own[2] = {hu_odd, hv_odd};
        for (int lane = 0; lane < 2; ++lane) {
          if (decoded[lane].corrected) ++result.events.count[kCntChromaCorrected];
          if (decoded[lane].uncorrectable) ++result.events.count[kCntChromaUncorrectable];
          *stored[lane] = decoded[lane].uncorrectable ? own[lane] : decoded[lane].data;
        }
      }

      result.u[size_t(r) * pairs + k] = uint16_t((hu_even + hu_odd + 2) >> 2);
      result.v[size_t(r) * pairs + k] = uint16_t((hv_even + hv_odd + 2) >> 2);
    }
  }
}

}  // namespace da
