#include <map>
#include <stdexcept>
#include <tuple>
#include <utility>

#include "da_model_internal.h"
#include "da_stages.h"

namespace da {

Tables Model::default_tables() {
  Tables tables;
  tables.lsc.assign(kLscEntries, 0x400);
  tables.ghost.assign(kGhostDefault, kGhostDefault + kGhostEntries);
  tables.sdn.assign(kSdnEntries, 0);
  tables.tone.assign(kToneDefault, kToneDefault + kToneEntries);
  tables.noise.resize(kNoiseEntries);
  for (int k = 0; k < kNoiseEntries; ++k) tables.noise[k] = noise_default(k);
  tables.ir.assign(kToneDefault, kToneDefault + kToneEntries);
  return tables;
}

// ALIGNER
// The pool hands every pixel on as read, flagged where it is uncorrectable.
// Exposure 3 is zero and unflagged in a three-exposure frame, and the pool
// holds none of it.
void align_pool(const RawFrame& frame, int exposures, const std::vector<WordFlip>& flips,
                Plane<uint16_t> (&code)[kExposures], Plane<uint8_t> (&flag)[kExposures],
                FrameResult& result) {
  const int width = frame.width;
  const int height = frame.height;
  for (int e = 0; e < kExposures; ++e) {
    code[e] = e < exposures ? Plane<uint16_t>(width, height, frame.raw[e]) : Plane<uint16_t>(width, height);
    for (uint16_t& value : code[e].data) value &= 0xFFF;
    flag[e] = Plane<uint8_t>(width, height);
  }

  std::map<std::tuple<int, int, int>, uint64_t> merged_flips;
  for (const WordFlip& flip : flips) {
    merged_flips[{flip.exposure, flip.row, flip.col & ~1}] ^= flip.mask;
  }
  for (const auto& [where, mask] : merged_flips) {
    auto [e, row, col] = where;
    if (e < 0 || e >= exposures || row < 0 || row >= height || col < 0 || col >= width) continue;
    uint64_t word = pair_encode(code[e].at(row, col), code[e].at(row, col + 1)) ^ mask;
    auto decoded = pair_decode(word);
    for (int lane = 0; lane < 2; ++lane) {
      code[e].at(row, col + lane) = decoded[lane].data;
      flag[e].at(row, col + lane) = decoded[lane].uncorrectable;
      if (decoded[lane].corrected) ++result.events.count[kCntAlignCorrected];
      if (decoded[lane].uncorrectable) ++result.events.count[kCntAlignUncorrectable];
    }
  }

  for (int e = 0; e < kExposures; ++e) {
    result.align[e] = code[e].data;
    result.align_flag[e] = flag[e].data;
  }
}

// PIPELINE
FrameResult Model::compute(const Config& config, const Tables& tables, const Stamp& stamp,
                           const RawFrame& frame, const Injection& injection,
                           const ReferenceFrame* reference,
                           const std::vector<uint16_t>* grid, const Rules& rules) {
  Cfg cfg = decode_config(config);
  if (frame.width != cfg.width || frame.height != cfg.height) {
    throw std::invalid_argument("frame size differs from FRAME_SIZE of the context");
  }
  for (int e = 0; e < cfg.exposures; ++e) {
    if (frame.raw[e].size() != size_t(frame.width) * frame.height) {
      throw std::invalid_argument("exposure plane size differs from width * height");
    }
  }

  FrameResult result;
  result.width = frame.width;
  result.height = frame.height;
  result.exposures = cfg.exposures;
  result.stamp = stamp;
  result.y_base = cfg.y_base;
  result.uv_base = cfg.uv_base;
  result.y_stride = cfg.y_stride;
  result.uv_stride = cfg.uv_stride;
  result.ir_base = cfg.ir_base;
  result.ir_stride = cfg.ir_stride;
  result.pattern = cfg.pattern;
  result.phase = cfg.phase;

  Plane<uint16_t> code[kExposures];
  Plane<uint8_t> flag[kExposures];
  align_pool(frame, cfg.exposures, injection.pool, code, flag, result);
  front_end(cfg, tables.lsc, code, flag, injection.fe_window, result);
  result.merged = merge(cfg, tables.ghost, result);

  Plane<Sample> merged(frame.width, frame.height, result.merged);
  temporal_denoise(cfg, tables.noise, merged, injection, reference, rules, result);

  Plane<Sample> temporal(frame.width, frame.height, result.tnr);
  StoreView sdn_stored =
      line_store(temporal, injection.sdn_store, result.events, kCntSdnCorrected, 4,
                 rules.release_1_0, &cfg);
  result.sdn = sdn_filter(cfg, tables.sdn, temporal, sdn_stored);

  Plane<Sample> filtered(frame.width, frame.height, result.sdn);
  StoreView dms_stored =
      line_store(filtered, injection.dms_store, result.events, kCntDmsCorrected, 4,
                 rules.release_1_0, &cfg);
  IrPlanes ir;
  result.demosaic = demosaic(cfg, filtered, dms_stored, &ir);
  result.ccm = colour_matrix(cfg, result.demosaic, &ir);
  result.demosaic_ir = std::move(ir.estimate);
  result.demosaic_ir_saturated = std::move(ir.saturated);
  result.ir_sample = std::move(ir.sample);
  collect_statistics(cfg, result.ccm, result);
  result.ltm_active = grid != nullptr;
  result.ltm_grid = grid ? *grid : std::vector<uint16_t>(kZones, kUnityGain);
  result.ltm = local_gain(cfg, result.ltm_grid, result.ccm);
  result.display = tone_map(cfg, tables.tone, result.ltm);
  ir_curve(cfg, tables.ir, result);
  yuv_convert(cfg, result.display, result);
  chroma_subsample(injection.chroma, result);

  for (const ByteRow& row : result.y_rows()) {
    result.crc_y = crc32_ieee(row.bytes.data(), row.bytes.size(), result.crc_y);
  }
  for (const ByteRow& row : result.uv_rows()) {
    result.crc_uv = crc32_ieee(row.bytes.data(), row.bytes.size(), result.crc_uv);
  }
  for (const ByteRow& row : result.ir_rows()) {
    result.crc_ir = crc32_ieee(row.bytes.data(), row.bytes.size(), result.crc_ir);
  }
  return result;
}

}  // namespace da
