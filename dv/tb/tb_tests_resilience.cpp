#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <set>
#include <tuple>
#include <string>
#include <utility>
#include <vector>

#include "da_resilience_case.h"
#include "dv_ram_dpi.h"
#include "tb_bench.h"
#include "tb_ref_word.h"
#include "tb_regs.h"
#include "tb_store_groups.h"

namespace tb {

namespace {

constexpr double kMredLimit = 0.5;  // percent
constexpr int kInjectedFrames = 8;  // a lead-in frame, six measured, one without new draws
constexpr int kAllUnitsFrames = 10;  // eight with draws, then at least two without
constexpr int kAllUnitsDrawFrames = 8;
constexpr int kAllUnitsMostFrames = 14;
constexpr uint64_t kFrameLimit = 400000;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%x", value);
  return text;
}

// MACRO MAP
// Statistics RAMs, as Macro::ram gives them
// Result banks 2 * camera + b of each kind
constexpr int kResultBanks = 2 * da::kCameras;
enum StatsRam { kLiveZones = 0, kZoneBank0 = 1, kHistBank0 = kZoneBank0 + kResultBanks };
constexpr int kStatsValueBits = 44;  // one 32-bit value as two interleaved (22,16) codewords
constexpr int kCacheLanes = 4;  // reference words per tile-cache RAM word

struct Macro {
  Store store = Store::kOther;
  int ram = 0;       // pool slot, row RAM of a window or line store, even (0) or odd (1) LSC RAM, cache slot,
                     // StatsRam
  int exposure = 0;  // window only
  int tile_row = 0;
  int column = 0;
  int width = 0;
  int depth = 0;
  int data_bits = 0;  // of the whole RAM word
  int word_bits = 0;  // of the stored word
};

int index_after(const std::string& path, const std::string& key) {
  size_t at = path.find(key);
  if (at == std::string::npos) return -1;
  return std::atoi(path.c_str() + at + key.size());
}

Macro classify(int handle) {
  Macro macro;
  std::string path = dv_ram_path(handle);
  macro.width = dv_ram_width(handle);
  macro.depth = dv_ram_depth(handle);
  macro.tile_row = index_after(path, "gen_macros.gen_row[");
  macro.column = index_after(path, ".gen_column[");
  const StoreGroup* group = store_group(path);
  if (!group) return macro;
  macro.store = group->store;
  macro.data_bits = group->data_bits;
  macro.word_bits = group->word_bits;
  switch (macro.store) {
    case Store::kPool:
      macro.ram = index_after(path, "g_slot[");
      break;
    case Store::kWindow:
      macro.exposure = index_after(path, "g_store[");
      macro.ram = index_after(path, "u_store.g_row[");
      break;
    case Store::kSdn:
    case Store::kDms:
    case Store::kTnr:
      macro.ram = index_after(path, "gen_ram[");
      break;
    case Store::kLsc:
      macro.ram = path.find("u_ram_odd") != std::string::npos ? 1 : 0;
      break;
    case Store::kCache:
      macro.ram = index_after(path, "gen_slot[");
      break;
    case Store::kStats: {
      int bank = std::max(0, index_after(path, "gen_bank["));
      if (path.find(".u_live_ram.") != std::string::npos) {
        macro.ram = kLiveZones;
      } else if (path.find(".u_zone_ram.") != std::string::npos) {
        macro.ram = kZoneBank0 + bank;
      } else {
        macro.ram = kHistBank0 + bank;
      }
      break;
    }
    default:
      break;
  }
  return macro;
}

// Flipped data bits of a landed flip, numbered in the whole RAM word
std::vector<int> word_bits(const Macro& macro, const dv_ram_landed_flip& flip) {
  std::vector<int> bits;
  for (int bit = 0; bit < 64 && flip.low + bit < macro.width; bit++) {
    if (!((flip.mask >> bit) & 1u)) continue;
    int word_bit = macro.column * macro.width + flip.low + bit;
    if (word_bit < macro.data_bits) bits.push_back(word_bit);
  }
  return bits;
}

// STORED WORD TALLY
// Flips grouped by the stored word they hit and the period that drew them.
// The RAM is named by the path before its tiles, so the tiles of one RAM
// word meet under one key.
struct StoredKey {
  std::string ram;
  long word;
  int stored;
  int period;
  bool operator<(const StoredKey& other) const {
    return std::tie(ram, word, stored, period) < std::tie(other.ram, other.word, other.stored, other.period);
  }
};

struct StoredHits {
  int events = 0;
  uint64_t bits = 0;  // within the stored word
  Store store = Store::kOther;
  bool adjacent_double = false;
};

struct FlipTally {
  std::map<StoredKey, StoredHits> hits;
  long split_records = 0;  // records whose bits fall in two stored words

  void add(const std::vector<Macro>& macros, const dv_ram_landed_flip& flip) {
    const Macro& macro = macros[static_cast<size_t>(flip.handle)];
    int width = macro.word_bits;
    if (width == 0) return;
    std::string path = dv_ram_path(flip.handle);
    std::set<int> stored_words;
    for (int bit = 0; bit < 64 && flip.low + bit < macro.width; bit++) {
      if (!((flip.mask >> bit) & 1u)) continue;
      int word_bit = macro.column * macro.width + flip.low + bit;
      StoredKey key{path.substr(0, path.find("gen_macros")), static_cast<long>(macro.tile_row) * macro.depth + flip.addr,
                    word_bit / width, flip.period};
      StoredHits& entry = hits[key];
      entry.bits |= uint64_t{1} << (word_bit % width);
      entry.store = macro.store;
      entry.adjacent_double = flip.adjacent_double != 0;
      if (stored_words.insert(word_bit / width).second && flip.part == 0) entry.events++;
    }
    if (stored_words.size() > 1) split_records++;
  }

  // Stored words with more than one flip in a period, or with bits that are
  // neither one bit nor two neighbours
  long crowded() const {
    long count = 0;
    for (const auto& entry : hits) {
      uint64_t bits = entry.second.bits;
      bool shape = __builtin_popcountll(bits) == 1 || (__builtin_popcountll(bits) == 2 && (bits & (bits >> 1)) != 0);
      if (entry.second.events > 1 || !shape) count++;
    }
    return count;
  }
};

// RAM words of LSC entry n in both banks, as (even or odd RAM, address)
std::vector<std::pair<int, int>> lsc_words(int entry) {
  std::vector<std::pair<int, int>> words;
  int channel = entry / 289;
  int j = (entry % 289) / 17;
  int i = entry % 17;
  int pair = channel / 2;
  for (int bank = 0; bank < 2; bank++) {
    if (j % 2 == 0) {
      words.push_back({0, ((2 * bank + pair) * 9 + j / 2) * 17 + i});
    } else {
      words.push_back({1, ((2 * bank + pair) * 8 + j / 2) * 17 + i});
    }
  }
  return words;
}

// Lines of a frame in stream order, as (exposure, line)
std::vector<std::pair<int, int>> stream_lines(const cases::Geometry& geometry) {
  std::vector<std::pair<int, int>> lines;
  const int lag[3] = {0, geometry.d1, geometry.d2};
  for (int period = 0; period < geometry.height + geometry.d2; period++) {
    for (int exposure = 0; exposure < 3; exposure++) {
      int line = period - lag[exposure];
      if (line >= 0 && line < geometry.height) lines.push_back({exposure, line});
    }
  }
  return lines;
}

// Write passes of a group of macros from a base on, in the order they began.
// A stored row or line is one pass of every tile in its RAM.
std::map<std::pair<int, int>, long> pass_ranks(const std::vector<int>& handles, const std::vector<int>& base) {
  std::vector<std::pair<unsigned long long, std::pair<int, int>>> starts;
  for (int handle : handles) {
    for (int pass = base[static_cast<size_t>(handle)]; pass < dv_ram_passes(handle); pass++) {
      starts.push_back({dv_ram_pass_order(handle, pass), {handle, pass}});
    }
  }
  std::sort(starts.begin(), starts.end());
  std::map<std::pair<int, int>, long> ranks;
  long rank = 0;
  for (const auto& start : starts) ranks[start.second] = rank++;
  return ranks;
}

// METRICS
constexpr int kDarkCode = 64;
struct PlaneError {
  double sum = 0.0;
  long samples = 0;
  long differing = 0;
  int largest_step = 0;
  double dark_sum = 0.0;  // part of sum from samples below kDarkCode
};

// Relative error against the fault-free sample, with the zero rule of the merged values
void add_samples(PlaneError& error, const std::vector<uint16_t>& reference, const std::vector<uint16_t>& measured) {
  for (size_t index = 0; index < reference.size(); index++) {
    int want = reference[index];
    int got = index < measured.size() ? measured[index] : 0;
    int step = std::abs(got - want);
    double relative = want == 0 ? (got == 0 ? 0.0 : 1.0) : static_cast<double>(step) / want;
    error.sum += relative;
    error.samples++;
    if (step != 0) error.differing++;
    error.largest_step = std::max(error.largest_step, step);
    if (want < kDarkCode) error.dark_sum += relative;
  }
}

double mred_percent(const PlaneError& error) {
  return error.samples ? 100.0 * error.sum / static_cast<double>(error.samples) : 0.0;
}

struct Rates {
  double single;
  double adjacent_double;
};

struct Counts {
  uint32_t value[reg::kCounters] = {};
};

Counts read_counts(Bench& bench) {
  Counts counts;
  for (int index = 0; index < reg::kCounters; index++) counts.value[index] = bench.counter(index);
  return counts;
}

// State of the frame being checked
struct FrameRun {
  int index = 0;
  bool measured = false;
  da::RawFrame raw;
  da::FrameResult clean;
  Counts before;
  std::vector<int> base;  // write passes per macro at the frame start
  int landed_from = 0;
  size_t capture = 0;
  unsigned long long words_in_use = 0;
  da::Stamp stamp;        // every unit on: the frame in the model with the flips
  da::Stamp clean_stamp;  // and in the fault-free model
  da::Injection dram;
};

class Resilience {
 public:
  Resilience(Bench& bench, const Rates& rates, bool all_units = false)
      : bench_(bench), rates_(rates), all_units_(all_units) {}
  void run();

 private:
  void problem(const std::string& text);
  void wait_frame_end(uint32_t ends_before);
  bool map_flips(const FrameRun& run, da::Injection& injection, long& landed);
  void table_abort(const FrameRun& run, uint32_t status);
  void check_frame(const FrameRun& run);
  void read_windows(const std::string& name, da::FrameStats& windows);
  void trace_reference(const FrameRun& run, const da::Injection& injection, const da::FrameResult& faulty);
  bool zone_in_grid(int zone) const;
  long statistics_corrections(int landed_from) const;
  std::vector<int> handles(Store store, bool first_tile) const;

  Bench& bench_;
  Rates rates_;
  bool all_units_ = false;
  da::Model clean_;  // fault-free model, every unit on
  bool carried_ = false;  // the last frame left a reference or zone gains unlike the fault-free ones
  std::vector<uint8_t> reference_changed_;  // the last frame's reference words unlike the fault-free ones
  long reference_words_changed_ = 0;
  long reference_words_untraced_ = 0;
  long reference_sources_ = 0;  // flips that the codes flag or break
  long cache_words_flipped_ = 0;
  long cache_flagged_ = 0;  // cache words that the cache code cannot correct
  double reference_area_ = 0.0;
  int reference_frames_ = 0;
  PlaneError plane_[3];
  long dram_flips_ = 0;
  unsigned long long dram_words_ = 0;
  long untraced_frames_ = 0;
  long tail_landed_ = 0;
  int frames_run_ = 0;
  long tail_unlike_model_ = 0;
  int frames_with_history_ = 0;
  int frames_with_ltm_ = 0;
  long settled_pixels_ = 0;  // history at HMAX in the model with the flips
  long blended_pixels_ = 0;
  long ghost_pixels_ = 0;
  cases::Geometry geometry_{256, 64, 2, 6, 0};
  uint32_t tone_grid_ = 0;
  std::vector<Macro> macros_;
  std::vector<std::string> problems_;
  PlaneError luma_;
  PlaneError chroma_;
  long measured_flips_ = 0;
  unsigned long long measured_words_ = 0;
  long table_flips_ = 0;
  long seen_flips_ = 0;
  long silent_samples_ = 0;
  long unlike_model_samples_ = 0;
  unsigned long long dropped_flips_ = 0;
  int aborted_frames_ = 0;
  int completed_measured_ = 0;
  uint64_t table_loaded_cycle_ = 0;
};

void Resilience::problem(const std::string& text) {
  if (problems_.size() < 20) bench_.report("problem", text);
  problems_.push_back(text);
}

std::vector<int> Resilience::handles(Store store, bool first_tile) const {
  std::vector<int> found;
  for (size_t handle = 0; handle < macros_.size(); handle++) {
    const Macro& macro = macros_[handle];
    if (macro.store != store) continue;
    if (first_tile && (macro.tile_row != 0 || macro.column != 0)) continue;
    found.push_back(static_cast<int>(handle));
  }
  return found;
}

// Steps the clock in small pieces so that armed flips fall due on time.
void Resilience::wait_frame_end(uint32_t ends_before) {
  Env& env = bench_.env();
  uint64_t end = env.cycle() + kFrameLimit;
  for (;;) {
    for (int piece = 0; piece < 16; piece++) {
      env.step(8);
      dv_ram_set_cycle(env.cycle());
    }
    uint32_t ends = bench_.counter(reg::kCounterFrameDone) + bench_.counter(reg::kCounterFrameAbort);
    if (ends > ends_before) break;
    if (env.cycle() >= end) {
      env.fail("no frame-done or frame-abort event within " + std::to_string(kFrameLimit) + " cycles; " +
               bench_.progress());
    }
  }
  env.wait_until([&] { return env.out_write.quiet(); }, 10000, "every AXI write to retire");
  dv_ram_set_cycle(env.cycle());
}

void Resilience::run() {
  Random& random = bench_.random();
  geometry_ = cases::resilience_geometry(random);
  cases::SceneSettings scene = cases::resilience_scene(all_units_);
  da::Config config = cases::resilience_config(geometry_, scene, all_units_);
  tone_grid_ = config.word[reg::kToneGrid];

  bench_.power_up();
  bench_.apply_traffic(busy_traffic());
  bench_.load_config(config);
  bench_.load_table(da::kTableLsc, cases::smooth_lsc_table());
  bench_.load_table(da::kTableSdn, cases::random_sdn_table(random));
  bench_.commit();
  bench_.enable(true);

  // MACROS AND LIMITS
  for (const std::string& path : limit_store_bits()) problem("macro of no known store: " + path);
  for (int handle = 0; handle < dv_ram_count(); handle++) macros_.push_back(classify(handle));
  declare_stored_words();
  dv_ram_hold_until_read("u_lsc.u_table");
  dv_ram_track(1);

  // Fault-free frame: marks the words in use and times a frame
  Env& env = bench_.env();
  GapSettings gaps = busy_traffic().gaps;
  da::RawFrame wide;
  if (all_units_) wide = cases::still_scene(geometry_, scene, random);
  auto next_frame = [&](int index) {
    return all_units_ ? cases::panned_frame(wide, geometry_.width, index, random)
                      : cases::hdr_scene(geometry_.width, geometry_.height, scene, random);
  };
  uint64_t start = env.cycle();
  da::RawFrame first = next_frame(0);
  bench_.run_frame(first, geometry_.d1, geometry_.d2, gaps);
  uint64_t period = env.cycle() - start;
  if (all_units_) clean_ = bench_.model();
  bench_.report("frame_period_cycles", static_cast<double>(period));
  bench_.report("stored_words_in_use", static_cast<double>(dv_ram_stored_words_in_use()));
  for (int store = 0; store < kStoreCount; store++) {
    long words = 0;
    int macros = 0;
    for (int handle : handles(static_cast<Store>(store), false)) {
      int used = dv_ram_words_in_use_of(handle);
      const Macro& macro = macros_[static_cast<size_t>(handle)];
      if (macro.column == 0) words += used * (macro.data_bits / macro.word_bits);
      macros += used > 0;
    }
    bench_.report(std::string("stored_words_in_use_") + store_name(static_cast<Store>(store)),
                  std::to_string(words) + " in " + std::to_string(macros) + " macros");
  }

  dv_ram_inject_live(bench_.args().seed, rates_.single, rates_.adjacent_double);
  int frames = all_units_ ? kAllUnitsFrames : kInjectedFrames;
  int draw_frames = all_units_ ? kAllUnitsDrawFrames : kInjectedFrames - 1;
  // Every unit on: frames without draws go on until one lands no flip, so
  // the last frame follows the last flip.
  for (int index = 0; index < frames; index++) {
    bool draws = index < draw_frames;
    if (all_units_ && index == frames - 1 && dv_ram_live_pending() > 0 &&
        frames < kAllUnitsMostFrames) {
      frames++;
    }
    FrameRun run;
    run.index = index;
    run.measured = all_units_ ? index > 0 : index > 0 && draws;
    run.raw = next_frame(index + 1);
    if (all_units_) {
      // The frame is computed once its flips are known, on the stamp of its start
      if (!bench_.model().frame_start(&run.stamp)) env.fail("test error: the model does not accept the frame start");
      clean_.frame_start(&run.clean_stamp);
      if (draws && bench_.model().uses_reference(run.stamp)) {
        run.dram = cases::reference_flips(random, geometry_.width, geometry_.height, rates_.single,
                                          rates_.adjacent_double);
        dram_flips_ += static_cast<long>(run.dram.ref_dram.size());
        dram_words_ += static_cast<unsigned long long>(geometry_.width) * geometry_.height;
        bench_.arm_reference_faults(run.stamp, run.dram);
      }
    } else {
      run.clean = bench_.model().run_frame(run.raw);
    }
    run.before = read_counts(bench_);
    for (int handle = 0; handle < dv_ram_count(); handle++) run.base.push_back(dv_ram_passes(handle));
    run.landed_from = dv_ram_landed_count();
    run.capture = env.merge_frames().size();
    uint32_t ends_before = run.before.value[reg::kCounterFrameDone] + run.before.value[reg::kCounterFrameAbort];

    env.out_memory.clear();
    dv_ram_set_cycle(env.cycle());
    if (draws) {
      run.words_in_use = dv_ram_stored_words_in_use();
      dv_ram_live_period(period);
    }
    env.stream.push_frame(run.raw, geometry_.d1, geometry_.d2, gaps);
    wait_frame_end(ends_before);
    if (all_units_) {
      bench_.wait_bus_quiet(20000);
      if (bench_.counter(reg::kCounterFrameAbort) == run.before.value[reg::kCounterFrameAbort]) {
        run.clean = clean_.process(run.clean_stamp, run.raw);
        clean_.frame_passed_last_unit();
        clean_.frame_done();
      }
    }
    check_frame(run);
  }

  // RESULTS
  uint32_t starts = bench_.counter(reg::kCounterFrameStart);
  uint32_t ends = bench_.counter(reg::kCounterFrameDone) + bench_.counter(reg::kCounterFrameAbort);
  if (starts != ends) {
    problem("frame starts " + std::to_string(starts) + " but done plus abort " + std::to_string(ends));
  }
  bench_.report("frame_starts", starts);
  bench_.report("frames_aborted", aborted_frames_);
  bench_.report("flips_single", static_cast<double>(dv_ram_single_flips()));
  bench_.report("flips_adjacent_double", static_cast<double>(dv_ram_double_flips()));
  bench_.report("flips_dropped_by_aborts", static_cast<double>(dropped_flips_));
  bench_.report("flips_not_landed", static_cast<double>(dv_ram_live_pending()));
  bench_.report("table_flips", static_cast<double>(table_flips_));
  bench_.report("seen_flips", static_cast<double>(seen_flips_));
  double per_word = measured_words_ ? static_cast<double>(measured_flips_) / static_cast<double>(measured_words_) : 0;
  bench_.report("flips_per_word_per_frame_measured", per_word);
  bench_.report("flips_per_word_per_frame_nominal", rates_.single + rates_.adjacent_double);
  for (int index = reg::kCounterAlignCorrected; index < reg::kCounters; index++) {
    bench_.report(reg::counter_name(index), bench_.counter(index));
  }
  bench_.report("measured_frames_completed", completed_measured_);
  bench_.report("mred_y_percent", mred_percent(luma_));
  bench_.report("mred_uv_percent", mred_percent(chroma_));
  bench_.report("mred_u_percent", mred_percent(plane_[1]));
  bench_.report("mred_v_percent", mred_percent(plane_[2]));
  if (plane_[0].samples) {
    bench_.report("mred_y_percent_from_codes_below_64", 100.0 * plane_[0].dark_sum / plane_[0].samples);
  }
  bench_.report("differing_y_samples", static_cast<double>(luma_.differing));
  bench_.report("differing_uv_samples", static_cast<double>(chroma_.differing));
  bench_.report("largest_y_step", luma_.largest_step);
  bench_.report("largest_uv_step", chroma_.largest_step);
  bench_.report("samples_unlike_model", static_cast<double>(unlike_model_samples_));
  bench_.report("silent_samples", static_cast<double>(silent_samples_));

  if (all_units_) {
    double dram_rate = dram_words_ ? static_cast<double>(dram_flips_) / static_cast<double>(dram_words_) : 0.0;
    bench_.report("dram_flips", static_cast<double>(dram_flips_));
    bench_.report("dram_flips_per_word_per_frame", dram_rate);
    bench_.report("frames_with_history", frames_with_history_);
    bench_.report("frames_with_local_tone", frames_with_ltm_);
    bench_.report("blended_pixels", static_cast<double>(blended_pixels_));
    bench_.report("pixels_at_hmax", static_cast<double>(settled_pixels_));
    bench_.report("ghost_pixels", static_cast<double>(ghost_pixels_));
    bench_.report("untraced_frames", static_cast<double>(untraced_frames_));
    bench_.report("reference_words_changed", static_cast<double>(reference_words_changed_));
    bench_.report("reference_words_untraced", static_cast<double>(reference_words_untraced_));
    bench_.report("reference_trace_sources", static_cast<double>(reference_sources_));
    bench_.report("cache_words_flipped", static_cast<double>(cache_words_flipped_));
    bench_.report("cache_words_uncorrectable", static_cast<double>(cache_flagged_));
    bench_.report("reference_trace_area_percent",
                  reference_frames_ ? 100.0 * reference_area_ / reference_frames_ : 0.0);
    bench_.report("frames_injected", frames_run_);
    bench_.report("flips_landed_in_last_frame", static_cast<double>(tail_landed_));
    bench_.report("last_frames_samples_unlike_model", static_cast<double>(tail_unlike_model_));
    bench_.check(aborted_frames_ == 0, std::to_string(aborted_frames_) + " frames aborted");
    if (aborted_frames_ == 0) {
      bench_.check(frames_with_history_ == frames_run_, "test error: a frame ran without history");
      bench_.check(frames_with_ltm_ == frames_run_, "test error: a frame ran without local tone mapping");
    }
    bench_.check(settled_pixels_ > 0, "test error: no pixel built its history up to HMAX");
    bench_.check(ghost_pixels_ > 0, "test error: no pixel took the ghost fallback");
    bench_.check(dram_flips_ > 0, "test error: no DRAM reference word was flipped");
    bench_.check(tail_landed_ == 0, "flips landed in the last frame, " + std::to_string(frames_run_) + " frames after the draws began");
  }
  bench_.check(completed_measured_ > 0, "no measured frame completed, so no MRED was measured");
  bench_.check(seen_flips_ > 0, "test error: no flip landed in a seen RAM");
  bench_.check(problems_.empty(), problems_.empty() ? "" : problems_.front() + " (" +
                                      std::to_string(problems_.size()) + " problems)");
  if (all_units_) {
    const char* const names[3] = {"Y", "U", "V"};
    for (int plane = 0; plane < 3; plane++) {
      bench_.check(mred_percent(plane_[plane]) <= kMredLimit,
                   std::string("output MRED of ") + names[plane] + " " + std::to_string(mred_percent(plane_[plane])) +
                       " % above " + std::to_string(kMredLimit) + " %");
    }
  }
  bench_.check(mred_percent(luma_) <= kMredLimit && mred_percent(chroma_) <= kMredLimit,
               "output MRED above " + std::to_string(kMredLimit) + " %: Y " + std::to_string(mred_percent(luma_)) +
                   " %, UV " + std::to_string(mred_percent(chroma_)) + " %");
}

// Turns the flips that landed during the frame into the model's injection
// in frame coordinates. Rows and lines follow from the write pass that each
// flip met, counted from the frame start.
bool Resilience::map_flips(const FrameRun& run, da::Injection& injection, long& landed) {
  std::string name = "frame " + std::to_string(run.index) + ": ";
  std::map<std::pair<int, int>, long> pool = pass_ranks(handles(Store::kPool, true), run.base);
  std::map<std::pair<int, int>, long> sdn = pass_ranks(handles(Store::kSdn, true), run.base);
  std::map<std::pair<int, int>, long> dms = pass_ranks(handles(Store::kDms, true), run.base);
  std::map<std::pair<int, int>, long> tnr = pass_ranks(handles(Store::kTnr, true), run.base);
  std::vector<std::pair<int, int>> lines = stream_lines(geometry_);
  bool mapped = true;
  auto outside = [&](const char* store, long row) {
    problem(name + "a " + store + " flip met row " + std::to_string(row) + ", outside the frame");
    mapped = false;
  };

  for (int index = run.landed_from; index < dv_ram_landed_count(); index++) {
    const dv_ram_landed_flip& flip = *dv_ram_landed(index);
    const Macro& macro = macros_[static_cast<size_t>(flip.handle)];
    std::vector<int> bits = word_bits(macro, flip);
    int word = macro.tile_row * macro.depth + flip.addr;
    if (flip.part == 0) landed++;
    if (macro.store == Store::kStats) continue;

    // A single or adjacent double flip of a seen word is corrected and counts nothing
    if (macro.store == Store::kSdnSeen || macro.store == Store::kDmsSeen || macro.store == Store::kTnrSeen) {
      if (flip.part == 0) seen_flips_++;
      continue;
    }
    if (macro.store == Store::kLsc) {
      if (flip.part == 0) table_flips_++;
      continue;
    }
    if (macro.store == Store::kScrub) {
      problem(name + "a flip landed in the scrub buffer, which one camera never fills");
      continue;
    }
    if (bits.empty()) continue;
    if (macro.store == Store::kCache && !all_units_) {
      problem(name + "a flip landed in " + dv_ram_path(flip.handle) + " with the temporal denoiser off");
      mapped = false;
      continue;
    }

    // Tiles of one RAM are written together, so the first tile's passes stand for all
    int first_tile = flip.handle;
    for (size_t handle = 0; handle < macros_.size(); handle++) {
      const Macro& other = macros_[handle];
      if (other.store == macro.store && other.ram == macro.ram && other.exposure == macro.exposure &&
          other.tile_row == 0 && other.column == 0) {
        first_tile = static_cast<int>(handle);
      }
    }
    if (dv_ram_passes(first_tile) != dv_ram_passes(flip.handle)) {
      problem(name + "the tiles of one RAM were written in different passes");
      mapped = false;
      continue;
    }

    switch (macro.store) {
      case Store::kPool: {
        auto found = pool.find({first_tile, flip.write_pass});
        long rank = found == pool.end() ? -1 : found->second;
        if (rank < 0 || rank >= static_cast<long>(lines.size())) {
          outside("pool", rank);
          break;
        }
        da::WordFlip entry;
        entry.exposure = lines[static_cast<size_t>(rank)].first;
        entry.row = lines[static_cast<size_t>(rank)].second;
        entry.col = 2 * word;
        for (int bit : bits) entry.mask |= uint64_t{1} << bit;
        injection.pool.push_back(entry);
        break;
      }
      case Store::kWindow: {
        long row = 4L * (flip.write_pass - run.base[static_cast<size_t>(flip.handle)]) + macro.ram;
        if (flip.write_pass < 0 || row < 0 || row >= geometry_.height) {
          outside("window", row);
          break;
        }
        std::map<int, uint64_t> beats;  // beat -> mask on its 36-bit word
        for (int bit : bits) beats[2 * word + bit / 36] |= uint64_t{1} << (bit % 36);
        for (const auto& beat : beats) {
          da::WordFlip entry;
          entry.exposure = macro.exposure;
          entry.row = static_cast<int>(row);
          entry.col = 2 * beat.first;
          entry.mask = beat.second;
          injection.fe_window.push_back(entry);
        }
        break;
      }
      case Store::kChroma: {
        long row = flip.write_pass - run.base[static_cast<size_t>(flip.handle)];
        if (flip.write_pass < 0 || row < 0 || row >= geometry_.height / 2) {
          outside("chroma", row);
          break;
        }
        std::map<int, uint64_t> beats;
        for (int bit : bits) beats[2 * word + bit / 32] |= uint64_t{1} << (bit % 32);
        for (const auto& beat : beats) {
          da::WordFlip entry;
          entry.row = static_cast<int>(row);
          entry.col = beat.first;
          entry.mask = beat.second;
          injection.chroma.push_back(entry);
        }
        break;
      }
      // Slot s holds reference rows s, s + 4 and so on, one write pass a row.
      // A flip lands at the first read after the write, so every output row
      // that reads the row sees it.
      case Store::kCache: {
        long row = 4L * (flip.write_pass - run.base[static_cast<size_t>(flip.handle)]) + macro.ram;
        if (flip.write_pass < run.base[static_cast<size_t>(flip.handle)] || row >= geometry_.height) {
          outside("tile cache", row);
          break;
        }
        std::map<int, uint64_t> pixels;  // column -> mask on its cache codeword
        for (int bit : bits) {
          pixels[kCacheLanes * word + bit / da::kCacheWordBits] |= uint64_t{1} << (bit % da::kCacheWordBits);
        }
        for (const auto& pixel : pixels) {
          da::WordFlip entry;
          entry.row = static_cast<int>(row);
          entry.col = pixel.first;
          entry.mask = pixel.second;
          injection.ref_cache.push_back(entry);
        }
        break;
      }
      case Store::kTnr:
      case Store::kSdn:
      case Store::kDms: {
        const std::map<std::pair<int, int>, long>& ranks =
            macro.store == Store::kTnr ? tnr : macro.store == Store::kSdn ? sdn : dms;
        auto found = ranks.find({first_tile, flip.write_pass});
        long row = found == ranks.end() ? -1 : found->second;
        if (row < 0 || row >= geometry_.height) {
          outside("line-store", row);
          break;
        }
        std::map<int, uint64_t> pixels;  // column -> mask on its protected word
        for (int bit : bits) pixels[4 * word + bit / 24] |= uint64_t{1} << (bit % 24);
        for (const auto& pixel : pixels) {
          da::WordFlip entry;
          entry.row = static_cast<int>(row);
          entry.col = pixel.first;
          entry.mask = pixel.second;
          entry.from_row = static_cast<int>(row) + 1;
          if (macro.store == Store::kTnr) {
            injection.tnr_store.push_back(entry);
          } else {
            (macro.store == Store::kSdn ? injection.sdn_store : injection.dms_store).push_back(entry);
          }
        }
        break;
      }
      default:
        break;
    }
  }
  return mapped;
}

// An LSC word can take a second flip in one codeword before the scrubber
// repairs the first, and is then uncorrectable as the specification says.
// Software rewrites the table into the shadow bank and commits, so the next
// frame runs on a clean bank.
void Resilience::table_abort(const FrameRun& run, uint32_t status) {
  std::string name = "frame " + std::to_string(run.index) + ": ";
  uint32_t cause = bench_.read(reg::kErrCause);
  int entry = static_cast<int>(bench_.read(reg::kErrLine) & 0xfff);
  bool table_fatal = (status & reg::cause_bit(da::kCauseTableFatal)) != 0 && (cause & 0xf) == da::kCauseTableFatal;
  if (!table_fatal) {
    problem(name + "aborted with ERR_STATUS " + hex(status) + " and ERR_CAUSE " + hex(cause) + ", not TABLE_FATAL");
  } else {
    int flips = 0;
    int codeword = (entry / 289) % 2;
    for (const std::pair<int, int>& place : lsc_words(entry)) {
      for (int index = 0; index < dv_ram_landed_count(); index++) {
        const dv_ram_landed_flip& flip = *dv_ram_landed(index);
        const Macro& macro = macros_[static_cast<size_t>(flip.handle)];
        if (macro.store != Store::kLsc || macro.ram != place.first || flip.landed_cycle < table_loaded_cycle_) continue;
        if (macro.tile_row * macro.depth + flip.addr != place.second) continue;
        for (int bit : word_bits(macro, flip)) flips += bit % 2 == codeword ? 1 : 0;
      }
    }
    bench_.report("aborted_frame", std::to_string(run.index) + ", TABLE_FATAL at LSC entry " +
                                       std::to_string(entry) + ", " + std::to_string(flips) +
                                       " flips in its codeword since the table was written");
    if (flips < 2) problem(name + "LSC entry " + std::to_string(entry) + " reported uncorrectable after " +
                           std::to_string(flips) + " flips in its codeword");
  }
  aborted_frames_++;
  bench_.wait_idle(100000);
  bench_.model().fault(da::kCauseTableFatal, 0, entry);
  bench_.model().abort_complete();
  dropped_flips_ += dv_ram_live_drop();
  bench_.clear_errors();
  bench_.load_table(da::kTableLsc, cases::smooth_lsc_table());
  bench_.commit();
  if (all_units_) {
    std::vector<uint16_t> table = cases::smooth_lsc_table();
    clean_.fault(da::kCauseTableFatal, 0, entry);
    clean_.abort_complete();
    for (size_t index = 0; index < table.size(); index++) {
      clean_.apb_write(reg::table(da::kTableLsc, static_cast<int>(index)), table[index]);
    }
    clean_.apb_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlCommit);
    carried_ = false;
    reference_changed_.clear();
  }
  table_loaded_cycle_ = bench_.env().cycle();
}

void Resilience::check_frame(const FrameRun& run) {
  Env& env = bench_.env();
  std::string name = "frame " + std::to_string(run.index) + ": ";
  bool completed = bench_.counter(reg::kCounterFrameAbort) == run.before.value[reg::kCounterFrameAbort];
  da::FrameStats windows;
  if (completed) read_windows(name, windows);
  Counts after = read_counts(bench_);
  auto delta = [&](int index) { return after.value[index] - run.before.value[index]; };
  uint32_t status = bench_.read(reg::kErrStatus);

  da::Injection injection;
  long landed = 0;
  bool mapped = map_flips(run, injection, landed);

  FlipTally tally;
  for (int index = run.landed_from; index < dv_ram_landed_count(); index++) tally.add(macros_, *dv_ram_landed(index));
  if (tally.crowded() || tally.split_records) {
    problem(name + std::to_string(tally.crowded()) + " stored words took more than one flip in a period and " +
            std::to_string(tally.split_records) + " flips spread over two stored words");
  }

  if (status & reg::kCauseFatalMask & ~reg::cause_bit(da::kCauseTableFatal)) problem(name + "a fatal cause other than TABLE_FATAL, ERR_STATUS " + hex(status));
  if (delta(reg::kCounterFrameAbort) != 0) {
    table_abort(run, status);
    return;
  }
  if (delta(reg::kCounterFrameDone) != 1) problem(name + "ended without exactly one frame-done event");

  // COUNTERS
  da::FrameResult faulty;
  if (all_units_) {
    injection.ref_dram = run.dram.ref_dram;
    faulty = bench_.model().process(run.stamp, run.raw, injection);
    bench_.model().frame_passed_last_unit();
    bench_.model().frame_done();
  } else {
    faulty = da::Model::compute(bench_.model().context(run.clean.stamp.ctx), bench_.model().tables_for(run.clean.stamp),
                                run.clean.stamp, run.raw, injection);
  }
  const int pixel_counters[] = {reg::kCounterAlignCorrected, reg::kCounterAlignUncorrectable,
                                reg::kCounterFeCorrected,    reg::kCounterFeUncorrectable,
                                reg::kCounterDpcReplaced,    reg::kCounterGhost,
                                reg::kCounterSdnCorrected,   reg::kCounterSdnConcealed,
                                reg::kCounterSdnInvalid,     reg::kCounterDmsCorrected,
                                reg::kCounterDmsConcealed,   reg::kCounterDmsInvalid,
                                reg::kCounterChromaCorrected, reg::kCounterChromaUncorrectable,
                                reg::kCounterTnrCorrected,   reg::kCounterTnrConcealed,
                                reg::kCounterTnrInvalid};
  std::vector<int> counters(std::begin(pixel_counters), std::end(pixel_counters));
  if (all_units_) {
    for (int index : {reg::kCounterRefCorrected, reg::kCounterRefFlagged, reg::kCounterRefFallback,
                      reg::kCounterRefReadError}) {
      counters.push_back(index);
    }
  }
  for (int index : counters) {
    uint32_t want = faulty.events.count[index];
    if (mapped && delta(index) != want) {
      problem(name + reg::counter_name(index) + " grew by " + std::to_string(delta(index)) + ", the model with the " +
              "same flips by " + std::to_string(want));
    }
  }
  long lost = delta(reg::kCounterAlignUncorrectable) + delta(reg::kCounterFeUncorrectable) +
              delta(reg::kCounterTnrConcealed) + delta(reg::kCounterTnrInvalid) + delta(reg::kCounterSdnConcealed) +
              delta(reg::kCounterSdnInvalid) + delta(reg::kCounterDmsConcealed) + delta(reg::kCounterDmsInvalid) +
              delta(reg::kCounterChromaUncorrectable) + delta(reg::kCounterRefFlagged) +
              delta(reg::kCounterRefFallback);
  long corrected = delta(reg::kCounterAlignCorrected) + delta(reg::kCounterFeCorrected) +
                   delta(reg::kCounterTnrCorrected) + delta(reg::kCounterSdnCorrected) +
                   delta(reg::kCounterDmsCorrected) + delta(reg::kCounterChromaCorrected) +
                   delta(reg::kCounterRefCorrected);
  if (corrected > 0 && !(status & reg::cause_bit(da::kCausePixelCorrected))) {
    problem(name + "corrected events without PIXEL_CORRECTED");
  }
  bool pixel_lost = (status & reg::cause_bit(da::kCausePixelLost)) != 0;
  if (lost > 0 && !pixel_lost) problem(name + "lost-pixel events without PIXEL_LOST");
  if (lost == 0 && pixel_lost) problem(name + "PIXEL_LOST without a lost-pixel event");

  // STATISTICS
  // The copy and the window reads correct every flip of the statistics RAMs.
  long statistics_corrected = statistics_corrections(run.landed_from);
  if (delta(reg::kCounterBufferCorrected) != static_cast<uint32_t>(statistics_corrected)) {
    problem(name + "CNT_BUFFER_CORRECTED grew by " + std::to_string(delta(reg::kCounterBufferCorrected)) + ", " +
            std::to_string(statistics_corrected) + " statistics codewords were corrected");
  }
  if (statistics_corrected > 0 && !(status & reg::cause_bit(da::kCausePixelCorrected))) {
    problem(name + "corrected statistics codewords without PIXEL_CORRECTED");
  }
  if (mapped) {
    long wrong = 0;
    for (int bin = 0; bin < da::kHistBins; bin++) wrong += windows.hist[bin] != faulty.stats.hist[bin];
    for (int index = 0; index < da::kZones * da::kZoneWords; index++) {
      wrong += windows.zones[index] != faulty.stats.zones[index];
    }
    if (wrong) problem(name + std::to_string(wrong) + " statistics words differ from the model with the same flips");
  }

  // MERGED SAMPLES
  if (run.capture >= env.merge_frames().size()) {
    problem(name + "no merged frame captured");
  } else if (mapped) {
    const MergeCapture& merged = env.merge_frames()[run.capture];
    long wrong = 0;
    std::string first;
    for (size_t index = 0; index < faulty.merged.size(); index++) {
      if (index < merged.samples.size() && merged.samples[index] == faulty.merged[index].bits()) continue;
      wrong++;
      if (first.empty() && index < merged.samples.size()) {
        char text[120];
        std::snprintf(text, sizeof text, ", first at (x %zu, y %zu): 0x%05x, model 0x%05x",
                      index % static_cast<size_t>(faulty.width), index / static_cast<size_t>(faulty.width),
                      merged.samples[index], faulty.merged[index].bits());
        first = text;
      }
    }
    if (wrong) {
      problem(name + std::to_string(wrong) + " merged samples differ from the model with the same flips" + first);
    }
  }

  // OUTPUT
  // Every flip leaves its word as written, corrected or flagged. A sample
  // that differs from the fault-free output while the model with the same
  // flips keeps the fault-free value was changed silently.
  FrameCompare layout = bench_.compare_memory(run.clean, false);
  if (layout.missing_bytes || layout.stray_bytes) {
    problem(name + std::to_string(layout.missing_bytes) + " missing and " + std::to_string(layout.stray_bytes) +
            " stray output bytes");
  }
  std::vector<uint16_t> reference[3] = {run.clean.y, run.clean.u, run.clean.v};
  std::vector<uint16_t> model[3] = {faulty.y, faulty.u, faulty.v};
  std::vector<uint16_t> got[3] = {bench_.dut_plane(run.clean, true, 0), bench_.dut_plane(run.clean, false, 0),
                                  bench_.dut_plane(run.clean, false, 1)};
  long silent = 0, unlike_model = 0, differing = 0;
  for (int plane = 0; plane < 3; plane++) {
    for (size_t index = 0; index < reference[plane].size() && index < got[plane].size(); index++) {
      bool changed = got[plane][index] != reference[plane][index];
      differing += changed;
      if (got[plane][index] == model[plane][index]) continue;
      unlike_model++;
      if (changed && model[plane][index] == reference[plane][index]) silent++;
    }
  }
  if (mapped) {
    silent_samples_ += silent;
    unlike_model_samples_ += unlike_model;
    if (silent) problem(name + std::to_string(silent) + " output samples changed where the model keeps them");
    if (unlike_model) {
      problem(name + std::to_string(unlike_model) + " output samples differ from the model with the same flips");
    }
  }
  if (!all_units_ && differing > 0 && lost == 0) {
    problem(name + std::to_string(differing) +
            " output samples differ from the fault-free frame with no lost-pixel event");
  }

  // TRACE
  // With history and local tone mapping a lost pixel also changes the next
  // frames through the reference and the zone gains. A frame may differ from
  // the fault-free one only where it counted a lost pixel itself or where
  // the frame before handed on a reference or gains that differ.
  if (all_units_) {
    if (mapped && faulty.writes_reference) {
      FrameCompare written = bench_.compare_reference(faulty, false);
      if (written.wrong_bytes || written.missing_bytes) {
        problem(name + std::to_string(written.wrong_bytes / 4) + " wrong and " +
                std::to_string(written.missing_bytes / 4) + " missing reference words against the model");
      }
    }
    bool reference_changed = faulty.reference != run.clean.reference;
    bool gains_changed = faulty.zone_gain != run.clean.zone_gain;
    bool changed = differing > 0 || reference_changed || gains_changed;
    if (changed && lost == 0 && !carried_) {
      untraced_frames_++;
      problem(name + std::to_string(differing) + " output samples" + (reference_changed ? ", the reference" : "") +
              (gains_changed ? ", the zone gains" : "") +
              " differ from the fault-free frame with no lost-pixel event and nothing handed on");
    }
    carried_ = reference_changed || gains_changed;
    if (mapped) trace_reference(run, injection, faulty);
    frames_with_history_ += faulty.uses_reference;
    frames_with_ltm_ += faulty.ltm_active;
    ghost_pixels_ += delta(reg::kCounterGhost);
    for (size_t index = 0; index < faulty.tnr_weight.size(); index++) {
      blended_pixels_ += faulty.tnr_weight[index] > 0;
      settled_pixels_ += faulty.tnr_history[index] >= 4;
    }
    if (run.index >= kAllUnitsDrawFrames) tail_unlike_model_ += unlike_model;
    tail_landed_ = landed + static_cast<long>(run.dram.ref_dram.size());
    frames_run_ = run.index + 1;
  }

  char text[200];
  std::snprintf(text, sizeof text,
                "flips %ld, differing samples %ld, lost events %ld, corrected events %ld, ERR_STATUS 0x%x%s", landed,
                differing, lost, corrected, status, run.measured ? "" : " (not measured)");
  bench_.report("frame" + std::to_string(run.index), text);
  if (std::getenv("TB_RESILIENCE_COUNTS")) {
    for (int index = reg::kCounterAlignCorrected; index < reg::kCounters; index++) {
      if (delta(index)) bench_.report(name + reg::counter_name(index), delta(index));
    }
  }
  // With every unit on, the flips that land after the draws stop count as well
  if (run.measured || all_units_) {
    measured_flips_ += landed;
    measured_words_ += run.words_in_use;
  }
  if (run.measured) {
    completed_measured_++;
    add_samples(luma_, reference[0], got[0]);
    std::vector<uint16_t> reference_uv = reference[1];
    reference_uv.insert(reference_uv.end(), reference[2].begin(), reference[2].end());
    std::vector<uint16_t> got_uv = got[1];
    got_uv.insert(got_uv.end(), got[2].begin(), got[2].end());
    add_samples(chroma_, reference_uv, got_uv);
    for (int plane = 0; plane < 3; plane++) add_samples(plane_[plane], reference[plane], got[plane]);
  }
  bench_.clear_errors();
}

// Reference words that differ from the fault-free frame must lie next to
// a flip that the codes do not correct, or next to a word that already
// differed in the frame before, because the 3 x 3 motion measure reaches
// one pixel. A broken reference word makes its whole tile fall back. Pool
// and window flips are left out, because each codeword of a pair word
// takes at most one of them and corrects it. The codes are linear, so
// whether a mask is corrected follows from the mask alone.
void Resilience::trace_reference(const FrameRun& run, const da::Injection& injection,
                                 const da::FrameResult& faulty) {
  const int width = geometry_.width;
  const int height = geometry_.height;
  std::vector<uint8_t> source(static_cast<size_t>(width) * height, 0);
  auto mark = [&](int row, int left, int right, int reach) {
    for (int y = std::max(0, row - reach); y <= std::min(height - 1, row + reach); y++) {
      for (int x = std::max(0, left - reach); x <= std::min(width - 1, right + reach); x++) {
        source[static_cast<size_t>(y) * width + x] = 1;
      }
    }
  };
  long sources = 0;
  for (const da::WordFlip& flip : injection.tnr_store) {
    da::ProtDecode decoded = da::prot_decode(da::prot_encode(da::Sample{}) ^ static_cast<uint32_t>(flip.mask));
    if (!decoded.head_fail && !decoded.mantissa_fail) continue;
    mark(flip.row, flip.col, flip.col, 1);
    sources++;
  }
  // A word can take flips in DRAM and in the tile cache. The tile falls
  // back on a broken DRAM word. The cache code corrects a single cache
  // flip and flags a word it cannot correct. What it passes on meets the
  // word's own codes together with the DRAM flips.
  std::map<std::pair<int, int>, uint32_t> dram;
  std::map<std::pair<int, int>, uint64_t> cache;
  for (const da::WordFlip& flip : injection.ref_dram) {
    dram[{flip.row, flip.col}] ^= static_cast<uint32_t>(flip.mask);
    if (!decode_reference_word(static_cast<uint32_t>(flip.mask)).broken) continue;
    mark(flip.row, flip.col & ~15, (flip.col & ~15) + 15, 1);
    sources++;
  }
  for (const da::WordFlip& flip : injection.ref_cache) cache[{flip.row, flip.col}] ^= flip.mask;
  cache_words_flipped_ += static_cast<long>(cache.size());
  std::set<std::pair<int, int>> places;
  for (const auto& entry : dram) places.insert(entry.first);
  for (const auto& entry : cache) places.insert(entry.first);
  for (const auto& place : places) {
    da::SecdedDecode cached = da::secded_decode_wide(cache.count(place) ? cache[place] : 0, 32);
    uint32_t mask = (dram.count(place) ? dram[place] : 0) ^ cached.data;
    RefWord decoded = decode_reference_word(mask);
    if (cached.uncorrectable) {
      cache_flagged_++;
    } else if (!decoded.broken && !decoded.flagged) {
      continue;
    }
    mark(place.first, place.second, place.second, 1);
    sources++;
  }
  for (size_t index = 0; index < reference_changed_.size() && index < source.size(); index++) {
    if (reference_changed_[index]) mark(static_cast<int>(index) / width, static_cast<int>(index) % width,
                                        static_cast<int>(index) % width, 1);
  }

  std::vector<uint8_t> changed(source.size(), 0);
  long untraced = 0;
  std::string first;
  for (size_t index = 0; index < faulty.reference.size() && index < run.clean.reference.size(); index++) {
    if (faulty.reference[index] == run.clean.reference[index]) continue;
    changed[index] = 1;
    reference_words_changed_++;
    if (source[index]) continue;
    if (!untraced++) {
      first = " first at (x " + std::to_string(index % width) + ", y " + std::to_string(index / width) + ")";
    }
  }
  reference_words_untraced_ += untraced;
  long covered = 0;
  for (uint8_t near : source) covered += near;
  reference_sources_ += sources;
  reference_area_ += static_cast<double>(covered) / static_cast<double>(source.size());
  reference_frames_++;
  if (untraced) {
    problem("frame " + std::to_string(run.index) + ": " + std::to_string(untraced) +
            " reference words differ from the fault-free frame away from every flip and earlier change," + first);
  }
  reference_changed_ = changed;
}

// Both windows once after a completed frame, so that the flips drawn in the
// result banks land. No stored value can take two flips between two writes,
// so no read may end with PSLVERR.
void Resilience::read_windows(const std::string& name, da::FrameStats& windows) {
  Env& env = bench_.env();
  long errors = 0;
  for (int bin = 0; bin < da::kHistBins; bin++) {
    ApbResult result = env.apb(reg::kHistBase + 4u * static_cast<uint32_t>(bin), false, 0);
    windows.hist[bin] = result.data;
    errors += result.error;
  }
  for (int index = 0; index < da::kZones * da::kZoneWords; index++) {
    ApbResult result = env.apb(reg::kZonesBase + 4u * static_cast<uint32_t>(index), false, 0);
    windows.zones[index] = result.data;
    errors += result.error;
  }
  if (errors) problem(name + std::to_string(errors) + " statistics window reads ended with PSLVERR");
}

bool Resilience::zone_in_grid(int zone) const {
  int zone_width = 32 << (tone_grid_ & 3);
  int zone_height = 32 << ((tone_grid_ >> 8) & 3);
  int columns = std::min(16, (geometry_.width + zone_width - 1) / zone_width);
  int rows = std::min(16, (geometry_.height + zone_height - 1) / zone_height);
  return zone % 16 < columns && zone / 16 < rows;
}

// Codewords corrected by the flips landed since landed_from. The copy reads
// the live zone RAM and counts nothing for a zone outside the grid. The
// window reads meet the flips of the result banks, one read per value.
long Resilience::statistics_corrections(int landed_from) const {
  long count = 0;
  for (int index = landed_from; index < dv_ram_landed_count(); index++) {
    const dv_ram_landed_flip& flip = *dv_ram_landed(index);
    const Macro& macro = macros_[static_cast<size_t>(flip.handle)];
    if (macro.store != Store::kStats) continue;
    if (macro.ram == kLiveZones && !zone_in_grid(macro.tile_row * macro.depth + flip.addr)) continue;
    std::set<int> codewords;
    for (int bit : word_bits(macro, flip)) codewords.insert(2 * (bit / kStatsValueBits) + bit % 2);
    count += static_cast<long>(codewords.size());
  }
  return count;
}

// DRAW RATE
// Draws many periods on the words that a fault-free frame put in use, with
// no clock in between, so every drawn flip is still pending when counted.
struct StoreDraws {
  unsigned long long words = 0;  // stored words in use
  long single = 0;
  long adjacent = 0;
  long crowded = 0;
};

void count_draws(const std::vector<Macro>& macros, std::vector<StoreDraws>& draws, long& split) {
  FlipTally tally;
  int pending = dv_ram_pending_count();
  for (int index = 0; index < pending; index++) tally.add(macros, *dv_ram_pending(index));
  split = tally.split_records;
  for (const auto& entry : tally.hits) {
    int store = static_cast<int>(entry.second.store);
    if (store >= kStoreCount) continue;
    StoreDraws& counts = draws[static_cast<size_t>(store)];
    int bits = __builtin_popcountll(entry.second.bits);
    if (entry.second.events > 1 || bits > 2) {
      counts.crowded++;
    } else if (bits == 2) {
      counts.adjacent++;
    } else {
      counts.single++;
    }
  }
}

void flip_rate(Bench& bench, const Rates& rates) {
  constexpr int kPeriods = 500;
  constexpr double kSigmas = 5.0;
  cases::Geometry geometry{256, 64, 2, 6, bench.random().range(0, 3)};
  cases::SceneSettings scene;
  da::Config config = cases::scene_config(geometry, scene);
  config.word[cases::kLsc] = 0x80000404u;
  config.word[cases::kSdnCtrl] = 1;
  config.word[reg::kTnrCtrl] = 0x401;
  config.word[reg::kRefBase0Lo] = 0x10000000u;
  config.word[reg::kRefBase1Lo] = 0x18000000u;
  config.word[reg::kRefStride] = 4 * 256;
  bench.power_up();
  bench.load_config(config);
  bench.load_table(da::kTableLsc, cases::smooth_lsc_table());
  bench.commit();
  bench.enable(true);

  for (const std::string& path : limit_store_bits()) bench.check(false, "macro of no known store: " + path);
  std::vector<Macro> macros;
  for (int handle = 0; handle < dv_ram_count(); handle++) macros.push_back(classify(handle));
  dv_ram_hold_until_read("u_lsc.u_table");
  dv_ram_track(1);
  // The frames only mark the words in use, so their output is not compared.
  // The tile cache fills only in the second, which has history.
  for (int index = 0; index < 2; index++) {
    da::RawFrame frame = cases::hdr_scene(geometry.width, geometry.height, scene, bench.random());
    bench.model().run_frame(frame);
    bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, busy_traffic().gaps);
    bench.wait_counter(reg::kCounterFrameDone, static_cast<uint32_t>(index + 1), kFrameLimit);
    bench.wait_bus_quiet(10000);
  }

  std::vector<StoreDraws> words(kStoreCount);
  for (size_t handle = 0; handle < macros.size(); handle++) {
    const Macro& macro = macros[handle];
    if (macro.store == Store::kOther || macro.column != 0) continue;
    words[static_cast<size_t>(macro.store)].words += static_cast<unsigned long long>(
        dv_ram_words_in_use_of(static_cast<int>(handle)) * (macro.data_bits / macro.word_bits));
  }

  // Per macro word, as the macros alone would draw: reported only
  std::vector<StoreDraws> by_macro = words;
  long split = 0;
  dv_ram_inject_live(bench.args().seed, rates.single, rates.adjacent_double);
  for (int period = 0; period < kPeriods; period++) dv_ram_live_period(1);
  count_draws(macros, by_macro, split);
  dv_ram_live_drop();
  bench.report("per_macro_split_flips", static_cast<double>(split));
  for (int store = 0; store < kStoreCount; store++) {
    const StoreDraws& counts = by_macro[static_cast<size_t>(store)];
    double trials = static_cast<double>(counts.words) * kPeriods;
    char text[160];
    std::snprintf(text, sizeof text, "single %.4f %%, adjacent %.4f %%, crowded %ld of %.0f",
                  trials ? 100.0 * counts.single / trials : 0.0, trials ? 100.0 * counts.adjacent / trials : 0.0,
                  counts.crowded, trials);
    bench.report(std::string("per_macro_") + store_name(static_cast<Store>(store)), text);
  }

  // Per stored word: checked against the rates
  std::vector<StoreDraws> by_word = words;
  declare_stored_words();
  bench.check(dv_ram_stored_words_in_use() > 0, "no stored word in use");
  for (int period = 0; period < kPeriods; period++) dv_ram_live_period(1);
  count_draws(macros, by_word, split);
  dv_ram_live_drop();
  bench.report("stored_words_in_use", static_cast<double>(dv_ram_stored_words_in_use()));
  bench.check(split == 0, std::to_string(split) + " drawn flips spread over two stored words");
  auto within = [&](long seen, double trials, double rate) {
    double mean = trials * rate;
    return std::fabs(static_cast<double>(seen) - mean) <= kSigmas * std::sqrt(mean * (1.0 - rate)) + 1.0;
  };
  for (int store = 0; store < kStoreCount; store++) {
    const StoreDraws& counts = by_word[static_cast<size_t>(store)];
    double trials = static_cast<double>(counts.words) * kPeriods;
    char text[160];
    std::snprintf(text, sizeof text, "single %.4f %%, adjacent %.4f %%, crowded %ld of %.0f",
                  trials ? 100.0 * counts.single / trials : 0.0, trials ? 100.0 * counts.adjacent / trials : 0.0,
                  counts.crowded, trials);
    bench.report(std::string("per_stored_word_") + store_name(static_cast<Store>(store)), text);
    std::string name = store_name(static_cast<Store>(store));
    // One camera never sweeps, so the scrub buffer holds no word here. Its draws are those of every
    // other store, and the camera resilience tests flip it.
    if (static_cast<Store>(store) == Store::kScrub) {
      bench.check(counts.words == 0 && counts.single == 0 && counts.adjacent == 0,
                  "the scrub buffer holds words with one camera");
      continue;
    }
    bench.check(counts.words > 0, "no stored word of the " + name + " in use");
    bench.check(counts.crowded == 0, name + ": a stored word took two flips in one period");
    bench.check(within(counts.single, trials, rates.single), name + ": single flips off the rate");
    bench.check(within(counts.adjacent, trials, rates.adjacent_double), name + ": adjacent double flips off the rate");
  }
  dv_ram_clear();
}

Registrar resilience_tests([] {
  add_test("ram_flip_rate", [](Bench& bench) { flip_rate(bench, {0.04, 0.0008}); });
  add_test("resilience_4pct", [](Bench& bench) { Resilience(bench, {0.04, 0.0008}).run(); });
  add_test("resilience_1pct", [](Bench& bench) { Resilience(bench, {0.01, 0.0002}).run(); });
  add_test("resilience_all_units_4pct", [](Bench& bench) { Resilience(bench, {0.04, 0.0008}, true).run(); });
  add_test("resilience_all_units_1pct", [](Bench& bench) { Resilience(bench, {0.01, 0.0002}, true).run(); });
});

}  // namespace

}  // namespace tb
