#include <algorithm>

#include "da_model_internal.h"
#include "da_stages.h"

namespace da {

const uint16_t kGhostDefault[kGhostEntries] = {
    48,  48,  48,   48,   48,   48,   48,   48,   48,   48,   48,
    49,  49,  51,   54,   59,   68,   83,   107,  144,  198,  276,
    387, 545, 769, 1087, 1537, 2173, 3072, 4345, 6144, 8689};

constexpr uint64_t kNormMax = uint64_t(4095) << 22;
constexpr uint32_t kKneeMin = 64;  // exposure 0 keeps its whole weight up to here

MergeDecision merge_decide(const Cfg& cfg, const std::vector<uint16_t>& ghost_table,
                           const MergeInput& in) {
  MergeDecision out;
  for (int e = 0; e < kExposures; ++e) {
    uint64_t product = (uint64_t(in.gained[e]) * uint64_t(cfg.ratio[e])) >> 8;
    out.clip[e] = (product >> 2) > kNormMax;
    out.fine[e] = std::min(product, 4 * kNormMax);
    out.normalized[e] = out.fine[e] >> 2;
  }

  uint32_t ramp[3];
  for (int e = 0; e < 3; ++e) {
    uint32_t knee = e == 0 ? std::max(uint32_t(cfg.knee[0]), kKneeMin) : uint32_t(cfg.knee[e]);
    uint64_t over = in.level[e] > knee ? in.level[e] - knee : 0;
    uint64_t drop = (over * uint64_t(cfg.slope[e])) >> 8;
    ramp[e] = 4096 - uint32_t(std::min<uint64_t>(drop, 4096));
  }

  // Cascade. With three exposures f2 is 4096, which leaves exposure 3 no weight.
  bool four = cfg.four;
  bool unsat0 = !in.sat[0], unsat1 = !in.sat[1], unsat2 = !in.sat[2];
  bool unsat3 = four && !in.sat[3];
  uint32_t f0 = !unsat0 ? 0 : (!unsat1 && !unsat2 && !unsat3) ? 4096 : ramp[0];
  uint32_t f1 = !unsat1 ? 0 : (!unsat2 && !unsat3) ? 4096 : ramp[1];
  uint32_t f2 = !four ? 4096 : !unsat2 ? 0 : !unsat3 ? 4096 : ramp[2];
  out.weight[0] = f0;
  out.weight[1] = ((4096 - out.weight[0]) * f1) >> 12;
  out.weight[2] = ((4096 - out.weight[0] - out.weight[1]) * f2) >> 12;
  out.weight[3] = 4096 - out.weight[0] - out.weight[1] - out.weight[2];

  if (cfg.ghost_enable) {
    int reference = 0;
    for (int e = 1; e < kExposures; ++e) {
      if (out.weight[e] > out.weight[reference]) reference = e;
    }
    uint64_t n_ref = out.normalized[reference];
    uint64_t n_index = n_ref >> 2;
    int lead = n_index ? 63 - __builtin_clzll(n_index) : 0;
    uint64_t threshold = uint64_t(ghost_table[lead & 31]) << 12;
    for (int e = 0; e < kExposures; ++e) {
      if (e == reference || out.weight[e] == 0) continue;
      uint64_t n = out.normalized[e];
      uint64_t difference = n > n_ref ? n - n_ref : n_ref - n;
      if (difference > threshold) out.ghost = true;
    }
    if (out.ghost) {
      for (int e = 0; e < kExposures; ++e) out.weight[e] = e == reference ? 4096 : 0;
    }
  }

  bool all_saturated = in.sat[0] && in.sat[1] && in.sat[2] && (!four || in.sat[3]);
  bool clipped = false;
  for (int e = 0; e < kExposures; ++e) {
    if (out.weight[e] > 0 && out.clip[e]) clipped = true;
  }
  out.cls = (all_saturated || clipped) ? kClassSaturated : kClassValid;
  return out;
}

Sample merge_pixel(const MergeDecision& decision) {
  uint64_t sum = 0;
  for (int e = 0; e < kExposures; ++e) sum += uint64_t(decision.weight[e]) * decision.fine[e];
  return round_wide((sum + (1u << 13)) >> 14, decision.cls);
}

std::vector<Sample> merge(const Cfg& cfg, const std::vector<uint16_t>& ghost_table,
                          FrameResult& result) {
  size_t count = result.fe_level[0].size();
  std::vector<Sample> output(count);
  for (size_t i = 0; i < count; ++i) {
    MergeInput in;
    for (int e = 0; e < kExposures; ++e) {
      in.sat[e] = result.fe_saturated[e][i];
      in.level[e] = result.fe_level[e][i];
      in.gained[e] = result.fe_value[e][i];
    }
    MergeDecision decision = merge_decide(cfg, ghost_table, in);
    if (decision.ghost) ++result.events.count[kCntGhost];
    output[i] = merge_pixel(decision);
  }
  return output;
}

}  // namespace da
