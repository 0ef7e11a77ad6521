#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

// POOL OVERFLOW
// With D2 above 16 no merged line can be read before exposure 2 arrives, so the line start
// that needs the 41st slot faults. D1 and D2 choose whose line that is: after line period
// t - 1 the pool holds t + (t - D1) lines, and exposure 2's line 0 needs a slot at t = D2.
void pool_overflow(Bench& bench, int d1, int d2, int exposure, int line) {
  cases::Geometry geometry{64, 32, d1, d2, 0};
  da::Config config = cases::basic_config(geometry, 0x30000, 0x50000);
  Traffic traffic = quiet_traffic();
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);

  bench.env().arm_irq_monitor();
  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  bench.env().stream.push_frame(frame, d1, d2, traffic.gaps);
  bench.model().frame_start();
  bench.model().fault(da::kCausePoolOverflow, exposure, line);
  bench.env().wait_until([&] { return bench.env().irq_rose(); }, 400000, "irq from the pool overflow");

  bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(10000);
  bench.expect_state_after_abort();
}

Registrar registers([] {
  add_test("cover_pool_overflow_e0", [](Bench& bench) { pool_overflow(bench, 0, 31, 0, 20); });
  add_test("cover_pool_overflow_e1", [](Bench& bench) { pool_overflow(bench, 17, 31, 1, 11); });
  add_test("cover_pool_overflow_e2", [](Bench& bench) { pool_overflow(bench, 16, 27, 2, 0); });
});

}  // namespace

}  // namespace tb
