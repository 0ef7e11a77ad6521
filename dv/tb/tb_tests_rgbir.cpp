#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "da_resilience_case.h"
#include "dv_ram_dpi.h"
#include "tb_bench.h"
#include "tb_regs.h"
#include "tb_resilience_run.h"
#include "tb_rgbir.h"
#include "tb_store_groups.h"

namespace tb {

namespace {

constexpr uint64_t kLineTime = 5760;  // irq target after any fault, cycles
constexpr uint64_t kTimeoutIrqCycles = 4100;
constexpr double kMredLimit = 0.05;   // percent
constexpr double kMaxRedLimit = 0.1;  // percent
constexpr double kPsnrLimit = 48.0;   // dB
constexpr int kBlack = 64;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

void bring_up(Bench& bench, const da::Config& config, const Traffic& traffic,
              const std::vector<uint16_t>& ir_table = {}) {
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  if (!ir_table.empty()) bench.load_table(da::kTableIr, ir_table);
  bench.commit();
  bench.enable(true);
}

// 256-cycle reads on m_ref and 25 % W backpressure on both masters
Traffic strip_traffic() {
  Traffic traffic = quiet_traffic();
  traffic.w_stall = 0.25;
  traffic.read_latency = 256;
  traffic.write_latency = 64;
  return traffic;
}

// A still texture with fresh noise, IR at half the code, one exposure count
da::RawFrame still_rgbir(const cases::Geometry& geometry, const da::Config& config, Random& random) {
  da::RawFrame frame;
  frame.width = geometry.width;
  frame.height = geometry.height;
  frame.exposures = geometry.exposures;
  std::vector<uint16_t> codes(static_cast<size_t>(frame.width) * frame.height);
  for (int y = 0; y < frame.height; y++) {
    for (int x = 0; x < frame.width; x++) {
      int level = 350 + (x * 11 + y * 5) % 500 + 200 * ((x / 7 + y / 4) % 2);
      level += static_cast<int>(random.below(9)) - 4;
      codes[static_cast<size_t>(y) * frame.width + x] = static_cast<uint16_t>(std::clamp(level, 0, 4095));
    }
  }
  for (int exposure = 0; exposure < frame.exposures; exposure++) frame.raw[exposure] = codes;
  return with_ir(frame, config, 0.5, 0);
}

// PATTERNS AND PHASES
// One frame per setting, committed between frames. The sizes alternate
// between heights of 2 and 0 mod 4, so the last row falls on both kinds of
// odd tile row, and the phases put every tile row and column at the top and left.
void pattern_sweep(Bench& bench, int kind) {
  Random& random = bench.random();
  int phases = kind == kPatternRgbIr2 ? 8 : 16;
  const cases::Geometry sizes[2] = {{64, 18, 1, 3, 0}, {80, 20, 2, 4, 0}};
  cases::SceneSettings scene;
  scene.black = kBlack;
  Traffic traffic = busy_traffic();
  std::vector<uint16_t> curve = ir_curve(random);

  for (int phase = 0; phase < phases; phase++) {
    cases::Geometry geometry = sizes[phase % 2];
    geometry.cfa = random.range(0, 3);
    PatternSettings settings = pattern(kind, phase);
    draw_ir_column(settings, random);
    da::Config config = rgbir_config(geometry, scene, settings);
    if (phase == 0) {
      bring_up(bench, config, traffic, curve);
    } else {
      bench.load_config(config);
      bench.commit();
    }
    bench.report("frame" + std::to_string(phase), pattern_name(kind, phase) + ", " + std::to_string(geometry.width) +
                                                     " x " + std::to_string(geometry.height));
    da::RawFrame frame = rgbir_scene(geometry, scene, config, random, 0.3 + random.uniform());
    da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    expect_ir_plane(bench, expected, true, pattern_name(kind, phase));
    bench.wait_idle(20000);
  }
  bench.expect_state();
}

// LINE-STORE FLAGS AT THE EDGES OF A 4X4 FRAME
// A mantissa flip in the protected word of pixel (row, col) of the first
// frame after reset, landing before the word's first read. Row r is the
// (r / 4 + 1)-th write of RAM r mod 4.
constexpr int kStoreRows = 4;
constexpr int kWordPixels = 4;
constexpr int kProtectedBits = 24;
constexpr int kMacroBits = 32;
constexpr int kMacroWords = 256;

void arm_flag(Bench& bench, const char* unit, int row, int col, int bit) {
  int word = col / kWordPixels;
  int word_bit = kProtectedBits * (col % kWordPixels) + bit;
  char path[200];
  std::snprintf(path, sizeof path, "%s.u_window.u_line_store.gen_ram[%d].u_ram.gen_macros.gen_row[%d].gen_column[%d].",
                unit, row % kStoreRows, word / kMacroWords, word_bit / kMacroBits);
  int armed = dv_ram_inject_after_reads(path, word % kMacroWords, word_bit % kMacroBits, row / kStoreRows + 1, 0);
  bench.check(armed == 1, std::string("no single macro matches ") + path);
}

// R or B site nearest to (row, col) within two rows and columns, towards the inside
bool red_or_blue(const da::Config& config, int x, int y) {
  int channel = site_channel(config, x, y);
  return channel == da::kChannelR || channel == da::kChannelB;
}

void edge_flags(Bench& bench) {
  Random& random = bench.random();
  cases::Geometry geometry{64, 16, 1, 3, 0};
  cases::SceneSettings scene;
  scene.black = kBlack;
  scene.kind = 1;
  int phase = random.range(0, 15);
  da::Config config = rgbir_config(geometry, scene, pattern(kPatternRgbIr4, phase));
  config.word[cases::kSdnCtrl] = 1;
  Traffic traffic = quiet_traffic();
  bring_up(bench, config, traffic);

  // Armed by the writes of their words, so no wait for a row is needed
  dv_ram_clear();

  // Top, bottom, left and right edge, each in both stores
  struct Edge {
    const char* name;
    int row;
    int col;
    int row_step;
    int col_step;
  };
  const int middle_row = geometry.height / 2;
  const int middle_col = geometry.width / 2;
  const Edge edges[4] = {{"top", 0, middle_col, 1, 1},
                         {"bottom", geometry.height - 1, middle_col + 8, -1, 1},
                         {"left", middle_row - 4, 0, 1, 1},
                         {"right", middle_row + 2, geometry.width - 1, 1, -1}};
  const char* const units[2] = {"u_sdn", "u_demosaic"};
  da::Injection injection;
  int placed = 0;
  for (int store = 0; store < 2; store++) {
    for (const Edge& edge : edges) {
      bool found = false;
      for (int dy = 0; dy < 2 && !found; dy++) {
        for (int dx = 0; dx < 4 && !found; dx++) {
          int row = edge.row + edge.row_step * dy;
          int col = edge.col + edge.col_step * (dx + 2 * store);
          if (!red_or_blue(config, col, row)) continue;
          int bit = 2 * random.range(0, 10) + 1;
          arm_flag(bench, units[store], row, col, bit);
          da::WordFlip flip;
          flip.row = row;
          flip.col = col;
          flip.mask = uint64_t{1} << bit;
          flip.reads = 0;
          (store == 0 ? injection.sdn_store : injection.dms_store).push_back(flip);
          bench.report(std::string(units[store] + 2) + "_" + edge.name + "_flag",
                       "row " + std::to_string(row) + " col " + std::to_string(col));
          found = true;
          placed++;
        }
      }
      bench.check(found, std::string("test error: no R or B site at the ") + edge.name + " edge");
    }
  }

  bench.report("phase", phase);
  da::RawFrame frame = rgbir_scene(geometry, scene, config, random);
  bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps, true, injection);
  bench.report("flags_placed", placed);
  bench.report("flipped_bits", static_cast<double>(dv_ram_flipped_bits()));
  bench.check(dv_ram_flipped_bits() == static_cast<unsigned long long>(placed),
              std::to_string(dv_ram_flipped_bits()) + " of " + std::to_string(placed) + " armed flips landed");
  bench.report("CNT_SDN_CONCEALED", bench.counter(reg::kCounterSdnConcealed));
  bench.report("CNT_DMS_CONCEALED", bench.counter(reg::kCounterDmsConcealed));
  bench.check(bench.counter(reg::kCounterSdnConcealed) + bench.counter(reg::kCounterDmsConcealed) > 0,
              "no flagged pixel was concealed");
  bench.wait_idle(20000);
  bench.expect_state();
  dv_ram_clear();
}

// DEFECT CORRECTION
// IR at ten times G in a dark 2x2 scene: a rule that took IR taps for a G
// site would find every G site far below its neighbours.
void dpc_bright_ir(Bench& bench) {
  Random& random = bench.random();
  cases::Geometry geometry{128, 32, 1, 3, random.range(0, 3)};
  cases::SceneSettings scene;
  scene.black = kBlack;
  scene.kind = 1;
  scene.noise = 0.5;
  int phase = random.range(0, 7);
  da::Config config = rgbir_config(geometry, scene, pattern(kPatternRgbIr2, phase));
  config.word[cases::kDpc] = 0x80000000u | 200u;
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  bench.report("phase", phase);
  for (int index = 0; index < 2; index++) {
    da::RawFrame grey = cases::hdr_scene(geometry.width, geometry.height, scene, random);
    da::RawFrame frame = ir_over_green(grey, config, 10.0, kBlack);
    da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    bench.report("frame" + std::to_string(index) + "_model_dpc_replaced",
                 expected.events.count[reg::kCounterDpcReplaced]);
  }
  bench.report("CNT_DPC_REPLACED", bench.counter(reg::kCounterDpcReplaced));
  bench.check(bench.counter(reg::kCounterDpcReplaced) == 0,
              "DPC replaced " + std::to_string(bench.counter(reg::kCounterDpcReplaced)) +
                  " pixels of a smooth scene with IR at ten times G");
  bench.wait_idle(20000);
  bench.expect_state();
}

// Hot R and B sites of a 4x4 frame at every edge and inside, the same site
// in every exposure
void hot_pixels(Bench& bench) {
  Random& random = bench.random();
  cases::Geometry geometry{128, 32, 1, 3, 0};
  cases::SceneSettings scene;
  scene.black = kBlack;
  scene.kind = 1;
  int phase = random.range(0, 15);
  da::Config config = rgbir_config(geometry, scene, pattern(kPatternRgbIr4, phase));
  config.word[cases::kDpc] = 0x80000000u | 300u;
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);

  da::RawFrame frame = rgbir_scene(geometry, scene, config, random);
  std::vector<std::pair<int, int>> wanted = {{0, 0},
                                             {0, geometry.width - 4},
                                             {geometry.height - 2, 2},
                                             {geometry.height - 2, geometry.width - 2},
                                             {geometry.height / 2, 0},
                                             {geometry.height / 2, geometry.width - 2},
                                             {geometry.height / 2, geometry.width / 2}};
  int hot = 0;
  for (const auto& place : wanted) {
    for (int dy = 0; dy < 2; dy++) {
      int row = place.first + dy;
      bool done = false;
      for (int dx = 0; dx < 4 && !done; dx++) {
        int col = std::min(geometry.width - 1, place.second + dx);
        if (row >= geometry.height || !red_or_blue(config, col, row)) continue;
        for (int exposure = 0; exposure < frame.exposures; exposure++) {
          frame.raw[exposure][static_cast<size_t>(row) * geometry.width + col] =
              static_cast<uint16_t>(kBlack + 1500);
        }
        hot++;
        done = true;
      }
      if (done) break;
    }
  }
  bench.report("phase", phase);
  bench.report("hot_sites", hot);
  da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
  bench.report("CNT_DPC_REPLACED", bench.counter(reg::kCounterDpcReplaced));
  bench.check(expected.events.count[reg::kCounterDpcReplaced] > 0, "test error: the model replaced no hot site");
  bench.wait_idle(20000);
  bench.expect_state();
}

// HISTORY ACROSS PATTERN CHANGES
// Two frames with history, then a commit that moves the channels: the next
// frame must not use the reference.
void history_after_change(Bench& bench, bool rgbir) {
  Random& random = bench.random();
  cases::Geometry geometry{128, 32, 1, 3, random.range(0, 3)};
  cases::SceneSettings scene;
  scene.black = kBlack;
  int phase = random.range(0, 15);
  PatternSettings settings = pattern(rgbir ? kPatternRgbIr4 : kPatternBayer, phase);
  da::Config config = rgbir_config(geometry, scene, settings);
  set_reference(config, geometry.width);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  bench.report("pattern", pattern_name(settings.pattern, phase));

  da::RawFrame frame = still_rgbir(geometry, config, random);
  for (int index = 0; index < 2; index++) {
    da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    bench.check(expected.uses_reference == (index == 1), "test error: history of frame " + std::to_string(index));
    bench.wait_idle(20000);
  }
  if (rgbir) {
    settings.phase = (phase + 1 + random.range(0, 14)) % 16;
    bench.report("phase_change", std::to_string(phase) + " to " + std::to_string(settings.phase));
  } else {
    geometry.cfa = (geometry.cfa + 1 + random.range(0, 2)) % 4;
    bench.report("cfa_change_to", geometry.cfa);
    config.word[cases::kStagger] = (config.word[cases::kStagger] & ~0x30000u) | (static_cast<uint32_t>(geometry.cfa) << 16);
  }
  set_pattern(config, settings, geometry.width);
  bench.load_config(config);
  bench.commit();
  for (int index = 2; index < 4; index++) {
    da::FrameResult expected = bench.run_frame(still_rgbir(geometry, config, random), geometry.d1, geometry.d2,
                                               traffic.gaps);
    bench.check(expected.uses_reference == (index == 3),
                "frame " + std::to_string(index) + (index == 2 ? " after the change has history in the model"
                                                               : " has no history in the model"));
    bench.wait_idle(20000);
  }
  bench.expect_state();
}

// RGB-IR to Bayer with IR_PLANE.enable left set: no IR plane, CRC_IR 0
void rgbir_to_bayer(Bench& bench) {
  Random& random = bench.random();
  cases::Geometry geometry{128, 32, 1, 3, random.range(0, 3)};
  cases::SceneSettings scene;
  scene.black = kBlack;
  PatternSettings settings = pattern(kPatternRgbIr2, random.range(0, 7));
  da::Config config = rgbir_config(geometry, scene, settings);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic, ir_curve(random));

  da::FrameResult first = bench.run_frame(rgbir_scene(geometry, scene, config, random), geometry.d1, geometry.d2,
                                          traffic.gaps);
  expect_ir_plane(bench, first, true, "the RGB-IR frame");
  bench.check(bench.read(reg::kCrcIr) != 0, "CRC_IR reads 0 after a frame with an IR plane");
  bench.wait_idle(20000);

  settings.pattern = kPatternBayer;
  set_pattern(config, settings, geometry.width);
  bench.load_config(config);
  bench.commit();
  da::FrameResult bayer = bench.run_frame(cases::hdr_scene(geometry.width, geometry.height, scene, random),
                                          geometry.d1, geometry.d2, traffic.gaps);
  expect_ir_plane(bench, bayer, false, "the Bayer frame");
  uint32_t crc = bench.read(reg::kCrcIr);
  bench.check(crc == 0, "CRC_IR reads " + hex(crc) + " after a Bayer frame");
  bench.wait_idle(20000);
  bench.expect_state();
}

// TWO CAMERAS AND FOUR EXPOSURES
void two_cameras(Bench& bench) {
  Random& random = bench.random();
  cases::Geometry geometries[2] = {{128, 32, 1, 3, random.range(0, 3)}, {96, 24, 2, 5, random.range(0, 3)}};
  cases::SceneSettings scene;
  scene.black = kBlack;
  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  da::Config configs[2];
  for (int camera = 0; camera < 2; camera++) {
    PatternSettings settings =
        pattern(camera ? kPatternRgbIr4 : kPatternRgbIr2, random.range(0, camera ? 15 : 7), camera);
    draw_ir_column(settings, random);
    configs[camera] = rgbir_config(geometries[camera], scene, settings, camera);
    set_reference(configs[camera], geometries[camera].width, camera);
    da::Tables tables;
    tables.ir = ir_curve(random);
    bench.program_camera(camera, configs[camera], tables);
    bench.report("camera" + std::to_string(camera), pattern_name(settings.pattern, settings.phase));
  }
  bench.enable(true);

  const int order[7] = {0, 1, 1, 0, 1, 0, 0};
  for (int camera : order) {
    const cases::Geometry& geometry = geometries[camera];
    bench.run_frame(camera, rgbir_scene(geometry, scene, configs[camera], random), geometry.d1, geometry.d2,
                    traffic.gaps);
    bench.wait_idle(20000);
  }
  for (int camera = 0; camera < 2; camera++) {
    bench.report("crc_ir_camera" + std::to_string(camera), hex(bench.read(reg::camera(camera, reg::kCrcIr))));
  }
  bench.expect_state();
}

void four_exposures(Bench& bench) {
  Random& random = bench.random();
  cases::Geometry geometry{128, 32, 1, 3, random.range(0, 3), 6, 4};
  cases::SceneSettings scene;
  scene.black = kBlack;
  scene.exposures = 4;
  Traffic traffic = busy_traffic();
  const int kinds[2] = {kPatternRgbIr2, kPatternRgbIr4};
  for (int index = 0; index < 2; index++) {
    PatternSettings settings = pattern(kinds[index], random.range(0, kinds[index] == kPatternRgbIr2 ? 7 : 15));
    draw_ir_column(settings, random);
    da::Config config = rgbir_config(geometry, scene, settings);
    if (index == 0) {
      bring_up(bench, config, traffic, ir_curve(random));
    } else {
      bench.load_config(config);
      bench.commit();
    }
    bench.report("frame" + std::to_string(index), pattern_name(settings.pattern, settings.phase));
    bench.run_frame(rgbir_scene(geometry, scene, config, random), geometry.stagger(), traffic.gaps);
    bench.wait_idle(20000);
  }
  bench.expect_state();
}

// THROUGHPUT
// A strip that builds history, then one that reads it, with the IR plane written
void throughput(Bench& bench, int kind) {
  Random& random = bench.random();
  cases::Geometry geometry{3840, 64, 0, 8, random.range(0, 3)};
  cases::SceneSettings scene;
  int phase = random.range(0, kind == kPatternRgbIr2 ? 7 : 15);
  da::Config config = rgbir_config(geometry, scene, pattern(kind, phase));
  set_reference(config, geometry.width);
  bench.report("pattern", pattern_name(kind, phase));
  Traffic traffic = strip_traffic();
  bring_up(bench, config, traffic, ir_curve(random));

  std::vector<da::FrameResult> expected;
  std::vector<int> ids;
  for (int index = 0; index < 2; index++) {
    ids.push_back(queue_frame(bench, still_rgbir(geometry, config, random), geometry, traffic.gaps, expected));
  }
  bench.wait_counter(reg::kCounterFrameDone, 2, 3'000'000);
  bench.wait_bus_quiet(20000);
  bench.check(!expected[0].uses_reference && expected[1].uses_reference,
              "test error: the history of the model is not as planned");
  expect_full_rate(bench, ids[0], "frame0_building_history");
  expect_full_rate(bench, ids[1], "frame1_with_history");
  bench.compare_merge(expected[0], 0);
  bench.compare_merge(expected[1], 1);
  bench.compare_memory(expected[1]);
  bench.compare_reference(expected[1]);
  bench.compare_results();
  bench.wait_idle(20000);
  bench.expect_state();
}

// Camera 0 with a 2x2 RGB-IR sensor and four exposures, camera 1 Bayer with
// three, both with history
void mixed_throughput(Bench& bench) {
  Random& random = bench.random();
  cases::Geometry geometries[2] = {{3840, 64, 0, 4, random.range(0, 3), 8, 4}, {3840, 64, 0, 8, random.range(0, 3)}};
  cases::SceneSettings scene;
  Traffic traffic = strip_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  da::Config configs[2];
  for (int camera = 0; camera < 2; camera++) {
    cases::SceneSettings camera_scene = scene;
    camera_scene.exposures = geometries[camera].exposures;
    PatternSettings settings = pattern(camera ? kPatternBayer : kPatternRgbIr2, random.range(0, 7), camera);
    settings.ir_enable = camera == 0;
    configs[camera] = rgbir_config(geometries[camera], camera_scene, settings, camera);
    set_reference(configs[camera], geometries[camera].width, camera);
    da::Tables tables;
    if (camera == 0) tables.ir = ir_curve(random);
    bench.program_camera(camera, configs[camera], tables);
  }
  bench.enable(true);

  const int order[4] = {0, 1, 0, 1};
  std::vector<da::FrameResult> expected;
  std::vector<int> ids;
  for (int camera : order) {
    const cases::Geometry& geometry = geometries[camera];
    ids.push_back(queue_frame(bench, still_rgbir(geometry, configs[camera], random), geometry, traffic.gaps, expected,
                        camera));
  }
  bench.wait_counter(reg::kCounterFrameDone, 4, 6'000'000);
  bench.wait_bus_quiet(20000);
  bool seen[2] = {false, false};
  for (size_t index = 0; index < ids.size(); index++) {
    int camera = order[index];
    std::string name = "frame" + std::to_string(index) + "_camera_" + std::to_string(camera);
    expect_full_rate(bench, ids[index], name);
    bench.check(expected[index].uses_reference == seen[camera], "test error: history of " + name);
    bench.compare_merge(expected[index], index);
    seen[camera] = true;
  }
  // Memory holds the planes of both cameras, so each camera's last frame is
  // checked for wrong and missing bytes only, and the other camera's planes
  // count as its strays.
  for (size_t index = 2; index < 4; index++) {
    FrameCompare memory = bench.compare_memory(expected[index], false);
    bench.check(memory.wrong_bytes == 0 && memory.missing_bytes == 0,
                "frame " + std::to_string(index) + ": " + std::to_string(memory.wrong_bytes) + " wrong and " +
                    std::to_string(memory.missing_bytes) + " missing bytes of " +
                    std::to_string(memory.expected_bytes));
  }
  for (int camera = 0; camera < 2; camera++) {
    bench.compare_reference(expected[2 + static_cast<size_t>(camera)]);
    bench.compare_results(camera);
    bench.expect_camera_state(camera);
  }
}

// ACCURACY
void accuracy(Bench& bench, int kind) {
  Random& random = bench.random();
  cases::Geometry geometry{256, 64, 2, 6, random.range(0, 3)};
  cases::SceneSettings scene;
  scene.black = random.range(16, 200);
  PatternSettings settings = pattern(kind, random.range(0, kind == kPatternRgbIr2 ? 7 : 15));
  draw_ir_column(settings, random);
  da::Config config = rgbir_config(geometry, scene, settings);
  std::vector<uint16_t> curve = ir_curve(random);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic, curve);

  const double gain[4] = {0.6 + 0.6 * random.uniform(), 1.0, 0.2 + 0.8 * random.uniform(),
                          0.6 + 0.6 * random.uniform()};
  char text[160];
  std::snprintf(text, sizeof text, "%s, black %d, gains R %.3f IR %.3f B %.3f", pattern_name(kind, settings.phase).c_str(),
                scene.black, gain[da::kChannelR], gain[da::kChannelIr], gain[da::kChannelB]);
  bench.report("settings", text);

  da::RawFrame grey = cases::hdr_scene(geometry.width, geometry.height, scene, random);
  da::RawFrame frame = coloured(grey, config, gain, scene.black);
  size_t capture = bench.env().merge_frames().size();
  // Against the double-precision model alone. Bit exactness is the other tests' business.
  da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps, false);
  da::DoubleResult reference = bench.model().run_double(frame);

  bench.check(capture < bench.env().merge_frames().size(), "no merged frame was captured");
  if (capture >= bench.env().merge_frames().size()) return;
  const MergeCapture& merged = bench.env().merge_frames()[capture];
  std::vector<double> measured;
  std::vector<uint8_t> mask;
  for (size_t index = 0; index < merged.samples.size(); index++) {
    measured.push_back(da::Sample::from_bits(merged.samples[index]).value());
    mask.push_back(index < reference.saturated.size() && !reference.saturated[index] ? 1 : 0);
  }
  da::RedStats stats = da::red(reference.merged, measured, mask);
  bench.report("mred_percent", stats.mred);
  bench.report("maxred_percent", stats.max_red);
  bench.report("unsaturated_pixels", static_cast<double>(stats.count));
  bench.check(stats.mred <= kMredLimit, "merged MRED " + std::to_string(stats.mred) + " % above 0.05 %");
  bench.check(stats.max_red <= kMaxRedLimit, "merged MaxRED " + std::to_string(stats.max_red) + " % above 0.1 %");

  double psnr[4] = {da::psnr10(reference.y, bench.dut_plane(expected, true, 0)),
                    da::psnr10(reference.u, bench.dut_plane(expected, false, 0)),
                    da::psnr10(reference.v, bench.dut_plane(expected, false, 1)),
                    da::psnr10(reference.ir, bench.dut_ir_plane(expected))};
  const char* const names[4] = {"y", "u", "v", "ir"};
  bench.check(!reference.ir.empty(), "the double-precision model gave no IR plane");
  for (int plane = 0; plane < 4; plane++) {
    bench.report(std::string("psnr_") + names[plane] + "_db", psnr[plane]);
    bench.check(psnr[plane] >= kPsnrLimit, std::string("PSNR of ") + names[plane] + " " +
                                               std::to_string(psnr[plane]) + " dB below 48 dB");
  }
}

// RESILIENCE
// Every unit on, with the IR plane as a fourth output plane
void resilience(Bench& bench, int kind, double single, double adjacent_double) {
  Random& random = bench.random();
  cases::Geometry geometry{256, 64, 2, 6, random.range(0, 3)};
  cases::SceneSettings scene = cases::resilience_scene(true);
  da::Config config = cases::resilience_config(geometry, scene, true);
  PatternSettings settings = pattern(kind, random.range(0, kind == kPatternRgbIr2 ? 7 : 15));
  draw_ir_column(settings, random);
  set_pattern(config, settings, geometry.width);
  std::vector<uint16_t> lsc = cases::smooth_lsc_table();
  std::vector<uint16_t> sdn = cases::random_sdn_table(random);
  std::vector<uint16_t> curve = ir_curve(random);
  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.load_table(da::kTableLsc, lsc);
  bench.load_table(da::kTableSdn, sdn);
  bench.load_table(da::kTableIr, curve);
  bench.commit();
  bench.enable(true);
  bench.report("pattern", pattern_name(settings.pattern, settings.phase));

  da::Model clean;
  clean.finish_init();
  for (int word = 0; word < da::kCfgWords; word++) clean.apb_write(reg::shadow(word), config.word[word]);
  auto load = [&](int table, const std::vector<uint16_t>& values) {
    for (size_t entry = 0; entry < values.size(); entry++) {
      clean.apb_write(reg::table(table, static_cast<int>(entry)), values[entry]);
    }
  };
  load(da::kTableLsc, lsc);
  load(da::kTableSdn, sdn);
  load(da::kTableIr, curve);
  clean.apb_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlCommit);

  declare_stores(bench);

  cases::SceneSettings still = scene;
  still.noise = 0.0;
  da::RawFrame scene_frame = rgbir_scene(geometry, still, config, random);
  ResiliencePlan plan;
  plan.geometry = geometry;
  plan.gaps = traffic.gaps;
  plan.single = single;
  plan.adjacent_double = adjacent_double;
  plan.frames = 8;
  plan.frame_cycles = 1'000'000;
  plan.aborts_allowed = false;
  plan.next_frame = [&](int) {
    da::RawFrame frame = scene_frame;
    for (int exposure = 0; exposure < frame.exposures; exposure++) {
      for (uint16_t& code : frame.raw[exposure]) {
        code = static_cast<uint16_t>(std::clamp(code + static_cast<int>(random.below(5)) - 2, 0, 4095));
      }
    }
    return frame;
  };
  plan.frame_reports = [&](const ResilienceCounts& counts) {
    for (int index = reg::kCounterAlignCorrected; index < reg::kCounters; index++) {
      bench.report(reg::counter_name(index), bench.counter(index));
    }
    bench.check(counts.dram_flips > 0, "test error: no DRAM reference word was flipped");
  };
  run_resilience(bench, clean, plan);
}

// IR WRITER FAULTS
// Whether a burst address lies in the IR plane of the frame
bool in_ir_plane(const da::FrameResult& frame, uint64_t address) {
  return address >= frame.ir_base && address < frame.ir_base + static_cast<uint64_t>(frame.height / 2) * frame.ir_stride;
}

struct FaultFrame {
  cases::Geometry geometry{128, 32, 1, 3, 0};
  cases::SceneSettings scene;
  da::Config config;
  Traffic traffic = busy_traffic();
  da::FrameResult clean;  // a frame of the same settings, for its plane layout
};

FaultFrame fault_bring_up(Bench& bench) {
  FaultFrame setup;
  Random& random = bench.random();
  setup.geometry.cfa = random.range(0, 3);
  setup.scene.black = kBlack;
  setup.config = rgbir_config(setup.geometry, setup.scene, pattern(kPatternRgbIr2, random.range(0, 7)));
  bring_up(bench, setup.config, setup.traffic, ir_curve(random));
  setup.clean = bench.run_frame(rgbir_scene(setup.geometry, setup.scene, setup.config, random), setup.geometry.d1,
                                setup.geometry.d2, setup.traffic.gaps);
  bench.wait_idle(20000);
  return setup;
}

void push_frame(Bench& bench, const FaultFrame& setup) {
  bench.env().stream.push_frame(rgbir_scene(setup.geometry, setup.scene, setup.config, bench.random()),
                                setup.geometry.d1, setup.geometry.d2, setup.traffic.gaps);
  bench.model().frame_start();
}

void settle_abort(Bench& bench) {
  bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(10000);
}

void irq_within(Bench& bench, uint64_t fault_cycle, uint64_t limit, const std::string& kind) {
  Env& env = bench.env();
  env.wait_until([&] { return env.irq_rose(); }, limit + 20000, "irq after the " + kind);
  uint64_t latency = env.irq_rise_cycle() - fault_cycle;
  bench.report("irq_latency_cycles", static_cast<double>(latency));
  bench.check(env.irq_rise_cycle() >= fault_cycle, "irq rose before the " + kind);
  bench.check(latency <= kLineTime, "irq rose " + std::to_string(latency) + " cycles after the " + kind);
  bench.check(latency <= limit, "irq rose " + std::to_string(latency) + " cycles after the " + kind + ", above " +
                                    std::to_string(limit));
}

void expect_cause(Bench& bench, int cause, int exposure, int line) {
  uint32_t status = bench.read(reg::kErrStatus);
  uint32_t err_cause = bench.read(reg::kErrCause);
  uint32_t err_line = bench.read(reg::kErrLine);
  bench.report("err_status", hex(status));
  bench.report("err_cause", hex(err_cause));
  bench.report("err_line", err_line);
  bench.check((status & reg::cause_bit(cause)) != 0, "ERR_STATUS " + hex(status) + " lacks cause " + std::to_string(cause));
  bench.check((err_cause & 0xfu) == static_cast<uint32_t>(cause) && ((err_cause >> 8) & 3u) == static_cast<uint32_t>(exposure),
              "ERR_CAUSE reads " + hex(err_cause));
  bench.check(err_line == static_cast<uint32_t>(line), "ERR_LINE reads " + std::to_string(err_line) + ", expected " +
                                                           std::to_string(line));
}

// The first frame after the fault, bit exact
void clean_frame_after(Bench& bench, const FaultFrame& setup) {
  bench.clear_errors();
  bench.run_frame(rgbir_scene(setup.geometry, setup.scene, setup.config, bench.random()), setup.geometry.d1,
                  setup.geometry.d2, setup.traffic.gaps);
  bench.wait_idle(20000);
}

void ir_error_response(Bench& bench) {
  FaultFrame setup = fault_bring_up(bench);
  Env& env = bench.env();
  int row = bench.random().range(1, setup.geometry.height / 2 - 2);
  env.out_write.settings().write_error_addresses[setup.clean.ir_base + static_cast<uint64_t>(row) * setup.clean.ir_stride] =
      RESP_SLVERR;
  env.arm_irq_monitor();
  push_frame(bench, setup);
  env.wait_until([&] { return env.out_write.error_responses() > 0; }, 400000, "the error response on the IR burst");
  bench.model().fault(da::kCauseOutWrite, 0, 2 * row + 1);
  irq_within(bench, env.out_write.first_error_cycle(), kLineTime, "IR write error");
  settle_abort(bench);
  bench.report("ir_row", row);
  bench.expect_state_after_abort();
  clean_frame_after(bench, setup);
  bench.expect_state();
}

// B held on the first IR burst that waits for its response
void ir_bus_timeout(Bench& bench) {
  FaultFrame setup = fault_bring_up(bench);
  Env& env = bench.env();
  env.out_write.set_stall_mark(DA_ISP_BUS_TIMEOUT_RESET);
  bool armed = false;
  env.cycle_hook = [&] {
    if (armed || !in_ir_plane(setup.clean, env.out_write.next_response_address())) return;
    env.out_write.hang(Channel::kB, env.out_write.bursts_done());
    armed = true;
  };
  env.arm_irq_monitor();
  push_frame(bench, setup);
  env.wait_until([&] { return env.irq_rose(); }, 400000, "irq from the held IR response");
  env.cycle_hook = nullptr;
  bench.check(armed, "test error: no IR burst waited for its response");
  StallWatch& watch = env.out_write.stall(Channel::kB);
  bench.report("longest_stall_cycles", static_cast<double>(watch.longest));
  bench.check(watch.first_reaching != 0, "irq rose before the B stall reached BUS_TIMEOUT");
  irq_within(bench, watch.first_reaching, kTimeoutIrqCycles, "B stall on an IR burst");
  bench.model().fault(da::kCauseOutBuffer, 0, 0);
  env.step(500);
  bench.check((bench.status() & reg::kStatusAborting) != 0, "the abort ended while the IR response is held");
  env.out_write.release(Channel::kB);
  settle_abort(bench);
  expect_cause(bench, da::kCauseBusTimeout, 0, static_cast<int>(Channel::kB));
  clean_frame_after(bench, setup);
}

// Wait until an IR burst has its address accepted and no response
void wait_ir_outstanding(Bench& bench, const FaultFrame& setup) {
  Env& env = bench.env();
  env.wait_until([&] { return in_ir_plane(setup.clean, env.out_write.next_response_address()); }, 400000,
                 "an IR burst without its response");
}

void abort_with_ir_outstanding(Bench& bench) {
  FaultFrame setup = fault_bring_up(bench);
  Env& env = bench.env();
  push_frame(bench, setup);
  bench.long_hold(true);
  wait_ir_outstanding(bench, setup);
  env.out_write.settings().b_hold = true;
  uint64_t outstanding = env.out_write.outstanding();
  bench.report("bursts_outstanding_at_abort", static_cast<double>(outstanding));
  bench.enable(false);
  env.step(300);
  bench.check((bench.status() & reg::kStatusAborting) != 0, "the abort ended with IR writes outstanding");
  env.out_write.settings().b_hold = false;
  bench.long_hold(false);
  bench.enable(true);
  settle_abort(bench);
  bench.expect_state_after_abort();
  clean_frame_after(bench, setup);
  bench.expect_state();
}

// Reset while IR writes are outstanding, with a write in the first cycle after it
void reset_with_ir_outstanding(Bench& bench) {
  FaultFrame setup = fault_bring_up(bench);
  Env& env = bench.env();
  push_frame(bench, setup);
  wait_ir_outstanding(bench, setup);
  bench.check(!env.out_write.quiet(), "test error: no write in flight at the reset");
  bench.model().reset();
  ApbResult write = env.apb_after_reset(reg::kIrqEnable, true, 0xa5, 0);
  bench.model().apb_write(reg::kIrqEnable, 0xa5);
  bench.report("first_write_wait_cycles", static_cast<double>(write.wait_cycles));
  bench.check(!write.error, "PSLVERR on a write in the first cycle after reset");
  bench.expect_register(reg::kIrqEnable, "IRQ_ENABLE");

  bench.reset_both();
  bench.wait_init();
  bench.expect_state();
  bench.load_config(setup.config);
  bench.load_table(da::kTableIr, ir_curve(bench.random()));
  bench.commit();
  bench.enable(true);
  clean_frame_after(bench, setup);
  bench.expect_state();
}

Registrar rgbir_tests([] {
  add_test("rgbir_arrangements_2x2", [](Bench& bench) { pattern_sweep(bench, kPatternRgbIr2); });
  add_test("rgbir_phases_4x4", [](Bench& bench) { pattern_sweep(bench, kPatternRgbIr4); });
  add_test("rgbir_edge_flags_4x4", edge_flags);
  add_test("rgbir_dpc_bright_ir_2x2", dpc_bright_ir);
  add_test("rgbir_hot_pixels_4x4", hot_pixels);
  add_test("rgbir_phase_change_history", [](Bench& bench) { history_after_change(bench, true); });
  add_test("rgbir_cfa_change_history", [](Bench& bench) { history_after_change(bench, false); });
  add_test("rgbir_to_bayer_ir_enabled", rgbir_to_bayer);
  add_test("rgbir_two_cameras", two_cameras);
  add_test("rgbir_four_exposures", four_exposures);
  add_test("rgbir_throughput_2x2", [](Bench& bench) { throughput(bench, kPatternRgbIr2); }, 4'000'000);
  add_test("rgbir_throughput_4x4", [](Bench& bench) { throughput(bench, kPatternRgbIr4); }, 4'000'000);
  add_test("rgbir_throughput_mixed", mixed_throughput, 8'000'000);
  add_test("rgbir_accuracy_2x2", [](Bench& bench) { accuracy(bench, kPatternRgbIr2); });
  add_test("rgbir_accuracy_4x4", [](Bench& bench) { accuracy(bench, kPatternRgbIr4); });
  add_test("rgbir_resilience_4pct", [](Bench& bench) { resilience(bench, kPatternRgbIr2, 0.04, 0.0008); }, 10'000'000);
  add_test("rgbir_resilience_1pct", [](Bench& bench) { resilience(bench, kPatternRgbIr4, 0.01, 0.0002); }, 10'000'000);
  add_test("rgbir_ir_write_slverr", ir_error_response);
  add_test("rgbir_ir_bus_timeout", ir_bus_timeout);
  add_test("rgbir_abort_ir_outstanding", abort_with_ir_outstanding);
  add_test("rgbir_reset_ir_outstanding", reset_with_ir_outstanding);
});

}  // namespace

}  // namespace tb
