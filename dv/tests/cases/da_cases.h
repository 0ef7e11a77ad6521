#pragma once

#include <cstdint>
#include <vector>

#include "da_model.h"
#include "tb_random.h"
#include "tb_stream.h"

namespace cases {

// Shadow word numbers of the register map
enum Word {
  kFrameSize = 0,
  kStagger = 1,
  kGapLimit = 2,
  kBlack = 3,  // 3 to 8
  kWhite01 = 9,
  kWhite2 = 10,
  kDpc = 11,
  kLsc = 12,
  kMergeRatio = 13,
  kMergeKnee0 = 14,
  kMergeKnee1 = 15,
  kMergeCtrl = 16,
  kSdnCtrl = 17,
  kCcm = 18,  // 18 to 22
  kCcmOff0 = 23,
  kCcmOff1 = 24,
  kToneCtrl = 25,
  kYuv = 26,  // 26 to 30
  kYuvOff0 = 31,
  kYuvOff1 = 32,
  kYBaseLo = 33,
  kYBaseHi = 34,
  kUvBaseLo = 35,
  kUvBaseHi = 36,
  kStride = 37,
  kExposureCount = 49,
  kMergeRatio3 = 50,
  kBlack3 = 51,  // 51 and 52
  kWhite3 = 53,
  kMergeKnee2 = 54
};

struct Geometry {
  int width = 64;
  int height = 16;
  int d1 = 0;
  int d2 = 0;
  int cfa = 0;
  int d3 = 0;
  int exposures = 3;

  tb::Stagger stagger() const { return tb::Stagger{d1, d2, d3}; }
};

// Reset settings with the frame geometry, bases and strides set. EXPOSURES
// and D3 come from the geometry, exposure 3's levels and ratio and exposure
// 2's knee stay at reset.
da::Config basic_config(const Geometry& geometry, uint64_t y_base, uint64_t uv_base);

// Every feature on, with random but legal settings. Exposure 3's settings
// and exposure 2's knee are drawn last, and only for four exposures.
da::Config random_config(const Geometry& geometry, tb::Random& random);

void set_bases(da::Config& config, uint64_t y_base, uint64_t uv_base, uint32_t y_stride,
               uint32_t uv_stride);

std::vector<uint16_t> random_lsc_table(tb::Random& random);
std::vector<uint16_t> random_ghost_table(tb::Random& random, double ratio);
std::vector<uint16_t> random_sdn_table(tb::Random& random);
std::vector<uint16_t> random_tone_table(tb::Random& random);

// Independent random codes per exposure, exposure 3 drawn last.
da::RawFrame random_frame(int width, int height, tb::Random& random, int exposures = 3);

// A textured background that stands still, noise that changes every frame
// and a bright block that moves with the frame index, different per camera.
da::RawFrame camera_scene(int width, int height, int camera, int index, tb::Random& random);

// An HDR scene seen through three or four exposures: dark corner,
// highlights, gradients and an object that moves between the exposures.
struct SceneSettings {
  double ratio1 = 8.0;   // exposure 0 over exposure 1
  double ratio2 = 64.0;  // exposure 0 over exposure 2
  double ratio3 = 128.0; // exposure 0 over exposure 3, four exposures only
  int exposures = 3;
  int black = 64;
  double noise = 1.0;    // codes, standard deviation
  int motion = 0;        // pixels the object moves per exposure
  double peak = 150000;  // brightest radiance, exposure 0 codes
  int kind = 0;          // 0 mixed, 1 dark, 2 bright
};

da::RawFrame hdr_scene(int width, int height, const SceneSettings& settings, tb::Random& random);

// Settings that suit hdr_scene: ratios, black levels, knees. Four
// exposures set EXPOSURES, ratio 3, exposure 3's black level and exposure
// 2's knee as well.
da::Config scene_config(const Geometry& geometry, const SceneSettings& settings);

}  // namespace cases
