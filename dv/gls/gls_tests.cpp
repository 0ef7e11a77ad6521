#include <algorithm>
#include <vector>

#include "tb_bench.h"
#include "tb_rgbir.h"

namespace tb {

namespace {

// The netlist is flat, so the front-end and merge taps have nothing to attach
// to. Every frame is checked at the ports: DRAM bytes, reference frame, CRCs,
// result registers and the state after the frame.
void check_at_ports(Bench& bench, const da::FrameResult& expected) {
  if (expected.writes_reference) {
    FrameCompare reference = bench.compare_reference(expected);
    bench.report("reference_bytes_compared", static_cast<double>(reference.expected_bytes));
  }
  FrameCompare result = bench.compare_memory(expected);
  bench.report("frame_bytes_compared", static_cast<double>(result.expected_bytes));
  bench.compare_results();
  bench.wait_idle(20000);
  bench.expect_state();
}

void port_frame(Bench& bench, cases::Geometry geometry) {
  da::Config config = cases::basic_config(geometry, 0x0000400000ull, 0x0000800000ull);
  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);
  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps, false);
  check_at_ports(bench, expected);
}

// RGB-IR FRAMES
// Shading on with cells of 4 x 2 pixels, so the gain fetch moves to a new
// row pair on every pair of rows. The temporal filter is on, so the first
// frame writes a reference and the second reads it back over m_ref and
// blends with its history.
void rgbir_port_frame(Bench& bench, cases::Geometry geometry, int kind) {
  Random& random = bench.random();
  cases::SceneSettings scene;
  scene.black = 64;
  PatternSettings settings = pattern(kind, random.range(0, kind == kPatternRgbIr2 ? 7 : 15));
  draw_ir_column(settings, random);
  da::Config config = rgbir_config(geometry, scene, settings);
  set_reference(config, geometry.width);
  config.word[cases::kLsc] = 0x80000102u;
  da::Tables tables;
  tables.lsc = cases::random_lsc_table(random);
  tables.ir = ir_curve(random);
  bench.report("pattern", pattern_name(settings.pattern, settings.phase));

  Traffic traffic = busy_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.program_camera(0, config, tables);
  bench.enable(true);
  da::RawFrame frame = rgbir_scene(geometry, scene, config, random);
  da::FrameResult expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps, false);
  expect_ir_plane(bench, expected, true, "the frame");
  bench.check(expected.writes_reference, "test error: the model's frame writes no reference");

  long ir_bytes = 0;
  for (const da::ByteRow& row : expected.ir_rows()) ir_bytes += static_cast<long>(row.bytes.size());
  bench.report("ir_bytes", static_cast<double>(ir_bytes));
  check_at_ports(bench, expected);

  // History frame
  frame = rgbir_scene(geometry, scene, config, random);
  expected = bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps, false);
  expect_ir_plane(bench, expected, true, "the history frame");
  bench.check(expected.uses_reference, "test error: the model's second frame reads no reference");
  long blended = std::count_if(expected.tnr_weight.begin(), expected.tnr_weight.end(),
                               [](uint16_t weight) { return weight != 0; });
  bench.report("pixels_blended", static_cast<double>(blended));
  bench.check(blended > 0, "test error: the model's second frame blends no pixel");
  check_at_ports(bench, expected);
}

Registrar gate_level([] {
  add_test("gls_frame_64x16_rggb", [](Bench& bench) { port_frame(bench, {64, 16, 0, 0, 0}); });
  add_test("gls_frame_64x16_rgbir_2x2",
           [](Bench& bench) { rgbir_port_frame(bench, {64, 16, 1, 3, 0}, kPatternRgbIr2); });
  add_test("gls_frame_64x16_rgbir_4x4",
           [](Bench& bench) { rgbir_port_frame(bench, {64, 16, 1, 3, 0}, kPatternRgbIr4); });
});

}  // namespace

}  // namespace tb
