#pragma once

#include "tb_bench.h"

namespace tb {

// Merged samples inside the patch from (left, top) up to (right, bottom),
// both in the model and in the capture, must be valid zeros. Returns the
// number of pixels checked.
long check_valid_zero(Bench& bench, const da::FrameResult& expected, const MergeCapture& merged, int index,
                      int left, int top, int right, int bottom);

}  // namespace tb
