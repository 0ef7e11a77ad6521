#include "tb_bench.h"

namespace tb {

namespace {

// The netlist is flat, so the front-end and merge taps have nothing to attach
// to. The frame is checked at the ports: DRAM bytes, reference frame, CRCs,
// result registers and the state after the frame.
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
  if (expected.writes_reference) bench.compare_reference(expected);
  FrameCompare result = bench.compare_memory(expected);
  bench.report("frame_bytes_compared", static_cast<double>(result.expected_bytes));
  bench.compare_results();
  bench.wait_idle(20000);
  bench.expect_state();
}

Registrar gate_level([] {
  add_test("gls_frame_64x16_rggb", [](Bench& bench) { port_frame(bench, {64, 16, 0, 0, 0}); });
});

}  // namespace

}  // namespace tb
