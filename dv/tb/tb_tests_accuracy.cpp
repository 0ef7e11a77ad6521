#include <algorithm>
#include <cmath>
#include <cstdio>

#include "dv_ram_dpi.h"
#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

constexpr double kMredLimit = 0.05;   // percent
constexpr double kMaxRedLimit = 0.1;  // percent
constexpr double kPsnrLimit = 48.0;   // dB

// Vignetting and a tilt on top of a gain of 1.0, so no entry is below 1024
std::vector<uint16_t> shading_table(Random& random) {
  std::vector<uint16_t> table(4 * 17 * 17);
  double vignetting = random.uniform();
  for (int channel = 0; channel < 4; channel++) {
    double tilt = 0.3 * random.uniform();
    for (int j = 0; j < 17; j++) {
      for (int i = 0; i < 17; i++) {
        double dx = (i - 8) / 8.0;
        double dy = (j - 8) / 8.0;
        double gain = 1.0 + vignetting * (dx * dx + dy * dy) / 2.0 + tilt * (dx + 1.0) / 2.0;
        table[289 * channel + 17 * j + i] = static_cast<uint16_t>(std::lround(gain * 1024));
      }
    }
  }
  return table;
}

// Merge settings drawn from the whole range under which the merge chapter
// keeps every valid value at 1.0 or above: gains and ratios of at least 1.0
// with no exposure clipping, and either single-exposure weights or any knees
// and slopes with the three smallest ghost entries held low. Without the
// rules every field is drawn over its register range.
struct MergeSettings {
  cases::Geometry geometry;
  da::Config config;
  std::vector<uint16_t> lsc;
  std::vector<uint16_t> ghost;
  bool ghost_enable = false;
};

std::vector<uint16_t> band_table(Random& random, int low, int high) {
  std::vector<uint16_t> table(4 * 17 * 17);
  for (uint16_t& entry : table) entry = static_cast<uint16_t>(random.range(low, high));
  return table;
}

// Entries from low to high, below 1.0 or not with equal chance
std::vector<uint16_t> straddling_table(Random& random, int low, int high) {
  std::vector<uint16_t> table(4 * 17 * 17);
  for (uint16_t& entry : table) {
    entry = static_cast<uint16_t>(random.chance(0.5) ? random.range(low, 1023) : random.range(1024, high));
  }
  return table;
}

MergeSettings draw_merge_settings(Bench& bench, cases::SceneSettings& scene, int width, int height, bool force_ghost,
                                  bool rules) {
  Random& random = bench.random();
  MergeSettings settings;
  if (rules) {
    settings.lsc = shading_table(random);
  } else {
    int low = random.range(0, 1023);
    int high = random.range(1024, 4095);
    settings.lsc = straddling_table(random, low, high);
  }
  int smallest_gain = *std::min_element(settings.lsc.begin(), settings.lsc.end());
  int largest_gain = *std::max_element(settings.lsc.begin(), settings.lsc.end());
  int ratio_low = rules ? 256 : 1;
  int ratio_limit = rules ? std::min(65535, (256 * 256 * 1024) / largest_gain) : 65535;
  auto draw_ratio = [&] {
    if (!rules && random.chance(0.05)) return 0;
    double span = static_cast<double>(ratio_limit) / ratio_low;
    return static_cast<int>(std::floor(ratio_low * std::pow(span, random.uniform())));
  };
  int ratio1 = draw_ratio();
  int ratio2 = draw_ratio();
  // A zero ratio has no scene of its own, so the exposure is shot at 1.0
  scene.ratio1 = ratio1 ? ratio1 / 256.0 : 1.0;
  scene.ratio2 = ratio2 ? ratio2 / 256.0 : 1.0;
  scene.black = random.range(0, 240);

  settings.geometry = cases::Geometry{width, height, 2, 6, random.range(0, 3)};
  da::Config& config = settings.config;
  config = cases::scene_config(settings.geometry, scene);
  config.word[cases::kLsc] = 0x80000404u;  // cells of 16 x 16, enabled
  config.word[cases::kMergeRatio] = static_cast<uint32_t>(ratio1 | (ratio2 << 16));
  int dpc_threshold = random.chance(0.5) ? random.range(100, 1200) : 0;
  config.word[cases::kDpc] = dpc_threshold ? 0x80000000u | static_cast<uint32_t>(dpc_threshold) : 0;

  settings.ghost_enable = force_ghost || random.chance(0.5);
  auto draw_wide = [&] { return static_cast<int>(std::floor(std::pow(65536.0, random.uniform()))) - 1; };
  auto draw_slope = [&] { return settings.ghost_enable || !rules ? draw_wide() : 0; };
  int knee0 = random.chance(0.3) ? random.range(0, 63) : random.range(0, 4095);
  int knee1 = random.range(0, 4095);
  // A ghost run needs exposure 0 to share its weight, or no pixel meets the check
  int slope0 = force_ghost ? std::max(16, draw_slope()) : draw_slope();
  int slope1 = draw_slope();
  config.word[cases::kMergeKnee0] = static_cast<uint32_t>(knee0 | (slope0 << 16));
  config.word[cases::kMergeKnee1] = static_cast<uint32_t>(knee1 | (slope1 << 16));
  config.word[cases::kMergeCtrl] = settings.ghost_enable ? 1 : 0;
  if (settings.ghost_enable && rules) {
    settings.ghost = cases::random_ghost_table(random, scene.ratio2);
    settings.ghost[0] = static_cast<uint16_t>(random.range(0, 3));
    settings.ghost[12] = static_cast<uint16_t>(random.range(0, 3));
    settings.ghost[13] = static_cast<uint16_t>(random.range(0, 7));
  } else if (settings.ghost_enable) {
    settings.ghost.resize(32);
    for (uint16_t& entry : settings.ghost) entry = static_cast<uint16_t>(draw_wide());
  }

  char text[240];
  std::snprintf(text, sizeof text,
                "ratios 0x%04x 0x%04x, smallest gain %.4f, largest gain %.4f, black %d, DPC threshold %d, "
                "knees %d %d, slopes %d %d, ghost %s",
                ratio1, ratio2, smallest_gain / 1024.0, largest_gain / 1024.0, scene.black, dpc_threshold, knee0,
                knee1, slope0, slope1, settings.ghost_enable ? "on" : "off");
  bench.report("settings", text);
  return settings;
}

void program(Bench& bench, const da::Config& config, const std::vector<uint16_t>& lsc,
             const std::vector<uint16_t>& ghost) {
  bench.load_config(config);
  bench.load_table(da::kTableLsc, lsc);
  if (!ghost.empty()) bench.load_table(da::kTableGhost, ghost);
  bench.commit();
}

// MERGED VALUES
// Gathered over the frames of a test and measured against the
// double-precision model on unsaturated pixels
struct MergedValues {
  std::vector<double> reference;
  std::vector<double> measured;
  std::vector<uint8_t> mask;
  long below_one = 0;
};

void add_merged(Bench& bench, size_t capture, const da::DoubleResult& precise, MergedValues& values) {
  bench.check(capture < bench.env().merge_frames().size(), "no merged frame was captured");
  const MergeCapture& merged = bench.env().merge_frames()[capture];
  bench.check(merged.samples.size() == precise.merged.size(), "the merged frame has the wrong size");
  for (size_t index = 0; index < merged.samples.size(); index++) {
    da::Sample sample = da::Sample::from_bits(merged.samples[index]);
    values.reference.push_back(precise.merged[index]);
    values.measured.push_back(sample.value());
    values.mask.push_back(precise.saturated[index] ? 0 : 1);
    if (sample.cls == da::kClassValid && sample.value() > 0 && sample.value() < 1.0) values.below_one++;
  }
}

da::RedStats report_merged(Bench& bench, const MergedValues& values) {
  da::RedStats stats = da::red(values.reference, values.measured, values.mask);
  bench.report("mred_percent", stats.mred);
  bench.report("maxred_percent", stats.max_red);
  bench.report("unsaturated_pixels", static_cast<double>(stats.count));
  bench.report("zero_reference_pixels", static_cast<double>(stats.zero_ref));
  bench.report("valid_values_below_1", static_cast<double>(values.below_one));
  return stats;
}

std::string red_misses(const da::RedStats& stats) {
  std::string misses;
  if (stats.mred > kMredLimit) misses += " MRED " + std::to_string(stats.mred) + " %";
  if (stats.max_red > kMaxRedLimit) misses += " MaxRED " + std::to_string(stats.max_red) + " %";
  return misses;
}

// Merged values and YUV against the double-precision model.
void accuracy(Bench& bench, cases::SceneSettings scene, bool force_ghost) {
  MergeSettings settings = draw_merge_settings(bench, scene, 256, 64, force_ghost, true);
  const cases::Geometry& geometry = settings.geometry;
  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  program(bench, settings.config, settings.lsc, settings.ghost);
  bench.enable(true);

  da::RawFrame frame = cases::hdr_scene(geometry.width, geometry.height, scene, bench.random());
  size_t capture = bench.env().merge_frames().size();
  // Accuracy is measured against the double-precision model alone. Bit
  // exactness against the fixed-point model is the frame tests' business.
  da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps, false);
  da::DoubleResult reference = bench.model().run_double(frame);

  MergedValues values;
  add_merged(bench, capture, reference, values);
  da::RedStats stats = report_merged(bench, values);
  bench.report("ghost_pixels", bench.counter(reg::kCounterGhost));

  double psnr_y = da::psnr10(reference.y, bench.dut_plane(expected, true, 0));
  double psnr_u = da::psnr10(reference.u, bench.dut_plane(expected, false, 0));
  double psnr_v = da::psnr10(reference.v, bench.dut_plane(expected, false, 1));
  bench.report("psnr_y_db", psnr_y);
  bench.report("psnr_u_db", psnr_u);
  bench.report("psnr_v_db", psnr_v);

  std::string misses = red_misses(stats);
  if (values.below_one) misses += " " + std::to_string(values.below_one) + " valid values between 0 and 1";
  if (psnr_y < kPsnrLimit) misses += " PSNR Y " + std::to_string(psnr_y) + " dB";
  if (psnr_u < kPsnrLimit) misses += " PSNR U " + std::to_string(psnr_u) + " dB";
  if (psnr_v < kPsnrLimit) misses += " PSNR V " + std::to_string(psnr_v) + " dB";
  bench.check(misses.empty(), "accuracy target missed:" + misses);
}

// OUTSIDE THE RULES OF "VALUES BELOW 1.0"
// These frames are compared bit for bit with the fixed-point model before
// they are measured, so a missed target is the design's and the model's
// alike.
void measure_frame(Bench& bench, const da::RawFrame& frame, const cases::Geometry& geometry, const Traffic& traffic,
                   MergedValues& values) {
  size_t capture = bench.env().merge_frames().size();
  bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
  add_merged(bench, capture, bench.model().run_double(frame), values);
}

void expect_targets(Bench& bench, const MergedValues& values) {
  std::string misses = red_misses(report_merged(bench, values));
  bench.check(misses.empty(), "accuracy target missed:" + misses);
}

// Exposure 0 at levels of 0 to 63, the others at those levels over their ratios
da::RawFrame dark_levels(int width, int height, const cases::SceneSettings& scene, Random& random) {
  da::RawFrame frame;
  frame.width = width;
  frame.height = height;
  frame.exposures = 3;
  const double ratio[3] = {1.0, scene.ratio1, scene.ratio2};
  for (int exposure = 0; exposure < 3; exposure++) frame.raw[exposure].resize(static_cast<size_t>(width) * height);
  for (size_t index = 0; index < frame.raw[0].size(); index++) {
    int level = random.range(0, 63);
    for (int exposure = 0; exposure < 3; exposure++) {
      long code = scene.black + std::lround(level / ratio[exposure]);
      frame.raw[exposure][index] = static_cast<uint16_t>(std::min(code, 4095L));
    }
  }
  return frame;
}

// Merge at reset, shading gains of 0.85 to 1.25
void shading_below_unity(Bench& bench) {
  Random& random = bench.random();
  cases::Geometry geometry{128, 24, 2, 6, random.range(0, 3)};
  da::Config config = cases::basic_config(geometry, 0x10000000, 0x18000000);
  config.word[cases::kLsc] = 0x80000404u;
  std::vector<uint16_t> lsc = band_table(random, 870, 1280);
  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  program(bench, config, lsc, {});
  bench.enable(true);
  bench.report("settings", "merge at reset, LSC entries 870 to 1280, CFA order " + std::to_string(geometry.cfa));

  cases::SceneSettings scene;
  scene.ratio1 = 1.0;
  scene.ratio2 = 1.0;
  scene.black = 0;
  MergedValues values;
  measure_frame(bench, dark_levels(geometry.width, geometry.height, scene, random), geometry, traffic, values);
  expect_targets(bench, values);
}

// A dark and a mixed frame, each on settings over the register ranges
void register_range(Bench& bench) {
  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.enable(true);

  MergedValues values;
  for (bool dark : {true, false}) {
    cases::SceneSettings scene;
    MergeSettings settings = draw_merge_settings(bench, scene, 128, 24, false, false);
    bench.wait_idle(20000);
    program(bench, settings.config, settings.lsc, settings.ghost);
    const cases::Geometry& geometry = settings.geometry;
    da::RawFrame frame = dark ? dark_levels(geometry.width, geometry.height, scene, bench.random())
                              : cases::hdr_scene(geometry.width, geometry.height, scene, bench.random());
    measure_frame(bench, frame, geometry, traffic, values);
  }
  bench.report("ghost_pixels", bench.counter(reg::kCounterGhost));
  expect_targets(bench, values);
}

// Exposure 0 at levels 64 to 95 above a knee of 64 with slope 0xFFFF, so its
// weight falls from 4096 to 0 over 17 codes, and exposures 1 and 2 at zero.
// Level 80 leaves exposure 0 a weight of 1, a value of 80 / 4096.
void steep_slope(Bench& bench) {
  cases::Geometry geometry{64, 16, 2, 6, 0};
  da::Config config = cases::basic_config(geometry, 0x10000000, 0x18000000);
  config.word[cases::kMergeRatio] = 0x40001000u;  // 16.0 and 64.0
  config.word[cases::kMergeKnee0] = 0xffff0040u;
  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);

  da::RawFrame frame;
  frame.width = geometry.width;
  frame.height = geometry.height;
  frame.exposures = 3;
  for (int exposure = 0; exposure < 3; exposure++) {
    frame.raw[exposure].assign(static_cast<size_t>(geometry.width) * geometry.height, 0);
  }
  for (size_t index = 0; index < frame.raw[0].size(); index++) {
    frame.raw[0][index] = static_cast<uint16_t>(64 + index % 32);
  }

  MergedValues values;
  measure_frame(bench, frame, geometry, traffic, values);
  expect_targets(bench, values);
}

// RAM flips through the macro models. Outputs are compared with the
// fault-free model where the storage corrects every flip.
struct FlipRun {
  const char* path;
  double single_rate;
  double double_rate;
  bool exact;
  const char* store;  // macros of the store, drawn per stored word
  int data_bits;
  int word_bits;
};

void ram_flips(Bench& bench, const FlipRun& run) {
  cases::Geometry geometry{128, 32, 2, 5, bench.random().range(0, 3)};
  da::Config config = cases::basic_config(geometry, 0xa0000, 0xc0000);
  config.word[cases::kSdnCtrl] = 1;
  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.load_table(da::kTableSdn, cases::random_sdn_table(bench.random()));
  bench.commit();
  bench.enable(true);

  dv_ram_clear();
  dv_ram_select(run.path);
  dv_ram_stored_words(run.store, run.data_bits, run.word_bits);
  dv_ram_inject_random(bench.args().seed, run.single_rate, run.double_rate);
  dv_ram_next_frame();

  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  size_t capture = bench.env().merge_frames().size();
  da::FrameResult expected = bench.model().run_frame(frame);
  bench.env().out_memory.clear();
  bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
  bench.wait_counter(reg::kCounterFrameDone, 1, 400000);
  bench.wait_bus_quiet(10000);
  dv_ram_inject_random(0, 0.0, 0.0);

  uint64_t singles = dv_ram_single_flips();
  uint64_t doubles = dv_ram_double_flips();
  bench.report("single_flips", static_cast<double>(singles));
  bench.report("double_flips", static_cast<double>(doubles));
  bench.check(singles + doubles > 0, std::string("no flip reached a macro matching ") + run.path);

  uint32_t counts[reg::kCounters];
  for (int index = 0; index < reg::kCounters; index++) {
    counts[index] = bench.counter(index);
    if (index >= reg::kCounterAlignCorrected && counts[index] != 0) {
      bench.report(reg::counter_name(index), counts[index]);
    }
  }
  bench.check(counts[reg::kCounterFrameAbort] == 0, "the frame aborted");
  uint32_t status = bench.read(reg::kErrStatus);
  bench.report("err_status", status);
  bench.check((status & 0x1ff) == 0, "a fatal cause was raised by RAM flips");

  if (run.exact) {
    if (capture < bench.env().merge_frames().size()) bench.compare_merge(expected, capture);
    bench.compare_memory(expected);
    uint32_t corrected = counts[reg::kCounterAlignCorrected] + counts[reg::kCounterFeCorrected] +
                         counts[reg::kCounterTableCorrected] + counts[reg::kCounterChromaCorrected];
    uint32_t lost = counts[reg::kCounterAlignUncorrectable] + counts[reg::kCounterFeUncorrectable] +
                    counts[reg::kCounterChromaUncorrectable];
    bench.check(corrected > 0, "no corrected event was counted");
    bench.check(corrected <= singles + 2 * doubles, "more corrected events than flipped bits");
    bench.check(lost == 0, "a corrected flip was counted as uncorrectable");
    bench.check((status & reg::cause_bit(DA_ISP_CAUSE_PIXEL_CORRECTED)) != 0, "PIXEL_CORRECTED is clear after corrected events");
  } else {
    FrameCompare compare = bench.compare_memory(expected, false);
    bench.report("differing_bytes", static_cast<double>(compare.wrong_bytes));
    bench.check(compare.missing_bytes == 0 && compare.stray_bytes == 0,
                "the output layout broke under line-store flips");
    uint32_t store_events = counts[reg::kCounterSdnCorrected] + counts[reg::kCounterSdnConcealed] +
                            counts[reg::kCounterSdnInvalid] + counts[reg::kCounterDmsCorrected] +
                            counts[reg::kCounterDmsConcealed] + counts[reg::kCounterDmsInvalid];
    bench.check(store_events > 0, "no line-store event was counted");
  }
  bench.wait_idle(20000);
}

constexpr int kSdnInputStage = 7;  // the temporal denoiser's output feeds the sdn store

// Line stores read a row slot before they overwrite it, and that read would
// take a flip armed at the frame start. Flips are therefore armed in the
// slot of a row that has just been stored, before the next row reads it, and
// the model sees them from that next row on. Words 0, 1 and the last two are
// left alone, because their reads lie too close to the row change.
void line_store_flips(Bench& bench, const char* store, int input_stage, bool adjacent) {
  cases::Geometry geometry{64, 24, 0, 0, bench.random().range(0, 3)};
  da::Config config = cases::basic_config(geometry, 0xa0000, 0xc0000);
  config.word[cases::kSdnCtrl] = 1;
  bench.power_up();
  bench.apply_traffic(busy_traffic());
  bench.load_config(config);
  bench.load_table(da::kTableSdn, cases::random_sdn_table(bench.random()));
  bench.commit();
  bench.enable(true);
  dv_ram_clear();

  // Row r of the first frame after reset is stored in RAM r mod 4. A word
  // holds four protected words, and macro column c holds word bits 32c up.
  bool sdn = std::string(store) == "u_sdn";
  da::Injection injection;
  std::vector<da::WordFlip>& flips = sdn ? injection.sdn_store : injection.dms_store;
  struct Armed {
    int row;
    int word;
    int column;
    int bit;
  };
  std::vector<Armed> plan;
  int words = geometry.width / 4;
  for (int row = 2; row < geometry.height - 1; row++) {
    Armed armed{row, bench.random().range(2, words - 3), bench.random().range(0, 2),
                bench.random().range(0, adjacent ? 30 : 31)};
    plan.push_back(armed);
    for (int extra = 0; extra <= (adjacent ? 1 : 0); extra++) {
      int bit = 32 * armed.column + armed.bit + extra;
      da::WordFlip flip;
      flip.row = row;
      flip.col = 4 * armed.word + bit / 24;
      flip.mask = uint64_t{1} << (bit % 24);
      flip.from_row = row + 1;
      flips.push_back(flip);
    }
  }

  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  size_t capture = bench.env().merge_frames().size();
  da::FrameResult expected = bench.model().run_frame(frame, injection);
  bench.env().out_memory.clear();
  bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, {});

  int armed_macros = 0;
  for (const Armed& armed : plan) {
    bench.env().wait_until([&] { return bench.env().flow_rows(input_stage) >= static_cast<uint64_t>(armed.row + 1); },
                           100000, std::string("row ") + std::to_string(armed.row) + " into " + store);
    char path[160];
    std::snprintf(path, sizeof path,
                  "%s.u_window.u_line_store.gen_ram[%d].u_ram.gen_macros.gen_row[0].gen_column[%d]", store,
                  armed.row % 4, armed.column);
    for (int extra = 0; extra <= (adjacent ? 1 : 0); extra++) {
      armed_macros += dv_ram_inject(path, armed.word, armed.bit + extra);
    }
  }
  bench.wait_counter(reg::kCounterFrameDone, 1, 400000);
  bench.wait_bus_quiet(10000);

  bench.report("flips", static_cast<double>(flips.size()));
  bench.report("flipped_bits", static_cast<double>(dv_ram_flipped_bits()));
  for (int index : {reg::kCounterSdnCorrected, reg::kCounterSdnConcealed, reg::kCounterSdnInvalid,
                    reg::kCounterDmsCorrected, reg::kCounterDmsConcealed, reg::kCounterDmsInvalid}) {
    bench.report(reg::counter_name(index), bench.counter(index));
  }
  bench.check(armed_macros == static_cast<int>(flips.size()), std::string("line-store macros missing under ") + store);
  bench.check(dv_ram_flipped_bits() == flips.size(), "not every armed flip reached a read");
  bench.compare_merge(expected, capture);
  bench.compare_memory(expected);
  bench.wait_idle(20000);
  bench.expect_state();
}

Registrar accuracy_tests([] {
  add_test("accuracy_mixed", [](Bench& bench) { accuracy(bench, cases::SceneSettings{}, false); });
  add_test("accuracy_dark", [](Bench& bench) {
    cases::SceneSettings scene;
    scene.kind = 1;
    accuracy(bench, scene, false);
  });
  add_test("accuracy_bright", [](Bench& bench) {
    cases::SceneSettings scene;
    scene.kind = 2;
    accuracy(bench, scene, false);
  });
  add_test("accuracy_ghost", [](Bench& bench) {
    cases::SceneSettings scene;
    scene.motion = 3;
    accuracy(bench, scene, true);
  });
  add_test("accuracy_shading_below_unity", shading_below_unity);
  add_test("accuracy_register_range", register_range);
  add_test("accuracy_steep_slope", steep_slope);

  // Lists the macro models and their paths, for choosing injection targets.
  add_test("ram_macros", [](Bench& bench) {
    bench.power_up();
    bench.report("macros", static_cast<double>(dv_ram_count()));
    for (int handle = 0; handle < dv_ram_count(); handle++) {
      bench.report(dv_ram_path(handle), std::to_string(dv_ram_depth(handle)) + "x" +
                                            std::to_string(dv_ram_width(handle)));
    }
    bench.check(dv_ram_count() > 0, "no RAM macro model registered");
  });

  add_test("ram_pool_single", [](Bench& bench) {
    ram_flips(bench, {"u_align", 0.02, 0.0, true, "u_align.g_slot[", 36, 36});
  });
  add_test("ram_pool_adjacent_double", [](Bench& bench) {
    ram_flips(bench, {"u_align", 0.0, 0.02, true, "u_align.g_slot[", 36, 36});
  });
  add_test("ram_fe_single", [](Bench& bench) { ram_flips(bench, {"u_fe", 0.02, 0.0, true, "u_fe.g_store[", 72, 36}); });
  add_test("ram_fe_adjacent_double", [](Bench& bench) {
    ram_flips(bench, {"u_fe", 0.0, 0.02, true, "u_fe.g_store[", 72, 36});
  });
  add_test("ram_sdn_store_single", [](Bench& bench) { line_store_flips(bench, "u_sdn", kSdnInputStage, false); });
  add_test("ram_sdn_store_adjacent_double", [](Bench& bench) { line_store_flips(bench, "u_sdn", kSdnInputStage, true); });
  add_test("ram_dms_store_single", [](Bench& bench) { line_store_flips(bench, "u_demosaic", 3, false); });
  add_test("ram_dms_store_adjacent_double", [](Bench& bench) { line_store_flips(bench, "u_demosaic", 3, true); });
  add_test("ram_chroma_single", [](Bench& bench) {
    ram_flips(bench, {"u_out", 0.02, 0.0, true, "u_out.u_chroma", 64, 32});
  });
});

}  // namespace

}  // namespace tb
