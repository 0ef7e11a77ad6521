#include "tb_store_groups.h"

#include <algorithm>
#include <cstdlib>

#include "da_model.h"
#include "dv_ram_dpi.h"

namespace tb {

namespace {

// Every RAM macro belongs to one of these stores. Data bits per RAM word
// and bits per stored word, the word that one code protects.
struct StoreGroup {
  const char* path;
  int data_bits;
  int word_bits;
};

constexpr int kCacheLanes = 4;  // reference words per tile-cache RAM word

constexpr StoreGroup kStoreGroups[] = {
    {"u_align.g_slot[", 36, 36},
    {"u_fe.g_store[", 72, 36},
    {"u_lsc.u_table", 36, 36},
    {"u_tnr.u_window.u_line_store.gen_ram[", 96, 24},
    {"u_sdn.u_window.u_line_store.gen_ram[", 96, 24},
    {"u_demosaic.u_window.u_line_store.gen_ram[", 96, 24},
    {"u_tnr.u_window.u_line_store.u_seen.", 26, 26},
    {"u_sdn.u_window.u_line_store.u_seen.", 44, 44},
    {"u_demosaic.u_window.u_line_store.u_seen.", 44, 44},
    {"u_out.u_chroma", 64, 32},
    {"u_ref_dma.u_cache", kCacheLanes * da::kCacheWordBits, da::kCacheWordBits},
    {"u_ref_dma.u_scrub.u_buffer", kScrubBufferBits, kScrubStoredBits},
    {"u_stats.u_store.u_live_ram.", 308, 44},
    {".u_zone_ram.", 308, 44},
    {".u_hist_ram.", 44, 44},
};

}  // namespace

int path_index(const std::string& path, const std::string& key) {
  size_t at = path.find(key);
  return at == std::string::npos ? 0 : std::atoi(path.c_str() + at + key.size());
}

void declare_stores(Bench& bench) {
  dv_ram_clear();
  for (int handle = 0; handle < dv_ram_count(); handle++) {
    std::string path = dv_ram_path(handle);
    const StoreGroup* group = nullptr;
    for (const StoreGroup& candidate : kStoreGroups) {
      if (path.find(candidate.path) != std::string::npos) group = &candidate;
    }
    if (!group) {
      bench.check(false, "macro of no known store: " + path);
      continue;
    }
    int width = dv_ram_width(handle);
    int used = std::min(width, std::max(0, group->data_bits - path_index(path, ".gen_column[") * width));
    if (used < width) dv_ram_limit_bits(path.c_str(), used);
  }
  for (const StoreGroup& group : kStoreGroups) dv_ram_stored_words(group.path, group.data_bits, group.word_bits);
  dv_ram_hold_until_read("u_lsc.u_table");
  dv_ram_track(1);
}

}  // namespace tb
