#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "dv_ram_dpi.h"
#include "da_resilience_case.h"
#include "tb_bench.h"
#include "tb_regs.h"
#include "tb_resilience_run.h"
#include "tb_store_groups.h"

namespace tb {

namespace {

constexpr uint64_t kLineTime = 5760;  // interrupt target, cycles
constexpr uint64_t kRefBase0 = 0x0010000000ull;
constexpr uint64_t kRefBase1 = 0x0018000000ull;
constexpr uint32_t kTnrOn = 0x401;    // enable, HMAX 4
constexpr double kPsnrLimit = 48.0;

// SETTINGS
uint32_t ref_stride(int width) { return (4u * static_cast<uint32_t>(width) + 255u) & ~255u; }

void set_reference(da::Config& config, int width, uint64_t base0, uint64_t base1, uint32_t tnr_ctrl) {
  config.word[reg::kTnrCtrl] = tnr_ctrl;
  config.word[reg::kRefBase0Lo] = static_cast<uint32_t>(base0);
  config.word[reg::kRefBase0Hi] = static_cast<uint32_t>(base0 >> 32);
  config.word[reg::kRefBase1Lo] = static_cast<uint32_t>(base1);
  config.word[reg::kRefBase1Hi] = static_cast<uint32_t>(base1 >> 32);
  config.word[reg::kRefStride] = ref_stride(width);
}

da::Config temporal_config(const cases::Geometry& geometry, uint32_t tnr_ctrl = kTnrOn) {
  da::Config config = cases::basic_config(geometry, 0x0000400000ull, 0x0000800000ull);
  set_reference(config, geometry.width, kRefBase0, kRefBase1, tnr_ctrl);
  return config;
}

void bring_up(Bench& bench, const da::Config& config, const Traffic& traffic) {
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);
}

// SCENES
// A still textured background with noise that changes every frame, and a
// bright block that moves by step pixels a frame. The three exposures carry
// the same codes, which the reset merge settings pass through.
da::RawFrame moving_frame(int width, int height, int index, Random& random, int noise = 6, int step = 5) {
  da::RawFrame frame;
  frame.width = width;
  frame.height = height;
  const int block_width = 24, block_height = std::min(12, height / 2);
  int block_x = (8 + step * index) % std::max(1, width - block_width);
  int block_y = (2 + index) % std::max(1, height - block_height);
  std::vector<uint16_t> codes(static_cast<size_t>(width) * height);
  for (int y = 0; y < height; y++) {
    for (int x = 0; x < width; x++) {
      int level = 300 + (x * 7 + y * 13) % 400 + 150 * ((x / 9 + y / 5) % 2);
      if (x >= block_x && x < block_x + block_width && y >= block_y && y < block_y + block_height) {
        level = 2600 + 90 * ((x - block_x) % 4);
      }
      level += static_cast<int>(random.below(2 * static_cast<uint32_t>(noise) + 1)) - noise;
      codes[static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(std::clamp(level, 0, 4095));
    }
  }
  for (auto& plane : frame.raw) plane = codes;
  return frame;
}

// CHECKS
// Every tile of the buffer read once, in 4-beat bursts inside their tile.
void check_reads(Bench& bench, const da::FrameResult& expected, size_t first_read) {
  const std::vector<ReadRecord>& reads = bench.env().ref_read.reads();
  if (!expected.uses_reference) {
    bench.check(reads.size() == first_read, "a frame that does not use the reference issued " +
                                                std::to_string(reads.size() - first_read) + " reads");
    return;
  }
  std::set<uint64_t> seen;
  for (size_t index = first_read; index < reads.size(); index++) {
    const ReadRecord& read = reads[index];
    char text[160];
    std::snprintf(text, sizeof text, "read at 0x%llx of %d beats", static_cast<unsigned long long>(read.address),
                  read.beats);
    bench.check(read.beats == 4 && (read.address & 63) == 0, std::string(text) + " is not one aligned tile");
    bench.check(seen.insert(read.address).second, std::string(text) + " reads its tile a second time");
  }
  int tiles = expected.width / 16;
  for (int row = 0; row < expected.height; row++) {
    uint64_t start = expected.ref_read_base + static_cast<uint64_t>(row) * expected.ref_stride;
    for (int tile = 0; tile < tiles; tile++) {
      if (!seen.count(start + 64ull * static_cast<uint64_t>(tile))) {
        bench.check(false, "tile " + std::to_string(tile) + " of reference row " + std::to_string(row) + " never read");
      }
    }
  }
  bench.check(seen.size() == static_cast<size_t>(tiles) * expected.height,
              std::to_string(seen.size()) + " tiles read outside the reference frame's rows");
}

// Write bursts of at most 16 beats inside 256-byte blocks, every word once.
void check_writes(Bench& bench, const da::FrameResult& expected, size_t first_burst) {
  const std::vector<BurstRecord>& bursts = bench.env().ref_write.bursts();
  if (!expected.writes_reference) {
    bench.check(bursts.size() == first_burst, "a frame with the temporal denoiser disabled wrote a reference");
    return;
  }
  std::set<uint64_t> beats;
  for (size_t index = first_burst; index < bursts.size(); index++) {
    const BurstRecord& burst = bursts[index];
    char text[160];
    std::snprintf(text, sizeof text, "reference write at 0x%llx of %d beats",
                  static_cast<unsigned long long>(burst.address), burst.beats);
    bench.check(burst.beats <= 16 && (burst.address & 0xff) + 16ull * static_cast<uint64_t>(burst.beats) <= 256,
                std::string(text) + " crosses a 256-byte boundary");
    bench.check(burst.zero_strobe_beats == 0, std::string(text) + " has beats without strobes");
    for (int beat = 0; beat < burst.beats; beat++) {
      bench.check(beats.insert(burst.address + 16ull * static_cast<uint64_t>(beat)).second,
                  std::string(text) + " writes a beat a second time");
    }
  }
  bench.check(beats.size() == static_cast<size_t>(expected.width / 4) * expected.height,
              std::to_string(beats.size()) + " reference beats written, expected " +
                  std::to_string(expected.width / 4 * expected.height));
}

// The model's own record: no weight where the reference word was unusable,
// and the history restarted
void check_unusable_pixels(Bench& bench, const da::FrameResult& expected) {
  long unusable = 0;
  int restart = bench.restarted_history(expected);
  for (size_t index = 0; index < expected.tnr.size(); index++) {
    if (!expected.ref_unusable[index]) continue;
    unusable++;
    if (expected.tnr_weight[index] != 0 || expected.tnr_history[index] != restart) {
      bench.check(false, "model blends pixel " + std::to_string(index) + " with an unusable reference word");
    }
  }
  bench.report("unusable_reference_pixels", static_cast<double>(unusable));
}

// Weight zero and history restarted over every pixel of a tile that fell
// back, the history as the design wrote it
void check_fallback_tile(Bench& bench, const da::FrameResult& expected, int row, int tile) {
  std::string name = "tile " + std::to_string(tile) + " of reference row " + std::to_string(row);
  bench.check(expected.tile_fallback[static_cast<size_t>(row) * (expected.width / 16) + tile] != 0,
              "test error: " + name + " did not fall back in the model");
  int restart = bench.restarted_history(expected);
  long blended = 0, kept = 0;
  for (int x = 16 * tile; x < 16 * tile + 16; x++) {
    blended += expected.tnr_weight[static_cast<size_t>(row) * expected.width + x] != 0;
    kept += bench.written_history(expected, x, row) != restart;
  }
  bench.check(blended == 0, "test error: the model blends pixels of " + name);
  bench.check(kept == 0, std::to_string(kept) + " pixels of " + name + " written with history other than " +
                             std::to_string(restart));
}

// Every pixel of a frame without history: weight zero and history
// min(1, HMAX) as written
void check_history_reset(Bench& bench, const da::FrameResult& expected) {
  int restart = bench.restarted_history(expected);
  long blended = 0, kept = 0;
  for (int y = 0; y < expected.height; y++) {
    for (int x = 0; x < expected.width; x++) {
      blended += expected.tnr_weight[static_cast<size_t>(y) * expected.width + x] != 0;
      kept += bench.written_history(expected, x, y) != restart;
    }
  }
  bench.check(blended == 0, "test error: the model blends " + std::to_string(blended) + " pixels without history");
  bench.check(kept == 0, std::to_string(kept) + " reference words written with history other than " +
                             std::to_string(restart));
}

void expect_temporal_state(Bench& bench) {
  bench.wait_idle(20000);
  // Counters of the temporal path first, because they name the event behind a cause bit
  for (int index = reg::kCounterBufferCorrected; index < reg::kCounters; index++) {
    bench.expect_register(reg::counter(index), reg::counter_name(index));
  }
  bench.expect_state();
}

// One frame through run_frame, with the reference checks of every temporal
// test. write_errors is the number of reference write bursts that the slave
// answers with an error in this frame. Without check_state the registers are
// left for the caller to compare.
da::FrameResult temporal_frame(Bench& bench, const da::RawFrame& frame, const cases::Geometry& geometry,
                               const GapSettings& gaps, const da::Injection& injection = {},
                               uint32_t write_errors = 0, bool check_state = true) {
  size_t first_read = bench.env().ref_read.reads().size();
  size_t first_burst = bench.env().ref_write.bursts().size();
  da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, gaps, true, injection);
  if (write_errors) bench.model().ref_write_error(expected.stamp, write_errors);
  check_reads(bench, expected, first_read);
  check_writes(bench, expected, first_burst);
  check_unusable_pixels(bench, expected);
  bench.check(bench.env().ref_read.settings().read_error_beats.empty(), "an armed read error beat was never read");
  if (check_state) expect_temporal_state(bench);
  return expected;
}

// SEQUENCES
void moving_sequence(Bench& bench, cases::Geometry geometry, int frames, bool random_settings) {
  da::Config config = temporal_config(geometry);
  if (random_settings) {
    config = cases::random_config(geometry, bench.random());
    set_reference(config, geometry.width, kRefBase0, kRefBase1,
                  1u | (static_cast<uint32_t>(bench.random().range(0, 7)) << 8));
    config.word[reg::kTnrRamp] = static_cast<uint32_t>(bench.random().range(0, 200)) |
                                 (static_cast<uint32_t>(bench.random().range(0x100, 0x2000)) << 16);
  }
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  int used = 0;
  for (int index = 0; index < frames; index++) {
    da::RawFrame frame = moving_frame(geometry.width, geometry.height, index, bench.random());
    da::FrameResult expected = temporal_frame(bench, frame, geometry, traffic.gaps);
    used += expected.uses_reference;
    if (index == 0) bench.check(!expected.uses_reference, "test error: the first frame has history");
  }
  bench.report("frames_with_history", used);
  bench.check(used == frames - 1, "test error: a frame after the first ran without history");
}

// A flagged reference tile at the left and right frame edges of reference
// row 1, which output row 0 also reads as its row -1. A still scene makes
// the neighbours blend strongly, so a bad tap in their motion measure shows.
void flagged_edge(Bench& bench, bool read_error) {
  cases::Geometry geometry{256, 64, 0, 0, 0};
  da::Config config = temporal_config(geometry);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  Random still(bench.args().seed);
  for (int index = 0; index < 3; index++) {
    da::RawFrame frame = moving_frame(geometry.width, geometry.height, 0, still, 2, 0);
    temporal_frame(bench, frame, geometry, traffic.gaps);
  }

  da::Injection injection;
  int last = geometry.width - 1;
  if (read_error) {
    injection.ref_read.push_back({1, 0, RESP_SLVERR});
    injection.ref_read.push_back({1, last / 16, RESP_DECERR});
  } else {
    // Uncorrectable head in the left tile, the mantissa-and-history code at the right edge
    injection.ref_dram.push_back({0, 1, 3, 0x5, 0});
    injection.ref_dram.push_back({0, 1, last, 0x00c00000, 0});
    injection.ref_dram.push_back({0, 1, last - 1, 0x03000000, 0});
  }
  da::RawFrame frame = moving_frame(geometry.width, geometry.height, 0, still, 2, 0);
  da::FrameResult expected = temporal_frame(bench, frame, geometry, traffic.gaps, injection, 0, false);
  bench.report("fallback_tiles", bench.counter(reg::kCounterRefFallback));
  bench.report("flagged_words", bench.counter(reg::kCounterRefFlagged));

  // Neighbours of the bad taps still blend in the model
  int blended = 0;
  for (int y : {0, 2}) {
    for (int x : {0, 1, 16, last - 16, last - 1, last}) {
      blended += expected.tnr_weight[static_cast<size_t>(y) * geometry.width + x] > 0;
    }
  }
  bench.report("neighbours_blending", blended);
  bench.check(blended > 0, "test error: no neighbour of the bad taps blends");
  check_fallback_tile(bench, expected, 1, 0);
  if (read_error) check_fallback_tile(bench, expected, 1, last / 16);
  expect_temporal_state(bench);

  da::RawFrame after = moving_frame(geometry.width, geometry.height, 0, still, 2, 0);
  temporal_frame(bench, after, geometry, traffic.gaps);
}

// Error tiles, broken and flagged words in one frame, bit for bit
void faults_in_one_frame(Bench& bench) {
  cases::Geometry geometry{256, 64, 2, 6, 1};
  da::Config config = temporal_config(geometry);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  for (int index = 0; index < 2; index++) {
    temporal_frame(bench, moving_frame(geometry.width, geometry.height, index, bench.random()), geometry,
                   traffic.gaps);
  }
  da::Injection injection;
  for (int count = 0; count < 6; count++) {
    injection.ref_read.push_back({bench.random().range(0, geometry.height - 1),
                                  bench.random().range(0, geometry.width / 16 - 1),
                                  count % 2 ? RESP_DECERR : RESP_SLVERR});
  }
  for (int count = 0; count < 40; count++) {
    int bit = bench.random().range(0, 30);
    uint64_t mask = count % 3 == 0 ? (3ull << bit) : (1ull << bit);
    injection.ref_dram.push_back({0, bench.random().range(0, geometry.height - 1),
                                  bench.random().range(0, geometry.width - 1), mask, 0});
  }
  da::FrameResult expected = temporal_frame(
      bench, moving_frame(geometry.width, geometry.height, 2, bench.random()), geometry, traffic.gaps, injection);
  long fallback_pixels = 0;
  for (uint8_t tile : expected.tile_fallback) fallback_pixels += 16 * tile;
  bench.report("fallback_pixels", static_cast<double>(fallback_pixels));
  bench.report("ref_read_errors", bench.counter(reg::kCounterRefReadError));
  bench.report("ref_flagged", bench.counter(reg::kCounterRefFlagged));
  bench.report("ref_corrected", bench.counter(reg::kCounterRefCorrected));
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 3, bench.random()), geometry,
                 traffic.gaps);
}

// TILE CACHE
// A slot RAM word holds reference words 4p to 4p + 3 of a row, pixel x in
// lane x mod 4. Lane l takes RAM word bits 39l to 39l + 38, cache codeword
// bit b at bit 39l + b.
constexpr int kCacheLanes = 4;

// Codeword bit of reference-word bit i, the i-th position that is not a power of two
int cache_data_position(int bit) {
  int position = 0;
  for (int index = -1; index < bit;) {
    position++;
    if (position & (position - 1)) index++;
  }
  return position;
}

uint64_t cache_mask(uint32_t data_bits) {
  uint64_t mask = 0;
  for (int bit = 0; bit < 32; bit++) {
    if ((data_bits >> bit) & 1) mask |= uint64_t{1} << cache_data_position(bit);
  }
  return mask;
}

// Arms the codeword bits of mask in pixel col of the slot's word through
// inject(path, word, bit), which returns how many macros it armed.
template <typename Inject>
void arm_cache_bits(Bench& bench, int slot, int col, uint64_t mask, Inject inject) {
  std::string prefix = "u_ref_dma.u_cache.gen_slot[" + std::to_string(slot) + "].";
  int width = 0, depth = 0;
  for (int handle = 0; handle < dv_ram_count(); handle++) {
    if (std::string(dv_ram_path(handle)).find(prefix) == std::string::npos) continue;
    width = dv_ram_width(handle);
    depth = dv_ram_depth(handle);
    break;
  }
  if (width == 0 || depth == 0) {
    bench.check(false, "test error: no macro under " + prefix);
    return;
  }
  int word = col / kCacheLanes;
  for (int bit = 0; bit < da::kCacheWordBits; bit++) {
    if (!((mask >> bit) & 1)) continue;
    int ram_bit = da::kCacheWordBits * (col % kCacheLanes) + bit;
    std::string path = prefix + "u_ram.gen_macros.gen_row[" + std::to_string(word / depth) + "].gen_column[" +
                       std::to_string(ram_bit / width) + "]";
    int armed = inject(path.c_str(), word % depth, ram_bit % width);
    bench.check(armed == 1, "test error: " + std::to_string(armed) + " macros match " + path);
  }
}

// Arms the codeword bits of mask in pixel col of slot's word. The flips
// land at the slot's next read, which is row slot of the next frame.
void arm_cache_flip(Bench& bench, int slot, int col, uint64_t mask) {
  arm_cache_bits(bench, slot, col, mask,
                 [](const char* path, int word, int bit) { return dv_ram_inject(path, word, bit); });
}

// Tile-cache flips armed between frames in one word position of every slot.
// Each slot takes its first row of the next frame, rows 0 to 3, before the
// word is first read, and keeps it until every output row has used it, so
// the flip is seen in rows 0 to 3 from output row 0 on. The cache code
// corrects the single flips and flags the double one.
void cache_flips(Bench& bench) {
  cases::Geometry geometry{256, 64, 0, 2, 0};
  Traffic traffic = busy_traffic();
  bring_up(bench, temporal_config(geometry), traffic);
  for (int index = 0; index < 2; index++) {
    temporal_frame(bench, moving_frame(geometry.width, geometry.height, index, bench.random()), geometry,
                   traffic.gaps);
  }

  struct CacheFlip {
    int col;
    uint32_t mask;  // reference-word bits
  };
  // Mantissa parity, single head, double head, single history bit
  const CacheFlip flips[] = {{5, 1u << 3}, {40, 1u << 0}, {101, (1u << 0) | (1u << 2)}, {198, 1u << 26}};
  da::Injection injection;
  dv_ram_clear();
  for (const CacheFlip& flip : flips) {
    for (int slot = 0; slot < 4; slot++) {
      arm_cache_flip(bench, slot, flip.col, cache_mask(flip.mask));
      injection.ref_cache.push_back({0, slot, flip.col, cache_mask(flip.mask), 0});
    }
  }
  da::FrameResult expected = temporal_frame(
      bench, moving_frame(geometry.width, geometry.height, 2, bench.random()), geometry, traffic.gaps, injection);
  bench.report("cache_bits_flipped", static_cast<double>(dv_ram_flipped_bits()));
  bench.report("ref_corrected", bench.counter(reg::kCounterRefCorrected));
  bench.report("ref_flagged", bench.counter(reg::kCounterRefFlagged));
  bench.check(expected.events.count[da::kCntRefFallback] == 0, "test error: a cache flip made a tile fall back");
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 3, bench.random()), geometry, traffic.gaps);
}

// One frame with DRAM and cache flips on single words of rows 0 to 3:
// a DRAM and a cache flip in one mantissa parity group, which the two codes
// correct, single cache flips on clean words and on a word with a corrected
// DRAM head flip, and double cache flips. A still scene lets the clean
// neighbours blend.
void cache_code(Bench& bench) {
  cases::Geometry geometry{256, 64, 0, 2, 0};
  Traffic traffic = busy_traffic();
  bring_up(bench, temporal_config(geometry), traffic);
  Random still(bench.args().seed);
  for (int index = 0; index < 3; index++) {
    temporal_frame(bench, moving_frame(geometry.width, geometry.height, 0, still, 2, 0), geometry, traffic.gaps);
  }

  enum Outcome { kFlagged, kClean, kCorrected };
  struct Placed {
    int row;
    int col;
    uint32_t dram;     // reference-word bits
    uint64_t cache;    // cache codeword bits
    Outcome outcome;
  };
  const Placed placed[] = {
      {1, 101, 1u << 3, cache_mask(1u << 22), kCorrected},  // m[1] in DRAM, po in the cache
      {2, 40, 1u << 22, cache_mask(1u << 7), kCorrected},   // po in DRAM, m[3] in the cache
      {0, 7, 0, cache_mask(1u << 9), kClean},              // m[4]
      {3, 200, 0, uint64_t{1} << 16, kClean},              // check bit 16
      {1, 60, 0, uint64_t{1}, kClean},                     // overall parity
      {3, 120, 1u << 0, cache_mask(1u << 13), kCorrected},  // S[0] in DRAM, m[6] in the cache
      {2, 150, 0, cache_mask(3u << 9), kFlagged},          // m[4], S[5]
      {0, 230, 0, uint64_t{3}, kFlagged},                  // overall parity, check bit 1
  };

  da::Injection injection;
  dv_ram_clear();
  for (const Placed& word : placed) {
    if (word.dram) injection.ref_dram.push_back({0, word.row, word.col, word.dram, 0});
    arm_cache_flip(bench, word.row, word.col, word.cache);
    injection.ref_cache.push_back({0, word.row, word.col, word.cache, 0});
  }
  da::FrameResult expected = temporal_frame(
      bench, moving_frame(geometry.width, geometry.height, 0, still, 2, 0), geometry, traffic.gaps, injection);

  // The model's reading of every placed word
  int flagged = 0, corrected = 0;
  for (const Placed& word : placed) {
    size_t index = static_cast<size_t>(word.row) * geometry.width + word.col;
    std::string name = "word (x " + std::to_string(word.col) + ", y " + std::to_string(word.row) + ")";
    bool unusable = expected.ref_unusable[index] != 0;
    flagged += word.outcome == kFlagged;
    corrected += word.outcome == kCorrected;
    bench.check(unusable == (word.outcome == kFlagged),
                "test error: the model " + std::string(unusable ? "flags " : "uses ") + name);
  }
  bench.check(expected.events.count[da::kCntRefFallback] == 0, "test error: a placed flip made a tile fall back");
  bench.check(expected.events.count[da::kCntRefFlagged] == static_cast<uint32_t>(flagged),
              "test error: the model counts " + std::to_string(expected.events.count[da::kCntRefFlagged]) +
                  " flagged words, " + std::to_string(flagged) + " placed");
  bench.check(expected.events.count[da::kCntRefCorrected] == static_cast<uint32_t>(corrected),
              "test error: the model counts " + std::to_string(expected.events.count[da::kCntRefCorrected]) +
                  " corrected words, " + std::to_string(corrected) + " placed");
  bench.report("cache_bits_flipped", static_cast<double>(dv_ram_flipped_bits()));
  bench.report("ref_flagged", bench.counter(reg::kCounterRefFlagged));
  bench.report("ref_corrected", bench.counter(reg::kCounterRefCorrected));

  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 0, still, 2, 0), geometry, traffic.gaps);
}

// Arms the codeword bits of mask in pixel col of reference row `row`, placed
// by the accesses of the slot word: the flip waits for the write of that row
// in the next frame, row / 4 + 1 of its slot, lets `reads` reads pass and
// lands at the next one.
void arm_cache_flip_after_reads(Bench& bench, int row, int col, uint64_t mask, int reads) {
  arm_cache_bits(bench, row % 4, col, mask, [row, reads](const char* path, int word, int bit) {
    return dv_ram_inject_after_reads(path, word, bit, row / 4 + 1, reads);
  });
}

// Tile-cache words that the cache code cannot correct, each counted once at
// its last read. Row r is read by output rows r - 1, r and r + 1, row 0 by
// output rows 0 and 1 and row H - 1 by output rows H - 2 and H - 1. Two
// words fail only after their read as the centre tap, one of them with a
// single flip from its first read, and others fail at the centre or from
// the first read.
void cache_flagged_late(Bench& bench) {
  cases::Geometry geometry{128, 16, 0, 0, 0};
  Traffic traffic = busy_traffic();
  bring_up(bench, temporal_config(geometry), traffic);
  Random still(bench.args().seed);
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 0, still, 2, 0), geometry, traffic.gaps);

  struct Placed {
    int row;
    int col;
    uint64_t mask;  // cache codeword bits
    int reads;      // reads of the word that pass before the flip
    int from_row;   // first output row that sees it
  };
  const int last = geometry.height - 1;
  const uint64_t low = cache_mask(1u << 9), high = cache_mask(1u << 13);
  const Placed placed[] = {
      {3, 21, low, 0, 2},  {3, 21, high, 2, 4},         // single from the bottom read, double at the top read
      {6, 77, low | high, 2, 7},                        // double at the top read
      {0, 50, low | high, 1, 1},                        // row 0, double at the top read
      {9, 102, low | high, 1, 9},                       // double at the centre read
      {last, 33, low | high, 0, last - 1},              // last row, double from the bottom read
  };
  const uint32_t words = 5;
  da::Injection injection;
  dv_ram_clear();
  for (const Placed& flip : placed) {
    arm_cache_flip_after_reads(bench, flip.row, flip.col, flip.mask, flip.reads);
    injection.ref_cache.push_back({0, flip.row, flip.col, flip.mask, flip.from_row});
  }
  uint32_t flagged_before = bench.counter(reg::kCounterRefFlagged);
  da::FrameResult expected = temporal_frame(
      bench, moving_frame(geometry.width, geometry.height, 0, still, 2, 0), geometry, traffic.gaps, injection);
  uint32_t flagged = bench.counter(reg::kCounterRefFlagged) - flagged_before;
  uint32_t status = bench.read(reg::kErrStatus);
  bench.report("ref_flagged", flagged);
  bench.report("ref_corrected", bench.counter(reg::kCounterRefCorrected));
  bench.report("cache_bits_flipped", static_cast<double>(dv_ram_flipped_bits()));
  bench.check(dv_ram_placed_waiting() == 0 && dv_ram_placed_dropped() == 0,
              std::to_string(dv_ram_placed_waiting()) + " cache flips never landed and " +
                  std::to_string(dv_ram_placed_dropped()) + " were overwritten first");
  bench.check(expected.uses_reference, "test error: the frame does not use the reference");
  bench.check(expected.events.count[da::kCntRefFallback] == 0, "test error: a cache flip made a tile fall back");
  bench.check(flagged == words, "CNT_REF_FLAGGED grew by " + std::to_string(flagged) + ", not " + std::to_string(words));
  bench.check(expected.events.count[da::kCntRefFlagged] == words,
              "test error: the model counts " + std::to_string(expected.events.count[da::kCntRefFlagged]) +
                  " flagged words, " + std::to_string(words) + " placed");
  bench.check(bench.counter(reg::kCounterRefCorrected) == 0, "CNT_REF_CORRECTED counts a cache correction");
  bench.check(((status >> DA_ISP_CAUSE_PIXEL_LOST) & 1u) == 1u, "PIXEL_LOST is clear");

  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 0, still, 2, 0), geometry, traffic.gaps);
}


void dram_flip_sequence(Bench& bench, double single, double double_rate) {
  cases::Geometry geometry{256, 64, 0, 4, 0};
  bring_up(bench, temporal_config(geometry), busy_traffic());
  GapSettings gaps = busy_traffic().gaps;
  size_t flips = 0;
  for (int index = 0; index < 5; index++) {
    da::Injection injection;
    if (index >= 1) injection = cases::reference_flips(bench.random(), geometry.width, geometry.height, single, double_rate);
    flips += injection.ref_dram.size();
    temporal_frame(bench, moving_frame(geometry.width, geometry.height, index, bench.random()), geometry, gaps,
                   injection);
    bench.check(bench.env().ref_read.pending_flips() == 0, "armed DRAM flips were never read");
  }
  bench.report("dram_flips", static_cast<double>(flips));
}

// NO HISTORY
void abort_then_no_history(Bench& bench) {
  cases::Geometry geometry{256, 64, 0, 2, 0};
  bring_up(bench, temporal_config(geometry), busy_traffic());
  GapSettings gaps = busy_traffic().gaps;
  for (int index = 0; index < 2; index++) {
    temporal_frame(bench, moving_frame(geometry.width, geometry.height, index, bench.random()), geometry, gaps);
  }

  // Clearing the enable in the middle of a frame aborts it
  da::RawFrame cut = moving_frame(geometry.width, geometry.height, 2, bench.random());
  bench.model().frame_start();
  bench.env().stream.push_frame(cut, geometry.d1, geometry.d2, gaps);
  bench.env().wait_until([&] { return bench.env().ref_write.aw_issued() > 0 && bench.env().ref_read.r_beats() > 0; },
                         400000, "reference traffic of the frame");
  bench.env().step(2000);
  bench.enable(false);
  bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(20000);
  bench.expect_state_after_abort();
  bench.enable(true);

  da::FrameResult first = temporal_frame(bench, moving_frame(geometry.width, geometry.height, 3, bench.random()),
                                         geometry, gaps);
  bench.check(first.stamp.no_history && !first.uses_reference, "test error: the model uses history after the abort");
  check_history_reset(bench, first);
  da::FrameResult second = temporal_frame(bench, moving_frame(geometry.width, geometry.height, 4, bench.random()),
                                          geometry, gaps);
  bench.check(second.uses_reference, "test error: the model has no history two frames after the abort");
}

// A commit of a new frame size, then of a new reference base, each starts
// without history
void commit_then_no_history(Bench& bench) {
  cases::Geometry geometry{256, 64, 0, 0, 0};
  da::Config config = temporal_config(geometry);
  bring_up(bench, config, busy_traffic());
  GapSettings gaps = busy_traffic().gaps;
  for (int index = 0; index < 2; index++) {
    temporal_frame(bench, moving_frame(geometry.width, geometry.height, index, bench.random()), geometry, gaps);
  }

  cases::Geometry smaller{192, 48, 0, 0, 0};
  bench.write(reg::shadow(cases::kFrameSize), static_cast<uint32_t>(smaller.width | (smaller.height << 16)));
  bench.commit();
  for (int index = 0; index < 2; index++) {
    da::FrameResult result =
        temporal_frame(bench, moving_frame(smaller.width, smaller.height, index, bench.random()), smaller, gaps);
    bench.check(result.uses_reference == (index == 1), "test error: history after the size change");
  }

  bench.write(reg::shadow(reg::kRefBase1Lo), static_cast<uint32_t>(kRefBase1 + 0x100000));
  bench.commit();
  for (int index = 0; index < 2; index++) {
    da::FrameResult result =
        temporal_frame(bench, moving_frame(smaller.width, smaller.height, index + 2, bench.random()), smaller, gaps);
    bench.check(result.uses_reference == (index == 1), "test error: history after the base change");
  }

  // Turning the denoiser off stops the reference traffic, turning it on again starts without history
  bench.write(reg::shadow(reg::kTnrCtrl), 0x400);
  bench.commit();
  temporal_frame(bench, moving_frame(smaller.width, smaller.height, 4, bench.random()), smaller, gaps);
  bench.write(reg::shadow(reg::kTnrCtrl), kTnrOn);
  bench.commit();
  da::FrameResult again =
      temporal_frame(bench, moving_frame(smaller.width, smaller.height, 5, bench.random()), smaller, gaps);
  bench.check(!again.uses_reference, "test error: history after the enable was set again");
}

// GHOST ACROSS THE STAGGER BOUNDARY
void ghost_sequence(Bench& bench) {
  cases::Geometry geometry{256, 48, 8, 16, 0};
  cases::SceneSettings scene;
  scene.motion = 6;
  da::Config config = cases::scene_config(geometry, scene);
  config.word[cases::kMergeCtrl] = 1;
  set_reference(config, geometry.width, kRefBase0, kRefBase1, kTnrOn);
  bring_up(bench, config, busy_traffic());
  GapSettings gaps = busy_traffic().gaps;
  uint32_t ghosts = 0;
  for (int index = 0; index < 4; index++) {
    da::RawFrame frame = cases::hdr_scene(geometry.width, geometry.height, scene, bench.random());
    da::FrameResult expected = temporal_frame(bench, frame, geometry, gaps);
    ghosts += expected.events.count[da::kCntGhost];
  }
  bench.report("ghost_pixels", ghosts);
  bench.check(ghosts > 0, "test error: no pixel took the ghost fallback");
}

// ERROR RESPONSES
void check_irq_latency(Bench& bench, uint64_t fault_cycle) {
  bench.env().wait_until([&] { return bench.env().irq_rose(); }, 20000, "irq after the error response");
  uint64_t latency = bench.env().irq_rise_cycle() - fault_cycle;
  bench.report("irq_latency_cycles", static_cast<double>(latency));
  bench.check(bench.env().irq_rise_cycle() >= fault_cycle, "irq rose before the error response");
  bench.check(latency <= kLineTime, "irq rose " + std::to_string(latency) + " cycles after the error response");
}

void read_error(Bench& bench, uint8_t response) {
  cases::Geometry geometry{256, 64, 0, 3, 0};
  bring_up(bench, temporal_config(geometry), busy_traffic());
  GapSettings gaps = busy_traffic().gaps;
  bench.write(reg::kIrqEnable, 0x3ff | reg::cause_bit(reg::kCauseRefRead));
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 0, bench.random()), geometry, gaps);
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 1, bench.random()), geometry, gaps);

  bench.env().arm_irq_monitor();
  da::Injection injection;
  injection.ref_read.push_back({geometry.height / 2, 5, response});
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 2, bench.random()), geometry, gaps,
                 injection, 0, false);
  check_irq_latency(bench, bench.env().ref_read.first_error_cycle());
  expect_temporal_state(bench);
  bench.clear_errors();
  for (int index = 3; index < 5; index++) {
    temporal_frame(bench, moving_frame(geometry.width, geometry.height, index, bench.random()), geometry, gaps);
  }
}

void write_error(Bench& bench, uint8_t response) {
  cases::Geometry geometry{256, 64, 0, 3, 0};
  bring_up(bench, temporal_config(geometry), busy_traffic());
  GapSettings gaps = busy_traffic().gaps;
  bench.write(reg::kIrqEnable, 0x3ff | reg::cause_bit(reg::kCauseRefWrite));
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 0, bench.random()), geometry, gaps);

  // The burst at the start of row 20 of the next frame's buffer fails. That
  // buffer is the one the newest frame reads, on the newest frame's settings.
  da::Stamp newest = bench.model().newest_stamp();
  bench.env().ref_write.settings().write_error_addresses[bench.reference_address(newest, false, 20, 0)] = response;
  bench.env().arm_irq_monitor();
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 1, bench.random()), geometry, gaps, {}, 1,
                 false);
  check_irq_latency(bench, bench.env().ref_write.first_error_cycle());
  expect_temporal_state(bench);
  bench.clear_errors();

  da::FrameResult after =
      temporal_frame(bench, moving_frame(geometry.width, geometry.height, 2, bench.random()), geometry, gaps);
  bench.check(!after.uses_reference, "test error: the model uses a reference written with an error");
  da::FrameResult again =
      temporal_frame(bench, moving_frame(geometry.width, geometry.height, 3, bench.random()), geometry, gaps);
  bench.check(again.uses_reference, "test error: the model has no history after a clean frame");
}


// Frame N + 1 follows frame N back to back, so it starts while the last
// reference rows of N are still written, and the last burst of N fails.
// N + 1 must not use the reference.
void write_error_in_flight(Bench& bench) {
  cases::Geometry geometry{256, 32, 0, 0, 0};
  Traffic traffic = busy_traffic();
  bring_up(bench, temporal_config(geometry), traffic);
  bench.write(reg::kIrqEnable, 0x3ff | reg::cause_bit(reg::kCauseRefWrite));
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 0, bench.random()), geometry, traffic.gaps);

  Env& env = bench.env();
  da::Stamp failing_stamp;
  bench.model().frame_start(&failing_stamp);
  da::RawFrame failing = moving_frame(geometry.width, geometry.height, 1, bench.random());
  bench.model().process(failing_stamp, failing);
  bench.model().frame_passed_last_unit();
  uint64_t last_burst = bench.reference_address(failing_stamp, true, geometry.height - 1, geometry.width - 64);
  env.ref_write.settings().write_error_addresses[last_burst] = RESP_SLVERR;
  env.arm_irq_monitor();
  env.stream.push_frame(failing, geometry.d1, geometry.d2, traffic.gaps);

  da::Stamp next_stamp;
  bench.model().frame_start(&next_stamp);
  bench.model().ref_write_error(failing_stamp);
  bench.model().frame_done();
  da::RawFrame next = moving_frame(geometry.width, geometry.height, 2, bench.random());
  da::FrameResult expected = bench.model().process(next_stamp, next);
  bench.check(!expected.uses_reference, "test error: the model uses a reference written with an error");
  size_t first_read = env.ref_read.reads().size();
  env.stream.push_frame(next, geometry.d1, geometry.d2, traffic.gaps);
  env.wait_until([&] { return env.ref_write.error_responses() > 0; }, 400000, "the error response of frame N");
  bench.report("frame_starts_at_error_response", bench.counter(reg::kCounterFrameStart));
  bench.model().frame_passed_last_unit();
  bench.model().frame_done();
  bench.wait_counter(reg::kCounterFrameDone, bench.model().counter(da::kCntFrameDone), 400000);
  bench.wait_bus_quiet(20000);
  // Frame N reads frame 0's buffer, frame N + 1 would read frame N's
  uint64_t failing_base = bench.reference_address(failing_stamp, true, 0, 0);
  uint64_t failing_end = bench.reference_address(failing_stamp, true, geometry.height, 0);
  for (size_t index = first_read; index < env.ref_read.reads().size(); index++) {
    const ReadRecord& read = env.ref_read.reads()[index];
    if (read.address < failing_base || read.address >= failing_end) continue;
    char text[200];
    std::snprintf(text, sizeof text,
                  "frame N + 1 read the reference after a write error: AR at cycle %llu, error response at %llu",
                  static_cast<unsigned long long>(read.cycle),
                  static_cast<unsigned long long>(env.ref_write.first_error_cycle()));
    bench.check(false, text);
  }
  bench.check(env.irq_rose(), "no irq for the reference write error");
  bench.compare_memory(expected);
  bench.compare_reference(expected);
  bench.wait_idle(20000);
  bench.expect_state();
  bench.clear_errors();
  da::FrameResult after =
      temporal_frame(bench, moving_frame(geometry.width, geometry.height, 3, bench.random()), geometry, traffic.gaps);
  bench.check(after.uses_reference, "test error: no history after a clean frame");
}

// RESET AND ABORT WITH REFERENCE TRAFFIC
void reset_mid_traffic(Bench& bench) {
  cases::Geometry geometry{256, 64, 0, 2, 0};
  da::Config config = temporal_config(geometry);
  Traffic traffic = busy_traffic();
  traffic.read_latency = 256;
  bring_up(bench, config, traffic);
  GapSettings gaps = traffic.gaps;
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 0, bench.random()), geometry, gaps);

  bench.env().stream.push_frame(moving_frame(geometry.width, geometry.height, 1, bench.random()), geometry.d1,
                                geometry.d2, gaps);
  bench.env().wait_until([&] { return bench.env().ref_read.outstanding() > 0 && bench.env().ref_write.outstanding() > 0; },
                         400000, "reads and writes outstanding on m_ref together");
  bench.report("reads_outstanding_at_reset", static_cast<double>(bench.env().ref_read.outstanding()));
  bench.report("writes_outstanding_at_reset", static_cast<double>(bench.env().ref_write.outstanding()));
  bench.reset_both();
  bench.wait_init();
  bench.load_config(config);
  bench.commit();
  bench.enable(true);
  da::FrameResult first = temporal_frame(bench, moving_frame(geometry.width, geometry.height, 2, bench.random()),
                                         geometry, gaps);
  bench.check(!first.uses_reference, "test error: history after reset");
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 3, bench.random()), geometry, gaps);
}

enum class BurstStage { kArWaiting, kRInFlight, kAwWaiting, kWInFlight, kBPending };

void abort_at_stage(Bench& bench, BurstStage stage) {
  cases::Geometry geometry{256, 64, 0, 0, 0};
  Traffic traffic = busy_traffic();
  bring_up(bench, temporal_config(geometry), traffic);
  GapSettings gaps = traffic.gaps;
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 0, bench.random()), geometry, gaps);

  Env& env = bench.env();
  AxiSlaveSettings& read = env.ref_read.settings();
  AxiSlaveSettings& write = env.ref_write.settings();
  uint64_t ar_before = env.ref_read.ar_issued();
  uint64_t aw_before = env.ref_write.aw_issued();
  uint64_t w_before = env.ref_write.w_beats();
  uint64_t b_before = env.ref_write.bursts_done();
  std::function<bool()> reached;
  std::string what;
  switch (stage) {
    case BurstStage::kArWaiting:
      read.ar_hold = true;
      reached = [&] { return env.ref_read.ar_issued() > env.ref_read.ar_accepted(); };
      what = "an AR waiting for ARREADY";
      break;
    case BurstStage::kRInFlight:
      read.r_stall = 0.9;
      reached = [&] { return env.ref_read.r_beats() % 4 != 0; };
      what = "a read burst with R beats in flight";
      break;
    case BurstStage::kAwWaiting:
      write.aw_hold = true;
      reached = [&] { return env.ref_write.aw_issued() > aw_before; };
      what = "an AW waiting for AWREADY";
      break;
    case BurstStage::kWInFlight:
      write.w_stall = 0.9;
      reached = [&] { return env.ref_write.w_beats() > w_before && (env.ref_write.w_beats() - w_before) % 16 != 0; };
      what = "a write burst with W beats in flight";
      break;
    case BurstStage::kBPending:
      write.b_hold = true;
      reached = [&] { return env.ref_write.w_beats() >= w_before + 16 && env.ref_write.bursts_done() == b_before; };
      what = "a write burst waiting for its B response";
      break;
  }

  bench.model().frame_start();
  env.stream.push_frame(moving_frame(geometry.width, geometry.height, 1, bench.random()), geometry.d1, geometry.d2,
                        gaps);
  env.wait_until(reached, 400000, what);
  uint64_t ar_at_abort = env.ref_read.ar_issued();
  bench.enable(false);
  env.step(300);
  bench.check(env.ref_read.ar_issued() == ar_at_abort, "a read address was issued during the abort");
  read.ar_hold = false;
  read.r_stall = traffic.w_stall;
  write.aw_hold = false;
  write.b_hold = false;
  write.w_stall = traffic.w_stall;
  env.wait_until([&] { return env.stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(20000);
  bench.check(env.ref_read.ar_issued() == ar_at_abort, "a read address was issued during the abort");

  long cut_beats = 0;
  const std::vector<BurstRecord>& bursts = env.ref_write.bursts();
  for (const BurstRecord& burst : bursts) cut_beats += burst.zero_strobe_beats;
  bench.report("reads_issued", static_cast<double>(ar_at_abort - ar_before));
  bench.report("writes_issued", static_cast<double>(env.ref_write.aw_issued() - aw_before));
  bench.report("beats_without_strobes", static_cast<double>(cut_beats));
  bench.expect_state_after_abort();
  bench.enable(true);

  da::FrameResult first = temporal_frame(bench, moving_frame(geometry.width, geometry.height, 2, bench.random()),
                                         geometry, gaps);
  bench.check(!first.uses_reference, "test error: history after the abort");
  temporal_frame(bench, moving_frame(geometry.width, geometry.height, 3, bench.random()), geometry, gaps);
}

// THROUGHPUT
void throughput(Bench& bench, int d2) {
  cases::Geometry geometry{3840, 64, 0, d2, 0};
  da::Config config = temporal_config(geometry);
  Traffic traffic = quiet_traffic();
  traffic.w_stall = 0.25;
  traffic.read_latency = 256;
  traffic.write_latency = 64;
  bring_up(bench, config, traffic);

  // Three frames back to back, the last two with history
  const int frames = 3;
  std::vector<int> ids;
  std::vector<da::FrameResult> expected;
  for (int index = 0; index < frames; index++) {
    da::RawFrame frame = moving_frame(geometry.width, geometry.height, index, bench.random());
    da::Stamp stamp;
    bench.model().frame_start(&stamp);
    expected.push_back(bench.model().process(stamp, frame));
    bench.model().frame_passed_last_unit();
    bench.model().frame_done();
    ids.push_back(bench.env().stream.last_frame_id() + 1);
    bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps, {}, ids.back());
  }
  bench.wait_counter(reg::kCounterFrameDone, frames, 3'000'000);
  bench.wait_bus_quiet(20000);

  for (int index = 1; index < frames; index++) {
    const FrameTraffic& stream = bench.env().stream.traffic(ids[static_cast<size_t>(index)]);
    bench.report("frame" + std::to_string(index) + "_tready_low_cycles", static_cast<double>(stream.ready_low));
    bench.report("frame" + std::to_string(index) + "_cycles", static_cast<double>(stream.last_cycle - stream.first_cycle + 1));
    bench.check(expected[static_cast<size_t>(index)].uses_reference, "test error: frame without history");
    bench.check(stream.ready_low == 0, "s_axis_tready was low for " + std::to_string(stream.ready_low) +
                                           " cycles during frame " + std::to_string(index));
  }

  // Reads of a buffer start after every write of the frame before has its B
  // response. Frames 0 and 2 write buffer 0, so frame 0's bursts are the
  // first bursts_per_frame answered in that buffer.
  const uint64_t bursts_per_frame = static_cast<uint64_t>(geometry.height) * (4u * geometry.width / 256u);
  auto last_response = [&](uint64_t base, int frame) {
    uint64_t seen = 0, cycle = 0;
    for (const BurstRecord& burst : bench.env().ref_write.bursts()) {
      if (burst.address < base || burst.address >= base + 64ull * ref_stride(geometry.width)) continue;
      bool of_frame = seen++ / bursts_per_frame == static_cast<uint64_t>(frame) / 2;
      if (of_frame) cycle = std::max(cycle, burst.response_cycle);
    }
    return cycle;
  };
  for (int index = 1; index < frames; index++) {
    uint64_t base = expected[static_cast<size_t>(index)].ref_read_base;
    uint64_t first_read = UINT64_MAX;
    for (const ReadRecord& read : bench.env().ref_read.reads()) {
      if (read.address >= base && read.address < base + 64ull * ref_stride(geometry.width)) {
        first_read = std::min(first_read, read.cycle);
      }
    }
    uint64_t written = last_response(base, index - 1);
    bench.report("frame" + std::to_string(index) + "_read_after_write_cycles",
                 static_cast<double>(first_read) - static_cast<double>(written));
    bench.check(first_read > written, "frame " + std::to_string(index) +
                                          " read its reference before the last B response of the frame before");
  }

  bench.compare_memory(expected.back());
  bench.compare_reference(expected.back());
  bench.wait_idle(20000);
  bench.expect_state();
}

// ACCURACY
// A scene whose lower half pans by two pixels a frame, with fresh noise in
// every frame, cut from one wider noise-free scene
void accuracy_sequence(Bench& bench) {
  cases::Geometry geometry{256, 64, 2, 6, 0};
  cases::SceneSettings scene;
  da::Config config = cases::scene_config(geometry, scene);
  set_reference(config, geometry.width, kRefBase0, kRefBase1, kTnrOn);
  bring_up(bench, config, busy_traffic());
  GapSettings gaps = busy_traffic().gaps;
  scene.noise = 0.0;
  const int margin = 32;
  da::RawFrame wide = cases::hdr_scene(geometry.width + margin, geometry.height, scene, bench.random());

  double worst[3] = {1e9, 1e9, 1e9};
  const char* const names[3] = {"y", "u", "v"};
  for (int index = 0; index < 6; index++) {
    da::RawFrame frame;
    frame.width = geometry.width;
    frame.height = geometry.height;
    for (int exposure = 0; exposure < 3; exposure++) {
      frame.raw[exposure].resize(static_cast<size_t>(geometry.width) * geometry.height);
      for (int y = 0; y < geometry.height; y++) {
        int shift = y >= geometry.height / 2 ? 2 * index : 0;
        for (int x = 0; x < geometry.width; x++) {
          int code = wide.raw[exposure][static_cast<size_t>(y) * wide.width + x + shift];
          code += static_cast<int>(bench.random().below(5)) - 2;
          frame.raw[exposure][static_cast<size_t>(y) * geometry.width + x] =
              static_cast<uint16_t>(std::clamp(code, 0, 4095));
        }
      }
    }
    // The planes are compared by PSNR only, the reference frame bit for bit
    da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, gaps, false);
    bench.compare_reference(expected);
    da::DoubleResult precise = bench.model().run_double(expected, frame);
    if (!expected.uses_reference) continue;
    double psnr[3] = {da::psnr10(precise.y, bench.dut_plane(expected, true, 0)),
                      da::psnr10(precise.u, bench.dut_plane(expected, false, 0)),
                      da::psnr10(precise.v, bench.dut_plane(expected, false, 1))};
    for (int plane = 0; plane < 3; plane++) worst[plane] = std::min(worst[plane], psnr[plane]);
  }
  for (int plane = 0; plane < 3; plane++) {
    bench.report(std::string("psnr_") + names[plane] + "_db", worst[plane]);
    bench.check(worst[plane] >= kPsnrLimit, std::string("PSNR of ") + names[plane] + " is " +
                                                std::to_string(worst[plane]) + " dB, below 48 dB");
  }
}

// RESILIENCE
// Flips in every RAM macro and in every DRAM reference word, drawn per
// stored word and frame, against the output of a fault-free model
void resilience(Bench& bench, double single, double double_rate) {
  cases::Geometry geometry{256, 64, 0, 4, 0};
  da::Config config = temporal_config(geometry);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);

  da::Model clean;
  clean.finish_init();
  for (int word = 0; word < da::kCfgWords; word++) clean.apb_write(reg::shadow(word), config.word[word]);
  clean.apb_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlCommit);

  declare_stores(bench);

  ResiliencePlan plan;
  plan.geometry = geometry;
  plan.gaps = traffic.gaps;
  plan.single = single;
  plan.adjacent_double = double_rate;
  plan.frames = 7;
  plan.frame_cycles = 800000;
  plan.next_frame = [&](int index) { return moving_frame(geometry.width, geometry.height, index, bench.random()); };
  run_resilience(bench, clean, plan);
}

Registrar temporal_tests([] {
  add_test("temporal_sequence_256x64", [](Bench& bench) { moving_sequence(bench, {256, 64, 0, 4, 0}, 5, false); });
  add_test("temporal_sequence_random_1", [](Bench& bench) {
    int d2 = bench.random().range(0, 16);
    moving_sequence(bench, {128, 32, bench.random().range(0, d2), d2, bench.random().range(0, 3)}, 4, true);
  });
  add_test("temporal_sequence_random_2", [](Bench& bench) {
    int d2 = bench.random().range(0, 16);
    moving_sequence(bench, {192, 40, bench.random().range(0, d2), d2, bench.random().range(0, 3)}, 4, true);
  });
  add_test("temporal_cache_flagged_late", cache_flagged_late);
  add_test("temporal_flagged_edge_words", [](Bench& bench) { flagged_edge(bench, false); });
  add_test("temporal_flagged_edge_read_error", [](Bench& bench) { flagged_edge(bench, true); });
  add_test("temporal_faults_one_frame", faults_in_one_frame);
  add_test("temporal_dram_flips", [](Bench& bench) { dram_flip_sequence(bench, 0.04, 0.0008); });
  add_test("temporal_cache_flips", cache_flips);
  add_test("temporal_cache_code", cache_code);
  add_test("temporal_abort_no_history", abort_then_no_history);
  add_test("temporal_commit_no_history", commit_then_no_history);
  add_test("temporal_ghost_stagger", ghost_sequence);
  add_test("temporal_read_error_slverr", [](Bench& bench) { read_error(bench, RESP_SLVERR); });
  add_test("temporal_read_error_decerr", [](Bench& bench) { read_error(bench, RESP_DECERR); });
  add_test("temporal_write_error_slverr", [](Bench& bench) { write_error(bench, RESP_SLVERR); });
  add_test("temporal_write_error_decerr", [](Bench& bench) { write_error(bench, RESP_DECERR); });
  add_test("temporal_write_error_in_flight", write_error_in_flight);
  add_test("temporal_reset_mid_traffic", reset_mid_traffic);
  add_test("temporal_abort_ar_waiting", [](Bench& bench) { abort_at_stage(bench, BurstStage::kArWaiting); });
  add_test("temporal_abort_r_in_flight", [](Bench& bench) { abort_at_stage(bench, BurstStage::kRInFlight); });
  add_test("temporal_abort_aw_waiting", [](Bench& bench) { abort_at_stage(bench, BurstStage::kAwWaiting); });
  add_test("temporal_abort_w_in_flight", [](Bench& bench) { abort_at_stage(bench, BurstStage::kWInFlight); });
  add_test("temporal_abort_b_pending", [](Bench& bench) { abort_at_stage(bench, BurstStage::kBPending); });
  add_test("temporal_throughput_d2_0", [](Bench& bench) { throughput(bench, 0); }, 4'000'000);
  add_test("temporal_throughput_d2_16", [](Bench& bench) { throughput(bench, 16); }, 4'000'000);
  add_test("temporal_accuracy", accuracy_sequence);
  add_test("temporal_resilience_4pct", [](Bench& bench) { resilience(bench, 0.04, 0.0008); });
  add_test("temporal_resilience_1pct", [](Bench& bench) { resilience(bench, 0.01, 0.0002); });
});

}  // namespace

}  // namespace tb
