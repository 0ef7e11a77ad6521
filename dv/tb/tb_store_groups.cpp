#include "tb_store_groups.h"

#include <algorithm>
#include <cstdlib>

#include "da_model.h"
#include "dv_ram_dpi.h"

namespace tb {

namespace {

constexpr int kCacheLanes = 4;  // reference words per tile-cache RAM word

// A later row wins, so the seen RAMs follow the line stores
constexpr StoreGroup kStoreGroups[] = {
    {Store::kPool, "u_align.g_slot[", 36, 36},
    {Store::kWindow, "u_fe.g_store[", 72, 36},
    {Store::kLsc, "u_lsc.u_table", 36, 36},
    {Store::kTnr, "u_tnr.u_window.u_line_store.gen_ram[", 96, 24},
    {Store::kSdn, "u_sdn.u_window.u_line_store.gen_ram[", 96, 24},
    {Store::kDms, "u_demosaic.u_window.u_line_store.gen_ram[", 96, 24},
    {Store::kTnrSeen, "u_tnr.u_window.u_line_store.u_seen.", 26, 26},
    {Store::kSdnSeen, "u_sdn.u_window.u_line_store.u_seen.", 44, 44},
    {Store::kDmsSeen, "u_demosaic.u_window.u_line_store.u_seen.", 44, 44},
    {Store::kChroma, "u_out.u_chroma", 64, 32},
    {Store::kCache, "u_ref_dma.u_cache", kCacheLanes * da::kCacheWordBits, da::kCacheWordBits},
    {Store::kScrub, "u_ref_dma.u_scrub.u_buffer", kScrubBufferBits, kScrubStoredBits},
    {Store::kStats, "u_stats.u_store.u_live_ram.", 308, 44},
    {Store::kStats, ".u_zone_ram.", 308, 44},
    {Store::kStats, ".u_hist_ram.", 44, 44},
};

const char* const kStoreNames[kStoreCount] = {"pool",       "window",   "sdn_store", "dms_store", "chroma",
                                              "lsc",        "tnr_store", "tile_cache", "statistics", "sdn_seen",
                                              "dms_seen",   "tnr_seen", "scrub_buffer"};

}  // namespace

const StoreGroup* store_group(const std::string& path) {
  const StoreGroup* group = nullptr;
  for (const StoreGroup& candidate : kStoreGroups) {
    if (path.find(candidate.path) != std::string::npos) group = &candidate;
  }
  return group;
}

const char* store_name(Store store) {
  int index = static_cast<int>(store);
  return index < kStoreCount ? kStoreNames[index] : "other";
}

int path_index(const std::string& path, const std::string& key) {
  size_t at = path.find(key);
  return at == std::string::npos ? 0 : std::atoi(path.c_str() + at + key.size());
}

std::vector<std::string> limit_store_bits() {
  std::vector<std::string> unknown;
  dv_ram_clear();
  for (int handle = 0; handle < dv_ram_count(); handle++) {
    std::string path = dv_ram_path(handle);
    const StoreGroup* group = store_group(path);
    if (!group) {
      unknown.push_back(path);
      continue;
    }
    int width = dv_ram_width(handle);
    int used = std::min(width, std::max(0, group->data_bits - path_index(path, ".gen_column[") * width));
    if (used < width) dv_ram_limit_bits(path.c_str(), used);
  }
  return unknown;
}

void declare_stored_words() {
  for (const StoreGroup& group : kStoreGroups) dv_ram_stored_words(group.path, group.data_bits, group.word_bits);
}

void declare_stores(Bench& bench) {
  for (const std::string& path : limit_store_bits()) bench.check(false, "macro of no known store: " + path);
  declare_stored_words();
  dv_ram_hold_until_read("u_lsc.u_table");
  dv_ram_track(1);
}

}  // namespace tb
