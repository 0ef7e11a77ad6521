#include <algorithm>
#include <cstdio>

#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

constexpr uint64_t kYBase = 0x0012340000ull;
constexpr uint64_t kUvBase = 0x0012380000ull;
constexpr double kPsnrLimit = 48.0;

uint32_t grid_word(int cw, int ch) { return static_cast<uint32_t>(cw | (ch << 8)); }

// Scene settings with the local stage and curve on
da::Config tone_config(const cases::Geometry& geometry, uint32_t grid, bool local = true) {
  da::Config config = cases::scene_config(geometry, cases::SceneSettings{});
  cases::set_bases(config, kYBase, kUvBase, 2 * static_cast<uint32_t>(geometry.width),
                   2 * static_cast<uint32_t>(geometry.width));
  config.word[reg::kToneCtrl] = local ? 3u : 1u;
  config.word[reg::kToneGrid] = grid;
  return config;
}

void bring_up(Bench& bench, const da::Config& config, const Traffic& traffic) {
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);
}

da::RawFrame scene(Bench& bench, int width, int height) {
  return cases::hdr_scene(width, height, cases::SceneSettings{}, bench.random());
}

// New settings for the next frame, taken by its start
void change(Bench& bench, std::initializer_list<std::pair<int, uint32_t>> words) {
  for (const auto& [word, value] : words) bench.write(reg::shadow(word), value);
  bench.commit();
}

// Runs a frame and checks that the model used the grid the test means
da::FrameResult frame_with(Bench& bench, const da::RawFrame& frame, bool ltm_active, const Traffic& traffic,
                           int d1 = 0, int d2 = 0) {
  da::FrameResult expected = bench.run_frame(frame, d1, d2, traffic.gaps);
  bench.check(expected.ltm_active == ltm_active,
              std::string("test error: the model ") + (expected.ltm_active ? "uses" : "does not use") +
                  " the zone gains of the previous frame");
  bench.report("frame" + std::to_string(bench.model().result_frame()) + "_ltm_active", expected.ltm_active);
  return expected;
}

// A frame cut short by a stream fault. Its results must not become visible.
void aborted_frame(Bench& bench, const da::RawFrame& frame, int d1 = 0, int d2 = 0) {
  FaultPlan plan;
  plan.kind = StreamFault::kShortLine;
  plan.exposure = bench.random().range(0, 2);
  plan.line = frame.height / 2;
  plan.amount = 3;
  bench.env().stream.clear_fault();
  ExpectedFault expected = bench.env().stream.push_frame(frame, d1, d2, {}, plan);
  bench.check(expected.valid, "test error: the planned fault has no expected cause");
  bench.model().frame_start();
  bench.model().fault(expected.cause, expected.exposure, expected.line);
  bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(10000);
  bench.expect_state_after_abort();
  bench.clear_errors();
  bench.compare_statistics(bench.model().result_stats(), "the frame before an aborted one");
}

// Frame start, pixels and done in the model, the frame queued on the stream.
// The caller waits for the done event.
struct Pending {
  da::FrameResult expected;
  uint32_t done_before = 0;
  size_t capture = 0;
  size_t fe_capture = 0;
  int frame_id = 0;
};

Pending queue_frame(Bench& bench, const da::RawFrame& frame, int d1, int d2, const GapSettings& gaps) {
  Pending pending;
  pending.done_before = bench.model().counter(da::kCntFrameDone);
  pending.capture = bench.env().merge_frames().size();
  pending.fe_capture = bench.env().fe_frames().size();
  da::Stamp stamp;
  if (!bench.model().frame_start(&stamp)) bench.env().fail("test error: the model does not accept the frame start");
  pending.expected = bench.model().process(stamp, frame);
  bench.model().frame_passed_last_unit();
  bench.model().frame_done();
  bench.env().out_memory.clear();
  pending.frame_id = bench.env().stream.last_frame_id() + 1;
  bench.env().stream.push_frame(frame, d1, d2, gaps, {}, pending.frame_id);
  return pending;
}

void finish_frame(Bench& bench, const Pending& pending, uint64_t limit) {
  bench.wait_counter(reg::kCounterFrameDone, pending.done_before + 1, limit);
  bench.wait_bus_quiet(10000);
  bench.compare_merge(pending.expected, pending.capture, pending.fe_capture);
  bench.compare_memory(pending.expected);
  bench.compare_results();
}

// SEQUENCES
// Content and settings change between frames, with aborted frames between.
void stats_sequence(Bench& bench) {
  cases::Geometry geometry{128, 32, 1, 3, 0};
  Traffic traffic = busy_traffic();
  bring_up(bench, tone_config(geometry, grid_word(0, 0)), traffic);
  bench.set_statistics_check(true);
  int d1 = geometry.d1, d2 = geometry.d2;

  frame_with(bench, scene(bench, 128, 32), false, traffic, d1, d2);
  frame_with(bench, scene(bench, 128, 32), true, traffic, d1, d2);
  change(bench, {{reg::kLtmTarget, 300}, {reg::kLtmLimit, 100u | (700u << 16)}});
  frame_with(bench, cases::random_frame(128, 32, bench.random()), true, traffic, d1, d2);
  change(bench, {{reg::kStatsAwb, 400}});
  frame_with(bench, scene(bench, 128, 32), true, traffic, d1, d2);
  aborted_frame(bench, scene(bench, 128, 32), d1, d2);
  frame_with(bench, scene(bench, 128, 32), false, traffic, d1, d2);
  change(bench, {{reg::kToneGrid, grid_word(1, 0)}, {reg::kLtmTarget, 2000}});
  frame_with(bench, scene(bench, 128, 32), false, traffic, d1, d2);
  frame_with(bench, scene(bench, 128, 32), true, traffic, d1, d2);

  // Frame size and grid change together, two aborts in a row
  geometry = {96, 48, 1, 3, 0};
  da::Config config = tone_config(geometry, grid_word(0, 1));
  change(bench, {{cases::kFrameSize, config.word[cases::kFrameSize]},
                 {cases::kStride, config.word[cases::kStride]},
                 {reg::kToneGrid, config.word[reg::kToneGrid]},
                 {reg::kStatsAwb, 65535},
                 {reg::kLtmLimit, 0u | (4095u << 16)}});
  frame_with(bench, scene(bench, 96, 48), false, traffic, d1, d2);
  aborted_frame(bench, scene(bench, 96, 48), d1, d2);
  aborted_frame(bench, cases::random_frame(96, 48, bench.random()), d1, d2);
  frame_with(bench, scene(bench, 96, 48), false, traffic, d1, d2);
  change(bench, {{reg::kStatsAwb, 1}, {reg::kLtmTarget, 4095}});
  frame_with(bench, scene(bench, 96, 48), true, traffic, d1, d2);
  frame_with(bench, cases::random_frame(96, 48, bench.random()), true, traffic, d1, d2);
  bench.wait_idle(20000);
  bench.expect_state();
}

// LOCAL TONE MAPPING
void ltm_grid(Bench& bench, int width, int height, int cw, int ch) {
  cases::Geometry geometry{width, height, 2, 5, 1};
  Traffic traffic = busy_traffic();
  bring_up(bench, tone_config(geometry, grid_word(cw, ch)), traffic);
  bench.set_statistics_check(true);
  da::FrameResult first = frame_with(bench, scene(bench, width, height), false, traffic, 2, 5);
  int low = 4095, high = 0;
  for (int zone = 0; zone < da::kZones; zone++) {
    if (!first.stats.zone(zone, da::kZonePixels)) continue;
    low = std::min<int>(low, first.zone_gain[zone]);
    high = std::max<int>(high, first.zone_gain[zone]);
  }
  bench.report("zone_gain_min", low);
  bench.report("zone_gain_max", high);
  frame_with(bench, scene(bench, width, height), true, traffic, 2, 5);
  frame_with(bench, scene(bench, width, height), true, traffic, 2, 5);
  bench.wait_idle(20000);
  bench.expect_state();
}

// YUV against the double model with the local stage on
void ltm_psnr(Bench& bench) {
  cases::Geometry geometry{256, 64, 2, 6, 0};
  Traffic traffic = busy_traffic();
  bring_up(bench, tone_config(geometry, grid_word(1, 0)), traffic);
  double worst = 1e9;
  for (int index = 0; index < 3; index++) {
    da::RawFrame frame = scene(bench, 256, 64);
    da::FrameResult expected = frame_with(bench, frame, index > 0, traffic, 2, 6);
    da::DoubleResult reference = bench.model().run_double(expected, frame);
    double psnr[3] = {da::psnr10(reference.y, bench.dut_plane(expected, true, 0)),
                      da::psnr10(reference.u, bench.dut_plane(expected, false, 0)),
                      da::psnr10(reference.v, bench.dut_plane(expected, false, 1))};
    const char* const names[3] = {"y", "u", "v"};
    for (int plane = 0; plane < 3; plane++) {
      bench.report("frame" + std::to_string(index) + "_psnr_" + names[plane] + "_db", psnr[plane]);
      if (expected.ltm_active) worst = std::min(worst, psnr[plane]);
    }
  }
  bench.report("worst_psnr_db", worst);
  bench.check(worst >= kPsnrLimit, "PSNR " + std::to_string(worst) + " dB with local tone mapping, below " +
                                       std::to_string(kPsnrLimit));
}

// Local gains under output backpressure or a long AWREADY stall
void ltm_backpressure(Bench& bench, bool aw_stall) {
  cases::Geometry geometry{128, 32, 0, 4, 2};
  Traffic traffic = quiet_traffic();
  traffic.w_stall = 0.25;
  bring_up(bench, tone_config(geometry, grid_word(0, 0)), traffic);
  // The stall is longer than the bus timeout's reset value, so the watch is off
  if (aw_stall) bench.write(DA_ISP_BUS_TIMEOUT, 0);
  frame_with(bench, scene(bench, 128, 32), false, traffic, 0, 4);

  if (aw_stall) {
    bench.env().out_write.settings().aw_hold = true;
    Pending pending = queue_frame(bench, scene(bench, 128, 32), 0, 4, traffic.gaps);
    bench.check(pending.expected.ltm_active, "test error: the stalled frame runs on unity gains");
    bench.env().step(50000);
    bench.check(bench.counter(reg::kCounterFrameDone) == pending.done_before,
                "a frame completed while AWREADY was held low");
    bench.check((bench.env().read(reg::kErrStatus) & reg::kCauseFatalMask) == 0, "a fatal fault during the AWREADY stall");
    bench.env().out_write.settings().aw_hold = false;
    finish_frame(bench, pending, 400000);
  } else {
    frame_with(bench, scene(bench, 128, 32), true, traffic, 0, 4);
  }
  frame_with(bench, scene(bench, 128, 32), true, traffic, 0, 4);
  bench.wait_idle(20000);
  bench.expect_state();
}

// A frame of another size runs on unity gains, and the next one on its gains
void ltm_size_change(Bench& bench) {
  Traffic traffic = busy_traffic();
  cases::Geometry wide{128, 32, 1, 2, 3};
  cases::Geometry narrow{64, 32, 1, 2, 3};
  da::Config config = tone_config(wide, grid_word(0, 0));
  da::Config other = tone_config(narrow, grid_word(0, 0));
  bring_up(bench, config, traffic);
  bench.set_statistics_check(true);
  frame_with(bench, scene(bench, 128, 32), false, traffic, 1, 2);
  frame_with(bench, scene(bench, 128, 32), true, traffic, 1, 2);
  change(bench, {{cases::kFrameSize, other.word[cases::kFrameSize]}, {cases::kStride, other.word[cases::kStride]}});
  frame_with(bench, scene(bench, 64, 32), false, traffic, 1, 2);
  frame_with(bench, scene(bench, 64, 32), true, traffic, 1, 2);
  change(bench, {{cases::kFrameSize, config.word[cases::kFrameSize]}, {cases::kStride, config.word[cases::kStride]}});
  frame_with(bench, scene(bench, 128, 32), false, traffic, 1, 2);
  change(bench, {{reg::kToneCtrl, 1}});
  frame_with(bench, scene(bench, 128, 32), false, traffic, 1, 2);
  change(bench, {{reg::kToneCtrl, 3}});
  frame_with(bench, scene(bench, 128, 32), true, traffic, 1, 2);
  bench.wait_idle(20000);
  bench.expect_state();
}

// STATISTICS EDGES
// Flat rows put whole lines, and both pixels of every beat, in one bin
void histogram_runs(Bench& bench) {
  cases::Geometry geometry{128, 32, 0, 0, 0};
  da::Config config = cases::basic_config(geometry, kYBase, kUvBase);
  config.word[cases::kMergeRatio] = 0x0100u | (0x1000u << 16);
  config.word[reg::kToneCtrl] = 3;
  config.word[reg::kToneGrid] = grid_word(0, 0);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  bench.set_statistics_check(true);

  da::RawFrame frame;
  frame.width = geometry.width;
  frame.height = geometry.height;
  for (auto& plane : frame.raw) plane.assign(static_cast<size_t>(geometry.width) * geometry.height, 1000);
  frame_with(bench, frame, false, traffic);

  // Bands of eight rows on bin edges, then single rows
  const uint16_t levels[] = {31, 32, 63, 64, 4000, 0};
  for (int y = 0; y < geometry.height; y++) {
    uint16_t level = y < 24 ? levels[y / 8] : levels[3 + (y & 1)];
    for (int x = 0; x < geometry.width; x++) {
      size_t index = static_cast<size_t>(y) * geometry.width + x;
      frame.raw[0][index] = level;
      frame.raw[1][index] = level;
      frame.raw[2][index] = level;
    }
  }
  frame_with(bench, frame, true, traffic);

  // Short-exposure highlights high in the histogram, in runs of whole lines
  for (int y = 0; y < geometry.height; y++) {
    uint16_t level = static_cast<uint16_t>(y < 16 ? 4095 : 100 + 7 * y);
    for (int x = 0; x < geometry.width; x++) {
      size_t index = static_cast<size_t>(y) * geometry.width + x;
      frame.raw[0][index] = 4095;
      frame.raw[1][index] = 4095;
      frame.raw[2][index] = y < 16 ? static_cast<uint16_t>(3000 + 60 * y) : level;
    }
  }
  da::FrameResult expected = frame_with(bench, frame, true, traffic);
  int bins = 0;
  for (uint32_t count : expected.stats.hist) bins += count != 0;
  bench.report("bins_used", bins);
  bench.wait_idle(20000);
  bench.expect_state();
}

// RSUM, GSUM, BSUM, YSUM, AWB_COUNT and PIXELS at their largest values: every
// pixel at 65534 units, just below the AWB level 65535, over a 256 x 256 zone.
void zone_sums_max(Bench& bench) {
  cases::Geometry geometry{256, 256, 0, 0, 0};
  da::Config config = cases::basic_config(geometry, kYBase, kUvBase);
  config.word[cases::kMergeRatio] = 0x0100u | (0x1000u << 16);
  config.word[cases::kCcmOff0] = 30u | (30u << 16);
  config.word[cases::kCcmOff1] = 30u;
  config.word[reg::kToneCtrl] = 3;
  config.word[reg::kToneGrid] = grid_word(3, 3);
  config.word[reg::kStatsAwb] = 65535;
  Traffic traffic = quiet_traffic();
  bring_up(bench, config, traffic);
  bench.set_statistics_check(true);

  da::RawFrame frame;
  frame.width = geometry.width;
  frame.height = geometry.height;
  frame.raw[0].assign(static_cast<size_t>(geometry.width) * geometry.height, 4095);
  frame.raw[1] = frame.raw[0];
  frame.raw[2].assign(frame.raw[0].size(), 4094);
  da::FrameResult expected = frame_with(bench, frame, false, traffic);
  bench.check(expected.stats.zone(0, da::kZoneAwbCount) == 65536 &&
                  expected.stats.zone(0, da::kZoneRsum) == 65534u * 65536u &&
                  expected.stats.zone(0, da::kZoneYsum) == 65534u * 65536u,
              "test error: the zone does not reach the largest sums");
  bench.report("zone0_ysum", expected.stats.zone(0, da::kZoneYsum));
  bench.report("zone0_gain", expected.stats.zone(0, da::kZoneGain));

  // The same frame on those gains, and a frame on a grid of 4 x 4 zones of 64 x 64
  frame_with(bench, frame, true, traffic);
  change(bench, {{reg::kToneGrid, grid_word(1, 1)}});
  frame_with(bench, frame, false, traffic);
  bench.wait_idle(20000);
  bench.expect_state();
}

// Reads issued from the frame's last input beat on return the frame before,
// up to its frame-done event. The B responses are held back so the frame-end
// store and the wait for frame done last long enough to read through them.
void read_during_store(Bench& bench) {
  cases::Geometry geometry{64, 16, 0, 0, 0};
  Traffic traffic = quiet_traffic();
  bring_up(bench, tone_config(geometry, grid_word(0, 0)), traffic);
  bench.set_statistics_check(true);
  frame_with(bench, scene(bench, 64, 16), false, traffic);

  // The held B responses would otherwise raise a bus timeout
  bench.write(DA_ISP_BUS_TIMEOUT, 0);
  da::FrameStats previous = bench.model().result_stats();
  uint32_t previous_frame = bench.model().result_frame();
  uint32_t previous_crc = bench.model().result_crc_y();
  bench.env().out_write.settings().write_latency = 6000;
  Pending pending = queue_frame(bench, scene(bench, 64, 16), 0, 0, traffic.gaps);
  bench.env().wait_until([&] { return bench.env().stream.traffic(pending.frame_id).finished; }, 200000,
                         "the last input beat");

  long checked = 0;
  long wrong = 0;
  std::string first;
  for (int index = 0; index < da::kHistBins + da::kZones * da::kZoneWords; index++) {
    uint32_t address = index < da::kHistBins ? reg::kHistBase + 4u * static_cast<uint32_t>(index)
                                             : reg::kZonesBase + 4u * static_cast<uint32_t>(index - da::kHistBins);
    uint32_t want = index < da::kHistBins ? previous.hist[index] : previous.zones[index - da::kHistBins];
    uint32_t got = bench.env().read(address);
    uint32_t result_frame = bench.env().read(reg::kResultFrame);
    uint32_t crc = bench.env().read(reg::kCrcY);
    // Once the frame is done the windows move on, and this read may be the first of the new frame
    if (bench.env().read(reg::counter(reg::kCounterFrameDone)) != pending.done_before) break;
    checked++;
    if (got == want && result_frame == previous_frame && crc == previous_crc) continue;
    if (!wrong++) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "window word 0x%04x reads %u (RESULT_FRAME %u, CRC_Y 0x%08x), frame before %u (%u, 0x%08x)",
                    address, got, result_frame, crc, want, previous_frame, previous_crc);
      first = text;
    }
  }
  bench.report("reads_before_frame_done", static_cast<double>(checked));
  bench.check(checked >= 100, "only " + std::to_string(checked) + " reads came before frame done");
  bench.check(!wrong, std::to_string(wrong) + " reads before frame done did not return the frame before; first: " +
                          first);
  finish_frame(bench, pending, 400000);
  bench.wait_idle(20000);
  bench.expect_state();
}

Registrar tone_tests([] {
  add_test("tone_stats_sequence", stats_sequence, 6'000'000);
  struct Grid {
    int width, height, cw, ch;
  };
  const Grid grids[] = {{256, 64, 0, 0}, {256, 64, 1, 0}, {128, 64, 0, 1}, {256, 64, 2, 1}, {256, 64, 3, 3},
                        {160, 48, 0, 0}};
  for (const Grid& grid : grids) {
    std::string name = "tone_ltm_" + std::to_string(grid.width) + "x" + std::to_string(grid.height) + "_zone" +
                       std::to_string(32 << grid.cw) + "x" + std::to_string(32 << grid.ch);
    add_test(name, [grid](Bench& bench) { ltm_grid(bench, grid.width, grid.height, grid.cw, grid.ch); });
  }
  add_test("tone_ltm_psnr", ltm_psnr);
  add_test("tone_ltm_w_backpressure", [](Bench& bench) { ltm_backpressure(bench, false); });
  add_test("tone_ltm_aw_stall", [](Bench& bench) { ltm_backpressure(bench, true); });
  add_test("tone_ltm_size_change", ltm_size_change);
  add_test("tone_hist_runs", histogram_runs);
  add_test("tone_zone_sums_max", zone_sums_max, 6'000'000);
  add_test("tone_stats_read_during_store", read_during_store);
});

}  // namespace

}  // namespace tb
