#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

// Gains rise from 1.0 at the left edge to 1.1 at the right, equal in every
// row and channel, with 16-pixel cells
std::vector<uint16_t> ramp_lsc_table() {
  std::vector<uint16_t> table(4 * 17 * 17);
  for (int channel = 0; channel < 4; channel++) {
    for (int j = 0; j < 17; j++) {
      for (int i = 0; i < 17; i++) {
        double gain = 1.0 + 0.1 * std::min(i, 15) / 15.0;
        table[289 * channel + 17 * j + i] = static_cast<uint16_t>(std::lround(gain * 1024));
      }
    }
  }
  return table;
}

constexpr uint32_t kRampCells = 0x80000404u;  // cells of 16 x 16, enabled
constexpr int kKneeMin = 64;                  // lowest exposure-0 knee the merge uses

// Every code in order with its value, for the bracket of a real value
struct CodeLadder {
  std::vector<double> value;
  std::vector<uint32_t> bits;

  CodeLadder() {
    for (int e = 0; e < 16; e++) {
      for (int m = 0; m < 2048; m++) {
        da::Sample sample{da::kClassValid, static_cast<uint8_t>(e), static_cast<uint16_t>(m)};
        value.push_back(sample.value());
        bits.push_back(sample.bits());
      }
    }
  }

  // Index of the largest code at or below a value
  size_t floor_index(double real) const {
    auto above = std::upper_bound(value.begin(), value.end(), real);
    return above == value.begin() ? 0 : static_cast<size_t>(above - value.begin()) - 1;
  }
};

const CodeLadder& ladder() {
  static const CodeLadder codes;
  return codes;
}

// Merged samples against the double-precision model. A sample must be one of
// the two codes around the reference and within half their gap, plus the
// fixed-point budget of the merge chapter: 2^-17 of the value for the gain,
// 2^-16 for the normalization floor and 2^-15 for the rounded blend. The
// blend can land exactly half way after the floor and then rounds up, so the
// budget is needed even where the gain is exact.
struct SampleCheck {
  long pixels = 0;
  long outside = 0;
  double max_red = 0.0;  // percent, from a value of 1 up
  std::string first;
};

void check_pixel(SampleCheck& result, const da::DoubleResult& reference, const MergeCapture& merged, size_t index,
                 int width) {
  const CodeLadder& codes = ladder();
  da::Sample got = da::Sample::from_bits(merged.samples[index]);
  double want = reference.merged[index];
  size_t low = codes.floor_index(want);
  size_t high = std::min(low + 1, codes.value.size() - 1);
  double half_gap = 0.5 * (codes.value[high] - codes.value[low]);
  double margin = want * std::ldexp(1.0, -17) + std::ldexp(1.0, -16) + std::ldexp(1.0, -15);
  double error = std::fabs(got.value() - want);
  result.pixels++;
  if (want >= 1.0) result.max_red = std::max(result.max_red, 100.0 * error / want);

  uint32_t code = merged.samples[index] & 0x7fff;
  bool bracket = code == (codes.bits[low] & 0x7fff) || code == (codes.bits[high] & 0x7fff);
  if ((bracket && error <= half_gap + margin) && got.cls == da::kClassValid) return;
  result.outside++;
  if (result.first.empty()) {
    char text[200];
    std::snprintf(text, sizeof text, "(x %zu, y %zu): 0x%05x = %.9f, reference %.9f, half gap %.3g",
                  index % static_cast<size_t>(width), index / static_cast<size_t>(width), merged.samples[index],
                  got.value(), want, half_gap);
    result.first = text;
  }
}

da::Config sample_config(const cases::Geometry& geometry) {
  da::Config config = cases::basic_config(geometry, 0x10000000, 0x18000000);
  for (int word = 0; word < 6; word++) config.word[cases::kBlack + word] = 0;
  config.word[cases::kLsc] = kRampCells;
  return config;
}

// Merged values across the segment edges of exponent 0. Exposure 0 is
// clipped, so exposure 1 takes the whole weight, and its ratio of 2/256
// makes each level a step of 1/128. A row holds one level, and the gain ramp
// sweeps its value over 10 % across the row, through the target of the row.
void sample_edges(Bench& bench) {
  std::vector<double> targets = {1.0, 2.0, 4.0, 8.0, 16.0, 32.0};
  for (int segment = 0; segment <= da::kSegments; segment++) {
    targets.push_back(da::segment_base(segment) / 16384.0);
  }
  targets.push_back(0.25);
  targets.push_back(0.5);
  while (targets.size() % 2) targets.push_back(31.9);

  cases::Geometry geometry{256, static_cast<int>(targets.size()), 0, 0, bench.random().range(0, 3)};
  da::Config config = sample_config(geometry);
  config.word[cases::kMergeRatio] = 2 | (256u << 16);
  bench.power_up();
  bench.apply_traffic(quiet_traffic());
  bench.load_config(config);
  bench.load_table(da::kTableLsc, ramp_lsc_table());
  bench.commit();
  bench.enable(true);

  da::RawFrame frame;
  frame.width = geometry.width;
  frame.height = geometry.height;
  for (auto& plane : frame.raw) plane.assign(static_cast<size_t>(geometry.width) * geometry.height, 0);
  for (int row = 0; row < geometry.height; row++) {
    int level = static_cast<int>(std::lround(targets[static_cast<size_t>(row)] * 128 / 1.05));
    for (int x = 0; x < geometry.width; x++) {
      size_t index = static_cast<size_t>(row) * geometry.width + x;
      frame.raw[0][index] = da::kRawMax;
      frame.raw[1][index] = static_cast<uint16_t>(std::min(level, da::kRawMax - 1));
    }
  }

  size_t capture = bench.env().merge_frames().size();
  da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, {}, false);
  da::DoubleResult reference = bench.model().run_double(frame);
  bench.check(capture < bench.env().merge_frames().size(), "no merged frame was captured");
  const MergeCapture& merged = bench.env().merge_frames()[capture];
  bench.check(merged.samples.size() == reference.merged.size(), "the merged frame has the wrong size");

  SampleCheck result;
  int crossings = 0;
  for (int row = 0; row < geometry.height; row++) {
    double target = targets[static_cast<size_t>(row)];
    bool crossed = false;
    for (int x = 0; x < geometry.width; x++) {
      size_t index = static_cast<size_t>(row) * geometry.width + x;
      check_pixel(result, reference, merged, index, geometry.width);
      if (crossed || reference.merged[index] <= target) continue;
      crossed = true;
      crossings++;
      if (row < 6) {
        da::Sample got = da::Sample::from_bits(merged.samples[index]);
        char text[120];
        std::snprintf(text, sizeof text, "reference %.9f, sample 0x%05x = %.9f", reference.merged[index],
                      merged.samples[index], got.value());
        bench.report("just_above_" + std::to_string(static_cast<int>(target)), text);
      }
    }
  }
  bench.report("pixels", static_cast<double>(result.pixels));
  bench.report("rows_crossing_target", crossings);
  bench.report("maxred_from_1_percent", result.max_red);
  bench.check(crossings == geometry.height, "a row did not sweep across its target");
  bench.check(result.outside == 0, std::to_string(result.outside) +
                                       " merged samples are not the nearest code to the double-precision value, "
                                       "first at " + result.first);
  bench.check(result.max_red <= 0.1, "MaxRED from 1 up above 0.1 %");

  bench.compare_merge(expected, capture);
  bench.compare_memory(expected);
}

// Level 1 in exposure 0 and 0 in the others. Exposure 0 is below its knee,
// which never drops under 64, so it keeps the whole weight and the pixel
// merges to its own gained level.
void sample_dark(Bench& bench) {
  cases::Geometry geometry{256, 16, 0, 0, bench.random().range(0, 3)};
  da::Config config = sample_config(geometry);
  int ratio1 = bench.random().range(256, 4096);
  int ratio2 = bench.random().range(ratio1, 16384);
  config.word[cases::kMergeRatio] = static_cast<uint32_t>(ratio1 | (ratio2 << 16));
  // Half the seeds set a knee below the minimum that the merge enforces
  int knee = bench.random().chance(0.5) ? bench.random().range(0, kKneeMin - 1) : bench.random().range(0, 4095);
  config.word[cases::kMergeKnee0] = static_cast<uint32_t>(knee | (bench.random().range(0, 0xffff) << 16));
  config.word[cases::kMergeKnee1] = static_cast<uint32_t>(bench.random().range(kKneeMin, 4095) |
                                                          (bench.random().range(0, 0xffff) << 16));
  config.word[cases::kMergeCtrl] = static_cast<uint32_t>(bench.random().range(0, 1));
  bench.report("ratio1", ratio1);
  bench.report("ratio2", ratio2);
  bench.report("knee0", knee);
  bench.power_up();
  bench.apply_traffic(quiet_traffic());
  bench.load_config(config);
  bench.load_table(da::kTableLsc, ramp_lsc_table());
  bench.commit();
  bench.enable(true);

  da::RawFrame frame;
  frame.width = geometry.width;
  frame.height = geometry.height;
  frame.raw[0].assign(static_cast<size_t>(geometry.width) * geometry.height, 1);
  frame.raw[1].assign(frame.raw[0].size(), 0);
  frame.raw[2].assign(frame.raw[0].size(), 0);

  size_t capture = bench.env().merge_frames().size();
  da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, {}, false);
  da::DoubleResult reference = bench.model().run_double(frame);
  bench.check(capture < bench.env().merge_frames().size(), "no merged frame was captured");
  const MergeCapture& merged = bench.env().merge_frames()[capture];
  bench.check(merged.samples.size() == reference.merged.size(), "the merged frame has the wrong size");

  // The reference itself must be the gained level, or the weights moved
  SampleCheck result;
  long off_gain = 0;
  for (size_t index = 0; index < merged.samples.size(); index++) {
    check_pixel(result, reference, merged, index, geometry.width);
    if (std::fabs(reference.merged[index] - expected.lsc_gain[index] / 65536.0) > 1e-5) off_gain++;
  }
  bench.report("pixels", static_cast<double>(result.pixels));
  bench.report("maxred_percent", result.max_red);
  bench.check(off_gain == 0, std::to_string(off_gain) + " pixels do not merge to their gained level in the model");
  bench.check(result.outside == 0, std::to_string(result.outside) +
                                       " merged samples are not the nearest code to the gained level, first at " +
                                       result.first);

  bench.compare_merge(expected, capture);
  bench.compare_memory(expected);
}

Registrar sample_tests([] {
  add_test("sample_edges", sample_edges);
  add_test("sample_dark", sample_dark);
});

}  // namespace

}  // namespace tb
