#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <set>
#include <string>
#include <thread>
#include <tuple>
#include <vector>

#include "da_model.h"
#include "da_resilience_case.h"
#include "tb_random.h"
#include "tb_regs.h"

namespace {

namespace reg = tb::reg;

constexpr int kFrames = 10;
constexpr int kDrawFrames = 8;
constexpr int kCacheSlots = 4;

// SOURCES
// Flips are classed by what their code makes of them. A source that is off
// has its flips removed before the model sees them.
enum Source {
  kFlaggedDram = 1,
  kFlaggedCache = 2,
  kFallback = 4,
  kConcealTemporal = 8,
  kConcealSpatial = 16,
  kConcealDemosaic = 32,
  kCorrected = 64
};
constexpr int kFlagged = kFlaggedDram | kFlaggedCache;
constexpr int kConceal = kConcealTemporal | kConcealSpatial | kConcealDemosaic;
constexpr int kConcealOf[3] = {kConcealTemporal, kConcealSpatial, kConcealDemosaic};

struct Settings {
  double single = 0.04;
  double adjacent_double = 0.0008;
  da::Rules rules;
  int off = 0;      // sources left out
  int pattern = 0;  // PATTERN[1:0] of the scene
};

constexpr int kPlanes = 4;  // Y, U, V and IR
constexpr uint64_t kIrBase = 0x0030000000ull;
constexpr double kIrResponse = 0.6;  // IR sites see this part of the scene above black

constexpr int kDarkCode = 64;

struct PlaneError {
  double sum = 0.0;
  double dark_sum = 0.0;  // part of sum from samples below kDarkCode
  long samples = 0;
};

void add_samples(PlaneError& error, const std::vector<uint16_t>& reference, const std::vector<uint16_t>& measured) {
  for (size_t index = 0; index < reference.size(); index++) {
    int want = reference[index];
    int got = measured[index];
    double relative = want == 0 ? (got == 0 ? 0.0 : 1.0) : static_cast<double>(std::abs(got - want)) / want;
    error.sum += relative;
    if (want < kDarkCode) error.dark_sum += relative;
    error.samples++;
  }
}

double mred_percent(const PlaneError& error) {
  return error.samples ? 100.0 * error.sum / static_cast<double>(error.samples) : 0.0;
}

struct Outcome {
  double mred[kPlanes] = {};
  double dark_y = 0.0;  // part of the Y MRED from fault-free codes below 64
  long flips[5] = {};  // tnr, sdn, dms stores, tile cache, DRAM
  long lost[5] = {};   // of those, flips of a source other than corrected
  long fallback_tiles = 0;
  long ref_flagged = 0;
};

// STORE FLIPS
// Every stored word in use draws once per frame. A flip is armed at a time
// spread evenly over the frame and lands on the next row written into its
// word, so every read of that row sees it. Time is counted in rows, and the
// merged row y leaves the aligner at row time y + D2 of a period of H + D2.
struct Store {
  int rows;                                  // RAMs or slots
  int bits;                                  // stored word
  std::vector<da::WordFlip> da::Injection::*field;
  bool cache;
};

const Store kStores[4] = {
    {2, 24, &da::Injection::tnr_store, false},
    {4, 24, &da::Injection::sdn_store, false},
    {4, 24, &da::Injection::dms_store, false},
    {kCacheSlots, da::kCacheWordBits, &da::Injection::ref_cache, true},
};

// Reference rows 0 to 3 are fetched at the frame start, later rows three
// rows ahead of the output row that first needs them
double write_time(const Store& store, int row, int lag) {
  if (store.cache) return row < kCacheSlots ? 0.0 : static_cast<double>(row - 3 + lag);
  return static_cast<double>(row + lag);
}

struct Landed {
  int frame;
  int store;
  int row;
  int col;
  uint64_t mask;
};

std::vector<Landed> draw_store_flips(uint64_t seed, const cases::Geometry& geometry, const Settings& settings) {
  tb::Random random(seed * 0x9e3779b97f4a7c15ull + 0x5bd1e995ull);
  const int width = geometry.width;
  const int height = geometry.height;
  const double period = height + geometry.d2;
  std::vector<Landed> landed;
  std::set<std::tuple<int, int, int, int>> taken;  // frame, store, row, col
  for (int frame = 0; frame < kDrawFrames; frame++) {
    for (int index = 0; index < 4; index++) {
      const Store& store = kStores[index];
      // The cache is first written by frame 0, so its words are in use from frame 1
      if (store.cache && frame == 0) continue;
      for (int ram = 0; ram < store.rows; ram++) {
        for (int col = 0; col < width; col++) {
          double draw = random.uniform();
          uint64_t mask;
          if (draw < settings.single) {
            mask = uint64_t{1} << random.below(static_cast<uint32_t>(store.bits));
          } else if (draw < settings.single + settings.adjacent_double) {
            mask = uint64_t{3} << random.below(static_cast<uint32_t>(store.bits - 1));
          } else {
            continue;
          }
          double armed = random.uniform() * period;

          // Next write of the word, then the next free one
          int land_frame = frame;
          int row = ram;
          while (row < height && write_time(store, row, geometry.d2) <= armed) row += store.rows;
          for (;;) {
            if (row >= height) {
              land_frame++;
              row = ram;
            }
            if (taken.insert({land_frame, index, row, col}).second) break;
            row += store.rows;
          }
          landed.push_back({land_frame, index, row, col, mask});
        }
      }
    }
  }
  return landed;
}

// Class of a flip from its error pattern alone
int line_store_source(int store, uint64_t mask) {
  da::ProtDecode decoded = da::prot_decode(da::prot_encode(da::Sample{}) ^ static_cast<uint32_t>(mask));
  return decoded.head_fail || decoded.mantissa_fail ? kConcealOf[store] : kCorrected;
}

int reference_source(uint32_t mask, const da::Rules& rules) {
  da::RefDecode decoded = rules.release_1_0
                              ? da::ref_decode_release_1_0(da::ref_encode_release_1_0(da::Sample{}, 0) ^ mask)
                              : da::ref_decode(da::ref_encode(da::Sample{}, 0) ^ mask);
  if (decoded.broken) return kFallback;
  if (decoded.flagged) return kFlaggedDram;
  return kCorrected;
}

int cache_source(uint64_t mask) {
  return da::secded_decode_wide(mask, 32).uncorrectable ? kFlaggedCache : kCorrected;
}

// RGB-IR SCENE
// The pattern's phase follows the drawn CFA order, the IR plane is written
// and the matrix takes a quarter of the IR estimate off every channel.
void rgbir_config(da::Config& config, const cases::Geometry& geometry, int pattern) {
  config.word[da::cfg::kPattern] = static_cast<uint32_t>(pattern) | (static_cast<uint32_t>(geometry.cfa) << 8);
  config.word[da::cfg::kCcmIr0] = 0xFC00FC00u;
  config.word[da::cfg::kCcmIr1] = 0x0000FC00u;
  config.word[da::cfg::kIrBaseLo] = static_cast<uint32_t>(kIrBase);
  config.word[da::cfg::kIrBaseHi] = static_cast<uint32_t>(kIrBase >> 32);
  config.word[da::cfg::kIrPlane] = 0x80000000u | ((static_cast<uint32_t>(geometry.width) + 255u) & ~255u);
}

void dim_ir_sites(da::RawFrame& frame, const cases::Geometry& geometry, const da::Config& config, int black) {
  uint32_t word = config.word[da::cfg::kPattern];
  for (int exposure = 0; exposure < frame.exposures; exposure++) {
    for (int y = 0; y < frame.height; y++) {
      for (int x = 0; x < frame.width; x++) {
        if (da::site_channel(word & 3, (word >> 8) & 15, geometry.cfa, x, y) != da::kChannelIr) continue;
        uint16_t& code = frame.raw[exposure][static_cast<size_t>(y) * frame.width + x];
        code = static_cast<uint16_t>(std::lround(black + kIrResponse * std::max(0, code - black)));
      }
    }
  }
}

// RUN
void load(da::Model& model, const da::Config& config, const std::vector<uint16_t>& sdn_table) {
  model.finish_init();
  for (int word = 0; word < da::kCfgWords; word++) model.apb_write(reg::shadow(word), config.word[word]);
  std::vector<uint16_t> lsc = cases::smooth_lsc_table();
  for (size_t entry = 0; entry < lsc.size(); entry++) {
    model.apb_write(reg::table(da::kTableLsc, static_cast<int>(entry)), lsc[entry]);
  }
  for (size_t entry = 0; entry < sdn_table.size(); entry++) {
    model.apb_write(reg::table(da::kTableSdn, static_cast<int>(entry)), sdn_table[entry]);
  }
  model.apb_write(reg::kCtrl, (model.apb_read(reg::kCtrl) & reg::kCtrlEnable) | reg::kCtrlCommit);
  model.apb_write(reg::kCtrl, reg::kCtrlEnable);
}

// The scene, settings and DRAM draws follow the test's own random sequence
Outcome run(uint64_t seed, const Settings& settings) {
  tb::Random random(seed);
  cases::Geometry geometry = cases::resilience_geometry(random);
  cases::SceneSettings scene = cases::resilience_scene(true);
  da::Config config = cases::resilience_config(geometry, scene, true);
  da::RawFrame wide;
  if (settings.pattern) rgbir_config(config, geometry, settings.pattern);
  auto next_frame = [&](int index) {
    da::RawFrame frame = cases::panned_frame(wide, geometry.width, index, random);
    if (settings.pattern) dim_ir_sites(frame, geometry, config, scene.black);
    return frame;
  };
  std::vector<uint16_t> sdn_table = cases::random_sdn_table(random);

  da::Model model;
  model.set_rules(settings.rules);
  load(model, config, sdn_table);
  wide = cases::still_scene(geometry, scene, random);
  model.run_frame(next_frame(0));
  da::Model clean = model;

  std::vector<Landed> store_flips = draw_store_flips(seed, geometry, settings);
  Outcome outcome;
  PlaneError plane[kPlanes];
  for (int index = 0; index < kFrames; index++) {
    da::RawFrame raw = next_frame(index + 1);
    da::Stamp stamp, clean_stamp;
    model.frame_start(&stamp);
    clean.frame_start(&clean_stamp);

    da::Injection injection;
    if (index < kDrawFrames && model.uses_reference(stamp)) {
      da::Injection dram = cases::reference_flips(random, geometry.width, geometry.height, settings.single,
                                                  settings.adjacent_double);
      for (const da::WordFlip& flip : dram.ref_dram) {
        int source = reference_source(static_cast<uint32_t>(flip.mask), settings.rules);
        outcome.flips[4]++;
        outcome.lost[4] += source != kCorrected;
        if (!(source & settings.off)) injection.ref_dram.push_back(flip);
      }
    }
    for (const Landed& flip : store_flips) {
      if (flip.frame != index) continue;
      const Store& store = kStores[flip.store];
      int source = store.cache ? cache_source(flip.mask) : line_store_source(flip.store, flip.mask);
      outcome.flips[flip.store]++;
      outcome.lost[flip.store] += source != kCorrected;
      if (source & settings.off) continue;
      da::WordFlip entry;
      entry.row = flip.row;
      entry.col = flip.col;
      entry.mask = flip.mask;
      entry.from_row = store.cache ? 0 : flip.row + 1;
      (injection.*store.field).push_back(entry);
    }

    da::FrameResult faulty = model.process(stamp, raw, injection);
    model.frame_passed_last_unit();
    model.frame_done();
    da::FrameResult reference = clean.process(clean_stamp, raw);
    clean.frame_passed_last_unit();
    clean.frame_done();
    outcome.fallback_tiles += faulty.events.count[da::kCntRefFallback];
    outcome.ref_flagged += faulty.events.count[da::kCntRefFlagged];

    // Every frame after the first injected one is measured
    if (index == 0) continue;
    add_samples(plane[0], reference.y, faulty.y);
    add_samples(plane[1], reference.u, faulty.u);
    add_samples(plane[2], reference.v, faulty.v);
    add_samples(plane[3], reference.ir, faulty.ir);
  }
  for (int p = 0; p < kPlanes; p++) outcome.mred[p] = mred_percent(plane[p]);
  outcome.dark_y = plane[0].samples ? 100.0 * plane[0].dark_sum / static_cast<double>(plane[0].samples) : 0.0;
  return outcome;
}

// REPORT
uint64_t name_seed(const std::string& name) {
  uint64_t hash = 1469598103934665603ull;
  for (char letter : name) hash = (hash ^ static_cast<unsigned char>(letter)) * 1099511628211ull;
  return hash & 0xffffffffu;
}

struct Summary {
  double low[kPlanes] = {1e9, 1e9, 1e9, 1e9};
  double high[kPlanes] = {};
  double sum[kPlanes] = {};
  double dark_y = 0.0;
  int runs = 0;
  long flips[5] = {};
  long lost[5] = {};
  long fallback_tiles = 0;
  long ref_flagged = 0;

  void add(const Outcome& outcome) {
    for (int p = 0; p < kPlanes; p++) {
      low[p] = std::min(low[p], outcome.mred[p]);
      high[p] = std::max(high[p], outcome.mred[p]);
      sum[p] += outcome.mred[p];
    }
    for (int s = 0; s < 5; s++) {
      flips[s] += outcome.flips[s];
      lost[s] += outcome.lost[s];
    }
    fallback_tiles += outcome.fallback_tiles;
    ref_flagged += outcome.ref_flagged;
    dark_y += outcome.dark_y;
    runs++;
  }
};

int jobs = 3;

// Seeds run on up to jobs threads, each model on its own
Summary run_seeds(const std::vector<uint64_t>& seeds, const Settings& settings) {
  std::vector<Outcome> outcomes(seeds.size());
  std::vector<std::thread> workers;
  for (int worker = 0; worker < jobs; worker++) {
    workers.emplace_back([&, worker] {
      for (size_t index = static_cast<size_t>(worker); index < seeds.size(); index += static_cast<size_t>(jobs)) {
        outcomes[index] = run(seeds[index], settings);
      }
    });
  }
  for (std::thread& worker : workers) worker.join();
  Summary summary;
  for (const Outcome& outcome : outcomes) summary.add(outcome);
  return summary;
}

void print(const char* label, const Summary& summary, int planes = 3) {
  const char* const names[kPlanes] = {"Y", "U", "V", "IR"};
  std::printf("%-44s", label);
  for (int p = 0; p < planes; p++) {
    if (summary.runs == 1) {
      std::printf("  %s %.3f %%", names[p], summary.sum[p]);
    } else {
      std::printf("  %s %.3f to %.3f %% (mean %.3f)", names[p], summary.low[p], summary.high[p],
                  summary.sum[p] / summary.runs);
    }
  }
  std::printf("\n");
}

void print_flips(const Summary& summary) {
  const char* const names[5] = {"temporal store", "spatial store", "demosaic store", "tile cache", "DRAM"};
  std::printf("%-44s", "  flips (of them not corrected) per run:");
  for (int s = 0; s < 5; s++) {
    std::printf(" %s %.0f (%.1f)%s", names[s], double(summary.flips[s]) / summary.runs,
                double(summary.lost[s]) / summary.runs, s < 4 ? "," : "");
  }
  std::printf("\n%-44s fallback tiles %.1f, CNT_REF_FLAGGED %.1f, Y MRED from codes below 64 %.3f %%\n",
              "  per run:", double(summary.fallback_tiles) / summary.runs,
              double(summary.ref_flagged) / summary.runs, summary.dark_y / summary.runs);
}

void usage() {
  std::printf(
      "usage: model_resilience [--rate 4|1] [--seed N | --seeds FIRST-LAST] [--release] [--error-tiles]\n"
      "                        [--off SOURCE,...] [--split] [--report] [--jobs N]\n"
      "                        [--pattern 2x2|4x4] [--rgbir-report]\n"
      "sources: flagged (dram_flagged, cache_flagged), fallback, conceal (temporal_conceal,\n"
      "         spatial_conceal, demosaic_conceal)\n");
}

int source_bits(const std::string& list) {
  int bits = 0;
  size_t start = 0;
  while (start <= list.size()) {
    size_t end = list.find(',', start);
    std::string name = list.substr(start, end == std::string::npos ? std::string::npos : end - start);
    if (name == "flagged") bits |= kFlagged;
    else if (name == "dram_flagged") bits |= kFlaggedDram;
    else if (name == "cache_flagged") bits |= kFlaggedCache;
    else if (name == "fallback") bits |= kFallback;
    else if (name == "conceal") bits |= kConceal;
    else if (name == "temporal_conceal") bits |= kConcealTemporal;
    else if (name == "spatial_conceal") bits |= kConcealSpatial;
    else if (name == "demosaic_conceal") bits |= kConcealDemosaic;
    else if (!name.empty()) {
      std::printf("unknown source %s\n", name.c_str());
      std::exit(2);
    }
    if (end == std::string::npos) break;
    start = end + 1;
  }
  return bits;
}

std::vector<uint64_t> seed_range(int first, int last) {
  std::vector<uint64_t> seeds;
  for (int seed = first; seed <= last; seed++) seeds.push_back(static_cast<uint64_t>(seed));
  return seeds;
}

void rate_settings(Settings& settings, int rate) {
  settings.single = rate / 100.0;
  settings.adjacent_double = rate / 5000.0;
}

// Split of Y by source, each left out in turn and all three together
void split(const std::vector<uint64_t>& seeds, Settings settings, const char* title) {
  std::printf("\n%s\n", title);
  Summary all = run_seeds(seeds, settings);
  print("  all sources", all);
  const struct {
    int bits;
    const char* label;
  } cases[] = {{kFlagged, "  flagged words off"},
               {kFallback, "  fallback tiles off"},
               {kConceal, "  line-store concealment off"},
               {kFlagged | kFallback | kConceal, "  all three off (everything else)"},
               {kFlaggedDram, "  flagged DRAM words off"},
               {kFlaggedCache, "  cache failures off"},
               {kConcealTemporal, "  temporal-store concealment off"},
               {kConcealSpatial, "  spatial-store concealment off"},
               {kConcealDemosaic, "  demosaic-store concealment off"}};
  for (const auto& entry : cases) {
    settings.off = entry.bits;
    print(entry.label, run_seeds(seeds, settings));
  }
}

void report() {
  for (int rate : {4, 1}) {
    uint64_t seed = name_seed(rate == 4 ? "resilience_all_units_4pct" : "resilience_all_units_1pct");
    for (bool release : {false, true}) {
      Settings settings;
      rate_settings(settings, rate);
      settings.rules.release_1_0 = release;
      std::printf("\nF1 = %d %%, F2 = %.2f %%, %s\n", rate, rate / 50.0,
                  release ? "release 1.0 rules" : "rules of the specification");
      Summary one = run_seeds({seed}, settings);
      std::string label = "  seed " + std::to_string(seed);
      print(label.c_str(), one);
      print_flips(one);
      Summary many = run_seeds(seed_range(1, 10), settings);
      print("  seeds 1 to 10", many);
      print_flips(many);
    }
  }

  Settings settings;
  rate_settings(settings, 4);
  std::vector<uint64_t> seeds = {name_seed("resilience_all_units_4pct")};
  std::vector<uint64_t> ten = seed_range(1, 10);
  split(seeds, settings, "Split of the MRED at F1 = 4 %, rules of the specification, default seed");
  split(ten, settings, "Split of the MRED at F1 = 4 %, rules of the specification, seeds 1 to 10");
  settings.rules.release_1_0 = true;
  split(seeds, settings, "Split of the MRED at F1 = 4 %, release 1.0 rules, default seed");
  split(ten, settings, "Split of the MRED at F1 = 4 %, release 1.0 rules, seeds 1 to 10");

  std::printf("\nTile rule at F1 = 4 %%, seeds 1 to 10\n");
  for (bool release : {false, true}) {
    for (bool broken : {true, false}) {
      Settings tile;
      rate_settings(tile, 4);
      tile.rules.release_1_0 = release;
      tile.rules.broken_word_fallback = broken;
      std::string label = std::string("  ") + (release ? "release 1.0, " : "specification, ") +
                          (broken ? "broken words fall back" : "error bursts only");
      Summary summary = run_seeds(ten, tile);
      print(label.c_str(), summary);
      std::printf("%-44s fallback tiles %.1f per run\n", "", double(summary.fallback_tiles) / summary.runs);
    }
  }
}

// IR plane and YUV of both RGB-IR patterns, seeds 1 to 10
void rgbir_report() {
  for (int pattern : {1, 2}) {
    for (int rate : {4, 1}) {
      Settings settings;
      rate_settings(settings, rate);
      settings.pattern = pattern;
      std::printf("\n%s RGB-IR, F1 = %d %%, F2 = %.2f %%, rules of the specification\n", pattern == 1 ? "2x2" : "4x4",
                  rate, rate / 50.0);
      Summary many = run_seeds(seed_range(1, 10), settings);
      print("  seeds 1 to 10", many, kPlanes);
      print_flips(many);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  Settings settings;
  int rate = 4;
  std::vector<uint64_t> seeds;
  bool do_split = false;
  for (int index = 1; index < argc; index++) {
    std::string arg = argv[index];
    if (arg == "--rate" && index + 1 < argc) {
      rate = std::atoi(argv[++index]);
    } else if (arg == "--seed" && index + 1 < argc) {
      seeds = {std::strtoull(argv[++index], nullptr, 0)};
    } else if (arg == "--seeds" && index + 1 < argc) {
      int first = 0, last = 0;
      if (std::sscanf(argv[++index], "%d-%d", &first, &last) != 2) {
        usage();
        return 2;
      }
      seeds = seed_range(first, last);
    } else if (arg == "--release") {
      settings.rules.release_1_0 = true;
    } else if (arg == "--error-tiles") {
      settings.rules.broken_word_fallback = false;
    } else if (arg == "--off" && index + 1 < argc) {
      settings.off = source_bits(argv[++index]);
    } else if (arg == "--jobs" && index + 1 < argc) {
      jobs = std::max(1, std::atoi(argv[++index]));
    } else if (arg == "--split") {
      do_split = true;
    } else if (arg == "--report") {
      report();
      return 0;
    } else if (arg == "--rgbir-report") {
      rgbir_report();
      return 0;
    } else if (arg == "--pattern" && index + 1 < argc) {
      std::string name = argv[++index];
      settings.pattern = name == "2x2" ? 1 : name == "4x4" ? 2 : -1;
      if (settings.pattern < 0) {
        usage();
        return 2;
      }
    } else {
      usage();
      return 2;
    }
  }
  if (rate != 4 && rate != 1) {
    usage();
    return 2;
  }
  rate_settings(settings, rate);
  if (seeds.empty()) seeds = {name_seed(rate == 4 ? "resilience_all_units_4pct" : "resilience_all_units_1pct")};
  if (do_split) {
    split(seeds, settings, "Split of the MRED by source");
    return 0;
  }
  Summary summary = run_seeds(seeds, settings);
  print(seeds.size() == 1 ? ("seed " + std::to_string(seeds[0])).c_str() : "seeds", summary,
        settings.pattern ? kPlanes : 3);
  print_flips(summary);
  return 0;
}
