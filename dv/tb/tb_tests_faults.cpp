#include <cstdio>

#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

constexpr uint64_t kLineTime = 5760;  // recovery target for irq, in cycles
constexpr uint64_t kStreamIrqCycles = 8;

void bring_up(Bench& bench, const da::Config& config, const Traffic& traffic) {
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);
}

// After a fault: all beats sent, the abort drained, the bus quiet, and the
// registers as the model has them.
void settle_abort(Bench& bench) {
  bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(10000);
  bench.expect_state_after_abort();
}

void check_irq_latency(Bench& bench, uint64_t fault_cycle, uint64_t limit) {
  bench.env().wait_until([&] { return bench.env().irq_rose(); }, 20000, "irq after the fault");
  uint64_t latency = bench.env().irq_rise_cycle() - fault_cycle;
  bench.report("irq_latency_cycles", static_cast<double>(latency));
  bench.check(bench.env().irq_rise_cycle() >= fault_cycle, "irq rose before the faulting beat");
  bench.check(latency <= kLineTime, "irq rose " + std::to_string(latency) + " cycles after the fault");
  bench.check(latency <= limit, "irq rose " + std::to_string(latency) + " cycles after the faulting beat, " +
                                    "more than the " + std::to_string(limit) + " the specification allows");
}

// Clean frame, faulted frame, clean frame. The last must match bit for bit.
void stream_recovery(Bench& bench, const FaultPlan& plan, int d1, int d2) {
  cases::Geometry geometry{64, 32, d1, d2, bench.random().range(0, 3)};
  da::Config config = cases::basic_config(geometry, 0x30000, 0x50000);
  if (plan.kind == StreamFault::kBeatGap) config.word[cases::kGapLimit] = static_cast<uint32_t>(plan.gap_limit);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);

  da::RawFrame first = cases::random_frame(geometry.width, geometry.height, bench.random());
  bench.run_frame(first, d1, d2, traffic.gaps);
  bench.wait_idle(20000);

  // Faulted frame
  uint32_t aborts_before = bench.counter(reg::kCounterFrameAbort);
  bench.env().arm_irq_monitor();
  bench.env().stream.clear_fault();
  da::RawFrame faulted = cases::random_frame(geometry.width, geometry.height, bench.random());
  ExpectedFault expected = bench.env().stream.push_frame(faulted, d1, d2, traffic.gaps, plan);
  bench.check(expected.valid, "test error: the planned fault has no expected cause");
  bench.model().frame_start();
  if (plan.kind == StreamFault::kMisplacedStart) {
    bench.model().frame_start_fault(expected.cause, expected.exposure, expected.line);
  } else {
    bench.model().fault(expected.cause, expected.exposure, expected.line);
  }
  bench.env().wait_until([&] { return bench.env().stream.fault_seen(); }, 400000, "the faulting beat");
  check_irq_latency(bench, bench.env().stream.fault_cycle(), kStreamIrqCycles);
  settle_abort(bench);
  uint32_t aborts = bench.counter(reg::kCounterFrameAbort) - aborts_before;
  bench.report("frame_aborts", aborts);
  bench.clear_errors();

  da::RawFrame last = cases::random_frame(geometry.width, geometry.height, bench.random());
  bench.run_frame(last, d1, d2, traffic.gaps);
  bench.wait_idle(20000);
  bench.expect_state();
}

// Clean frame, a frame whose write gets an error response, clean frame.
void write_error_recovery(Bench& bench, uint8_t response) {
  cases::Geometry geometry{64, 32, 1, 3, 0};
  da::Config config = cases::basic_config(geometry, 0x7f000, 0x90000);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  da::RawFrame first = cases::random_frame(geometry.width, geometry.height, bench.random());
  bench.run_frame(first, geometry.d1, geometry.d2, traffic.gaps);
  bench.wait_idle(20000);

  uint64_t failing = bench.env().out_write.aw_accepted() + 6;
  bench.env().out_write.settings().write_errors[failing] = response;
  bench.env().arm_irq_monitor();
  da::RawFrame faulted = cases::random_frame(geometry.width, geometry.height, bench.random());
  bench.env().stream.push_frame(faulted, geometry.d1, geometry.d2, traffic.gaps);
  bench.model().frame_start();
  bench.env().wait_until([&] { return bench.env().out_write.error_responses() > 0; }, 400000,
                         "the error response");

  // The line is the Y row of the burst, or 2r + 1 for UV row r.
  uint64_t address = 0;
  for (const BurstRecord& record : bench.env().out_write.bursts()) {
    if (record.resp != RESP_OKAY) address = record.address;
  }
  int line = address >= 0x90000 ? static_cast<int>(2 * ((address - 0x90000) / 128) + 1)
                                 : static_cast<int>((address - 0x7f000) / 128);
  bench.model().fault(da::kCauseOutWrite, 0, line);
  check_irq_latency(bench, bench.env().out_write.first_error_cycle(), kLineTime);
  settle_abort(bench);
  bench.clear_errors();

  da::RawFrame last = cases::random_frame(geometry.width, geometry.height, bench.random());
  bench.run_frame(last, geometry.d1, geometry.d2, traffic.gaps);
  bench.wait_idle(20000);
  bench.expect_state();
}

struct FaultKind {
  StreamFault kind;
  int amount;
};

Registrar recovery([] {
  const FaultKind kinds[] = {
      {StreamFault::kShortLine, 3},     {StreamFault::kLongLine, 2},     {StreamFault::kMissingLine, 1},
      {StreamFault::kRepeatedLine, 1},  {StreamFault::kSwappedLines, 1}, {StreamFault::kExposureIndex, 1},
      {StreamFault::kMisplacedStart, 1}, {StreamFault::kBeatGap, 5}};
  for (const FaultKind& kind : kinds) {
    for (int exposure = 0; exposure < 3; exposure++) {
      std::string name = std::string("recovery_") + fault_name(kind.kind) + "_e" + std::to_string(exposure);
      add_test(name, [kind, exposure](Bench& bench) {
        FaultPlan plan;
        plan.kind = kind.kind;
        plan.exposure = exposure;
        plan.line = 16;
        plan.amount = kind.amount;
        plan.gap_limit = 40;
        stream_recovery(bench, plan, 2, 5);
      });
    }
  }

  // A cause masked in IRQ_ENABLE is logged and aborts the frame, but irq
  // stays low until the cause is enabled.
  add_test("recovery_irq_masked", [](Bench& bench) {
    cases::Geometry geometry{64, 32, 2, 5, 1};
    da::Config config = cases::basic_config(geometry, 0x30000, 0x50000);
    Traffic traffic = busy_traffic();
    bring_up(bench, config, traffic);
    bench.write(reg::kIrqEnable, 0x1ff & ~reg::cause_bit(DA_ISP_CAUSE_LINE_LENGTH));
    FaultPlan plan;
    plan.kind = StreamFault::kLongLine;
    plan.exposure = 2;
    plan.line = 12;
    da::RawFrame faulted = cases::random_frame(geometry.width, geometry.height, bench.random());
    ExpectedFault expected = bench.env().stream.push_frame(faulted, geometry.d1, geometry.d2, traffic.gaps, plan);
    bench.model().frame_start();
    bench.model().fault(expected.cause, expected.exposure, expected.line);
    bench.env().arm_irq_monitor();
    settle_abort(bench);
    bench.check(!bench.env().irq_rose(), "irq rose for a masked cause");
    bench.write(reg::kIrqEnable, 0x1ff);
    bench.env().step(10);
    bench.check(bench.env().irq(), "irq stays low after the logged cause was enabled");
    bench.expect_state();
    bench.clear_errors();
    da::RawFrame last = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(last, geometry.d1, geometry.d2, traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
  });

  // A mid-line beat whose index is another valid exposure.
  add_test("recovery_exposure_mixed_e1", [](Bench& bench) {
    FaultPlan plan;
    plan.kind = StreamFault::kExposureIndex;
    plan.exposure = 1;
    plan.line = 10;
    plan.amount = 2;
    stream_recovery(bench, plan, 2, 5);
  });

  // The short exposure arrives two lines later than the programmed stagger depth.
  add_test("recovery_stagger_beyond", [](Bench& bench) {
    FaultPlan plan;
    plan.kind = StreamFault::kStaggerBeyond;
    plan.amount = 2;
    stream_recovery(bench, plan, 8, 16);
  });

  add_test("recovery_out_write_slverr", [](Bench& bench) { write_error_recovery(bench, RESP_SLVERR); });
  add_test("recovery_out_write_decerr", [](Bench& bench) { write_error_recovery(bench, RESP_DECERR); });

  // An abort lands while AWVALID waits for AWREADY. The address must stay,
  // the burst complete with zero strobes, and the next frame come out clean.
  add_test("abort_awvalid_held", [](Bench& bench) {
    cases::Geometry geometry{64, 32, 2, 4, 1};
    da::Config config = cases::basic_config(geometry, 0x3ff00, 0x60000);
    Traffic traffic = busy_traffic();
    bring_up(bench, config, traffic);
    da::RawFrame first = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(first, geometry.d1, geometry.d2, traffic.gaps);
    bench.wait_idle(20000);

    uint64_t issued = bench.env().out_write.aw_issued();
    da::RawFrame second = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.env().stream.push_frame(second, geometry.d1, geometry.d2, traffic.gaps);
    bench.model().frame_start();
    bench.env().wait_until([&] { return bench.env().out_write.aw_issued() >= issued + 3; }, 400000,
                           "the third burst of the frame");
    // W is held too, so the abort finds beats of an issued burst still to send.
    bench.env().out_write.settings().aw_hold = true;
    bench.env().out_write.settings().w_hold = true;
    bench.env().wait_until([&] { return bench.env().awvalid_waiting(); }, 100000, "AWVALID held low by AWREADY");
    bench.env().step(10);
    bench.enable(false);
    bench.env().step(300);
    bench.check(bench.env().awvalid_waiting(), "AWVALID dropped during the abort before AWREADY");
    bench.check((bench.status() & reg::kStatusAborting) != 0, "STATUS.aborting is clear while a burst waits");
    bench.enable(true);
    bench.env().out_write.settings().aw_hold = false;
    bench.env().out_write.settings().w_hold = false;
    settle_abort(bench);
    long zero_beats = 0;
    for (const BurstRecord& record : bench.env().out_write.bursts()) zero_beats += record.zero_strobe_beats;
    bench.report("zero_strobe_beats", static_cast<double>(zero_beats));
    bench.check(zero_beats > 0, "no W beat of the held burst went out with zero strobes");

    da::RawFrame last = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(last, geometry.d1, geometry.d2, traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
  });

  // An abort held open by outstanding writes meets a frame start, or a stop.
  // A start during the abort is dropped, counted and aborted after the
  // frames in flight. A stop lets the abort finish and keeps the block off.
  // A write error collected during the abort sets its cause and leaves the log.
  enum class Meets { kFrameStart, kStop, kWriteError };
  for (Meets meets : {Meets::kFrameStart, Meets::kStop, Meets::kWriteError}) {
    const char* name = meets == Meets::kFrameStart ? "abort_meets_frame_start"
                       : meets == Meets::kStop     ? "abort_meets_stop"
                                                   : "abort_meets_write_error";
    bool stop = meets == Meets::kStop;
    add_test(name, [meets, stop](Bench& bench) {
      cases::Geometry geometry{64, 32, 2, 5, 0};
      da::Config config = cases::basic_config(geometry, 0x30000, 0x50000);
      Traffic traffic = busy_traffic();
      bring_up(bench, config, traffic);
      da::RawFrame first = cases::random_frame(geometry.width, geometry.height, bench.random());
      bench.run_frame(first, geometry.d1, geometry.d2, traffic.gaps);
      bench.wait_idle(20000);

      // B responses held, so the abort cannot finish
      bench.long_hold(true);
      bench.env().out_write.settings().b_hold = true;
      FaultPlan plan;
      plan.kind = StreamFault::kRepeatedLine;
      plan.exposure = 1;
      plan.line = 20;
      da::RawFrame faulted = cases::random_frame(geometry.width, geometry.height, bench.random());
      bench.env().stream.clear_fault();
      ExpectedFault expected = bench.env().stream.push_frame(faulted, geometry.d1, geometry.d2, traffic.gaps, plan);
      bench.model().frame_start();
      bench.model().fault(expected.cause, expected.exposure, expected.line);
      bench.env().wait_until([&] { return bench.env().stream.fault_seen(); }, 400000, "the faulting beat");
      bench.check(bench.env().out_write.outstanding() > 0, "test error: no write outstanding at the fault");
      bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the faulted frame to be sent");
      bench.check((bench.status() & reg::kStatusAborting) != 0, "no abort runs while writes are outstanding");

      if (meets == Meets::kWriteError) {
        uint64_t address = bench.env().out_write.next_response_address();
        bench.check(address != 0, "test error: no response waits");
        bench.env().out_write.settings().write_errors[bench.env().out_write.bursts_done()] = RESP_SLVERR;
        int line = address >= 0x50000 ? static_cast<int>(2 * ((address - 0x50000) / 128) + 1)
                                       : static_cast<int>((address - 0x30000) / 128);
        bench.model().fault(da::kCauseOutWrite, 0, line);
      } else if (stop) {
        bench.enable(false);
      } else {
        da::RawFrame dropped = cases::random_frame(geometry.width, geometry.height, bench.random());
        bench.env().stream.push_frame(dropped, geometry.d1, geometry.d2, traffic.gaps);
        bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the dropped frame to be sent");
        bench.check(!bench.model().frame_start(), "test error: the model accepted a start during the abort");
      }
      bench.env().step(200);
      bench.check((bench.status() & reg::kStatusAborting) != 0, "the abort ended with writes outstanding");
      bench.env().out_write.settings().b_hold = false;
      bench.long_hold(false);
      bench.wait_idle(100000);
      bench.model().abort_complete();
      bench.wait_bus_quiet(10000);
      bench.expect_state_after_abort();
      bench.clear_errors();

      if (stop) {
        // Disabled: a frame is ignored and not counted
        da::RawFrame ignored = cases::random_frame(geometry.width, geometry.height, bench.random());
        bench.env().stream.push_frame(ignored, geometry.d1, geometry.d2, traffic.gaps);
        bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the ignored frame to be sent");
        bench.wait_idle(20000);
        bench.expect_state();
        bench.enable(true);
      }
      da::RawFrame last = cases::random_frame(geometry.width, geometry.height, bench.random());
      bench.run_frame(last, geometry.d1, geometry.d2, traffic.gaps);
      bench.wait_idle(20000);
      bench.expect_state();
    });
  }

  // The pool at its deepest legal fill with the output held: TREADY drops, no fault.
  add_test("pool_pressure", [](Bench& bench) {
    cases::Geometry geometry{64, 48, 0, 16, 2};
    da::Config config = cases::basic_config(geometry, 0x5000, 0x9000);
    Traffic traffic = quiet_traffic();
    bring_up(bench, config, traffic);
    bench.long_hold(true);
    bench.env().out_write.settings().w_hold = true;
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    da::FrameResult expected = bench.model().run_frame(frame);
    bench.env().out_memory.clear();
    bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    bench.env().step(30000);
    uint64_t low = bench.env().stream.traffic(0).ready_low;
    bench.report("tready_low_while_held", static_cast<double>(low));
    bench.check(bench.read(reg::kErrStatus) == 0, "a fault was raised while the output was held");
    bench.env().out_write.settings().w_hold = false;
    bench.long_hold(false);
    bench.wait_counter(reg::kCounterFrameDone, 1, 400000);
    bench.wait_bus_quiet(10000);
    bench.compare_merge(expected, 0);
    bench.compare_memory(expected);
    bench.wait_idle(20000);
    bench.expect_state();
  });

  // Random frames and faults: every start ends in one done or abort.
  add_test("frame_events_random", [](Bench& bench) {
    cases::Geometry geometry{64, 24, 1, 4, 3};
    da::Config config = cases::basic_config(geometry, 0x10000, 0x20000);
    config.word[cases::kGapLimit] = 60;
    Traffic traffic = busy_traffic();
    bring_up(bench, config, traffic);
    const StreamFault kinds[] = {StreamFault::kShortLine,    StreamFault::kLongLine,
                                 StreamFault::kMissingLine,  StreamFault::kRepeatedLine,
                                 StreamFault::kSwappedLines, StreamFault::kExposureIndex,
                                 StreamFault::kMisplacedStart, StreamFault::kBeatGap};
    for (int round = 0; round < 8; round++) {
      da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
      if (bench.random().chance(0.5)) {
        bench.run_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
        bench.wait_idle(20000);
        continue;
      }
      FaultPlan plan;
      plan.kind = kinds[bench.random().below(8)];
      plan.exposure = bench.random().range(0, 2);
      // Lines whose neighbours in the order belong to other exposures
      plan.line = bench.random().range(geometry.d2 + 1, geometry.height - geometry.d2 - 2);
      plan.amount = plan.kind == StreamFault::kShortLine ? 2 : 1;
      plan.gap_limit = 60;
      ExpectedFault expected = bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps, plan);
      bench.model().frame_start();
      if (plan.kind == StreamFault::kMisplacedStart) {
        bench.model().frame_start_fault(expected.cause, expected.exposure, expected.line);
      } else {
        bench.model().fault(expected.cause, expected.exposure, expected.line);
      }
      settle_abort(bench);
      bench.clear_errors();
    }
    uint32_t starts = bench.counter(reg::kCounterFrameStart);
    uint32_t ends = bench.counter(reg::kCounterFrameDone) + bench.counter(reg::kCounterFrameAbort);
    bench.report("frame_starts", starts);
    bench.check(starts == ends, "frame starts " + std::to_string(starts) + " but done plus abort " +
                                    std::to_string(ends));
    bench.check(bench.env().out_write.quiet() && bench.env().out_write.outstanding() == 0,
                "AXI writes still outstanding");
    bench.expect_state();
  });

  // Reset in mid-frame with the bus models reset too, then a clean frame.
  add_test("reset_mid_traffic", [](Bench& bench) {
    cases::Geometry geometry{128, 32, 3, 8, 1};
    da::Config config = cases::random_config(geometry, bench.random());
    Traffic traffic = busy_traffic();
    bring_up(bench, config, traffic);
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    bench.env().wait_until([&] { return bench.env().out_write.aw_issued() >= 4; }, 400000,
                           "output writes of the first frame");
    bench.check(!bench.env().out_write.quiet(), "test error: no write in flight at the reset");
    bench.reset_both();
    bench.expect_state();
    bench.wait_init();
    bench.expect_state();
    bench.load_config(config);
    bench.commit();
    bench.enable(true);
    da::RawFrame clean = cases::random_frame(geometry.width, geometry.height, bench.random());
    bench.run_frame(clean, geometry.d1, geometry.d2, traffic.gaps);
    bench.wait_idle(20000);
    bench.expect_state();
  });
});

}  // namespace

}  // namespace tb
