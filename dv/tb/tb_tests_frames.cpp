#include <algorithm>
#include <cstdio>

#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

void bring_up(Bench& bench, const da::Config& config, const Traffic& traffic) {
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);
}

void load_random_tables(Bench& bench, const da::Config& config) {
  double ratio2 = (config.word[cases::kMergeRatio] >> 16) / 256.0;
  bench.load_table(da::kTableLsc, cases::random_lsc_table(bench.random()));
  bench.load_table(da::kTableGhost, cases::random_ghost_table(bench.random(), ratio2));
  bench.load_table(da::kTableSdn, cases::random_sdn_table(bench.random()));
  bench.load_table(da::kTableTone, cases::random_tone_table(bench.random()));
}

// Reset settings, one frame, every channel under backpressure.
void basic_frame(Bench& bench, cases::Geometry geometry) {
  da::Config config = cases::basic_config(geometry, 0x0000400000ull, 0x0000800000ull);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
  bench.wait_idle(20000);
  bench.expect_state();
}

// Every feature on with random settings and tables.
void random_frame(Bench& bench, cases::Geometry geometry, bool shading = true) {
  da::Config config = cases::random_config(geometry, bench.random());
  if (!shading) config.word[cases::kLsc] &= 0x7fffffffu;
  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  load_random_tables(bench, config);
  bench.commit();
  bench.enable(true);
  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
  bench.wait_idle(20000);
  bench.expect_state();
}

const char* const kCfaNames[4] = {"rggb", "grbg", "gbrg", "bggr"};

Registrar frames([] {
  for (int cfa = 0; cfa < 4; cfa++) {
    add_test(std::string("frame_64x16_") + kCfaNames[cfa], [cfa](Bench& bench) {
      basic_frame(bench, {64, 16, 0, 0, cfa});
    });
    add_test(std::string("frame_128x32_random_") + kCfaNames[cfa], [cfa](Bench& bench) {
      int d2 = bench.random().range(0, 16);
      int d1 = bench.random().range(0, d2);
      random_frame(bench, {128, 32, d1, d2, cfa});
    });
  }

  const cases::Geometry sizes[] = {
      {80, 18, 1, 3, 0}, {96, 24, 4, 4, 1}, {192, 16, 0, 16, 2}, {64, 64, 16, 16, 3}, {256, 34, 5, 9, 0}};
  for (const cases::Geometry& geometry : sizes) {
    std::string name = "frame_" + std::to_string(geometry.width) + "x" + std::to_string(geometry.height);
    add_test(name, [geometry](Bench& bench) { random_frame(bench, geometry); });
  }

  for (int seed = 1; seed <= 4; seed++) {
    add_test("frame_random_config_" + std::to_string(seed), [](Bench& bench) {
      int width = 64 + 16 * bench.random().range(0, 8);
      int height = 16 + 2 * bench.random().range(0, 12);
      int d2 = bench.random().range(0, 16);
      int d1 = bench.random().range(0, d2);
      random_frame(bench, {width, height, d1, d2, bench.random().range(0, 3)});
    });
  }

  // One hot pixel in a flat frame: exactly one replacement is counted.
  add_test("dpc_single_defect", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 0, 0, 0};
    da::Config config = cases::basic_config(geometry, 0x4000, 0x8000);
    config.word[cases::kDpc] = 0x80000000u | 200;
    bring_up(bench, config, busy_traffic());
    da::RawFrame frame;
    frame.width = geometry.width;
    frame.height = geometry.height;
    const uint16_t flat[3] = {400, 100, 25};
    for (int exposure = 0; exposure < 3; exposure++) {
      frame.raw[exposure].assign(static_cast<size_t>(geometry.width) * geometry.height, flat[exposure]);
    }
    frame.raw[1][6 * geometry.width + 20] = 3000;
    bench.run_frame(frame, geometry.d1, geometry.d2, {});
    bench.wait_idle(20000);
    bench.report("dpc_replaced", bench.counter(reg::kCounterDpcReplaced));
    bench.expect_state();
  });

  // Defective-pixel correction on a noisy frame: output and replacement count.
  add_test("dpc_random_frame", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 0, 0, 0};
    da::Config config = cases::basic_config(geometry, 0x4000, 0x8000);
    config.word[cases::kDpc] = 0x80000000u | 300;
    bring_up(bench, config, busy_traffic());
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(frame, geometry.d1, geometry.d2, {});
    bench.wait_idle(20000);
    bench.report("dpc_replaced", bench.counter(reg::kCounterDpcReplaced));
    bench.report("dpc_replaced_model", bench.model().counter(da::kCntDpcReplaced));
    bench.expect_state();
  });

  // Replacement count of a frame that follows a stop and restart.
  add_test("dpc_after_restart", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 0, 0, 0};
    da::Config config = cases::basic_config(geometry, 0x4000, 0x8000);
    config.word[cases::kDpc] = 0x80000000u | 300;
    bring_up(bench, config, busy_traffic());
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(frame, geometry.d1, geometry.d2, {});
    bench.wait_idle(20000);
    bench.expect_state();
    bench.enable(false);
    bench.wait_idle(20000);
    bench.model().abort_complete();
    bench.enable(true);
    bench.expect_state();
    frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(frame, geometry.d1, geometry.d2, {});
    bench.wait_idle(20000);
    bench.report("dpc_replaced", bench.counter(reg::kCounterDpcReplaced));
    bench.report("dpc_replaced_model", bench.model().counter(da::kCntDpcReplaced));
    bench.expect_state();
  });

  // Lens shading on 64 x 64 cells with one node raised by one step: the column
  // interpolation must stay exact until the single rounding of the gain.
  add_test("lsc_gain_rounding", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 0, 0, 0};
    da::Config config = cases::basic_config(geometry, 0x4000, 0x8000);
    config.word[cases::kLsc] = 0x80000606u;
    bench.power_up();
    bench.apply_traffic(busy_traffic());
    bench.load_config(config);
    std::vector<uint16_t> table(4 * 17 * 17, 0x400);
    for (int channel = 0; channel < 4; channel++) table[289 * channel + 17] = 0x401;
    bench.load_table(da::kTableLsc, table);
    bench.commit();
    bench.enable(true);
    da::RawFrame frame;
    frame.width = geometry.width;
    frame.height = geometry.height;
    for (int exposure = 0; exposure < 3; exposure++) {
      frame.raw[exposure].assign(static_cast<size_t>(geometry.width) * geometry.height, 1000);
    }
    bench.run_frame(frame, geometry.d1, geometry.d2, {});
    bench.wait_idle(20000);
    bench.expect_state();
  });

  // The same with lens shading off, so that a shading difference cannot hide the later units.
  for (int seed = 1; seed <= 3; seed++) {
    add_test("frame_random_no_lsc_" + std::to_string(seed), [](Bench& bench) {
      int width = 64 + 16 * bench.random().range(0, 8);
      int height = 16 + 2 * bench.random().range(0, 12);
      int d2 = bench.random().range(0, 16);
      int d1 = bench.random().range(0, d2);
      random_frame(bench, {width, height, d1, d2, bench.random().range(0, 3)}, false);
    });
  }

  // Line gaps below a programmed GAP_LIMIT raise nothing.
  add_test("frame_line_gaps", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 2, 6, 1};
    da::Config config = cases::basic_config(geometry, 0x1000, 0x20000);
    config.word[cases::kGapLimit] = 48;
    Traffic traffic = busy_traffic();
    traffic.gaps.mode = GapMode::kLines;
    traffic.gaps.max_gap = 40;
    bring_up(bench, config, traffic);
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
  });

  // Three frames back to back: each merged frame matches, and DRAM holds the last.
  add_test("frame_back_to_back", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 3, 7, 2};
    da::Config config = cases::random_config(geometry, bench.random());
    Traffic traffic = busy_traffic();
    bench.power_up();
    bench.apply_traffic(traffic);
    bench.load_config(config);
    load_random_tables(bench, config);
    bench.commit();
    bench.enable(true);
    std::vector<da::FrameResult> expected;
    for (int index = 0; index < 3; index++) {
      da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
      expected.push_back(bench.model().run_frame(frame));
      bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    }
    bench.wait_counter(reg::kCounterFrameDone, 3, 400000);
    bench.wait_bus_quiet(10000);
    for (int index = 0; index < 3; index++) bench.compare_merge(expected[index], index);
    bench.compare_memory(expected[2]);
    bench.wait_idle(20000);
    bench.expect_state();
  });

  // A third frame start waits while two frames are in flight.
  add_test("frames_in_flight", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 0, 2, 0};
    da::Config config = cases::basic_config(geometry, 0x40000, 0x80000);
    Traffic traffic = quiet_traffic();
    bring_up(bench, config, traffic);
    bench.long_hold(true);
    bench.env().out_write.settings().w_hold = true;
    std::vector<da::FrameResult> expected;
    for (int index = 0; index < 3; index++) {
      da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
      expected.push_back(bench.model().run_frame(frame));
      bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    }
    uint32_t most = 0;
    for (int poll = 0; poll < 300; poll++) {
      uint32_t in_flight = (bench.status() & reg::kStatusInFlightMask) >> reg::kStatusInFlightShift;
      most = std::max(most, in_flight);
      bench.check(in_flight <= 2, "STATUS shows more than two frames in flight");
      bench.env().step(100);
    }
    bench.report("most_in_flight", most);
    bench.check(most == 2, "two frames never were in flight while the writes were held");
    bench.check(bench.env().stream.traffic(2).started == false,
                "the third frame start was taken while two frames were in flight");
    bench.env().out_write.settings().w_hold = false;
    bench.long_hold(false);
    bench.wait_counter(reg::kCounterFrameDone, 3, 400000);
    bench.wait_bus_quiet(10000);
    for (int index = 0; index < 3; index++) bench.compare_merge(expected[index], index);
    bench.compare_memory(expected[2]);
    bench.wait_idle(20000);
    bench.expect_state();
  });

  // The slave holds AWREADY until it has seen WVALID.
  add_test("aw_waits_for_w", [](Bench& bench) {
    cases::Geometry geometry{128, 16, 1, 2, 3};
    da::Config config = cases::basic_config(geometry, 0x7ffff000ull, 0x10000000ull);
    Traffic traffic = busy_traffic();
    bench.power_up();
    bench.apply_traffic(traffic);
    bench.env().out_write.settings().aw_waits_for_w = true;
    bench.load_config(config);
    bench.commit();
    bench.enable(true);
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
  });

  // With the temporal denoiser disabled the reference master issues nothing.
  add_test("ref_port_idle", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 0, 0, 0};
    da::Config config = cases::basic_config(geometry, 0x2000, 0x6000);
    bring_up(bench, config, busy_traffic());
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(frame, geometry.d1, geometry.d2, {});
    bench.check(bench.env().ref_read.ar_issued() == 0 && bench.env().ref_write.aw_issued() == 0,
                "the reference master issued a request");
  });
});

// THROUGHPUT
void throughput(Bench& bench, int d1) {
  cases::Geometry geometry{3840, 64, d1, 16, 0};
  da::Config config = cases::basic_config(geometry, 0x100000000ull, 0x200000000ull);
  Traffic traffic = quiet_traffic();
  traffic.w_stall = 0.25;
  traffic.read_latency = 256;
  traffic.write_latency = 64;
  bring_up(bench, config, traffic);
  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  int frame_id = bench.env().stream.last_frame_id() + 1;
  bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
  const FrameTraffic& stream = bench.env().stream.traffic(frame_id);
  bench.report("tready_low_cycles", static_cast<double>(stream.ready_low));
  bench.report("frame_cycles", static_cast<double>(stream.last_cycle - stream.first_cycle + 1));
  bench.check(stream.ready_low == 0, "s_axis_tready was low for " + std::to_string(stream.ready_low) +
                                         " cycles during the frame");
}

Registrar throughput_tests([] {
  for (int d1 : {0, 8, 16}) {
    add_test("throughput_d1_" + std::to_string(d1), [d1](Bench& bench) { throughput(bench, d1); }, 4'000'000);
  }
});

}  // namespace

}  // namespace tb
