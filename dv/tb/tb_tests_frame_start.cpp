#include <algorithm>
#include <string>

#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

constexpr uint64_t kStreamIrqCycles = 8;

void bring_up(Bench& bench, const da::Config& config, const Traffic& traffic) {
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);
}

void settle_abort(Bench& bench) {
  bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(10000);
  bench.expect_state_after_abort();
}

void arm_fault_monitors(Bench& bench) {
  bench.env().arm_irq_monitor();
  bench.env().stream.clear_fault();
  bench.env().align_faults().clear();
}

// One line of random codes with the given exposure index
void push_line(Bench& bench, int width, int exposure, bool flagged, bool marked, uint32_t gap) {
  for (int beat_index = 0; beat_index < width / 2; beat_index++) {
    StreamBeat beat;
    beat.data = bench.random().below(4096) | (bench.random().below(4096) << 16);
    beat.user = static_cast<uint8_t>((exposure << 1) | (flagged && beat_index == 0 ? 1 : 0));
    beat.last = beat_index == width / 2 - 1;
    beat.frame = -1;
    if (beat_index == 0) {
      beat.gap_before = gap;
      if (marked) beat.flags = kBeatFault;
    }
    bench.env().stream.push_beat(beat);
  }
}

// A frame in the specified line order in which one beat of the target line
// carries the frame-start flag and the given exposure index. A flagged first
// beat takes the whole line to that index.
void push_frame_flagged(Bench& bench, const da::RawFrame& frame, int d1, int d2, LineEntry target,
                        int beat_target, int exposure) {
  int id = bench.env().stream.reserve_id();
  std::vector<LineEntry> lines = line_sequence(frame.height, d1, d2);
  int beats = frame.width / 2;
  for (size_t index = 0; index < lines.size(); index++) {
    const LineEntry& entry = lines[index];
    bool is_target = entry.exposure == target.exposure && entry.line == target.line;
    for (int beat_index = 0; beat_index < beats; beat_index++) {
      size_t pixel = static_cast<size_t>(entry.line) * frame.width + 2 * beat_index;
      const std::vector<uint16_t>& image = frame.raw[entry.exposure];
      StreamBeat beat;
      beat.data = (image[pixel] & 0xfffu) | (static_cast<uint32_t>(image[pixel + 1] & 0xfffu) << 16);
      beat.user = static_cast<uint8_t>(entry.exposure << 1);
      beat.last = beat_index == beats - 1;
      beat.frame = id;
      if (index == 0 && beat_index == 0) {
        beat.user |= 1;
        beat.flags |= kBeatFirst;
      }
      if (index == lines.size() - 1 && beat_index == beats - 1) beat.flags |= kBeatFinal;
      if (is_target && (beat_index == beat_target || (beat_target == 0 && beat_index > 0))) {
        beat.user = static_cast<uint8_t>((exposure << 1) | (beat_index == beat_target ? 1 : 0));
      }
      if (is_target && beat_index == beat_target) beat.flags |= kBeatFault;
      bench.env().stream.push_beat(beat);
    }
  }
}

void check_irq_latency(Bench& bench, uint64_t handshake) {
  bench.env().wait_until([&] { return bench.env().irq_rose(); }, 20000, "irq after the fault");
  uint64_t rise = bench.env().irq_rise_cycle();
  bench.check(rise >= handshake, "irq rose before the faulting beat");
  uint64_t latency = rise - handshake;
  bench.report("irq_latency_cycles", static_cast<double>(latency));
  bench.check(latency <= kStreamIrqCycles, "irq rose " + std::to_string(latency) +
                                               " cycles after the faulting beat, more than " +
                                               std::to_string(kStreamIrqCycles));
}

// Exactly one aligner fault, in the cycle after the handshake of the marked beat
void check_fault_pulse(Bench& bench, uint64_t handshake) {
  const std::vector<uint64_t>& faults = bench.env().align_faults();
  bench.report("aligner_fault_pulses", static_cast<double>(faults.size()));
  if (faults.empty()) {
    bench.check(false, "the aligner raised no fault");
    return;
  }
  long latency = static_cast<long>(faults.front()) - static_cast<long>(handshake);
  bench.report("aligner_fault_latency_cycles", static_cast<double>(latency));
  bench.check(latency == 1, "the aligner fault came " + std::to_string(latency) +
                                " cycles after the handshake of the faulting beat, not 1");
  bench.check(faults.size() == 1, "the aligner raised " + std::to_string(faults.size()) +
                                      " faults, a halted aligner raises one");
}

void check_aborts(Bench& bench, uint32_t before, uint32_t expected) {
  uint32_t aborts = bench.counter(reg::kCounterFrameAbort) - before;
  bench.report("frame_aborts", aborts);
  bench.check(aborts == expected,
              "CNT_FRAME_ABORT rose by " + std::to_string(aborts) + ", not " + std::to_string(expected));
}

void clean_frame(Bench& bench, const cases::Geometry& geometry, const GapSettings& gaps) {
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                  geometry.d2, gaps);
  bench.wait_idle(20000);
  bench.expect_state();
}

// Sends a line without the frame-start flag where a frame must start but
// none has been accepted yet. Every beat must be taken after at most one
// cycle of TREADY low and dropped without a fault.
void discarded_line(Bench& bench, int width, int exposure) {
  Env& env = bench.env();
  env.align_faults().clear();
  env.arm_irq_monitor();
  uint32_t starts = bench.counter(reg::kCounterFrameStart);
  push_line(bench, width, exposure, false, false, 0);
  int run = 0;
  int longest = 0;
  env.wait_until(
      [&] {
        bool waiting = env.stream.pins().tvalid && !env.tready();
        run = waiting ? run + 1 : 0;
        longest = std::max(longest, run);
        return env.stream.idle();
      },
      20000, "the unflagged line to be taken");
  env.step(64);
  bench.report("longest_tready_low_run", longest);
  bench.check(longest <= 1, "an unflagged beat met TREADY low for " + std::to_string(longest) + " cycles");
  bench.check(env.align_faults().empty(), "the aligner raised a fault for an unflagged line before the first frame");
  bench.check(!env.irq_rose(), "irq rose for an unflagged line before the first frame");
  bench.check(bench.counter(reg::kCounterFrameStart) == starts, "an unflagged line counted as a frame start");
  bench.expect_state();
}

// A flagged line of exposure 1, 2 or 3 after a completed frame, where the
// next frame must start. It is a frame-start beat that faults, so it counts
// as a start and ends in the only frame-abort.
void misplaced_between(Bench& bench, int exposure) {
  cases::Geometry geometry{64, 32, 2, 5, 1};
  Traffic traffic = busy_traffic();
  bring_up(bench, cases::basic_config(geometry, 0x30000, 0x50000), traffic);
  clean_frame(bench, geometry, traffic.gaps);

  uint32_t aborts = bench.counter(reg::kCounterFrameAbort);
  arm_fault_monitors(bench);
  push_line(bench, geometry.width, exposure, true, true, 3);
  bench.model().frame_start_fault(da::kCauseFrameStart, 0, 0);
  bench.env().wait_until([&] { return bench.env().stream.fault_seen(); }, 20000, "the flagged beat");
  uint64_t handshake = bench.env().stream.fault_cycle();
  check_irq_latency(bench, handshake);
  settle_abort(bench);
  check_fault_pulse(bench, handshake);
  check_aborts(bench, aborts, 1);
  bench.clear_errors();
  clean_frame(bench, geometry, traffic.gaps);
}

// A flagged beat inside a frame at the target line and beat. The fault
// names the line the aligner expected there, and the frame in flight and
// the faulting start each end in one frame-abort.
void misplaced_inside(Bench& bench, LineEntry target, int beat, int exposure) {
  cases::Geometry geometry{64, 32, 2, 5, 2};
  Traffic traffic = busy_traffic();
  bring_up(bench, cases::basic_config(geometry, 0x30000, 0x50000), traffic);
  clean_frame(bench, geometry, traffic.gaps);

  uint32_t aborts = bench.counter(reg::kCounterFrameAbort);
  arm_fault_monitors(bench);
  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  push_frame_flagged(bench, frame, geometry.d1, geometry.d2, target, beat, exposure);
  bench.model().frame_start();
  bench.model().frame_start_fault(da::kCauseFrameStart, target.exposure, target.line);
  bench.env().wait_until([&] { return bench.env().stream.fault_seen(); }, 400000, "the flagged beat");
  uint64_t handshake = bench.env().stream.fault_cycle();
  check_irq_latency(bench, handshake);
  settle_abort(bench);
  check_fault_pulse(bench, handshake);
  check_aborts(bench, aborts, 2);
  bench.clear_errors();
  clean_frame(bench, geometry, traffic.gaps);
}

// Two frames in flight with their B responses held, then a line without
// the flag after the last beat of the second. The line must not wait for a
// frame record: TREADY low for at most one cycle, the fault in the cycle
// after its handshake, and both frames end in a frame-abort.
void missing_in_flight(Bench& bench, int exposure, uint32_t gap) {
  cases::Geometry geometry{64, 16, 1, 3, 0};
  Traffic traffic = quiet_traffic();
  bring_up(bench, cases::basic_config(geometry, 0x40000, 0x80000), traffic);
  clean_frame(bench, geometry, traffic.gaps);

  Env& env = bench.env();
  uint32_t aborts = bench.counter(reg::kCounterFrameAbort);
  bench.long_hold(true);
  env.out_write.settings().b_hold = true;
  arm_fault_monitors(bench);
  int second = 0;
  for (int index = 0; index < 2; index++) {
    second = env.stream.last_frame_id() + 1;
    env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                          geometry.d2, {}, {}, second);
    bench.model().frame_start();
  }
  push_line(bench, geometry.width, exposure, false, true, gap);
  bench.model().fault(da::kCauseFrameStart, 0, 0);

  env.wait_until([&] { return env.stream.fault_seen(); }, 400000, "the unflagged beat");
  uint64_t handshake = env.stream.fault_cycle();
  uint64_t last = env.stream.traffic(second).last_cycle;
  uint64_t presented = last + gap;
  bench.report("unflagged_beat_wait_cycles", static_cast<double>(handshake - presented - 1));
  bench.check(handshake > presented && handshake - presented <= 2,
              "the unflagged beat presented in cycle " + std::to_string(presented) + " was taken in cycle " +
                  std::to_string(handshake) + ", after more than one cycle of TREADY low");
  // The abort cannot end the frames while their responses are held.
  uint32_t in_flight = (bench.status() & reg::kStatusInFlightMask) >> reg::kStatusInFlightShift;
  bench.report("frames_in_flight_at_fault", in_flight);
  bench.check(in_flight == 2, "STATUS shows " + std::to_string(in_flight) + " frames in flight, not 2");
  bench.check(bench.counter(reg::kCounterFrameDone) == bench.model().counter(da::kCntFrameDone),
              "test error: a frame ended done while its B responses were held");
  check_irq_latency(bench, handshake);

  env.out_write.settings().b_hold = false;
  settle_abort(bench);
  bench.long_hold(false);
  check_fault_pulse(bench, handshake);
  check_aborts(bench, aborts, 2);
  bench.clear_errors();
  clean_frame(bench, geometry, traffic.gaps);
}

// A flagged line of exposure 1 behind two frames in flight waits for a frame
// record like any frame start, and faults once a frame has ended. The second
// frame may end done or aborted, so the model follows the done count.
void misplaced_waiting(Bench& bench) {
  cases::Geometry geometry{64, 16, 1, 3, 2};
  Traffic traffic = quiet_traffic();
  bring_up(bench, cases::basic_config(geometry, 0x40000, 0x80000), traffic);
  clean_frame(bench, geometry, traffic.gaps);

  Env& env = bench.env();
  uint32_t aborts = bench.counter(reg::kCounterFrameAbort);
  uint32_t done = bench.counter(reg::kCounterFrameDone);
  bench.long_hold(true);
  env.out_write.settings().b_hold = true;
  arm_fault_monitors(bench);
  int second = 0;
  for (int index = 0; index < 2; index++) {
    second = env.stream.last_frame_id() + 1;
    env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                          geometry.d2, {}, {}, second);
    bench.model().frame_start();
  }
  push_line(bench, geometry.width, 1, true, true, 0);
  bench.model().frame_start_fault(da::kCauseFrameStart, 0, 0);

  env.wait_until([&] { return env.stream.traffic(second).finished; }, 400000, "the second frame");
  uint64_t held = 0;
  for (int cycle = 0; cycle < 2000; cycle++) {
    env.step();
    if (env.stream.pins().tvalid && !env.tready()) held++;
  }
  bench.report("flagged_beat_held_cycles", static_cast<double>(held));
  bench.check(!env.stream.fault_seen() && held >= 1999,
              "the flagged beat did not wait for a frame record while two frames were in flight");

  env.out_write.settings().b_hold = false;
  env.wait_until([&] { return env.stream.fault_seen(); }, 400000, "the flagged beat");
  uint64_t handshake = env.stream.fault_cycle();
  check_irq_latency(bench, handshake);
  env.wait_until([&] { return env.stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.long_hold(false);
  uint32_t ended = bench.counter(reg::kCounterFrameDone) - done;
  bench.report("frames_done_before_abort", ended);
  bench.check(ended >= 1, "the flagged beat was taken before a frame in flight had ended");
  for (uint32_t index = 0; index < ended && index < 2; index++) {
    bench.model().frame_passed_last_unit();
    bench.model().frame_done();
  }
  bench.model().abort_complete();
  bench.wait_bus_quiet(10000);
  bench.expect_state_after_abort();
  check_fault_pulse(bench, handshake);
  check_aborts(bench, aborts, 3 - std::min<uint32_t>(ended, 2));
  bench.clear_errors();
  clean_frame(bench, geometry, traffic.gaps);
}

Registrar frame_start_tests([] {
  for (int exposure = 1; exposure <= 3; exposure++) {
    std::string suffix = "_e" + std::to_string(exposure);
    add_test("frame_start_misplaced_between" + suffix,
             [exposure](Bench& bench) { misplaced_between(bench, exposure); });
    // Without the flag, indices 1 and 2 would be LINE_ORDER and 3 EXPOSURE_INDEX.
    add_test("frame_start_misplaced_inside" + suffix,
             [exposure](Bench& bench) { misplaced_inside(bench, {0, 16}, 0, exposure); });
  }

  // Mid-line, where the index alone would raise EXPOSURE_INDEX
  add_test("frame_start_misplaced_mid_line_e3",
           [](Bench& bench) { misplaced_inside(bench, {1, 14}, 10, 3); });
  add_test("frame_start_misplaced_mid_line_e0",
           [](Bench& bench) { misplaced_inside(bench, {2, 11}, 10, 0); });

  add_test("frame_start_misplaced_waiting_e1", [](Bench& bench) { misplaced_waiting(bench); });

  add_test("frame_start_missing_two_in_flight", [](Bench& bench) { missing_in_flight(bench, 0, 0); });
  add_test("frame_start_missing_two_in_flight_gap", [](Bench& bench) { missing_in_flight(bench, 2, 40); });

  add_test("frame_start_discard_after_reset", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 1, 2, 0};
    Traffic traffic = busy_traffic();
    bring_up(bench, cases::basic_config(geometry, 0x60000, 0x70000), traffic);
    discarded_line(bench, geometry.width, 0);
    discarded_line(bench, geometry.width, 2);
    clean_frame(bench, geometry, traffic.gaps);
  });

  // The abort comes from an unflagged line after a completed frame.
  add_test("frame_start_discard_after_abort", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 1, 2, 3};
    Traffic traffic = busy_traffic();
    bring_up(bench, cases::basic_config(geometry, 0x60000, 0x70000), traffic);
    clean_frame(bench, geometry, traffic.gaps);

    uint32_t aborts = bench.counter(reg::kCounterFrameAbort);
    arm_fault_monitors(bench);
    push_line(bench, geometry.width, 0, false, true, 0);
    bench.model().fault(da::kCauseFrameStart, 0, 0);
    bench.env().wait_until([&] { return bench.env().stream.fault_seen(); }, 20000, "the unflagged beat");
    uint64_t handshake = bench.env().stream.fault_cycle();
    check_irq_latency(bench, handshake);
    settle_abort(bench);
    check_fault_pulse(bench, handshake);
    check_aborts(bench, aborts, 0);
    bench.clear_errors();

    discarded_line(bench, geometry.width, 0);
    discarded_line(bench, geometry.width, 1);
    clean_frame(bench, geometry, traffic.gaps);
  });

  add_test("frame_start_discard_after_enable", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 0, 2, 1};
    Traffic traffic = busy_traffic();
    bring_up(bench, cases::basic_config(geometry, 0x60000, 0x70000), traffic);
    clean_frame(bench, geometry, traffic.gaps);
    bench.enable(false);
    bench.wait_idle(20000);
    bench.model().abort_complete();
    bench.enable(true);
    bench.expect_state();
    discarded_line(bench, geometry.width, 0);
    clean_frame(bench, geometry, traffic.gaps);
  });
});

}  // namespace

}  // namespace tb
