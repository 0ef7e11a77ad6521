#include <algorithm>

#include "da_model_internal.h"

namespace da {

Cfg decode_config(const Config& config) {
  const uint32_t* w = config.word;
  Cfg c{};
  c.width = w[kCwFrameSize] & 0xFFF;
  c.height = (w[kCwFrameSize] >> 16) & 0xFFF;
  c.cfa = (w[kCwStagger] >> 16) & 3;
  c.pattern = w[kCwPattern] & 3;
  if (c.pattern == kPatternReserved) c.pattern = kPatternBayer;
  c.phase = (w[kCwPattern] >> 8) & 0xF;
  if (c.pattern == kPatternRgbIr2) c.phase &= 7;
  c.d1 = w[kCwStagger] & 0x1F;
  c.d2 = (w[kCwStagger] >> 8) & 0x1F;
  c.d3 = (w[kCwStagger] >> 24) & 0x1F;
  c.four = (w[kCwExposures] & 7) == 4;
  c.exposures = c.four ? 4 : 3;
  c.gap_limit = w[kCwGapLimit] & 0xFFFF;

  // Exposure 3's pair sits after the older words
  for (int e = 0; e < kExposures; ++e) {
    int low = e == 3 ? kCwBlack3_01 : kCwBlack0_01 + 2 * e;
    c.black[e][0] = w[low] & 0xFFF;
    c.black[e][1] = (w[low] >> 16) & 0xFFF;
    c.black[e][2] = w[low + 1] & 0xFFF;
    c.black[e][3] = (w[low + 1] >> 16) & 0xFFF;
  }
  c.white[0] = w[kCwWhite01] & 0xFFF;
  c.white[1] = (w[kCwWhite01] >> 16) & 0xFFF;
  c.white[2] = w[kCwWhite2] & 0xFFF;
  c.white[3] = w[kCwWhite3] & 0xFFF;
  c.dpc_threshold = w[kCwDpc] & 0xFFF;
  c.dpc_enable = (w[kCwDpc] >> 31) & 1;
  c.lsc_cell_log2_x = w[kCwLsc] & 7;
  c.lsc_cell_log2_y = (w[kCwLsc] >> 8) & 7;
  c.lsc_enable = (w[kCwLsc] >> 31) & 1;

  c.ratio[0] = 0x100;
  c.ratio[1] = w[kCwMergeRatio] & 0xFFFF;
  c.ratio[2] = (w[kCwMergeRatio] >> 16) & 0xFFFF;
  c.ratio[3] = w[kCwMergeRatio3] & 0xFFFF;
  c.knee[0] = w[kCwMergeKnee0] & 0xFFF;
  c.slope[0] = (w[kCwMergeKnee0] >> 16) & 0xFFFF;
  c.knee[1] = w[kCwMergeKnee1] & 0xFFF;
  c.slope[1] = (w[kCwMergeKnee1] >> 16) & 0xFFFF;
  c.knee[2] = w[kCwMergeKnee2] & 0xFFF;
  c.slope[2] = (w[kCwMergeKnee2] >> 16) & 0xFFFF;
  c.ghost_enable = w[kCwMergeCtrl] & 1;
  c.sdn_enable = w[kCwSdnCtrl] & 1;

  for (int k = 0; k < 9; ++k) {
    uint32_t ccm_word = w[kCwCcm0 + k / 2];
    uint32_t yuv_word = w[kCwYuv0 + k / 2];
    c.ccm[k / 3][k % 3] = s16((k & 1) ? ccm_word >> 16 : ccm_word);
    c.yuv[k / 3][k % 3] = s16((k & 1) ? yuv_word >> 16 : yuv_word);
  }
  c.ccm_ir[0] = s16(w[kCwCcmIr0]);
  c.ccm_ir[1] = s16(w[kCwCcmIr0] >> 16);
  c.ccm_ir[2] = s16(w[kCwCcmIr1]);
  c.ccm_offset[0] = s16(w[kCwCcmOff0]);
  c.ccm_offset[1] = s16(w[kCwCcmOff0] >> 16);
  c.ccm_offset[2] = s16(w[kCwCcmOff1]);
  c.tone_enable = w[kCwToneCtrl] & 1;
  c.ltm_enable = (w[kCwToneCtrl] >> 1) & 1;
  c.zone_log2_x = 5 + (w[kCwToneGrid] & 3);
  c.zone_log2_y = 5 + ((w[kCwToneGrid] >> 8) & 3);
  int zone_w = 1 << c.zone_log2_x, zone_h = 1 << c.zone_log2_y;
  c.zones_x = std::min((c.width + zone_w - 1) / zone_w, 16);
  c.zones_y = std::min((c.height + zone_h - 1) / zone_h, 16);
  c.ltm_target = w[kCwLtmTarget] & 0xFFF;
  c.ltm_min = w[kCwLtmLimit] & 0xFFF;
  c.ltm_max = (w[kCwLtmLimit] >> 16) & 0xFFF;
  c.awb_level = w[kCwStatsAwb] & 0xFFFF;

  c.yuv_offset[0] = w[kCwYuvOff0] & 0x3FF;
  c.yuv_offset[1] = (w[kCwYuvOff0] >> 16) & 0x3FF;
  c.yuv_offset[2] = w[kCwYuvOff1] & 0x3FF;
  c.y_base = (uint64_t(w[kCwYBaseHi] & 0xFF) << 32) | w[kCwYBaseLo];
  c.uv_base = (uint64_t(w[kCwUvBaseHi] & 0xFF) << 32) | w[kCwUvBaseLo];
  c.y_stride = w[kCwStride] & 0xFFFF;
  c.uv_stride = w[kCwStride] >> 16;
  c.ir_base = (uint64_t(w[kCwIrBaseHi] & 0xFF) << 32) | w[kCwIrBaseLo];
  c.ir_stride = w[kCwIrPlane] & 0xFFFF;
  c.ir_enable = (w[kCwIrPlane] >> 31) & 1;
  c.tnr_enable = w[kCwTnrCtrl] & 1;
  c.hist_max = (w[kCwTnrCtrl] >> 8) & 7;
  c.still = w[kCwTnrRamp] & 0xFFFF;
  c.tnr_slope = w[kCwTnrRamp] >> 16;
  c.ref_base[0] = (uint64_t(w[kCwRefBase0Hi] & 0xFF) << 32) | w[kCwRefBase0Lo];
  c.ref_base[1] = (uint64_t(w[kCwRefBase1Hi] & 0xFF) << 32) | w[kCwRefBase1Lo];
  c.ref_stride = w[kCwRefStride] & 0xFFFF;
  return c;
}

bool ir_plane_of(const Config& config) {
  Cfg c = decode_config(config);
  return c.ir_enable && rgb_ir(c);
}

// CHANNEL OF A SITE
int site_channel(int pattern, int phase, int cfa, int x, int y) {
  if (pattern == kPatternRgbIr2) {
    static const uint8_t kCell[2][2] = {{kChannelG, kChannelR}, {kChannelB, kChannelIr}};
    int channel = kCell[(y ^ (phase >> 1)) & 1][(x ^ phase) & 1];
    if ((phase & 4) && channel == kChannelR) return kChannelB;
    if ((phase & 4) && channel == kChannelB) return kChannelR;
    return channel;
  }
  if (pattern == kPatternRgbIr4) {
    static const uint8_t kTile[4][4] = {{kChannelB, kChannelG, kChannelR, kChannelG},
                                        {kChannelG, kChannelIr, kChannelG, kChannelIr},
                                        {kChannelR, kChannelG, kChannelB, kChannelG},
                                        {kChannelG, kChannelIr, kChannelG, kChannelIr}};
    return kTile[(y + (phase >> 2)) & 3][(x + phase) & 3];
  }
  int bayer_phase = (2 * (y & 1) + (x & 1)) ^ (cfa & 3);
  return bayer_phase == 0 ? kChannelR : bayer_phase == 3 ? kChannelB : kChannelG;
}

// OUTPUT ROWS
namespace {

void put_sample(std::vector<uint8_t>& bytes, uint16_t sample) {
  uint16_t container = uint16_t((sample & 0x3FF) << 6);
  bytes.push_back(container & 0xFF);
  bytes.push_back(container >> 8);
}

}  // namespace

std::vector<ByteRow> FrameResult::y_rows() const {
  std::vector<ByteRow> rows(height);
  for (int r = 0; r < height; ++r) {
    rows[r].addr = y_base + uint64_t(r) * y_stride;
    rows[r].bytes.reserve(2 * width);
    for (int x = 0; x < width; ++x) put_sample(rows[r].bytes, y[size_t(r) * width + x]);
  }
  return rows;
}

std::vector<ByteRow> FrameResult::uv_rows() const {
  int pairs = width / 2;
  std::vector<ByteRow> rows(height / 2);
  for (int r = 0; r < height / 2; ++r) {
    rows[r].addr = uv_base + uint64_t(r) * uv_stride;
    rows[r].bytes.reserve(4 * pairs);
    for (int x = 0; x < pairs; ++x) {
      put_sample(rows[r].bytes, u[size_t(r) * pairs + x]);
      put_sample(rows[r].bytes, v[size_t(r) * pairs + x]);
    }
  }
  return rows;
}

std::vector<ByteRow> FrameResult::ir_rows() const {
  std::vector<ByteRow> rows;
  if (!stamp.ir_plane || ir.empty()) return rows;
  int samples = width / 2;
  rows.resize(height / 2);
  for (int r = 0; r < height / 2; ++r) {
    rows[r].addr = ir_base + uint64_t(r) * ir_stride;
    rows[r].bytes.reserve(2 * samples);
    for (int x = 0; x < samples; ++x) put_sample(rows[r].bytes, ir[size_t(r) * samples + x]);
  }
  return rows;
}

std::vector<ByteRow> FrameResult::ref_rows() const {
  std::vector<ByteRow> rows;
  if (!writes_reference) return rows;
  rows.resize(height);
  for (int r = 0; r < height; ++r) {
    rows[r].addr = ref_write_base + uint64_t(r) * ref_stride;
    rows[r].bytes.reserve(4 * width);
    for (int x = 0; x < width; ++x) {
      uint32_t word = reference[size_t(r) * width + x];
      for (int byte = 0; byte < 4; ++byte) rows[r].bytes.push_back(uint8_t(word >> (8 * byte)));
    }
  }
  return rows;
}

}  // namespace da
