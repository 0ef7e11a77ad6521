#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "da_resilience_case.h"
#include "dv_ram_dpi.h"
#include "tb_bench.h"
#include "tb_regs.h"
#include "tb_resilience_run.h"
#include "tb_store_groups.h"
#include "tb_valid_zero.h"

namespace tb {

namespace {

constexpr uint64_t kLineTime = 5760;  // irq target after any fault, cycles
constexpr uint64_t kStreamIrqCycles = 8;
constexpr uint32_t kTnrOn = 0x401;  // enable, HMAX 4
constexpr double kMergeMredLimit = 0.05;   // percent
constexpr double kMergeMaxRedLimit = 0.1;  // percent
constexpr double kPsnrLimit = 48.0;        // dB
constexpr int kBlackLevel = 64;

// SETTINGS
cases::Geometry four(int width, int height, int d1, int d2, int d3, int cfa = 0) {
  return cases::Geometry{width, height, d1, d2, cfa, d3, 4};
}

cases::Geometry three(int width, int height, int d1, int d2, int cfa = 0) {
  return cases::Geometry{width, height, d1, d2, cfa, 0, 3};
}

// Camera c writes its planes and reference buffers far from the other's
uint64_t plane_base(int camera) { return 0x0100000000ull + 0x0100000000ull * static_cast<uint64_t>(camera); }
uint64_t reference_base(int camera, int buffer) {
  return 0x0800000000ull + 0x0100000000ull * static_cast<uint64_t>(camera) +
         0x0040000000ull * static_cast<uint64_t>(buffer);
}

uint32_t ref_stride(int width) { return (4u * static_cast<uint32_t>(width) + 255u) & ~255u; }

da::Config plain_config(const cases::Geometry& geometry, int camera = 0) {
  uint64_t y_base = plane_base(camera);
  return cases::basic_config(geometry, y_base, y_base + 0x01000000ull);
}

void set_reference(da::Config& config, int width, uint32_t tnr_ctrl, int camera = 0) {
  config.word[reg::kTnrCtrl] = tnr_ctrl;
  for (int buffer = 0; buffer < 2; buffer++) {
    uint64_t base = reference_base(camera, buffer);
    config.word[reg::kRefBase0Lo + 2 * buffer] = static_cast<uint32_t>(base);
    config.word[reg::kRefBase0Hi + 2 * buffer] = static_cast<uint32_t>(base >> 32);
  }
  config.word[reg::kRefStride] = ref_stride(width);
}

da::Config temporal_config(const cases::Geometry& geometry, int camera = 0) {
  da::Config config = plain_config(geometry, camera);
  set_reference(config, geometry.width, kTnrOn, camera);
  return config;
}

void bring_up(Bench& bench, const da::Config& config, const Traffic& traffic) {
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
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

uint32_t pair16(int low, int high) {
  return (static_cast<uint32_t>(low) & 0xffffu) | ((static_cast<uint32_t>(high) & 0xffffu) << 16);
}

int word_of(uint32_t address) { return static_cast<int>((address - DA_ISP_CFG_BASE) / 4); }

// Ratios 4, 16 and 64 and one black level for every exposure and phase
constexpr double kSceneRatio[da::kExposures] = {1.0, 4.0, 16.0, 64.0};

void set_levels(da::Config& config) {
  config.word[cases::kMergeRatio] = pair16(0x400, 0x1000);
  config.word[cases::kMergeRatio3] = 0x4000;
  for (uint32_t exposure = 0; exposure < da::kExposures; exposure++) {
    for (uint32_t phase = 0; phase < 4; phase += 2) {
      config.word[word_of(DA_ISP_BLACK_ADDR(exposure, phase))] = pair16(kBlackLevel, kBlackLevel);
    }
  }
}

// Every unit on: LSC, DPC, ghost detection, the temporal denoiser, sdn, CCM,
// local tone mapping and the curve
da::Config every_unit_config(const cases::Geometry& geometry) {
  cases::SceneSettings scene = cases::resilience_scene(true);
  scene.exposures = geometry.exposures;
  da::Config config = cases::resilience_config(geometry, scene, true);
  set_levels(config);
  config.word[cases::kMergeCtrl] = 1;
  return config;
}

void every_unit_bring_up(Bench& bench, const da::Config& config, const Traffic& traffic,
                         const std::vector<uint16_t>& ghost = {}) {
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.load_table(da::kTableLsc, cases::smooth_lsc_table());
  if (!ghost.empty()) bench.load_table(da::kTableGhost, ghost);
  bench.commit();
  bench.enable(true);
}

// SCENES
// Gradient and checkerboard background under blocks that sit dy rows lower
// and dx columns further right in each shorter exposure
struct Block {
  int x = 0;
  int y = 0;
  int width = 0;
  int height = 0;
  double radiance = 2400.0;
  int dx = 0;
  int dy = 0;
};

da::RawFrame render(int width, int height, const std::vector<Block>& blocks, Random& random, int noise = 2) {
  da::RawFrame frame;
  frame.width = width;
  frame.height = height;
  frame.exposures = 4;
  for (int exposure = 0; exposure < 4; exposure++) {
    frame.raw[exposure].resize(static_cast<size_t>(width) * height);
    for (int y = 0; y < height; y++) {
      for (int x = 0; x < width; x++) {
        double value = 40.0 + 2800.0 * x / width + 350.0 * ((x / 8 + y / 6) % 2) + 15.0 * (y % 7);
        for (const Block& block : blocks) {
          int left = block.x + block.dx * exposure;
          int top = block.y + block.dy * exposure;
          if (x >= left && x < left + block.width && y >= top && y < top + block.height) value = block.radiance;
        }
        int code = static_cast<int>(std::lround(value / kSceneRatio[exposure])) + kBlackLevel;
        code += static_cast<int>(random.below(2 * static_cast<uint32_t>(noise) + 1)) - noise;
        frame.raw[exposure][static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(std::clamp(code, 0, 4095));
      }
    }
  }
  return frame;
}

// The same codes in every exposure, which the reset merge settings pass
// through at one scale in either mode: a still texture with fresh noise
da::RawFrame still_frame(int width, int height, int exposures, Random& random) {
  da::RawFrame frame;
  frame.width = width;
  frame.height = height;
  frame.exposures = exposures;
  std::vector<uint16_t> codes(static_cast<size_t>(width) * height);
  for (int y = 0; y < height; y++) {
    for (int x = 0; x < width; x++) {
      int level = 350 + (x * 11 + y * 5) % 500 + 200 * ((x / 7 + y / 4) % 2);
      level += static_cast<int>(random.below(9)) - 4;
      codes[static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(std::clamp(level, 0, 4095));
    }
  }
  for (int exposure = 0; exposure < exposures; exposure++) frame.raw[exposure] = codes;
  return frame;
}

// A noise-free frame with fresh noise of up to two codes in every exposure
da::RawFrame with_noise(const da::RawFrame& still, Random& random) {
  da::RawFrame frame = still;
  for (int exposure = 0; exposure < frame.exposures; exposure++) {
    for (uint16_t& code : frame.raw[exposure]) {
      int noisy = code + static_cast<int>(random.below(5)) - 2;
      code = static_cast<uint16_t>(std::clamp(noisy, 0, 4095));
    }
  }
  return frame;
}

uint16_t& code(da::RawFrame& frame, int exposure, int row, int col) {
  return frame.raw[exposure][static_cast<size_t>(row) * frame.width + col];
}


// Busy of the camera clears once its frame passed the last unit, so its
// shadow set takes writes again
void wait_not_busy(Bench& bench, int camera) {
  Env& env = bench.env();
  uint64_t end = env.cycle() + 2'000'000;
  while (env.read(reg::camera(camera, reg::kStatus)) & reg::kStatusBusy) {
    if (env.cycle() >= end) bench.check(false, "timeout waiting for busy of camera " + std::to_string(camera));
    env.step(128);
  }
}

void wait_started(Bench& bench, int id) {
  bench.env().wait_until([&] { return bench.env().stream.traffic(id).started; }, 2'000'000,
                         "the frame-start beat of stream frame " + std::to_string(id));
  bench.env().step(2);
}

// THROUGHPUT
// A 3840 x 64 strip without the temporal denoiser, then two with it, the
// second reading the first one's history
void throughput(Bench& bench, int d1, int d2) {
  cases::Geometry geometry = four(3840, 64, d1, d2, 16);
  da::Config config = plain_config(geometry);
  Traffic traffic = strip_traffic();
  bring_up(bench, config, traffic);

  std::vector<da::FrameResult> expected;
  int plain = queue_frame(bench, cases::random_frame(geometry.width, geometry.height, bench.random(), 4), geometry,
                    traffic.gaps, expected);
  bench.wait_counter(reg::kCounterFrameDone, 1, 3'000'000);
  bench.wait_bus_quiet(20000);
  expect_full_rate(bench, plain, "frame0");
  bench.compare_merge(expected[0], 0);
  bench.compare_memory(expected[0]);
  bench.wait_idle(20000);

  set_reference(config, geometry.width, kTnrOn);
  bench.load_config(config);
  bench.commit();
  std::vector<int> ids;
  for (int index = 1; index <= 2; index++) {
    da::RawFrame frame = still_frame(geometry.width, geometry.height, 4, bench.random());
    ids.push_back(queue_frame(bench, frame, geometry, traffic.gaps, expected));
  }
  bench.wait_counter(reg::kCounterFrameDone, 3, 3'000'000);
  bench.wait_bus_quiet(20000);
  bench.check(!expected[1].uses_reference && expected[2].uses_reference,
              "test error: the history of the model is not as planned");
  expect_full_rate(bench, ids[0], "frame1_building_history");
  expect_full_rate(bench, ids[1], "frame2_with_history");
  bench.compare_merge(expected[1], 1);
  bench.compare_merge(expected[2], 2);
  bench.compare_memory(expected[2]);
  bench.compare_reference(expected[2]);
  bench.wait_idle(20000);
  bench.expect_state();
}

// Three- and four-exposure strips back to back, each switch a commit made
// while the frame before it streams. The temporal denoiser keeps its
// history across every switch.
void mode_switch_throughput(Bench& bench) {
  cases::Geometry geometries[2] = {three(3840, 64, 8, 16), four(3840, 64, 0, 8, 16)};
  Traffic traffic = strip_traffic();
  bring_up(bench, temporal_config(geometries[0]), traffic);

  const int modes[4] = {0, 1, 0, 1};
  std::vector<da::FrameResult> expected;
  std::vector<int> ids;
  for (int index = 0; index < 4; index++) {
    const cases::Geometry& geometry = geometries[modes[index]];
    if (index > 0) {
      wait_started(bench, ids.back());
      wait_not_busy(bench, 0);
      bench.load_config(temporal_config(geometry));
      bench.commit();
    }
    da::RawFrame frame = still_frame(geometry.width, geometry.height, geometry.exposures, bench.random());
    ids.push_back(queue_frame(bench, frame, geometry, traffic.gaps, expected));
  }
  bench.wait_counter(reg::kCounterFrameDone, 4, 4'000'000);
  bench.wait_bus_quiet(20000);
  for (int index = 0; index < 4; index++) {
    std::string name = "frame" + std::to_string(index) + "_" + std::to_string(geometries[modes[index]].exposures) +
                       "_exposures";
    expect_full_rate(bench, ids[static_cast<size_t>(index)], name);
    bench.check(expected[static_cast<size_t>(index)].uses_reference == (index > 0),
                "test error: history of " + name + " in the model is not as planned");
    bench.compare_merge(expected[static_cast<size_t>(index)], static_cast<size_t>(index));
  }
  bench.compare_memory(expected.back());
  bench.compare_reference(expected.back());
  bench.wait_idle(20000);
  bench.expect_state();
}

// Two cameras in irregular order, camera 0 with four exposures and camera 1
// with three, both with the temporal denoiser on
void two_camera_throughput(Bench& bench) {
  cases::Geometry geometries[2] = {four(3840, 64, 0, 8, 16, bench.random().range(0, 3)),
                                   three(3840, 64, 8, 16, bench.random().range(0, 3))};
  Traffic traffic = strip_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  for (int camera = 0; camera < 2; camera++) bench.program_camera(camera, temporal_config(geometries[camera], camera));
  bench.enable(true);

  const int order[5] = {0, 1, 0, 0, 1};
  std::vector<da::FrameResult> expected;
  std::vector<int> ids;
  for (int camera : order) {
    const cases::Geometry& geometry = geometries[camera];
    da::RawFrame frame = still_frame(geometry.width, geometry.height, geometry.exposures, bench.random());
    ids.push_back(queue_frame(bench, frame, geometry, traffic.gaps, expected, camera));
  }
  bench.wait_counter(reg::kCounterFrameDone, 5, 10'000'000);
  bench.wait_bus_quiet(20000);

  bool seen[2] = {false, false};
  size_t last[2] = {0, 0};
  for (size_t index = 0; index < ids.size(); index++) {
    int camera = order[index];
    std::string name = "frame" + std::to_string(index) + "_camera_" + std::to_string(camera);
    expect_full_rate(bench, ids[index], name);
    bench.check(expected[index].uses_reference == seen[camera],
                "test error: history of " + name + " in the model is not as planned");
    bench.compare_merge(expected[index], index);
    seen[camera] = true;
    last[camera] = index;
  }
  // Each camera's newest reference, results and CRCs of its last frame
  for (int camera = 0; camera < 2; camera++) {
    bench.compare_reference(expected[last[camera]]);
    bench.compare_results(camera);
    bench.expect_camera_state(camera);
  }
}

// ACCURACY
// Gains of at least 1.0: radial falloff and a vertical tilt per channel
std::vector<uint16_t> falloff_table(Random& random) {
  std::vector<uint16_t> table(4 * 17 * 17);
  double falloff = 0.6 * random.uniform();
  for (int channel = 0; channel < 4; channel++) {
    double tilt = 0.2 * random.uniform();
    for (int j = 0; j < 17; j++) {
      for (int i = 0; i < 17; i++) {
        double radius = ((i - 8) * (i - 8) + (j - 8) * (j - 8)) / 128.0;
        double gain = 1.0 + falloff * radius + tilt * j / 16.0;
        table[289 * channel + 17 * j + i] = static_cast<uint16_t>(std::lround(gain * 1024));
      }
    }
  }
  return table;
}

struct Drawn {
  cases::Geometry geometry;
  cases::SceneSettings scene;
  da::Config config;
  std::vector<uint16_t> lsc;
  std::vector<uint16_t> ghost;
  bool ghost_enable = false;
};

// Four-exposure merge settings from the whole range under which the merge
// chapter keeps every valid value at 1.0 or above: ratios of at least 1.0
// that no gain drives into clipping, and either every slope zero with
// ghost detection off or any knees and slopes with the three smallest
// ghost entries held low. Staggers cover the whole legal range.
Drawn draw_settings(Bench& bench, cases::SceneSettings scene, bool force_ghost) {
  Random& random = bench.random();
  Drawn drawn;
  drawn.lsc = falloff_table(random);
  int largest_gain = *std::max_element(drawn.lsc.begin(), drawn.lsc.end());
  int ratio_limit = std::min(65535, (256 * 256 * 1024) / largest_gain);
  auto draw_ratio = [&] {
    return static_cast<int>(std::floor(256.0 * std::pow(ratio_limit / 256.0, random.uniform())));
  };
  int ratios[3] = {draw_ratio(), draw_ratio(), draw_ratio()};
  scene.ratio1 = ratios[0] / 256.0;
  scene.ratio2 = ratios[1] / 256.0;
  scene.ratio3 = ratios[2] / 256.0;
  scene.black = random.range(0, 240);
  scene.exposures = 4;

  int d3 = random.range(0, 16);
  int d2 = random.range(0, d3);
  drawn.geometry = four(256, 64, random.range(0, d2), d2, d3, random.range(0, 3));
  da::Config config = cases::scene_config(drawn.geometry, scene);
  config.word[cases::kLsc] = 0x80000404u;  // cells of 16 x 16, enabled
  config.word[cases::kMergeRatio] = pair16(ratios[0], ratios[1]);
  config.word[cases::kMergeRatio3] = static_cast<uint32_t>(ratios[2]);
  int dpc_threshold = random.chance(0.5) ? random.range(100, 1200) : 0;
  config.word[cases::kDpc] = dpc_threshold ? 0x80000000u | static_cast<uint32_t>(dpc_threshold) : 0;

  drawn.ghost_enable = force_ghost || random.chance(0.5);
  auto draw_slope = [&] {
    return drawn.ghost_enable ? static_cast<int>(std::floor(std::pow(65536.0, random.uniform()))) - 1 : 0;
  };
  int knees[3] = {random.chance(0.3) ? random.range(0, 63) : random.range(0, 4095), random.range(0, 4095),
                  random.range(0, 4095)};
  int slopes[3] = {draw_slope(), draw_slope(), draw_slope()};
  // A ghost run needs exposure 0 to keep some weight on the moving object (level 2,500 and the
  // black level), or no pixel meets the check: its ramp starts low and falls slowly enough.
  if (force_ghost) {
    knees[0] = random.range(64, 512);
    slopes[0] = random.range(16, 300);
  }
  const int words[3] = {cases::kMergeKnee0, cases::kMergeKnee1, cases::kMergeKnee2};
  for (int exposure = 0; exposure < 3; exposure++) config.word[words[exposure]] = pair16(knees[exposure], slopes[exposure]);
  config.word[cases::kMergeCtrl] = drawn.ghost_enable ? 1 : 0;
  if (drawn.ghost_enable) {
    // A ghost run models the noise of exposure 1, so that the fallback fires at the object's
    // edges; the table for exposure 3's ratio is too coarse for any pixel of these scenes.
    drawn.ghost = cases::random_ghost_table(random, force_ghost ? scene.ratio1 : scene.ratio3);
    drawn.ghost[0] = static_cast<uint16_t>(random.range(0, 3));
    drawn.ghost[12] = static_cast<uint16_t>(random.range(0, 3));
    drawn.ghost[13] = static_cast<uint16_t>(random.range(0, 7));
  }
  drawn.scene = scene;
  drawn.config = config;

  char text[240];
  std::snprintf(text, sizeof text,
                "stagger %d %d %d, ratios 0x%04x 0x%04x 0x%04x, largest gain %.4f, black %d, DPC %d, knees %d %d %d, "
                "slopes %d %d %d, ghost %s",
                drawn.geometry.d1, drawn.geometry.d2, drawn.geometry.d3, ratios[0], ratios[1], ratios[2],
                largest_gain / 1024.0, scene.black, dpc_threshold, knees[0], knees[1], knees[2], slopes[0], slopes[1],
                slopes[2], drawn.ghost_enable ? "on" : "off");
  bench.report("settings", text);
  return drawn;
}

// Merged samples and YUV of two frames, each on freshly drawn settings,
// against the double-precision model
void accuracy(Bench& bench, const cases::SceneSettings& scene, bool force_ghost) {
  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.enable(true);

  std::vector<double> reference_values, measured_values;
  std::vector<uint8_t> mask;
  double worst[3] = {1e9, 1e9, 1e9};
  long below_one = 0;
  for (int index = 0; index < 2; index++) {
    Drawn drawn = draw_settings(bench, scene, force_ghost);
    bench.wait_idle(20000);
    bench.load_config(drawn.config);
    bench.load_table(da::kTableLsc, drawn.lsc);
    if (drawn.ghost_enable) bench.load_table(da::kTableGhost, drawn.ghost);
    bench.commit();

    da::RawFrame frame = cases::hdr_scene(drawn.geometry.width, drawn.geometry.height, drawn.scene, bench.random());
    size_t capture = bench.env().merge_frames().size();
    da::FrameResult expected = bench.run_frame(frame, drawn.geometry.stagger(), traffic.gaps, false);
    da::DoubleResult precise = bench.model().run_double(expected, frame);
    bench.check(capture < bench.env().merge_frames().size(), "no merged frame was captured");
    if (capture >= bench.env().merge_frames().size()) return;
    const MergeCapture& merged = bench.env().merge_frames()[capture];
    bench.check(merged.samples.size() == precise.merged.size(), "the merged frame has the wrong size");
    for (size_t pixel = 0; pixel < merged.samples.size() && pixel < precise.merged.size(); pixel++) {
      da::Sample sample = da::Sample::from_bits(merged.samples[pixel]);
      reference_values.push_back(precise.merged[pixel]);
      measured_values.push_back(sample.value());
      mask.push_back(precise.saturated[pixel] ? 0 : 1);
      if (sample.cls == da::kClassValid && sample.value() > 0 && sample.value() < 1.0) below_one++;
    }
    double psnr[3] = {da::psnr10(precise.y, bench.dut_plane(expected, true, 0)),
                      da::psnr10(precise.u, bench.dut_plane(expected, false, 0)),
                      da::psnr10(precise.v, bench.dut_plane(expected, false, 1))};
    for (int plane = 0; plane < 3; plane++) worst[plane] = std::min(worst[plane], psnr[plane]);
  }

  da::RedStats stats = da::red(reference_values, measured_values, mask);
  bench.report("mred_percent", stats.mred);
  bench.report("maxred_percent", stats.max_red);
  bench.report("unsaturated_pixels", static_cast<double>(stats.count));
  bench.report("valid_values_below_1", static_cast<double>(below_one));
  uint32_t ghosts = bench.counter(reg::kCounterGhost);
  bench.report("ghost_pixels", ghosts);
  bench.check(!force_ghost || ghosts > 0, "no pixel took the ghost fallback");
  const char* const names[3] = {"y", "u", "v"};
  std::string misses;
  for (int plane = 0; plane < 3; plane++) {
    bench.report(std::string("psnr_") + names[plane] + "_db", worst[plane]);
    if (worst[plane] < kPsnrLimit) misses += std::string(" PSNR ") + names[plane] + " " + std::to_string(worst[plane]) + " dB";
  }
  if (stats.mred > kMergeMredLimit) misses += " MRED " + std::to_string(stats.mred) + " %";
  if (stats.max_red > kMergeMaxRedLimit) misses += " MaxRED " + std::to_string(stats.max_red) + " %";
  if (below_one) misses += " " + std::to_string(below_one) + " valid values between 0 and 1";
  bench.check(misses.empty(), "accuracy target missed:" + misses);
}

// RESILIENCE
// Flips in every RAM macro and every DRAM reference word, drawn per stored
// word and frame, with every unit on and four exposures. The output is
// measured against a fault-free model that saw the same frames.
void resilience(Bench& bench, double single, double adjacent_double) {
  Random& random = bench.random();
  cases::Geometry geometry = four(256, 64, 2, 6, 10, random.range(0, 3));
  cases::SceneSettings scene = cases::resilience_scene(true);
  scene.exposures = 4;
  da::Config config = cases::resilience_config(geometry, scene, true);
  std::vector<uint16_t> lsc = cases::smooth_lsc_table();
  std::vector<uint16_t> sdn = cases::random_sdn_table(random);
  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.load_table(da::kTableLsc, lsc);
  bench.load_table(da::kTableSdn, sdn);
  bench.commit();
  bench.enable(true);

  da::Model clean;
  clean.finish_init();
  for (int word = 0; word < da::kCfgWords; word++) clean.apb_write(reg::shadow(word), config.word[word]);
  for (size_t entry = 0; entry < lsc.size(); entry++) clean.apb_write(reg::table(da::kTableLsc, static_cast<int>(entry)), lsc[entry]);
  for (size_t entry = 0; entry < sdn.size(); entry++) clean.apb_write(reg::table(da::kTableSdn, static_cast<int>(entry)), sdn[entry]);
  clean.apb_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlCommit);

  declare_stores(bench);

  cases::SceneSettings still = scene;
  still.noise = 0.0;
  da::RawFrame scene_frame = cases::hdr_scene(geometry.width, geometry.height, still, random);

  // Landed flips in the pool and in the fourth front-end lane
  std::set<int> pool_slots;
  long lane3_flips = 0;
  ResiliencePlan plan;
  plan.geometry = geometry;
  plan.gaps = traffic.gaps;
  plan.single = single;
  plan.adjacent_double = adjacent_double;
  plan.frames = 8;
  plan.frame_cycles = 1'000'000;
  plan.next_frame = [&](int) { return with_noise(scene_frame, random); };
  plan.flip_reports = [&] {
    for (int index = 0; index < dv_ram_landed_count(); index++) {
      std::string path = dv_ram_path(dv_ram_landed(index)->handle);
      if (path.find("u_align.g_slot[") != std::string::npos) pool_slots.insert(path_index(path, "g_slot["));
      if (path.find("u_fe.g_store[") != std::string::npos && path_index(path, "u_fe.g_store[") == 3) lane3_flips++;
    }
    bench.report("pool_slots_flipped", static_cast<double>(pool_slots.size()));
    bench.report("highest_pool_slot_flipped", pool_slots.empty() ? -1.0 : static_cast<double>(*pool_slots.rbegin()));
    bench.report("fe_lane3_flips", static_cast<double>(lane3_flips));
  };
  plan.frame_reports = [&](const ResilienceCounts& counts) {
    for (int index = reg::kCounterAlignCorrected; index < reg::kCounters; index++) {
      bench.report(reg::counter_name(index), bench.counter(index));
    }
    bench.check(counts.dram_flips > 0, "test error: no DRAM reference word was flipped");
    bench.check(!pool_slots.empty(), "no flip landed in a pool slot");
    bench.check(lane3_flips > 0, "no flip landed in the front end's exposure 3 store (u_fe.g_store[3])");
  };
  run_resilience(bench, clean, plan);
}

// FAULTS
// The planned fault on the stream and in the model, irq within its limit,
// then the abort drained and the error log cleared
ExpectedFault fault_and_settle(Bench& bench, const cases::Geometry& geometry, const da::RawFrame& frame,
                               const FaultPlan& plan, const GapSettings& gaps) {
  Env& env = bench.env();
  env.arm_irq_monitor();
  env.stream.clear_fault();
  uint32_t aborts_before = bench.counter(reg::kCounterFrameAbort);
  ExpectedFault fault = env.stream.push_frame(frame, geometry.stagger(), gaps, plan);
  bench.check(fault.valid, "test error: the planned fault has no expected cause");
  bench.model().frame_start();
  if (plan.kind == StreamFault::kMisplacedStart) {
    bench.model().frame_start_fault(fault.cause, fault.exposure, fault.line);
  } else {
    bench.model().fault(fault.cause, fault.exposure, fault.line);
  }
  env.wait_until([&] { return env.stream.fault_seen(); }, 1'000'000, "the faulting beat");
  env.wait_until([&] { return env.irq_rose(); }, kLineTime + 20000, "irq after the fault");
  uint64_t latency = env.irq_rise_cycle() - env.stream.fault_cycle();
  bench.report("irq_latency_cycles", static_cast<double>(latency));
  bench.report("fault_cause", static_cast<double>(fault.cause));
  bench.report("fault_exposure", fault.exposure);
  bench.report("fault_line", fault.line);
  bench.check(env.irq_rise_cycle() >= env.stream.fault_cycle(), "irq rose before the faulting beat");
  bench.check(latency <= kLineTime, "irq rose " + std::to_string(latency) + " cycles after the fault, more than one line time");
  bench.check(latency <= kStreamIrqCycles, "irq rose " + std::to_string(latency) + " cycles after the faulting beat, more than the " +
                                              std::to_string(kStreamIrqCycles) + " the specification allows");

  env.wait_until([&] { return env.stream.idle(); }, 1'000'000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(20000);
  bench.expect_state_after_abort();
  bench.report("frame_aborts", bench.counter(reg::kCounterFrameAbort) - aborts_before);
  bench.clear_errors();
  return fault;
}

// Clean frame, faulted frame, clean frame, all with four exposures. The
// last must match bit for bit.
void stream_recovery(Bench& bench, const FaultPlan& plan) {
  cases::Geometry geometry = four(64, 32, 2, 5, 9, bench.random().range(0, 3));
  da::Config config = plain_config(geometry);
  if (plan.kind == StreamFault::kBeatGap) config.word[cases::kGapLimit] = static_cast<uint32_t>(plan.gap_limit);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random(), 4), geometry.stagger(),
                  traffic.gaps);
  bench.wait_idle(20000);

  fault_and_settle(bench, geometry, cases::random_frame(geometry.width, geometry.height, bench.random(), 4), plan,
                   traffic.gaps);

  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random(), 4), geometry.stagger(),
                  traffic.gaps);
  bench.wait_idle(20000);
  bench.expect_state();
}

// A camera switched from four exposures to three meets a beat with exposure
// index 3. Four exposures come back afterwards with index 3 legal again.
void index_three_in_three(Bench& bench) {
  cases::Geometry four_exposures = four(64, 32, 2, 5, 9, 1);
  cases::Geometry three_exposures = three(64, 32, 2, 5, 1);
  Traffic traffic = busy_traffic();
  bring_up(bench, plain_config(four_exposures), traffic);
  bench.run_frame(cases::random_frame(64, 32, bench.random(), 4), four_exposures.stagger(), traffic.gaps);
  bench.wait_idle(20000);
  bench.load_config(plain_config(three_exposures));
  bench.commit();
  bench.run_frame(cases::random_frame(64, 32, bench.random(), 3), three_exposures.stagger(), traffic.gaps);
  bench.wait_idle(20000);

  FaultPlan plan;
  plan.kind = StreamFault::kExposureIndex;
  plan.exposure = 2;
  plan.line = 16;
  plan.amount = 1;  // index 3
  ExpectedFault fault = fault_and_settle(bench, three_exposures, cases::random_frame(64, 32, bench.random(), 3), plan,
                                         traffic.gaps);
  bench.check(fault.cause == da::kCauseExposureIndex, "test error: index 3 is not expected as EXPOSURE_INDEX");

  bench.run_frame(cases::random_frame(64, 32, bench.random(), 3), three_exposures.stagger(), traffic.gaps);
  bench.wait_idle(20000);
  bench.expect_state();
  bench.load_config(plain_config(four_exposures));
  bench.commit();
  bench.run_frame(cases::random_frame(64, 32, bench.random(), 4), four_exposures.stagger(), traffic.gaps);
  bench.wait_idle(20000);
  bench.expect_state();
}

// CORNER CASES
// A frame that reads history: reference reads issued and pixels blended
void expect_history(Bench& bench, const da::FrameResult& expected, size_t first_read, const std::string& what) {
  bench.check(expected.uses_reference && !expected.stamp.no_history, "test error: the model drops the history of " + what);
  long blended = 0;
  for (uint16_t weight : expected.tnr_weight) blended += weight != 0;
  size_t reads = bench.env().ref_read.reads().size() - first_read;
  bench.report(what + "_blended_pixels", static_cast<double>(blended));
  bench.report(what + "_reference_reads", static_cast<double>(reads));
  bench.check(blended > 0, "test error: the model blends no pixel of " + what);
  bench.check(reads > 0, what + " issued no reference read");
}

// EXPOSURES switched by a commit between frames of one camera with the
// temporal denoiser on, from three to four and back
void history_across_switch(Bench& bench) {
  cases::Geometry three_exposures = three(128, 32, 2, 6, 2);
  cases::Geometry four_exposures = four(128, 32, 2, 6, 12, 2);
  Traffic traffic = busy_traffic();
  bring_up(bench, temporal_config(three_exposures), traffic);
  for (int index = 0; index < 2; index++) {
    bench.run_frame(still_frame(128, 32, 3, bench.random()), three_exposures.stagger(), traffic.gaps);
  }
  bench.wait_idle(20000);

  const cases::Geometry* steps[3] = {&four_exposures, &four_exposures, &three_exposures};
  for (int index = 0; index < 3; index++) {
    const cases::Geometry& geometry = *steps[index];
    if (index != 1) {
      bench.load_config(temporal_config(geometry));
      bench.commit();
    }
    size_t first_read = bench.env().ref_read.reads().size();
    da::FrameResult expected = bench.run_frame(still_frame(128, 32, geometry.exposures, bench.random()),
                                               geometry.stagger(), traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
    std::string what = "frame" + std::to_string(index + 2) + "_" + std::to_string(geometry.exposures) + "_exposures";
    expect_history(bench, expected, first_read, what);
  }
}

// Reset while a four-exposure frame streams with writes in flight, a write
// to EXPOSURES in the first cycle after it, then a clean frame
void reset_in_four(Bench& bench) {
  cases::Geometry geometry = four(128, 32, 3, 8, 12, 1);
  da::Config config = cases::random_config(geometry, bench.random());
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  Env& env = bench.env();
  env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random(), 4), geometry.stagger(),
                        traffic.gaps);
  env.wait_until([&] { return env.out_write.aw_issued() >= 4; }, 1'000'000, "output writes of the first frame");
  bench.check(!env.out_write.quiet(), "test error: no write in flight at the reset");

  bench.model().reset();
  uint32_t address = reg::shadow(cases::kExposureCount);
  ApbResult result = env.apb_after_reset(address, true, 4, 0);
  bench.model().apb_write(address, 4);
  bench.report("first_write_wait_cycles", static_cast<double>(result.wait_cycles));
  bench.check(!result.error, "PSLVERR on the EXPOSURES write in the first cycle after reset");
  bench.expect_register(address, "EXPOSURES");
  bench.wait_init();
  bench.expect_state();

  bench.load_config(config);
  bench.commit();
  bench.enable(true);
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random(), 4), geometry.stagger(),
                  traffic.gaps);
  bench.wait_idle(20000);
  bench.expect_state();
}

// Exposure 0 saturated while the shorter exposures read their black level,
// and exposures 0 to 2 saturated while exposure 3 reads its black level.
// The merge chapter makes both a valid zero. Every unit is on.
void long_saturated_short_zero(Bench& bench) {
  cases::Geometry geometry = four(256, 48, 2, 5, 11, bench.random().range(0, 3));
  da::Config config = every_unit_config(geometry);
  const int white = 3800;
  config.word[cases::kWhite01] = pair16(white, white);
  config.word[cases::kWhite2] = static_cast<uint32_t>(white);
  Traffic traffic = busy_traffic();
  every_unit_bring_up(bench, config, traffic);

  struct Patch {
    int left, top, right, bottom;
    int saturated;  // exposures 0 to saturated - 1 saturate, the rest read zero
  };
  long checked = 0;
  for (int index = 0; index < 3; index++) {
    da::RawFrame frame = render(geometry.width, geometry.height, {}, bench.random());
    const Patch patches[3] = {{0, 0, 24, geometry.d3 + 6, 1},
                              {40 + 50 * index, 20, 88 + 50 * index, 40, 1},
                              {200 - 40 * index, 4, 248 - 40 * index, 24, 3}};
    for (const Patch& patch : patches) {
      for (int row = patch.top; row < patch.bottom; row++) {
        for (int col = patch.left; col < patch.right; col++) {
          for (int exposure = 0; exposure < 4; exposure++) {
            code(frame, exposure, row, col) = static_cast<uint16_t>(
                exposure < patch.saturated ? bench.random().range(white, 4095) : bench.random().range(0, kBlackLevel));
          }
        }
      }
    }
    size_t capture = bench.env().merge_frames().size();
    da::FrameResult expected = bench.run_frame(frame, geometry.stagger(), traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
    bench.check(expected.uses_reference == (index > 0), "test error: history in the model is not as planned");

    if (capture >= bench.env().merge_frames().size()) {
      bench.check(false, "no merged frame was captured");
      return;
    }
    const MergeCapture& merged = bench.env().merge_frames()[capture];
    for (const Patch& patch : patches) {
      checked += check_valid_zero(bench, expected, merged, index, patch.left, patch.top, patch.right, patch.bottom);
    }
  }
  bench.report("valid_zero_samples_checked", static_cast<double>(checked));
}

// A block 5 rows lower in each shorter exposure, so exposure 3 sees it 15
// rows below exposure 0 and its lines arrive D3 + 15 line periods later.
// Frame by frame it moves down across row D3 with the temporal denoiser on.
void ghost_across_d3(Bench& bench) {
  cases::Geometry geometry = four(256, 64, 4, 8, 16, bench.random().range(0, 3));
  da::Config config = every_unit_config(geometry);
  // Ramps that leave exposure 3 about an eighth of the weight in the
  // background, and a flat threshold of 500 above the noise of exposure 3
  config.word[cases::kMergeKnee0] = pair16(200, 655);
  config.word[cases::kMergeKnee1] = pair16(50, 2621);
  config.word[cases::kMergeKnee2] = pair16(10, 10082);
  Traffic traffic = busy_traffic();
  every_unit_bring_up(bench, config, traffic, std::vector<uint16_t>(32, 2000));

  const int tops[5] = {-8, 2, 12, 26, 40};
  const int block_height = 10, dy = 5;
  long above = 0, below = 0, exposure3_rows = 0;
  bool straddles = false;
  for (int index = 0; index < 5; index++) {
    Block block;
    block.x = 40 + 30 * index;
    block.y = tops[index];
    block.width = 32;
    block.height = block_height;
    block.radiance = 3600.0;
    block.dx = 2;
    block.dy = dy;
    da::RawFrame frame = render(geometry.width, geometry.height, {block}, bench.random());
    uint32_t before = bench.counter(reg::kCounterGhost);
    da::FrameResult expected = bench.run_frame(frame, geometry.stagger(), traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
    uint32_t ghosts = expected.events.count[da::kCntGhost];
    bench.report("frame" + std::to_string(index) + "_ghost_pixels", ghosts);
    bench.check(bench.counter(reg::kCounterGhost) - before == ghosts, "CNT_GHOST differs from the model");

    // Ghost pixels are those whose merged sample changes with the check off
    da::Config plain = bench.model().context(expected.stamp.ctx);
    plain.word[cases::kMergeCtrl] = 0;
    da::FrameResult without = da::Model::compute(plain, bench.model().tables_for(expected.stamp), expected.stamp, frame);
    long frame_above = 0, frame_below = 0;
    int only_top = block.y + 2 * dy + block_height;  // rows where only exposure 3 holds the block
    int only_bottom = block.y + 3 * dy + block_height;
    for (int y = 0; y < geometry.height; y++) {
      for (int x = 0; x < geometry.width; x++) {
        size_t pixel = static_cast<size_t>(y) * geometry.width + x;
        if (without.merged[pixel] == expected.merged[pixel]) continue;
        (y < geometry.d3 ? frame_above : frame_below)++;
        exposure3_rows += y >= only_top && y < only_bottom;
      }
    }
    straddles |= frame_above > 0 && frame_below > 0;
    above += frame_above;
    below += frame_below;
  }
  bench.report("ghost_pixels_above_d3", static_cast<double>(above));
  bench.report("ghost_pixels_from_d3", static_cast<double>(below));
  bench.report("ghost_pixels_exposure3_rows", static_cast<double>(exposure3_rows));
  bench.check(straddles, "test error: no frame has ghost pixels on both sides of row D3");
  bench.check(exposure3_rows > 0, "test error: no ghost pixel in the rows where only exposure 3 holds the block");
}

// D3 is 16, the largest the specification allows, and exposure 3 arrives one
// line later than that. LINE_ORDER is raised where exposure 3 line 0 is due,
// the frame aborts, and the frames after it start without history.
void short_beyond_stagger(Bench& bench) {
  cases::Geometry geometry = four(256, 48, 4, 8, 16, bench.random().range(0, 3));
  da::Config config = every_unit_config(geometry);
  Traffic traffic = busy_traffic();
  every_unit_bring_up(bench, config, traffic);
  for (int index = 0; index < 2; index++) {
    bench.run_frame(render(geometry.width, geometry.height, {}, bench.random()), geometry.stagger(), traffic.gaps);
  }
  bench.wait_idle(20000);

  FaultPlan plan;
  plan.kind = StreamFault::kStaggerBeyond;
  plan.exposure = 3;
  plan.amount = 1;
  ExpectedFault fault =
      fault_and_settle(bench, geometry, render(geometry.width, geometry.height, {}, bench.random()), plan, traffic.gaps);
  bench.check(fault.cause == da::kCauseLineOrder && fault.exposure == 3 && fault.line == 0,
              "test error: the late exposure 3 is not expected as LINE_ORDER at its line 0");

  size_t first_read = bench.env().ref_read.reads().size();
  da::FrameResult first = bench.run_frame(render(geometry.width, geometry.height, {}, bench.random()),
                                          geometry.stagger(), traffic.gaps);
  bench.wait_idle(20000);
  bench.expect_state();
  bench.check(!first.uses_reference, "test error: the model keeps history after the abort");
  size_t reads = bench.env().ref_read.reads().size() - first_read;
  bench.check(reads == 0, "the first frame after the abort issued " + std::to_string(reads) + " reference reads");
  first_read = bench.env().ref_read.reads().size();
  da::FrameResult second = bench.run_frame(render(geometry.width, geometry.height, {}, bench.random()),
                                           geometry.stagger(), traffic.gaps);
  bench.wait_idle(20000);
  bench.expect_state();
  expect_history(bench, second, first_read, "second_frame_after_abort");
}

// D1 = D2 = 0 and D3 = 16 fill the pool the most. Output writes are held,
// then stalled, and TREADY drops without a fault.
void pool_peak(Bench& bench) {
  cases::Geometry geometry = four(64, 48, 0, 0, 16, 2);
  Traffic traffic = quiet_traffic();
  bring_up(bench, plain_config(geometry), traffic);
  Env& env = bench.env();
  bench.long_hold(true);
  env.out_write.settings().w_hold = true;
  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random(), 4);
  da::FrameResult expected = bench.model().run_frame(frame);
  env.out_memory.clear();
  int id = env.stream.last_frame_id() + 1;
  env.stream.push_frame(frame, geometry.stagger(), traffic.gaps, {}, id);
  env.step(30000);
  uint64_t low = env.stream.traffic(id).ready_low;
  bench.report("tready_low_while_held", static_cast<double>(low));
  bench.check(low > 0, "test error: the held output never reached the input");
  bench.check(bench.read(reg::kErrStatus) == 0, "a fault was raised while the output was held");
  env.out_write.settings().w_stall = 0.75;
  env.out_write.settings().w_hold = false;
  bench.long_hold(false);
  bench.wait_counter(reg::kCounterFrameDone, 1, 1'000'000);
  bench.wait_bus_quiet(20000);
  bench.report("tready_low_cycles", static_cast<double>(env.stream.traffic(id).ready_low));
  bench.check(bench.read(reg::kErrStatus) == 0, "a fault was raised under output stalls");
  bench.compare_merge(expected, 0);
  bench.compare_memory(expected);
  bench.wait_idle(20000);
  bench.expect_state();
}

struct FaultKind {
  StreamFault kind;
  int amount;
};

Registrar exposures_tests([] {
  const int staggers[4][2] = {{0, 0}, {0, 8}, {8, 16}, {16, 16}};
  for (const auto& stagger : staggers) {
    int d1 = stagger[0], d2 = stagger[1];
    add_test("exposures_throughput_d" + std::to_string(d1) + "_" + std::to_string(d2),
             [d1, d2](Bench& bench) { throughput(bench, d1, d2); }, 5'000'000);
  }
  add_test("exposures_throughput_mode_switch", mode_switch_throughput, 6'000'000);
  add_test("exposures_throughput_two_cameras", two_camera_throughput, 10'000'000);

  add_test("exposures_accuracy_mixed", [](Bench& bench) { accuracy(bench, cases::SceneSettings{}, false); });
  add_test("exposures_accuracy_dark", [](Bench& bench) {
    cases::SceneSettings scene;
    scene.kind = 1;
    accuracy(bench, scene, false);
  });
  add_test("exposures_accuracy_bright", [](Bench& bench) {
    cases::SceneSettings scene;
    scene.kind = 2;
    accuracy(bench, scene, false);
  });
  add_test("exposures_accuracy_ghost", [](Bench& bench) {
    cases::SceneSettings scene;
    scene.motion = 3;
    accuracy(bench, scene, true);
  });

  add_test("exposures_resilience_4pct", [](Bench& bench) { resilience(bench, 0.04, 0.0008); });
  add_test("exposures_resilience_1pct", [](Bench& bench) { resilience(bench, 0.01, 0.0002); });

  add_test("exposures_corner_long_saturated_short_zero", long_saturated_short_zero);
  add_test("exposures_corner_ghost_across_d3", ghost_across_d3);
  add_test("exposures_corner_beyond_stagger", short_beyond_stagger);
  add_test("exposures_corner_pool_peak", pool_peak);

  // Faults on lines of exposure 3. Index 3 is legal here, so the index
  // fault gives the beat another exposure's index.
  const FaultKind kinds[] = {{StreamFault::kShortLine, 3},     {StreamFault::kLongLine, 2},
                             {StreamFault::kMissingLine, 1},   {StreamFault::kRepeatedLine, 1},
                             {StreamFault::kSwappedLines, 1},  {StreamFault::kExposureIndex, 2},
                             {StreamFault::kMisplacedStart, 1}, {StreamFault::kBeatGap, 5}};
  for (const FaultKind& kind : kinds) {
    add_test(std::string("exposures_recovery_") + fault_name(kind.kind) + "_e3", [kind](Bench& bench) {
      FaultPlan plan;
      plan.kind = kind.kind;
      plan.exposure = 3;
      plan.line = 16;
      plan.amount = kind.amount;
      plan.gap_limit = 40;
      stream_recovery(bench, plan);
    });
  }
  add_test("exposures_recovery_index_3_in_three", index_three_in_three);
  add_test("exposures_history_across_switch", history_across_switch);
  add_test("exposures_reset_mid_traffic", reset_in_four);
});

}  // namespace

}  // namespace tb
