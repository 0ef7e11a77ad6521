#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "da_cases.h"
#include "da_model.h"
#include "tb_bench.h"
#include "tb_random.h"

namespace tb {

// PATTERN SETTINGS
constexpr int kPatternBayer = 0;
constexpr int kPatternRgbIr2 = 1;
constexpr int kPatternRgbIr4 = 2;

struct PatternSettings {
  int pattern = kPatternBayer;
  int phase = 0;                      // 2x2: {swap, row, column}, 4x4: {row, column}
  int ir_column[3] = {0, 0, 0};       // c[0..2][3], s3.12
  uint64_t ir_base = 0;
  uint32_t ir_stride = 0;             // 0 takes the row length rounded up to 16 bytes
  bool ir_enable = true;
};

void set_pattern(da::Config& config, const PatternSettings& settings, int width);
int pattern_of(const da::Config& config);
int phase_of(const da::Config& config);
// Channel of pixel (x, y) as the settings place it
int site_channel(const da::Config& config, int x, int y);

// An IR curve table: a power law through 0 and 4095
std::vector<uint16_t> ir_curve(Random& random);
// A negative IR column that removes some of the IR share from R, G and B
void draw_ir_column(PatternSettings& settings, Random& random);

// FRAME SET-UP
// Each camera has its own planes, IR plane and reference buffers, far from
// the other camera's.
PatternSettings pattern(int kind, int phase, int camera = 0);
// scene_config with the camera's planes and the pattern settings
da::Config rgbir_config(const cases::Geometry& geometry, const cases::SceneSettings& scene,
                        const PatternSettings& settings, int camera = 0);
// Temporal filter on (HMAX 4) with the camera's reference buffers
void set_reference(da::Config& config, int width, int camera = 0);
std::string pattern_name(int kind, int phase);
// Whether the model's result of a frame has an IR plane, as the test meant
void expect_ir_plane(Bench& bench, const da::FrameResult& expected, bool written, const std::string& name);

// RGB-IR SCENES
// Every IR site of the frame takes factor times its code above black, in
// every exposure. The other sites keep their codes.
da::RawFrame with_ir(const da::RawFrame& frame, const da::Config& config, double factor, int black);

// IR sites at factor times the mean of their G neighbours above black, so
// that a same-channel rule sees a smooth IR image and a G rule that took IR
// taps would see every G site as an outlier
da::RawFrame ir_over_green(const da::RawFrame& frame, const da::Config& config, double factor, int black);

// Coloured HDR scene: the grey scene of hdr_scene with a gain per channel
// (R, G, IR, B as the channel codes number them) on the code above black
da::RawFrame coloured(const da::RawFrame& grey, const da::Config& config, const double gain[4], int black);

// hdr_scene with its IR sites at ir_factor times their code above black
da::RawFrame rgbir_scene(const cases::Geometry& geometry, const cases::SceneSettings& scene, const da::Config& config,
                         Random& random, double ir_factor = 0.6);

}  // namespace tb
