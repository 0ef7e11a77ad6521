#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "da_resilience_case.h"
#include "tb_bench.h"
#include "tb_regs.h"
#include "tb_valid_zero.h"

namespace tb {

namespace {

constexpr uint64_t kLineTime = 5760;       // irq target, cycles
constexpr uint64_t kStreamIrqCycles = 8;
constexpr uint64_t kRefBase0 = 0x0020000000ull;
constexpr uint64_t kRefBase1 = 0x0028000000ull;
constexpr int kHistoryMax = 4;

uint32_t pair16(int low, int high) {
  return (static_cast<uint32_t>(low) & 0xffffu) | ((static_cast<uint32_t>(high) & 0xffffu) << 16);
}

// SETTINGS
// Every unit on: LSC, DPC, ghost detection, the temporal denoiser, sdn, CCM,
// local tone mapping and the curve
da::Config corner_config(const cases::Geometry& geometry, const cases::SceneSettings& scene) {
  da::Config config = cases::scene_config(geometry, scene);
  config.word[cases::kLsc] = 0x80000404u;
  config.word[cases::kDpc] = 0x80000000u | 800u;
  config.word[cases::kMergeCtrl] = 1;
  config.word[cases::kSdnCtrl] = 1;
  config.word[cases::kToneCtrl] = 3;
  config.word[reg::kToneGrid] = 0;
  const int ccm[9] = {0x1300, -0x200, -0x100, -0x180, 0x1300, -0x180, -0x100, -0x280, 0x1380};
  for (int index = 0; index < 9; index += 2) {
    config.word[cases::kCcm + index / 2] = pair16(ccm[index], index + 1 < 9 ? ccm[index + 1] : 0);
  }
  config.word[reg::kTnrCtrl] = 0x001u | (static_cast<uint32_t>(kHistoryMax) << 8);
  config.word[reg::kRefBase0Lo] = static_cast<uint32_t>(kRefBase0);
  config.word[reg::kRefBase0Hi] = static_cast<uint32_t>(kRefBase0 >> 32);
  config.word[reg::kRefBase1Lo] = static_cast<uint32_t>(kRefBase1);
  config.word[reg::kRefBase1Hi] = static_cast<uint32_t>(kRefBase1 >> 32);
  config.word[reg::kRefStride] = (4u * static_cast<uint32_t>(geometry.width) + 255u) & ~255u;
  return config;
}

void bring_up(Bench& bench, const da::Config& config, const Traffic& traffic) {
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.load_table(da::kTableLsc, cases::smooth_lsc_table());
  bench.commit();
  bench.enable(true);
  bench.set_statistics_check(true);
}

// SCENES
// A bright block that sits dy rows lower and dx columns further right in
// each shorter exposure, so that the exposures disagree on it
struct Block {
  int x = 0;
  int y = 0;
  int width = 0;
  int height = 0;
  double radiance = 2500.0;
  int dx = 0;
  int dy = 0;
};

da::RawFrame render(int width, int height, const cases::SceneSettings& scene, const std::vector<Block>& blocks,
                    Random& random, int noise = 2) {
  double ratio[3] = {1.0, std::round(scene.ratio1 * 256) / 256, std::round(scene.ratio2 * 256) / 256};
  da::RawFrame frame;
  frame.width = width;
  frame.height = height;
  for (int exposure = 0; exposure < 3; exposure++) {
    frame.raw[exposure].resize(static_cast<size_t>(width) * height);
    for (int y = 0; y < height; y++) {
      for (int x = 0; x < width; x++) {
        double value = 30.0 + 3000.0 * x / width + 400.0 * ((x / 8 + y / 6) % 2) + 20.0 * (y % 5);
        for (const Block& block : blocks) {
          int left = block.x + block.dx * exposure;
          int top = block.y + block.dy * exposure;
          if (x >= left && x < left + block.width && y >= top && y < top + block.height) value = block.radiance;
        }
        int code = static_cast<int>(std::lround(value / ratio[exposure])) + scene.black;
        code += static_cast<int>(random.below(2 * static_cast<uint32_t>(noise) + 1)) - noise;
        frame.raw[exposure][static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(std::clamp(code, 0, 4095));
      }
    }
  }
  return frame;
}

uint16_t& code(da::RawFrame& frame, int exposure, int row, int col) {
  return frame.raw[exposure][static_cast<size_t>(row) * frame.width + col];
}

// CHECKS
void expect_counters(Bench& bench) {
  bench.wait_idle(20000);
  for (int index = reg::kCounterAlignCorrected; index < reg::kCounters; index++) {
    bench.expect_register(reg::counter(index), reg::counter_name(index));
  }
  bench.expect_state();
}

// A frame that does not use the reference: no read on m_ref, weight zero
// everywhere in the model, and every reference word the design wrote
// carries history min(1, HMAX)
void expect_no_history(Bench& bench, const da::FrameResult& expected, size_t first_read, const std::string& what) {
  bench.check(!expected.uses_reference, "test error: the model uses history in " + what);
  size_t reads = bench.env().ref_read.reads().size() - first_read;
  bench.check(reads == 0, what + " issued " + std::to_string(reads) + " reference reads");
  int restart = bench.restarted_history(expected);
  long weighted = 0, kept = 0, unwritten = 0;
  for (int y = 0; y < expected.height; y++) {
    for (int x = 0; x < expected.width; x++) {
      weighted += expected.tnr_weight[static_cast<size_t>(y) * expected.width + x] != 0;
      int history = bench.written_history(expected, x, y);
      unwritten += history == -1;
      kept += history != restart && history != -1;
    }
  }
  bench.check(weighted == 0, "test error: the model blends " + std::to_string(weighted) + " pixels in " + what);
  bench.check(unwritten == 0, what + ": " + std::to_string(unwritten) + " reference words never written");
  bench.check(kept == 0, what + ": " + std::to_string(kept) + " reference words written with history other than " +
                             std::to_string(restart));
}

// SATURATED LONG, SHORT AT ZERO
// Exposure 0 saturated while exposures 1 and 2 read their black level, in a
// patch at the left edge over the first D2 rows, where only exposure 0 has
// arrived, and in a block that moves across the frame. The merge chapter
// makes such a pixel a valid zero from the short exposures alone.
void long_saturated_short_zero(Bench& bench) {
  cases::Geometry geometry{256, 48, 2, 5, bench.random().range(0, 3)};
  cases::SceneSettings scene;
  da::Config config = corner_config(geometry, scene);
  config.word[cases::kWhite01] = pair16(3800, 4095);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);

  long checked = 0;
  for (int index = 0; index < 4; index++) {
    da::RawFrame frame = render(geometry.width, geometry.height, scene, {}, bench.random());
    struct Patch {
      int left, top, right, bottom;
    };
    const Patch patches[2] = {{0, 0, 24, geometry.d2 + 6}, {40 + 50 * index, 20, 88 + 50 * index, 40}};
    for (const Patch& patch : patches) {
      for (int row = patch.top; row < patch.bottom; row++) {
        for (int col = patch.left; col < patch.right; col++) {
          code(frame, 0, row, col) = static_cast<uint16_t>(bench.random().range(3800, 4095));
          code(frame, 1, row, col) = static_cast<uint16_t>(bench.random().range(0, scene.black));
          code(frame, 2, row, col) = static_cast<uint16_t>(bench.random().range(0, scene.black));
        }
      }
    }
    size_t capture = bench.env().merge_frames().size();
    da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    expect_counters(bench);
    bench.check(expected.uses_reference == (index > 0), "test error: history in the model is not as planned");

    const MergeCapture& merged = bench.env().merge_frames()[capture];
    for (const Patch& patch : patches) {
      checked += check_valid_zero(bench, expected, merged, index, patch.left, patch.top, patch.right, patch.bottom);
    }
  }
  bench.report("valid_zero_samples_checked", static_cast<double>(checked));
}

// GHOST ACROSS THE STAGGER BOUNDARY
// A block that sits 6 rows lower in each shorter exposure, so its lines of
// exposure 2 arrive D2 + 12 line periods after those of exposure 0. From
// frame to frame it moves down across rows D1 and D2 at the top, through the
// middle and into the last D2 rows, with the temporal denoiser on.
void ghost_across_stagger(Bench& bench) {
  cases::Geometry geometry{256, 64, 8, 16, bench.random().range(0, 3)};
  cases::SceneSettings scene;
  da::Config config = corner_config(geometry, scene);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);

  const int tops[6] = {-4, 4, 12, 26, 38, 48};
  uint32_t total = 0;
  int with_history = 0;
  // Ghost pixels are those whose merged sample changes with the ghost check
  // off, counted in the bands above D1, above D2, in the middle and in the
  // last D2 rows
  const int edges[5] = {0, geometry.d1, geometry.d2, geometry.height - geometry.d2, geometry.height};
  long band_total[4] = {};
  bool straddles = false;
  for (int index = 0; index < 6; index++) {
    Block block;
    block.x = 40 + 24 * index;
    block.y = tops[index];
    block.width = 32;
    block.height = 10;
    block.dx = 3;
    block.dy = 6;
    da::RawFrame frame = render(geometry.width, geometry.height, scene, {block}, bench.random());
    uint32_t before = bench.counter(reg::kCounterGhost);
    da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    expect_counters(bench);
    uint32_t ghosts = expected.events.count[da::kCntGhost];
    bench.report("frame" + std::to_string(index) + "_ghost_pixels", ghosts);
    bench.check(ghosts > 0, "test error: no ghost in frame " + std::to_string(index));
    bench.check(bench.counter(reg::kCounterGhost) - before == ghosts, "CNT_GHOST differs from the model");
    da::Config plain = bench.model().context(expected.stamp.ctx);
    plain.word[cases::kMergeCtrl] = 0;
    da::FrameResult without =
        da::Model::compute(plain, bench.model().tables_for(expected.stamp), expected.stamp, frame);
    long band[4] = {};
    for (int y = 0; y < geometry.height; y++) {
      for (int x = 0; x < geometry.width; x++) {
        size_t pixel = static_cast<size_t>(y) * geometry.width + x;
        if (without.merged[pixel] == expected.merged[pixel]) continue;
        for (int part = 0; part < 4; part++) band[part] += y >= edges[part] && y < edges[part + 1];
      }
    }
    for (int part = 0; part < 4; part++) band_total[part] += band[part];
    straddles |= band[1] > 0 && band[2] > 0;
    total += ghosts;
    with_history += expected.uses_reference;
  }
  bench.report("ghost_pixels", total);
  const char* const names[4] = {"above_d1", "d1_to_d2", "middle", "last_d2_rows"};
  for (int part = 0; part < 4; part++) {
    bench.report(std::string("ghost_pixels_") + names[part], static_cast<double>(band_total[part]));
    bench.check(band_total[part] > 0, std::string("test error: no ghost pixel in the band ") + names[part]);
  }
  bench.check(straddles, "test error: no frame has ghost pixels on both sides of row D2");
  bench.check(with_history == 5, "test error: the model ran " + std::to_string(with_history) +
                                     " frames with history, not 5");
}

// FIRST FRAME AFTER AN ABORT
// History built over three frames, then a stream fault in the middle of a
// frame. The next frame reads no reference, blends nothing and writes
// history 1 everywhere, and the one after it builds history 2 at most.
void run_history(Bench& bench, const cases::Geometry& geometry, const cases::SceneSettings& scene,
                 const Traffic& traffic, int frames) {
  for (int index = 0; index < frames; index++) {
    da::RawFrame frame = render(geometry.width, geometry.height, scene, {}, bench.random());
    bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
  }
  expect_counters(bench);
}

ExpectedFault fault_and_settle(Bench& bench, const cases::Geometry& geometry, const da::RawFrame& frame, const FaultPlan& plan,
                      const Traffic& traffic) {
  bench.env().arm_irq_monitor();
  bench.env().stream.clear_fault();
  ExpectedFault fault = bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps, plan);
  bench.check(fault.valid, "test error: the planned fault has no expected cause");
  bench.model().frame_start();
  bench.model().fault(fault.cause, fault.exposure, fault.line);
  bench.env().wait_until([&] { return bench.env().stream.fault_seen(); }, 400000, "the faulting beat");
  bench.env().wait_until([&] { return bench.env().irq_rose(); }, 20000, "irq after the fault");
  uint64_t latency = bench.env().irq_rise_cycle() - bench.env().stream.fault_cycle();
  bench.report("irq_latency_cycles", static_cast<double>(latency));
  bench.report("fault_cause", static_cast<double>(fault.cause));
  bench.report("fault_exposure", fault.exposure);
  bench.report("fault_line", fault.line);
  bench.check(bench.env().irq_rise_cycle() >= bench.env().stream.fault_cycle(), "irq rose before the faulting beat");
  bench.check(latency <= kStreamIrqCycles && latency <= kLineTime,
              "irq rose " + std::to_string(latency) + " cycles after the faulting beat");

  uint32_t aborts_before = bench.model().counter(da::kCntFrameAbort);
  bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(20000);
  bench.expect_state_after_abort();
  bench.check(bench.model().counter(da::kCntFrameAbort) == aborts_before + 1, "test error: not one frame abort");
  bench.clear_errors();
  return fault;
}

void frames_after_abort(Bench& bench, const cases::Geometry& geometry, const cases::SceneSettings& scene,
                        const Traffic& traffic) {
  size_t first_read = bench.env().ref_read.reads().size();
  da::RawFrame frame = render(geometry.width, geometry.height, scene, {}, bench.random());
  da::FrameResult first = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
  expect_counters(bench);
  bench.check(first.stamp.no_history, "test error: the model keeps history after the abort");
  expect_no_history(bench, first, first_read, "the first frame after the abort");

  da::RawFrame next = render(geometry.width, geometry.height, scene, {}, bench.random());
  da::FrameResult second = bench.run_frame(next, geometry.d1, geometry.d2, traffic.gaps);
  expect_counters(bench);
  bench.check(second.uses_reference, "test error: no history in the second frame after the abort");
  long above = 0, two = 0;
  for (int y = 0; y < second.height; y++) {
    for (int x = 0; x < second.width; x++) {
      int history = bench.written_history(second, x, y);
      above += history > 2;
      two += history == 2;
    }
  }
  bench.report("second_frame_history_2_pixels", static_cast<double>(two));
  bench.check(above == 0, std::to_string(above) + " reference words of the second frame after the abort carry " +
                              "history above 2");
  bench.check(two > 0, "test error: no pixel of the second frame after the abort built history");
}

void abort_without_history(Bench& bench) {
  cases::Geometry geometry{256, 48, 2, 6, bench.random().range(0, 3)};
  cases::SceneSettings scene;
  Traffic traffic = busy_traffic();
  bring_up(bench, corner_config(geometry, scene), traffic);
  run_history(bench, geometry, scene, traffic, 3);

  FaultPlan plan;
  plan.kind = StreamFault::kShortLine;
  plan.exposure = 1;
  plan.line = geometry.height / 2;
  plan.amount = 3;
  fault_and_settle(bench, geometry, render(geometry.width, geometry.height, scene, {}, bench.random()), plan, traffic);
  frames_after_abort(bench, geometry, scene, traffic);
}

// SHORT EXPOSURE BEYOND THE STAGGER DEPTH
// D2 is 16, the largest the specification allows, and exposure 2 arrives
// one line later than that. The aligner raises LINE_ORDER at the period
// where exposure 2 line 0 is due, the frame aborts, and the frames after it
// start without history.
void short_beyond_stagger(Bench& bench) {
  cases::Geometry geometry{256, 48, 8, 16, bench.random().range(0, 3)};
  cases::SceneSettings scene;
  Traffic traffic = busy_traffic();
  bring_up(bench, corner_config(geometry, scene), traffic);
  run_history(bench, geometry, scene, traffic, 2);

  FaultPlan plan;
  plan.kind = StreamFault::kStaggerBeyond;
  plan.amount = 1;
  ExpectedFault fault =
      fault_and_settle(bench, geometry, render(geometry.width, geometry.height, scene, {}, bench.random()), plan, traffic);
  bench.check(fault.cause == da::kCauseLineOrder && fault.exposure == 2 && fault.line == 0,
              "test error: the late exposure 2 is not expected as LINE_ORDER at its line 0");
  frames_after_abort(bench, geometry, scene, traffic);
}

// FLAGGED REFERENCE TILES AT THE FRAME EDGES
// Fallback tiles in the four corners and on the left and right edges of
// the middle row, by error responses and by broken words. Every pixel of
// such a tile takes weight zero and is written with history 1, and each
// tile counts once.
void flagged_tile_edges(Bench& bench) {
  cases::Geometry geometry{256, 48, 0, 4, bench.random().range(0, 3)};
  cases::SceneSettings scene;
  Traffic traffic = busy_traffic();
  bring_up(bench, corner_config(geometry, scene), traffic);
  Random still(bench.args().seed);
  const int last_tile = geometry.width / 16 - 1;
  const int last_row = geometry.height - 1;
  for (int index = 0; index < 3; index++) {
    bench.run_frame(render(geometry.width, geometry.height, scene, {}, still, 1), geometry.d1, geometry.d2,
                    traffic.gaps);
  }
  expect_counters(bench);

  da::Injection injection;
  injection.ref_read.push_back({0, 0, RESP_SLVERR});
  injection.ref_read.push_back({last_row, last_tile, RESP_DECERR});
  injection.ref_read.push_back({geometry.height / 2, last_tile, RESP_SLVERR});
  // Two flips in the head code break a word, as in the reference word layout
  injection.ref_dram.push_back({0, 0, 16 * last_tile + 15, 0x5, 0});
  injection.ref_dram.push_back({0, last_row, 0, 0x5, 0});
  injection.ref_dram.push_back({0, geometry.height / 2, 7, 0x5, 0});
  injection.ref_dram.push_back({0, 1, 16 * last_tile + 3, 0x5, 0});
  const std::pair<int, int> tiles[] = {{0, 0},
                                       {last_row, last_tile},
                                       {geometry.height / 2, last_tile},
                                       {0, last_tile},
                                       {last_row, 0},
                                       {geometry.height / 2, 0},
                                       {1, last_tile}};

  uint32_t fallback_before = bench.counter(reg::kCounterRefFallback);
  uint32_t errors_before = bench.counter(reg::kCounterRefReadError);
  da::FrameResult expected = bench.run_frame(render(geometry.width, geometry.height, scene, {}, still, 1),
                                             geometry.d1, geometry.d2, traffic.gaps, true, injection);
  expect_counters(bench);
  bench.check(expected.uses_reference, "test error: the model has no history");

  int tiles_per_row = geometry.width / 16;
  int restart = bench.restarted_history(expected);
  long kept = 0, blended = 0;
  for (const auto& [row, tile] : tiles) {
    bench.check(expected.tile_fallback[static_cast<size_t>(row) * tiles_per_row + tile] != 0,
                "test error: tile " + std::to_string(tile) + " of row " + std::to_string(row) + " did not fall back");
    for (int x = 16 * tile; x < 16 * tile + 16; x++) {
      blended += expected.tnr_weight[static_cast<size_t>(row) * geometry.width + x] != 0;
      kept += bench.written_history(expected, x, row) != restart;
    }
  }
  uint32_t fallback = bench.counter(reg::kCounterRefFallback) - fallback_before;
  uint32_t errors = bench.counter(reg::kCounterRefReadError) - errors_before;
  bench.report("fallback_tiles", fallback);
  bench.report("read_error_tiles", errors);
  bench.check(blended == 0, "test error: the model blends " + std::to_string(blended) + " pixels of fallback tiles");
  bench.check(kept == 0, std::to_string(kept) + " pixels of fallback tiles written with history other than " +
                             std::to_string(restart));
  bench.check(fallback == 7, "CNT_REF_FALLBACK grew by " + std::to_string(fallback) + ", 7 tiles fell back");
  bench.check(errors == 3, "CNT_REF_READ_ERROR grew by " + std::to_string(errors) + ", 3 tiles had error responses");

  // Pixels next to the tiles still blend in the model
  long neighbours = 0;
  for (int x : {16, geometry.width - 17}) {
    for (int y : {0, 1, last_row}) neighbours += expected.tnr_weight[static_cast<size_t>(y) * geometry.width + x] > 0;
  }
  bench.report("neighbours_blending", static_cast<double>(neighbours));
  bench.check(neighbours > 0, "test error: no neighbour of a fallback tile blends");
  bench.clear_errors();

  bench.run_frame(render(geometry.width, geometry.height, scene, {}, still, 1), geometry.d1, geometry.d2,
                  traffic.gaps);
  expect_counters(bench);
}

Registrar corner_tests([] {
  add_test("corner_long_saturated_short_zero", long_saturated_short_zero);
  add_test("corner_ghost_across_stagger", ghost_across_stagger);
  add_test("corner_abort_no_history", abort_without_history);
  add_test("corner_short_beyond_stagger", short_beyond_stagger);
  add_test("corner_flagged_tile_edges", flagged_tile_edges);
});

}  // namespace

}  // namespace tb
