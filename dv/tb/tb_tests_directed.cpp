#include <algorithm>
#include <cstdio>

#include "dv_ram_dpi.h"
#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

constexpr uint64_t kLineTime = 5760;
constexpr uint64_t kStreamIrqCycles = 8;

void bring_up(Bench& bench, const da::Config& config, const Traffic& traffic) {
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);
}

da::RawFrame blank_frame(int width, int height) {
  da::RawFrame frame;
  frame.width = width;
  frame.height = height;
  for (int exposure = 0; exposure < 3; exposure++) {
    frame.raw[exposure].assign(static_cast<size_t>(width) * height, 0);
  }
  return frame;
}

uint16_t& code(da::RawFrame& frame, int exposure, int row, int col) {
  return frame.raw[exposure][static_cast<size_t>(row) * frame.width + col];
}

uint32_t pair(uint32_t low, uint32_t high) { return (low & 0xffff) | (high << 16); }

void settle_abort(Bench& bench) {
  bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(10000);
  bench.expect_state_after_abort();
}

void check_irq_latency(Bench& bench, uint64_t fault_cycle) {
  bench.env().wait_until([&] { return bench.env().irq_rose(); }, 20000, "irq after the fault");
  uint64_t rise = bench.env().irq_rise_cycle();
  bench.check(rise >= fault_cycle, "irq rose before the faulting beat");
  uint64_t latency = rise - fault_cycle;
  bench.report("irq_latency_cycles", static_cast<double>(latency));
  bench.check(latency <= kLineTime, "irq rose " + std::to_string(latency) + " cycles after the fault");
  bench.check(latency <= kStreamIrqCycles,
              "irq rose " + std::to_string(latency) + " cycles after the faulting beat, more than " +
                  std::to_string(kStreamIrqCycles));
}

// One line of exposure 0 with no frame-start flag, its first beat marked as the fault.
void push_stray_line(StreamSource& stream, int width, Random& random) {
  for (int beat_index = 0; beat_index < width / 2; beat_index++) {
    StreamBeat beat;
    beat.data = pair(random.below(4096), random.below(4096));
    beat.user = 0;
    beat.last = beat_index == width / 2 - 1;
    beat.frame = -1;
    if (beat_index == 0) beat.flags = kBeatFault;
    stream.push_beat(beat);
  }
}

// A frame in the specified line order, no gaps, the frame-start beat held back by first_gap cycles.
void push_frame_late(StreamSource& stream, const da::RawFrame& frame, int d1, int d2, int first_gap, int id) {
  std::vector<LineEntry> lines = line_sequence(frame.height, d1, d2);
  int beats = frame.width / 2;
  for (size_t index = 0; index < lines.size(); index++) {
    const std::vector<uint16_t>& image = frame.raw[lines[index].exposure];
    for (int beat_index = 0; beat_index < beats; beat_index++) {
      size_t pixel = static_cast<size_t>(lines[index].line) * frame.width + 2 * beat_index;
      StreamBeat beat;
      beat.data = pair(image[pixel] & 0xfff, image[pixel + 1] & 0xfff);
      beat.user = static_cast<uint8_t>(lines[index].exposure << 1);
      beat.last = beat_index == beats - 1;
      beat.frame = id;
      if (index == 0 && beat_index == 0) {
        beat.user |= 1;
        beat.flags |= kBeatFirst;
        beat.gap_before = static_cast<uint32_t>(first_gap);
      }
      if (index == lines.size() - 1 && beat_index == beats - 1) beat.flags |= kBeatFinal;
      stream.push_beat(beat);
    }
  }
}

// MERGE
Registrar merge_tests([] {
  add_test("hdr_long_saturated_short_zero", [](Bench& bench) {
    cases::Geometry geometry{128, 32, 2, 5, 0};
    da::Config config = cases::basic_config(geometry, 0x100000, 0x180000);
    for (int word = cases::kBlack + 2; word < cases::kBlack + 6; word++) config.word[word] = pair(64, 64);
    config.word[cases::kWhite01] = pair(3800, 4095);
    config.word[cases::kMergeRatio] = pair(0x0800, 0x4000);
    config.word[cases::kMergeKnee0] = pair(2000, 0x100);
    config.word[cases::kMergeKnee1] = pair(3000, 0x100);
    config.word[cases::kMergeCtrl] = 1;
    Traffic traffic = busy_traffic();
    bring_up(bench, config, traffic);

    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    for (int row = 8; row < 24; row++) {
      for (int col = 32; col < 96; col++) {
        code(frame, 0, row, col) = static_cast<uint16_t>(bench.random().range(3800, 4095));
        code(frame, 1, row, col) = static_cast<uint16_t>(bench.random().range(0, 64));
        code(frame, 2, row, col) = static_cast<uint16_t>(bench.random().range(0, 64));
      }
    }
    size_t capture = bench.env().merge_frames().size();
    bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);

    // Every pixel of the region must leave as a valid zero.
    const MergeCapture& merged = bench.env().merge_frames()[capture];
    for (int row = 8; row < 24; row++) {
      for (int col = 32; col < 96; col++) {
        uint32_t got = merged.samples[static_cast<size_t>(row) * geometry.width + col];
        if (got != 0) {
          char text[128];
          std::snprintf(text, sizeof text, "merged sample (x %d, y %d) is 0x%05x, not a valid zero", col, row, got);
          bench.check(false, text);
        }
      }
    }
    bench.wait_idle(20000);
    bench.expect_state();
  });

  add_test("hdr_ghost_across_stagger", [](Bench& bench) {
    cases::Geometry geometry{128, 32, 4, 12, 1};
    da::Config config = cases::basic_config(geometry, 0x200000, 0x280000);
    config.word[cases::kMergeRatio] = pair(0x0800, 0x4000);
    config.word[cases::kMergeKnee0] = pair(512, 0x200);
    config.word[cases::kMergeKnee1] = pair(64, 0x800);
    config.word[cases::kMergeCtrl] = 1;
    Traffic traffic = busy_traffic();
    bring_up(bench, config, traffic);

    // Background in exact exposure ratios, so only the object can disagree
    da::RawFrame frame = blank_frame(geometry.width, geometry.height);
    for (int row = 0; row < geometry.height; row++) {
      for (int col = 0; col < geometry.width; col++) {
        int shortest = 8 + (col + row) % 16;
        code(frame, 2, row, col) = static_cast<uint16_t>(shortest);
        code(frame, 1, row, col) = static_cast<uint16_t>(8 * shortest);
        code(frame, 0, row, col) = static_cast<uint16_t>(64 * shortest);
      }
    }

    // Object moves right and down from one exposure to the next
    const uint16_t object[3] = {3600, 450, 56};
    for (int exposure = 0; exposure < 3; exposure++) {
      for (int row = 9 + exposure; row < 15 + exposure; row++) {
        for (int col = 20 + 6 * exposure; col < 36 + 6 * exposure; col++) code(frame, exposure, row, col) = object[exposure];
      }
    }
    bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    uint32_t ghosts = bench.counter(reg::kCounterGhost);
    bench.report("ghost_pixels", ghosts);
    bench.report("ghost_pixels_model", bench.model().counter(da::kCntGhost));
    bench.check(ghosts == bench.model().counter(da::kCntGhost), "CNT_GHOST differs from the model");
    bench.check(ghosts > 0, "no pixel took the ghost fallback");
    bench.wait_idle(20000);
    bench.expect_state();
  });
});

// FRONT END
Registrar front_end_tests([] {
  // Gain 0xFFF at the corners and both ratios at 16388 / 256, the largest that
  // keeps ratio times gain within 256.
  add_test("lsc_corner_largest_gain", [](Bench& bench) {
    cases::Geometry geometry{128, 32, 0, 4, 0};
    da::Config config = cases::basic_config(geometry, 0x300000, 0x380000);
    config.word[cases::kLsc] = 0x80000103u;
    config.word[cases::kMergeRatio] = pair(0x4004, 0x4004);
    config.word[cases::kMergeKnee0] = pair(3000, 0x100);
    config.word[cases::kMergeKnee1] = pair(3500, 0x100);
    std::vector<uint16_t> table(4 * 289);
    for (int channel = 0; channel < 4; channel++) {
      for (int j = 0; j < 17; j++) {
        for (int i = 0; i < 17; i++) {
          double dx = (i - 8) / 8.0;
          double dy = (j - 8) / 8.0;
          table[289 * channel + 17 * j + i] = static_cast<uint16_t>(0x400 + (0xfff - 0x400) * (dx * dx + dy * dy) / 2 + 0.5);
        }
      }
    }
    Traffic traffic = busy_traffic();
    bench.power_up();
    bench.apply_traffic(traffic);
    bench.load_config(config);
    bench.load_table(da::kTableLsc, table);
    bench.commit();
    bench.enable(true);

    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    const int corner_rows[2] = {0, geometry.height - 4};
    const int corner_cols[2] = {0, geometry.width - 6};
    for (int row_base : corner_rows) {
      for (int col_base : corner_cols) {
        for (int row = row_base; row < row_base + 4; row++) {
          for (int col = col_base; col < col_base + 6; col++) {
            code(frame, 0, row, col) = static_cast<uint16_t>(row == row_base ? 4094 : 4095);
            code(frame, 1, row, col) = static_cast<uint16_t>(bench.random().range(3800, 4094));
            code(frame, 2, row, col) = static_cast<uint16_t>(bench.random().range(3900, 4094));
          }
          // All three clipped: the pixel takes exposure 2 at the largest gain and ratio
          for (int exposure = 0; exposure < 3; exposure++) code(frame, exposure, row, col_base + 2) = 4095;
        }
      }
    }
    da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    long saturated = 0, largest = 0;
    for (const da::Sample& sample : expected.merged) {
      if (sample.cls == da::kClassSaturated) saturated++;
      if (sample.exponent == 15 && sample.mantissa == 2047) largest++;
    }
    bench.report("saturated_pixels_model", static_cast<double>(saturated));
    bench.report("largest_samples_model", static_cast<double>(largest));
    bench.check(expected.lsc_gain[0] == 0xfffu << 6, "test error: the corner gain is not 0xFFF");
    bench.wait_idle(20000);
    bench.expect_state();
  });

  // Slot 0 holds exposure 0 line 0 of the first frame after reset, because
  // the aligner reserves slot 0 at reset and hands the pool out in order.
  add_test("dpc_flagged_pool_pixel", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 0, 0, 2};
    da::Config config = cases::basic_config(geometry, 0x400000, 0x480000);
    Traffic traffic = busy_traffic();
    bring_up(bench, config, traffic);
    dv_ram_clear();

    const int column = 21;
    const int beat_index = column / 2;
    const int bits[2] = {2 * 3 + 1, 2 * 9 + 1};
    da::Injection injection;
    da::WordFlip flip;
    flip.exposure = 0;
    flip.row = 0;
    flip.col = 2 * beat_index;
    flip.mask = (uint64_t{1} << bits[0]) | (uint64_t{1} << bits[1]);
    injection.pool.push_back(flip);
    int armed = 0;
    for (int bit : bits) armed += dv_ram_inject("u_align.g_slot[0].u_ram", beat_index, bit);
    bench.check(armed == 2, "the pool macro of slot 0 was not found");

    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    size_t capture = bench.env().merge_frames().size();
    size_t fe_capture = bench.env().fe_frames().size();
    da::FrameResult expected = bench.model().run_frame(frame, injection);
    bench.env().out_memory.clear();
    bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    bench.wait_counter(reg::kCounterFrameDone, 1, 400000);
    bench.wait_bus_quiet(10000);

    bench.report("flipped_bits", static_cast<double>(dv_ram_flipped_bits()));
    bench.check(dv_ram_flipped_bits() == 2, "the two armed flips did not both reach a read");
    bench.check(expected.align_flag[0][column] != 0, "test error: the model does not flag the pixel");
    bench.compare_merge(expected, capture, fe_capture);
    bench.compare_memory(expected);
    const int counters[3] = {reg::kCounterAlignUncorrectable, reg::kCounterFeUncorrectable, reg::kCounterDpcReplaced};
    for (int index : counters) {
      uint32_t got = bench.counter(index);
      bench.report(reg::counter_name(index), got);
      bench.check(got == 1, std::string(reg::counter_name(index)) + " is " + std::to_string(got) + ", not 1");
    }
    bench.wait_idle(20000);
    bench.expect_state();
  });
});

// LINE STORES
// Mantissa bit 0 of two same-colour pixels at an edge of one stored row.
// At the left edge word 0 holds columns 0 and 2, and its flips reach the
// rows from two below on (the row directly below reads the flop copy). At
// the right edge the last word holds columns W - 3 and W - 1.
struct EdgeFlip {
  const char* store;
  int input_stage;
  int row;
  bool left;
};

void arm_edge(Bench& bench, const EdgeFlip& edge, int width) {
  const int word_bits[2][2] = {{1, 49}, {25, 73}};  // protected words 0 and 2, or 1 and 3
  int side = edge.left ? 0 : 1;
  int word = edge.left ? 0 : width / 4 - 1;
  bench.env().wait_until([&] { return bench.env().flow_rows(edge.input_stage) >= static_cast<uint64_t>(edge.row + 1); },
                         100000, std::string("row ") + std::to_string(edge.row) + " into " + edge.store);
  bench.env().step(20);
  for (int bit : word_bits[side]) {
    char path[160];
    std::snprintf(path, sizeof path, "%s.u_window.u_line_store.gen_ram[%d].u_ram.gen_macros.gen_row[0].gen_column[%d]",
                  edge.store, edge.row % 4, bit / 32);
    int armed = dv_ram_inject(path, word, bit % 32);
    bench.check(armed == 1, std::string("no single macro matches ") + path);
  }
}

Registrar store_tests([] {
  add_test("store_invalid_at_edge", [](Bench& bench) {
    cases::Geometry geometry{256, 16, 0, 0, bench.random().range(0, 3)};
    da::Config config = cases::basic_config(geometry, 0x500000, 0x580000);
    config.word[cases::kSdnCtrl] = 1;
    bench.power_up();
    bench.apply_traffic(busy_traffic());
    bench.load_config(config);
    bench.load_table(da::kTableSdn, cases::random_sdn_table(bench.random()));
    bench.commit();
    bench.enable(true);
    dv_ram_clear();

    // The sdn store takes tnr rows (stage 7), the demosaic store sdn rows
    // (stage 3). Edges are listed in the order their rows arrive.
    const EdgeFlip edges[4] = {{"u_sdn", 7, 3, false}, {"u_sdn", 7, 6, true}, {"u_demosaic", 3, 8, false},
                               {"u_demosaic", 3, 11, true}};
    da::Injection injection;
    for (const EdgeFlip& edge : edges) {
      std::vector<da::WordFlip>& flips = std::string(edge.store) == "u_sdn" ? injection.sdn_store : injection.dms_store;
      int cols[2] = {edge.left ? 0 : geometry.width - 3, edge.left ? 2 : geometry.width - 1};
      for (int col : cols) {
        da::WordFlip flip;
        flip.row = edge.row;
        flip.col = col;
        flip.mask = 1u << 1;
        flip.from_row = edge.row + 1;
        flips.push_back(flip);
      }
    }
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    size_t capture = bench.env().merge_frames().size();
    da::FrameResult expected = bench.model().run_frame(frame, injection);
    bench.env().out_memory.clear();
    bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, {});

    for (const EdgeFlip& edge : edges) arm_edge(bench, edge, geometry.width);
    bench.wait_counter(reg::kCounterFrameDone, 1, 400000);
    bench.wait_bus_quiet(10000);

    bench.report("flipped_bits", static_cast<double>(dv_ram_flipped_bits()));
    bench.check(dv_ram_flipped_bits() == 8, "not every armed flip reached a read");
    const int counters[6] = {reg::kCounterSdnCorrected, reg::kCounterSdnConcealed, reg::kCounterSdnInvalid,
                             reg::kCounterDmsCorrected, reg::kCounterDmsConcealed, reg::kCounterDmsInvalid};
    for (int index : counters) {
      bench.report(reg::counter_name(index), bench.counter(index));
      bench.report(std::string(reg::counter_name(index)) + "_model",
                   bench.model().counter(static_cast<da::Counter>(index)));
    }
    // Each edge has one invalid and one concealed pixel. The left edge sits in word 0, which
    // the row directly below takes from the flop copy, so it counts at the read after that.
    for (int index : {reg::kCounterSdnConcealed, reg::kCounterSdnInvalid, reg::kCounterDmsConcealed,
                      reg::kCounterDmsInvalid}) {
      uint32_t got = bench.counter(index);
      bench.check(got == 2, std::string(reg::counter_name(index)) + " is " + std::to_string(got) + ", not 2");
    }
    bench.compare_merge(expected, capture);
    bench.compare_memory(expected);
    bench.wait_idle(20000);
    bench.expect_state();
  });
});

// OUTPUT
Registrar output_tests([] {
  // Y rows start 16 bytes lower in each 4 KB page, UV rows 16 bytes higher,
  // so nearly every row crosses a page at a different offset.
  add_test("out_4kb_boundary", [](Bench& bench) {
    cases::Geometry geometry{256, 32, 1, 3, 2};
    const uint64_t y_base = 0x0a12345ff0ull;
    const uint64_t uv_base = 0x0a20000e90ull;
    const uint32_t y_stride = 4080;
    const uint32_t uv_stride = 4112;
    da::Config config = cases::basic_config(geometry, y_base, uv_base);
    cases::set_bases(config, y_base, uv_base, y_stride, uv_stride);
    Traffic traffic = busy_traffic();
    bring_up(bench, config, traffic);

    int crossing_rows = 0;
    for (int row = 0; row < geometry.height; row++) {
      uint64_t start = y_base + static_cast<uint64_t>(row) * y_stride;
      if ((start & 0xfff) + 2 * geometry.width > 0x1000) crossing_rows++;
    }
    for (int row = 0; row < geometry.height / 2; row++) {
      uint64_t start = uv_base + static_cast<uint64_t>(row) * uv_stride;
      if ((start & 0xfff) + 2 * geometry.width > 0x1000) crossing_rows++;
    }
    bench.report("rows_across_4kb", crossing_rows);

    uint64_t bursts_before = bench.env().out_write.bursts().size();
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    int ending_at_page = 0;
    const std::vector<BurstRecord>& bursts = bench.env().out_write.bursts();
    for (size_t index = bursts_before; index < bursts.size(); index++) {
      if (((bursts[index].address + 16ull * bursts[index].beats) & 0xfff) == 0) ending_at_page++;
    }
    bench.report("bursts", static_cast<double>(bursts.size() - bursts_before));
    bench.report("bursts_ending_at_4kb", ending_at_page);
    bench.wait_idle(20000);
    bench.expect_state();
  });
});

// CONFIGURATION
enum class AbortPoint { kEarlyRows, kMidFrame, kAfterInput };

void commit_meets_abort(Bench& bench, AbortPoint point, const cases::Geometry& geometry, uint64_t base) {
  Env& env = bench.env();
  da::Config next = cases::random_config(geometry, bench.random());
  cases::set_bases(next, base, base + 0x40000, 2 * geometry.width, 2 * geometry.width);
  const char* names[3] = {"early rows", "mid-frame", "after the last input line"};
  const char* keys[3] = {"early", "middle", "late"};
  std::string where = names[static_cast<int>(point)];
  std::string key = keys[static_cast<int>(point)];

  uint64_t tone_rows = env.flow_rows(6);
  uint64_t align_rows = env.flow_rows(0);
  uint32_t starts = bench.counter(reg::kCounterFrameStart);
  uint32_t done = bench.counter(reg::kCounterFrameDone);
  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  bench.model().frame_start();
  env.stream.push_frame(frame, geometry.d1, geometry.d2, busy_traffic().gaps);
  bench.wait_counter(reg::kCounterFrameStart, starts + 1, 20000);

  bench.load_config(next);
  bench.commit();
  bench.check((bench.status() & reg::kStatusBusy) != 0, where + ": busy is clear with a commit pending");

  switch (point) {
    case AbortPoint::kEarlyRows:
      env.wait_until([&] { return env.flow_rows(0) >= align_rows + 2; }, 200000, "two merged rows");
      bench.check(env.flow_rows(6) == tone_rows, "test error: a row reached the output writer before the abort");
      break;
    case AbortPoint::kMidFrame:
      env.wait_until([&] { return env.flow_rows(6) >= tone_rows + geometry.height / 2; }, 200000,
                     "half the rows at the output writer");
      break;
    case AbortPoint::kAfterInput:
      env.wait_until([&] { return env.flow_rows(6) >= tone_rows + geometry.height - 2; }, 400000,
                     "all but the last two rows at the output writer");
      break;
  }
  bench.check(bench.counter(reg::kCounterFrameDone) == done, "test error: the frame was done before the abort");
  bench.report(key + "_rows_at_writer", static_cast<double>(env.flow_rows(6) - tone_rows));
  bench.report(key + "_bursts_outstanding", static_cast<double>(env.out_write.outstanding()));
  bench.enable(false);
  settle_abort(bench);

  bench.check((bench.status() & reg::kStatusBusy) != 0, where + ": busy cleared by the abort");
  bench.write_refused(reg::shadow(cases::kDpc), 0x80000123u);
  bench.write_refused(reg::table(da::kTableGhost, 7), 0x77);
  bench.enable(true);

  // The clean frame takes the commit and stays locked until it passes the last unit
  da::RawFrame clean = cases::random_frame(geometry.width, geometry.height, bench.random());
  da::Stamp stamp;
  bench.check(bench.model().frame_start(&stamp), "test error: the model refused the clean frame");
  da::FrameResult expected = bench.model().process(stamp, clean);
  bench.check(expected.y_base == base, "test error: the model did not take the commit");
  size_t capture = env.merge_frames().size();
  size_t fe_capture = env.fe_frames().size();
  env.out_memory.clear();
  env.stream.push_frame(clean, geometry.d1, geometry.d2, busy_traffic().gaps);
  env.step(60);
  bench.write_refused(reg::shadow(cases::kSdnCtrl), 0);
  env.wait_until([&] { return (env.read(reg::kStatus) & reg::kStatusBusy) == 0; }, 200000, "busy to clear");
  bench.check(env.flow_rows(6) > 0, "busy cleared before a row reached the output writer");
  bench.model().frame_passed_last_unit();
  bench.write(reg::shadow(cases::kSdnCtrl), next.word[cases::kSdnCtrl]);
  bench.wait_counter(reg::kCounterFrameDone, done + 1, 400000);
  bench.model().frame_done();
  bench.wait_bus_quiet(10000);
  bench.compare_merge(expected, capture, fe_capture);
  bench.compare_memory(expected);
  bench.wait_idle(20000);
  bench.expect_state();
}

Registrar config_tests([] {
  add_test("commit_meets_abort_each_unit", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 2, 4, 3};
    da::Config first = cases::basic_config(geometry, 0x600000, 0x640000);
    bring_up(bench, first, busy_traffic());
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(frame, geometry.d1, geometry.d2, busy_traffic().gaps);
    bench.wait_idle(20000);
    commit_meets_abort(bench, AbortPoint::kEarlyRows, geometry, 0x700000);
    commit_meets_abort(bench, AbortPoint::kMidFrame, geometry, 0x800000);
    commit_meets_abort(bench, AbortPoint::kAfterInput, geometry, 0x900000);
  });

  // The commit write is placed at offsets -4 to +2 cycles from the handshake
  // of the frame-start beat. Only a write at least one cycle earlier may be
  // taken. A wrong outcome is recorded and the model then follows the block,
  // so the remaining offsets are still measured.
  add_test("commit_in_start_cycle", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 1, 2, 0};
    Env& env = bench.env();
    bring_up(bench, cases::basic_config(geometry, 0xa00000, 0xa40000), quiet_traffic());
    bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                    geometry.d2, {});
    bench.wait_idle(20000);
    ApbResult probe = env.apb(reg::kCtrl, true, reg::kCtrlEnable);
    bench.model().apb_write(reg::kCtrl, reg::kCtrlEnable);
    int waits = static_cast<int>(probe.wait_cycles);
    bool hit[2] = {};
    std::string wrong;

    for (int target = -4; target <= 2; target++) {
      uint64_t base = 0xb00000 + 0x100000ull * static_cast<uint64_t>(target + 4);
      bench.load_config(cases::basic_config(geometry, base, base + 0x40000));
      da::RawFrame first = cases::random_frame(geometry.width, geometry.height, bench.random());
      int id = env.stream.last_frame_id() + 1;
      int lead = target - waits;
      size_t capture = env.merge_frames().size();
      uint32_t done = bench.counter(reg::kCounterFrameDone);
      env.out_memory.clear();

      push_frame_late(env.stream, first, geometry.d1, geometry.d2, lead < 0 ? -lead : 0, id);
      if (lead > 0) env.step(static_cast<uint64_t>(lead));
      ApbResult commit = env.apb(reg::kCtrl, true, reg::kCtrlEnable | reg::kCtrlCommit);
      env.wait_until([&] { return env.stream.traffic(id).started; }, 1000, "the frame-start beat");
      long offset = static_cast<long>(commit.done_cycle) - static_cast<long>(env.stream.traffic(id).first_cycle);
      bench.check(!commit.error, "PSLVERR on the commit write");
      // A commit completed in the cycle of the start beat's transfer is taken by it.
      bool taken = offset <= 0;
      if (offset == -1) hit[0] = true;
      if (offset == 0) hit[1] = true;

      env.step(50);
      uint32_t ctrl = env.read(reg::kCtrl);
      bool block_taken = (ctrl & reg::kCtrlCommit) == 0;
      bench.report("offset_" + std::to_string(offset), block_taken ? "taken" : "not_taken");
      if (block_taken != taken) wrong += " " + std::to_string(offset);

      da::Stamp stamp;
      if (block_taken) bench.model().apb_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlCommit);
      bench.model().frame_start(&stamp);
      if (!block_taken) bench.model().apb_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlCommit);
      da::FrameResult expected = bench.model().process(stamp, first);
      bench.wait_counter(reg::kCounterFrameDone, done + 1, 400000);
      bench.model().frame_passed_last_unit();
      bench.model().frame_done();
      bench.wait_bus_quiet(10000);
      bench.compare_merge(expected, capture);
      bench.compare_memory(expected);

      da::RawFrame second = cases::random_frame(geometry.width, geometry.height, bench.random());
      da::FrameResult next = bench.run_frame(second, geometry.d1, geometry.d2, {});
      bench.check(next.y_base == base, "test error: the second frame does not run on the committed settings");
      bench.wait_idle(20000);
      bench.expect_state();
    }
    bench.check(hit[0] && hit[1], "the commit never landed one cycle before or in the frame-start cycle");
    bench.check(wrong.empty(), "commit taken or left against the rule at offsets (cycles from the frame start):" + wrong);
  });
});

// FAULTS AND REGISTERS
Registrar fault_tests([] {
  // After a finished frame the next beat must carry the frame-start flag.
  // No frame is in flight, so the abort ends no frame.
  add_test("frame_start_missing", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 1, 3, 0};
    Traffic traffic = busy_traffic();
    bring_up(bench, cases::basic_config(geometry, 0xc00000, 0xc40000), traffic);
    bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                    geometry.d2, traffic.gaps);
    bench.wait_idle(20000);

    uint32_t aborts = bench.counter(reg::kCounterFrameAbort);
    bench.env().arm_irq_monitor();
    bench.env().stream.clear_fault();
    push_stray_line(bench.env().stream, geometry.width, bench.random());
    bench.model().fault(da::kCauseFrameStart, 0, 0);
    bench.env().wait_until([&] { return bench.env().stream.fault_seen(); }, 20000, "the stray beat");
    check_irq_latency(bench, bench.env().stream.fault_cycle());
    settle_abort(bench);
    bench.report("frame_aborts", bench.counter(reg::kCounterFrameAbort) - aborts);
    bench.clear_errors();

    bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                    geometry.d2, traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
  });

  // The stray line follows the last beat of a frame still in flight, which then ends in one frame-abort.
  add_test("frame_start_missing_in_flight", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 1, 3, 0};
    Traffic traffic = busy_traffic();
    bring_up(bench, cases::basic_config(geometry, 0xd00000, 0xd40000), traffic);

    bench.env().arm_irq_monitor();
    bench.env().stream.clear_fault();
    bench.env().stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()),
                                  geometry.d1, geometry.d2, {});
    push_stray_line(bench.env().stream, geometry.width, bench.random());
    bench.model().frame_start();
    bench.model().fault(da::kCauseFrameStart, 0, 0);
    bench.env().wait_until([&] { return bench.env().stream.fault_seen(); }, 200000, "the stray beat");
    check_irq_latency(bench, bench.env().stream.fault_cycle());
    settle_abort(bench);
    uint32_t aborts = bench.counter(reg::kCounterFrameAbort);
    bench.report("frame_aborts", aborts);
    bench.check(aborts == 1, "CNT_FRAME_ABORT is " + std::to_string(aborts) + ", not 1");
    bench.clear_errors();

    bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                    geometry.d2, traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
  });

  add_test("counters_clear_on_write", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 1, 2, 0};
    da::Config config = cases::basic_config(geometry, 0xe00000, 0xe40000);
    config.word[cases::kDpc] = 0x80000000u | 100;
    config.word[cases::kMergeRatio] = pair(0x0800, 0x4000);
    config.word[cases::kMergeKnee0] = pair(512, 0x200);
    config.word[cases::kMergeKnee1] = pair(64, 0x800);
    config.word[cases::kMergeCtrl] = 1;
    Traffic traffic = busy_traffic();
    bring_up(bench, config, traffic);
    bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                    geometry.d2, traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
    bench.check(bench.counter(reg::kCounterDpcReplaced) > 0 && bench.counter(reg::kCounterGhost) > 0,
                "test error: the frame raised no DPC or ghost event to clear");

    for (int index = 0; index < reg::kCounters; index++) {
      bench.write(reg::counter(index), 0xa5a5a5a5u);
      uint32_t got = bench.counter(index);
      bench.check(got == 0, std::string(reg::counter_name(index)) + " reads " + std::to_string(got) +
                                " after a write");
    }
    bench.expect_state();

    bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                    geometry.d2, traffic.gaps);
    bench.wait_idle(20000);
    bench.check(bench.counter(reg::kCounterFrameStart) == 1 && bench.counter(reg::kCounterFrameDone) == 1,
                "frame counters do not restart from zero after the clear");
    bench.expect_state();
  });

  add_test("err_status_w1c_rearm", [](Bench& bench) {
    cases::Geometry geometry{64, 32, 2, 5, 0};
    Traffic traffic = busy_traffic();
    bring_up(bench, cases::basic_config(geometry, 0xf00000, 0xf40000), traffic);

    auto faulted_frame = [&](StreamFault kind, int exposure, int line) {
      FaultPlan plan;
      plan.kind = kind;
      plan.exposure = exposure;
      plan.line = line;
      plan.amount = kind == StreamFault::kShortLine ? 2 : 1;
      bench.env().stream.clear_fault();
      da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
      ExpectedFault expected = bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps, plan);
      bench.model().frame_start();
      bench.model().fault(expected.cause, expected.exposure, expected.line);
      bench.env().wait_until([&] { return bench.env().stream.fault_seen(); }, 400000, "the faulting beat");
      settle_abort(bench);
      return expected;
    };
    auto logged = [&](int cause, bool valid, const std::string& when) {
      uint32_t value = bench.read(reg::kErrCause);
      bool is_valid = (value & reg::kErrCauseValid) != 0;
      if (is_valid != valid || (valid && static_cast<int>(value & 0xf) != cause)) {
        char text[160];
        std::snprintf(text, sizeof text, "%s: ERR_CAUSE is 0x%08x, expected %s cause %d", when.c_str(), value,
                      valid ? "valid" : "not valid", cause);
        bench.check(false, text);
      }
      bench.expect_state();
    };

    faulted_frame(StreamFault::kLongLine, 1, 10);
    logged(da::kCauseLineLength, true, "first fault");
    faulted_frame(StreamFault::kExposureIndex, 2, 12);
    logged(da::kCauseLineLength, true, "second fault before any clear");

    bench.write(reg::kErrStatus, reg::cause_bit(da::kCauseLineLength));
    logged(da::kCauseLineLength, true, "one of two cause bits cleared");
    bench.write(reg::kErrStatus, reg::cause_bit(da::kCauseExposureIndex));
    logged(0, false, "every cause bit cleared");

    faulted_frame(StreamFault::kMissingLine, 0, 20);
    logged(da::kCauseLineOrder, true, "fault after the clear");
    bench.clear_errors();
    logged(0, false, "cleared again");

    bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                    geometry.d2, traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
  });
});

}  // namespace

}  // namespace tb
