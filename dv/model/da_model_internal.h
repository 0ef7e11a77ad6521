#pragma once

#include <cstdint>

#include "da_model.h"

namespace da {

// CONFIGURATION WORDS
enum CfgWord {
  kCwFrameSize = 0,
  kCwStagger = 1,
  kCwGapLimit = 2,
  kCwBlack0_01 = 3,
  kCwWhite01 = 9,
  kCwWhite2 = 10,
  kCwDpc = 11,
  kCwLsc = 12,
  kCwMergeRatio = 13,
  kCwMergeKnee0 = 14,
  kCwMergeKnee1 = 15,
  kCwMergeCtrl = 16,
  kCwSdnCtrl = 17,
  kCwCcm0 = 18,
  kCwCcmOff0 = 23,
  kCwCcmOff1 = 24,
  kCwToneCtrl = 25,
  kCwYuv0 = 26,
  kCwYuvOff0 = 31,
  kCwYuvOff1 = 32,
  kCwYBaseLo = 33,
  kCwYBaseHi = 34,
  kCwUvBaseLo = 35,
  kCwUvBaseHi = 36,
  kCwStride = 37,
  kCwTnrCtrl = 38,
  kCwTnrRamp = 39,
  kCwRefBase0Lo = 40,
  kCwRefBase0Hi = 41,
  kCwRefBase1Lo = 42,
  kCwRefBase1Hi = 43,
  kCwRefStride = 44,
  kCwToneGrid = 45,
  kCwLtmTarget = 46,
  kCwLtmLimit = 47,
  kCwStatsAwb = 48,
  kCwExposures = 49,
  kCwMergeRatio3 = 50,
  kCwBlack3_01 = 51,
  kCwWhite3 = 53,
  kCwMergeKnee2 = 54,
  kCwPattern = 55,
  kCwCcmIr0 = 56,
  kCwCcmIr1 = 57,
  kCwIrBaseLo = 58,
  kCwIrBaseHi = 59,
  kCwIrPlane = 60
};

constexpr int kLscNodes = 17;
constexpr int kLscEntries = 4 * kLscNodes * kLscNodes;
constexpr int kGhostEntries = 32;
constexpr int kSdnEntries = 16;
constexpr int kToneEntries = 128;
constexpr int kNoiseEntries = 32;
constexpr int kTilePixels = 16;

extern const uint32_t kYuvReset[5];

uint32_t shadow_field_mask(int word);

// Decoded fields of one context
struct Cfg {
  int width, height, cfa;
  int pattern;  // kPatternReserved decodes as kPatternBayer
  int phase;    // bit 3 cleared in 2x2 frames
  bool four;     // EXPOSURES reads 4
  int exposures; // 3 or 4
  int d1, d2, d3, gap_limit;
  int black[kExposures][4];  // [exposure][phase], phase = 2 * (y & 1) + (x & 1)
  int white[kExposures];
  bool dpc_enable;
  int dpc_threshold;
  bool lsc_enable;
  int lsc_cell_log2_x, lsc_cell_log2_y;
  int ratio[kExposures];  // u8.8, ratio[0] unused
  int knee[3];
  int slope[3];
  bool ghost_enable;
  bool sdn_enable;
  int ccm[3][3];  // s3.12
  int ccm_ir[3];  // column 3, s3.12, RGB-IR frames only
  int ccm_offset[3];
  bool tone_enable;
  bool ltm_enable;
  int zone_log2_x, zone_log2_y;  // 5 + cw, 5 + ch
  int zones_x, zones_y;          // NX, NY
  uint32_t ltm_target, ltm_min, ltm_max;
  uint32_t awb_level;
  int yuv[3][3];  // s2.13
  int yuv_offset[3];
  uint64_t y_base, uv_base;
  uint32_t y_stride, uv_stride;
  uint64_t ir_base;
  uint32_t ir_stride;
  bool ir_enable;
  bool tnr_enable;
  int hist_max;
  int still, tnr_slope;
  uint64_t ref_base[2];
  uint32_t ref_stride;
};

Cfg decode_config(const Config& config);

inline bool rgb_ir(const Cfg& cfg) { return cfg.pattern != kPatternBayer; }
inline int channel_at(const Cfg& cfg, int x, int y) {
  return site_channel(cfg.pattern, cfg.phase, cfg.cfa, x, y);
}

inline int16_t s16(uint32_t value) { return static_cast<int16_t>(value & 0xFFFF); }

}  // namespace da
