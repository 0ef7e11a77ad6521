#include "tb_valid_zero.h"

#include <cstdio>
#include <string>

namespace tb {

long check_valid_zero(Bench& bench, const da::FrameResult& expected, const MergeCapture& merged, int index,
                      int left, int top, int right, int bottom) {
  // Interior pixels only, because DPC may replace a saturated pixel on the
  // border. A patch at the frame's edge keeps that edge.
  int first_col = left == 0 ? 0 : left + 2;
  int first_row = top == 0 ? 0 : top + 2;
  long checked = 0;
  for (int row = first_row; row < bottom - 2; row++) {
    for (int col = first_col; col < right - 2; col++) {
      size_t pixel = static_cast<size_t>(row) * expected.width + col;
      checked++;
      if (expected.merged[pixel].bits() != 0) {
        bench.check(false, "test error: the model merges (x " + std::to_string(col) + ", y " + std::to_string(row) +
                               ") to other than a valid zero");
      }
      if (pixel < merged.samples.size() && merged.samples[pixel] != 0) {
        char text[128];
        std::snprintf(text, sizeof text, "frame %d: merged sample (x %d, y %d) is 0x%05x, not a valid zero", index, col,
                      row, merged.samples[pixel]);
        bench.check(false, text);
      }
    }
  }
  return checked;
}

}  // namespace tb
