#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

// POOL OVERFLOW
// With a stagger beyond 16 no merged line can be read before the last exposure arrives, so the
// line start that needs the 58th slot faults. The lags choose whose line that is: after line
// period t - 1 the pool holds t + (t - D1) lines of three exposures, and exposure 2's line 0
// needs a slot at t = D2. With four exposures exposure 3's line 0 comes after
// (D3 + 1) + (D3 - D1 + 1) + (D3 - D2 + 1) lines.
void pool_overflow(Bench& bench, const cases::Geometry& geometry, int exposure, int line) {
  da::Config config = cases::basic_config(geometry, 0x30000, 0x50000);
  Traffic traffic = quiet_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);

  bench.env().arm_irq_monitor();
  da::RawFrame frame =
      cases::random_frame(geometry.width, geometry.height, bench.random(), geometry.exposures);
  bench.env().stream.push_frame(frame, geometry.stagger(), traffic.gaps);
  bench.model().frame_start();
  bench.model().fault(da::kCausePoolOverflow, exposure, line);
  bench.env().wait_until([&] { return bench.env().irq_rose(); }, 400000, "irq from the pool overflow");

  bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(10000);
  bench.expect_state_after_abort();
}

cases::Geometry overflow_geometry(int d1, int d2, int d3 = 0, int exposures = 3) {
  cases::Geometry geometry{64, 32, d1, d2, 0};
  geometry.d3 = d3;
  geometry.exposures = exposures;
  return geometry;
}

Registrar registers([] {
  add_test("cover_pool_overflow_e0",
           [](Bench& bench) { pool_overflow(bench, overflow_geometry(1, 31), 0, 29); });
  add_test("cover_pool_overflow_e1",
           [](Bench& bench) { pool_overflow(bench, overflow_geometry(0, 31), 1, 28); });
  add_test("cover_pool_overflow_e2",
           [](Bench& bench) { pool_overflow(bench, overflow_geometry(7, 31), 2, 0); });
  add_test("cover_pool_overflow_e3",
           [](Bench& bench) { pool_overflow(bench, overflow_geometry(3, 3, 20, 4), 3, 0); });
});

}  // namespace

}  // namespace tb
