#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

constexpr uint64_t kLineTime = 5760;       // irq target after any fault, cycles
constexpr uint64_t kStreamIrqCycles = 8;
constexpr uint64_t kTimeoutIrqCycles = 4100;  // after a stall, at the reset BUS_TIMEOUT
constexpr uint32_t kBusTimeoutReset = DA_ISP_BUS_TIMEOUT_RESET;
constexpr uint64_t kRefBase0 = 0x0010000000ull;
constexpr uint64_t kRefBase1 = 0x0018000000ull;
constexpr uint32_t kTnrOn = 0x401;  // enable, HMAX 4
constexpr int kMasterOut = 0;
constexpr int kMasterRef = 1;

// SETTINGS
void bring_up(Bench& bench, const da::Config& config, const Traffic& traffic) {
  bench.power_up();
  bench.apply_traffic(traffic);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);
}

da::Config temporal_config(const cases::Geometry& geometry) {
  da::Config config = cases::basic_config(geometry, 0x0000400000ull, 0x0000800000ull);
  config.word[reg::kTnrCtrl] = kTnrOn;
  config.word[reg::kRefBase0Lo] = static_cast<uint32_t>(kRefBase0);
  config.word[reg::kRefBase0Hi] = static_cast<uint32_t>(kRefBase0 >> 32);
  config.word[reg::kRefBase1Lo] = static_cast<uint32_t>(kRefBase1);
  config.word[reg::kRefBase1Hi] = static_cast<uint32_t>(kRefBase1 >> 32);
  config.word[reg::kRefStride] = (4u * static_cast<uint32_t>(geometry.width) + 255u) & ~255u;
  return config;
}

// STREAM
// The beats of a frame in the order of the specification, so that a test
// can stop the input inside a frame and send the rest later.
std::vector<StreamBeat> frame_beats(StreamSource& stream, const da::RawFrame& frame, int d1, int d2) {
  int id = stream.reserve_id();
  std::vector<LineEntry> sequence = line_sequence(frame.height, d1, d2);
  std::vector<StreamBeat> beats;
  int per_line = frame.width / 2;
  for (size_t index = 0; index < sequence.size(); index++) {
    const std::vector<uint16_t>& image = frame.raw[sequence[index].exposure];
    for (int beat_index = 0; beat_index < per_line; beat_index++) {
      size_t pixel = static_cast<size_t>(sequence[index].line) * frame.width + 2 * beat_index;
      StreamBeat beat;
      beat.data = (image[pixel] & 0xfffu) | (static_cast<uint32_t>(image[pixel + 1] & 0xfffu) << 16);
      beat.user = static_cast<uint8_t>(sequence[index].exposure << 1);
      beat.last = beat_index == per_line - 1;
      beat.frame = id;
      if (index == 0 && beat_index == 0) {
        beat.user |= 1;
        beat.flags |= kBeatFirst;
      }
      if (index == sequence.size() - 1 && beat.last) beat.flags |= kBeatFinal;
      beats.push_back(beat);
    }
  }
  return beats;
}

void push_beats(StreamSource& stream, const std::vector<StreamBeat>& beats, size_t first, size_t end) {
  for (size_t index = first; index < std::min(end, beats.size()); index++) stream.push_beat(beats[index]);
}

// IRQ LATENCY
// One line per measurement, "irq_latency KIND CYCLES", for the results table
uint64_t measure_irq(Bench& bench, const std::string& kind, uint64_t cause_cycle, uint64_t limit) {
  Env& env = bench.env();
  env.wait_until([&] { return env.irq_rose(); }, limit + 20000, "irq after the " + kind + " fault");
  bench.check(env.irq_rise_cycle() >= cause_cycle, "irq rose " + std::to_string(cause_cycle - env.irq_rise_cycle()) +
                                                       " cycles before the " + kind + " fault");
  uint64_t latency = env.irq_rise_cycle() - cause_cycle;
  std::printf("irq_latency %s %llu\n", kind.c_str(), static_cast<unsigned long long>(latency));
  std::fflush(stdout);
  bench.check(latency <= kLineTime, "irq rose " + std::to_string(latency) + " cycles after the " + kind +
                                        " fault, more than one line time");
  bench.check(latency <= limit, "irq rose " + std::to_string(latency) + " cycles after the " + kind +
                                    " fault, more than the " + std::to_string(limit) + " the specification allows");
  return latency;
}

// ERROR LOG
// The model logs causes 0 to 8 only. A fault of cause 9 to 11 starts its
// abort in the model with BUFFER_UNCORRECTABLE, which logs the same frame
// number, and the error registers are compared here against the
// specification instead.
void model_fault(Bench& bench) { bench.model().fault(da::kCauseOutBuffer, 0, 0); }

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// What the block keeps of such a log after ERR_STATUS is cleared, which the
// model cannot hold: the cause and exposure fields and ERR_LINE
struct HeldLog {
  bool held = false;
  uint32_t cause = 0;
  uint32_t line = 0;
};

HeldLog& held_log() {
  static HeldLog log;
  return log;
}

// The bench's register check, with the log fields of a cause 9 to 11 taken
// from the specification instead of the model
void expect_registers(Bench& bench) {
  if (!held_log().held) {
    bench.expect_state();
    return;
  }
  bench.expect_register(reg::kCtrl, "CTRL");
  bench.expect_register(reg::kStatus, "STATUS");
  bench.expect_register(reg::kErrStatus, "ERR_STATUS");
  bench.expect_register(reg::kErrFrame, "ERR_FRAME");
  uint32_t err_cause = (bench.model().apb_read(reg::kErrCause) & reg::kErrCauseValid) | held_log().cause;
  uint32_t got_cause = bench.read(reg::kErrCause);
  uint32_t got_line = bench.read(reg::kErrLine);
  bench.check(got_cause == err_cause, "ERR_CAUSE reads " + hex(got_cause) + ", expected " + hex(err_cause));
  bench.check(got_line == held_log().line,
              "ERR_LINE reads " + std::to_string(got_line) + ", expected " + std::to_string(held_log().line));
  for (int index = 0; index < reg::kCounters; index++) {
    bench.expect_register(reg::counter(index), reg::counter_name(index));
  }
  bench.check(bench.env().irq() == bench.model().irq(), std::string("irq is ") + (bench.env().irq() ? "high" : "low") +
                                                            ", model " + (bench.model().irq() ? "high" : "low"));
}

// Pixel events of an aborted frame need only reach the model's count, as in
// the bench's own check after an abort
void expect_registers_after_abort(Bench& bench) {
  for (int index = reg::kCounterAlignCorrected; index < reg::kCounters; index++) {
    uint32_t got = bench.read(reg::counter(index));
    uint32_t expected = bench.model().counter(static_cast<da::Counter>(index));
    bench.check(got >= expected, std::string(reg::counter_name(index)) + " reads " + std::to_string(got) +
                                     ", below the model's " + std::to_string(expected));
    bench.write(reg::counter(index), 0);
  }
  expect_registers(bench);
}

void expect_log(Bench& bench, int cause, int exposure, int line, uint32_t other_causes = 0) {
  uint32_t modelled = bench.model().apb_read(reg::kErrStatus) & ~reg::cause_bit(da::kCauseOutBuffer);
  uint32_t status = modelled | reg::cause_bit(cause) | other_causes;
  uint32_t err_cause = reg::kErrCauseValid | (static_cast<uint32_t>(exposure) << 8) | static_cast<uint32_t>(cause);
  uint32_t frame = bench.model().apb_read(reg::kErrFrame);
  uint32_t got_status = bench.read(reg::kErrStatus);
  uint32_t got_cause = bench.read(reg::kErrCause);
  uint32_t got_frame = bench.read(reg::kErrFrame);
  uint32_t got_line = bench.read(reg::kErrLine);
  bench.check(got_status == status, "ERR_STATUS reads " + hex(got_status) + ", expected " + hex(status));
  bench.check(got_cause == err_cause, "ERR_CAUSE reads " + hex(got_cause) + ", expected " + hex(err_cause));
  bench.check(got_frame == frame, "ERR_FRAME reads " + std::to_string(got_frame) + ", expected " + std::to_string(frame));
  bench.check(got_line == static_cast<uint32_t>(line),
              "ERR_LINE reads " + std::to_string(got_line) + ", expected " + std::to_string(line));
  held_log().held = true;
  held_log().cause = err_cause & ~reg::kErrCauseValid;
  held_log().line = static_cast<uint32_t>(line);
  bool irq = (status & bench.read(reg::kIrqEnable)) != 0;
  bench.check(bench.env().irq() == irq, std::string("irq is ") + (bench.env().irq() ? "high" : "low") +
                                           " with ERR_STATUS " + hex(got_status));
}

// Every frame start ends in exactly one done or abort event.
void expect_events_balanced(Bench& bench) {
  uint32_t starts = bench.counter(reg::kCounterFrameStart);
  uint32_t done = bench.counter(reg::kCounterFrameDone);
  uint32_t aborts = bench.counter(reg::kCounterFrameAbort);
  bench.report("frame_events", std::to_string(starts) + " starts, " + std::to_string(done) + " done, " +
                                   std::to_string(aborts) + " aborted");
  bench.check(starts == done + aborts, "frame starts " + std::to_string(starts) + " but done plus abort " +
                                           std::to_string(done + aborts));
}

// The abort drained, the bus quiet, and the model told
void settle_abort(Bench& bench) {
  bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(20000);
}

bool aborting(Bench& bench) { return (bench.status() & reg::kStatusAborting) != 0; }

// STREAM FAULTS
void stream_fault(Bench& bench, StreamFault kind, int amount) {
  cases::Geometry geometry{64, 32, 2, 5, 1};
  da::Config config = cases::basic_config(geometry, 0x30000, 0x50000);
  if (kind == StreamFault::kBeatGap) config.word[cases::kGapLimit] = 40;
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);

  FaultPlan plan;
  plan.kind = kind;
  plan.exposure = 1;
  plan.line = 16;
  plan.amount = amount;
  plan.gap_limit = 40;
  bench.env().arm_irq_monitor();
  bench.env().stream.clear_fault();
  ExpectedFault expected = bench.env().stream.push_frame(
      cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2, traffic.gaps,
      plan);
  bench.check(expected.valid, "test error: the planned fault has no expected cause");
  bench.model().frame_start();
  if (kind == StreamFault::kMisplacedStart) {
    bench.model().frame_start_fault(expected.cause, expected.exposure, expected.line);
  } else {
    bench.model().fault(expected.cause, expected.exposure, expected.line);
  }
  bench.env().wait_until([&] { return bench.env().stream.fault_seen(); }, 400000, "the faulting beat");
  measure_irq(bench, fault_name(kind), bench.env().stream.fault_cycle(), kStreamIrqCycles);
  settle_abort(bench);
  expect_registers_after_abort(bench);
  bench.clear_errors();

  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

// WRITE AND READ ERRORS
void out_write_error(Bench& bench) {
  cases::Geometry geometry{64, 32, 1, 3, 0};
  da::Config config = cases::basic_config(geometry, 0x7f000, 0x90000);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);

  Env& env = bench.env();
  env.out_write.settings().write_errors[env.out_write.aw_accepted() + 9] = RESP_SLVERR;
  env.arm_irq_monitor();
  env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                        geometry.d2, traffic.gaps);
  bench.model().frame_start();
  env.wait_until([&] { return env.out_write.error_responses() > 0; }, 400000, "the error response");

  // The line is the Y row of the burst, or 2r + 1 for UV row r.
  uint64_t address = 0;
  for (const BurstRecord& record : env.out_write.bursts()) {
    if (record.resp != RESP_OKAY) address = record.address;
  }
  int line = address >= 0x90000 ? static_cast<int>(2 * ((address - 0x90000) / 128) + 1)
                                 : static_cast<int>((address - 0x7f000) / 128);
  bench.model().fault(da::kCauseOutWrite, 0, line);
  measure_irq(bench, "out_write", env.out_write.first_error_cycle(), kLineTime);
  settle_abort(bench);
  expect_registers_after_abort(bench);
  bench.clear_errors();

  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

// Reference errors do not abort. The frame with the error completes, and the
// frames after it must match the model.
void ref_error(Bench& bench, bool write) {
  cases::Geometry geometry{256, 32, 0, 3, 0};
  Traffic traffic = busy_traffic();
  bring_up(bench, temporal_config(geometry), traffic);
  int cause = write ? reg::kCauseRefWrite : reg::kCauseRefRead;
  bench.write(reg::kIrqEnable, DA_ISP_CAUSE_FATAL_MASK | reg::cause_bit(cause));
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);

  Env& env = bench.env();
  env.arm_irq_monitor();
  da::Injection injection;
  if (write) {
    da::Stamp newest = bench.model().newest_stamp();
    env.ref_write.settings().write_error_addresses[bench.reference_address(newest, false, 12, 0)] = RESP_SLVERR;
  } else {
    injection.ref_read.push_back({geometry.height / 2, 3, RESP_SLVERR});
  }
  da::FrameResult faulted = bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()),
                                            geometry.d1, geometry.d2, traffic.gaps, true, injection);
  if (write) bench.model().ref_write_error(faulted.stamp);
  bench.check(write || faulted.uses_reference, "test error: the frame with the read error uses no reference");
  uint64_t cause_cycle = write ? env.ref_write.first_error_cycle() : env.ref_read.first_error_cycle();
  bench.check(cause_cycle != 0, "test error: no error response was given");
  measure_irq(bench, write ? "ref_write" : "ref_read", cause_cycle, kLineTime);
  bench.wait_idle(20000);
  expect_registers(bench);
  bench.clear_errors();

  for (int index = 0; index < 2; index++) {
    da::FrameResult after = bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()),
                                            geometry.d1, geometry.d2, traffic.gaps);
    bench.check(index == 1 || after.uses_reference != write, "test error: history after the error is not as planned");
  }
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

// WATCHDOG
// A frame whose input stops after a third of its lines, at a limit that a
// whole frame keeps well within
void watchdog_expiry(Bench& bench) {
  const uint32_t limit = 60000;
  cases::Geometry geometry{64, 32, 2, 5, 0};
  da::Config config = cases::basic_config(geometry, 0x30000, 0x50000);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  bench.write(DA_ISP_WATCHDOG, limit);
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  const FrameTraffic& clean = bench.env().stream.traffic(bench.env().stream.last_frame_id());
  bench.report("clean_frame_input_cycles", static_cast<double>(clean.last_cycle - clean.first_cycle));
  bench.wait_idle(20000);
  bench.check(bench.read(reg::kErrStatus) == 0, "a fault was raised in a frame within the watchdog limit");

  Env& env = bench.env();
  env.arm_irq_monitor();
  std::vector<StreamBeat> beats =
      frame_beats(env.stream, cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                  geometry.d2);
  int id = env.stream.last_frame_id();
  push_beats(env.stream, beats, 0, beats.size() / 3);
  bench.model().frame_start();
  env.wait_until([&] { return env.stream.traffic(id).started; }, 100000, "the frame start");
  uint64_t start = env.stream.traffic(id).first_cycle;
  env.wait_until([&] { return env.irq_rose(); }, limit + 20000, "irq from the watchdog");
  model_fault(bench);
  measure_irq(bench, "watchdog", start + limit, kLineTime);
  settle_abort(bench);
  expect_log(bench, DA_ISP_CAUSE_WATCHDOG, 0, 0);
  bench.clear_errors();
  expect_registers_after_abort(bench);

  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

// Limit 0: a frame whose input pauses far beyond any limit still completes.
void watchdog_disabled(Bench& bench) {
  cases::Geometry geometry{64, 32, 2, 5, 0};
  da::Config config = cases::basic_config(geometry, 0x30000, 0x50000);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  bench.check(bench.read(DA_ISP_WATCHDOG) == DA_ISP_WATCHDOG_RESET, "WATCHDOG is not at its reset value");
  bench.check(bench.read(DA_ISP_ABORT_LIMIT) == DA_ISP_ABORT_LIMIT_RESET, "ABORT_LIMIT is not at its reset value");
  bench.check(bench.read(DA_ISP_BUS_TIMEOUT) == kBusTimeoutReset, "BUS_TIMEOUT is not at its reset value");
  bench.check(bench.read(reg::kIrqEnable) == DA_ISP_CAUSE_FATAL_MASK, "IRQ_ENABLE is not at its reset value 0x1FFF");
  bench.write(DA_ISP_WATCHDOG, 0);
  bench.check(bench.read(DA_ISP_WATCHDOG) == 0, "WATCHDOG does not read back 0");

  Env& env = bench.env();
  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  da::FrameResult expected = bench.model().run_frame(frame);
  env.out_memory.clear();
  std::vector<StreamBeat> beats = frame_beats(env.stream, frame, geometry.d1, geometry.d2);
  push_beats(env.stream, beats, 0, beats.size() / 2);
  env.wait_until([&] { return env.stream.idle(); }, 100000, "the first half of the frame");
  env.step(150000);
  bench.check(bench.read(reg::kErrStatus) == 0, "a fault was raised with the watchdog disabled");
  bench.check(!env.irq(), "irq rose with the watchdog disabled");
  push_beats(env.stream, beats, beats.size() / 2, beats.size());
  bench.wait_counter(reg::kCounterFrameDone, 1, 400000);
  bench.wait_bus_quiet(20000);
  bench.compare_merge(expected, 0);
  bench.compare_memory(expected);
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

// A limit written below the age of a running frame faults at once.
void watchdog_lowered(Bench& bench) {
  cases::Geometry geometry{64, 32, 2, 5, 0};
  da::Config config = cases::basic_config(geometry, 0x30000, 0x50000);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);

  Env& env = bench.env();
  std::vector<StreamBeat> beats =
      frame_beats(env.stream, cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                  geometry.d2);
  int id = env.stream.last_frame_id();
  push_beats(env.stream, beats, 0, beats.size() / 3);
  bench.model().frame_start();
  env.wait_until([&] { return env.stream.traffic(id).started; }, 100000, "the frame start");
  uint64_t start = env.stream.traffic(id).first_cycle;
  env.wait_until([&] { return env.cycle() >= start + 40000; }, 100000, "the frame to age");
  bench.check(bench.read(reg::kErrStatus) == 0, "a fault was raised below the reset watchdog limit");

  // Measured from the setup phase of the write, so the figure includes the
  // two APB cycles.
  env.arm_irq_monitor();
  uint64_t written = env.cycle();
  bench.write(DA_ISP_WATCHDOG, 10000);
  model_fault(bench);
  measure_irq(bench, "watchdog_lowered", written, kStreamIrqCycles);
  settle_abort(bench);
  expect_log(bench, DA_ISP_CAUSE_WATCHDOG, 0, 0);
  bench.clear_errors();
  expect_registers_after_abort(bench);

  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

// Two frames in flight: the older one waits for B responses that the slave
// holds back from the end of its input on, the newer one runs behind it. The
// watchdog aborts both.
void watchdog_two_frames(Bench& bench) {
  const uint32_t limit = 40000;
  cases::Geometry geometry{64, 32, 2, 5, 0};
  da::Config config = cases::basic_config(geometry, 0x30000, 0x50000);
  Traffic traffic = busy_traffic();
  bring_up(bench, config, traffic);
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);
  bench.write(DA_ISP_BUS_TIMEOUT, 0);
  bench.write(DA_ISP_WATCHDOG, limit);

  Env& env = bench.env();
  env.arm_irq_monitor();
  int first = env.stream.last_frame_id() + 1;
  env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                        geometry.d2, traffic.gaps, {}, first);
  env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                        geometry.d2, traffic.gaps, {}, first + 1);
  bench.model().frame_start();
  bench.model().frame_start();
  env.wait_until([&] { return env.stream.traffic(first).finished; }, limit, "the input of the first frame");
  env.out_write.hang(Channel::kB, env.out_write.bursts_done());
  env.wait_until([&] { return env.stream.traffic(first + 1).started; }, limit, "the second frame start");
  uint64_t start = env.stream.traffic(first).first_cycle;
  env.wait_until([&] { return env.cycle() >= start + limit / 2; }, limit, "the frames to age");
  bench.check(bench.counter(reg::kCounterFrameDone) == 1, "test error: the first frame was done before its B responses were held");
  uint32_t in_flight = (bench.status() & reg::kStatusInFlightMask) >> reg::kStatusInFlightShift;
  bench.check(in_flight == 2, "test error: " + std::to_string(in_flight) + " frames in flight, not two");
  env.wait_until([&] { return env.irq_rose(); }, limit + 20000, "irq from the watchdog");
  model_fault(bench);
  measure_irq(bench, "watchdog_two_frames", start + limit, kLineTime);
  env.step(300);
  bench.check(aborting(bench), "the abort ended with B responses held back");
  env.out_write.release(Channel::kB);
  settle_abort(bench);
  expect_log(bench, DA_ISP_CAUSE_WATCHDOG, 0, 0);
  bench.clear_errors();
  expect_registers_after_abort(bench);
  bench.check(bench.counter(reg::kCounterFrameAbort) == 2, "the watchdog abort did not end both frames");

  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

// BUS TIMEOUTS
struct HangPlan {
  int master = kMasterOut;
  Channel channel = Channel::kAw;
};

std::string hang_name(const HangPlan& plan) {
  return std::string(plan.master == kMasterOut ? "out_" : "ref_") + channel_name(plan.channel);
}

// Arms the hang from the fifth burst of the next frame on the channel, for
// W and R after the second beat of that burst.
void arm_hang(Bench& bench, const HangPlan& plan) {
  Env& env = bench.env();
  int beat = plan.channel == Channel::kW || plan.channel == Channel::kR ? 2 : 0;
  if (plan.master == kMasterOut) {
    env.out_write.hang(plan.channel, env.out_write.bursts_done() + 4, beat);
  } else if (plan.channel == Channel::kAr || plan.channel == Channel::kR) {
    env.ref_read.hang(plan.channel, env.ref_read.ar_accepted() + 4, beat);
  } else {
    env.ref_write.hang(plan.channel, env.ref_write.bursts_done() + 4, beat);
  }
}

void release_hang(Bench& bench, const HangPlan& plan) {
  Env& env = bench.env();
  if (plan.master == kMasterOut) {
    env.out_write.release(plan.channel);
  } else if (plan.channel == Channel::kAr || plan.channel == Channel::kR) {
    env.ref_read.release(plan.channel);
  } else {
    env.ref_write.release(plan.channel);
  }
}

StallWatch& hang_watch(Bench& bench, const HangPlan& plan) {
  Env& env = bench.env();
  if (plan.master == kMasterOut) return env.out_write.stall(plan.channel);
  if (plan.channel == Channel::kAr || plan.channel == Channel::kR) return env.ref_read.stall(plan.channel);
  return env.ref_write.stall(plan.channel);
}

void set_stall_marks(Bench& bench, uint64_t cycles) {
  bench.env().out_write.set_stall_mark(cycles);
  bench.env().ref_write.set_stall_mark(cycles);
  bench.env().ref_read.set_stall_mark(cycles);
}

struct HungFrame {
  cases::Geometry geometry;
  Traffic traffic;
  bool temporal = false;
};

// First clean frame, then a frame whose channel hangs, until irq
HungFrame start_hung_frame(Bench& bench, const HangPlan& plan, uint32_t abort_limit = DA_ISP_ABORT_LIMIT_RESET) {
  HungFrame hung;
  hung.temporal = plan.master == kMasterRef;
  hung.geometry = hung.temporal ? cases::Geometry{256, 32, 0, 3, 0} : cases::Geometry{64, 32, 2, 5, 1};
  hung.traffic = busy_traffic();
  da::Config config = hung.temporal ? temporal_config(hung.geometry) : cases::basic_config(hung.geometry, 0x30000, 0x50000);
  bring_up(bench, config, hung.traffic);
  if (abort_limit != DA_ISP_ABORT_LIMIT_RESET) bench.write(DA_ISP_ABORT_LIMIT, abort_limit);
  const cases::Geometry& geometry = hung.geometry;
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  hung.traffic.gaps);
  bench.wait_idle(20000);

  Env& env = bench.env();
  set_stall_marks(bench, kBusTimeoutReset);
  arm_hang(bench, plan);
  env.arm_irq_monitor();
  env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                        geometry.d2, hung.traffic.gaps);
  bench.model().frame_start();
  env.wait_until([&] { return env.irq_rose(); }, 400000, "irq from the hung " + hang_name(plan) + " channel");
  return hung;
}

// The stall that reached the timeout is the cause. irq must not come before
// the stall is BUS_TIMEOUT cycles long.
void measure_timeout(Bench& bench, const HangPlan& plan, uint64_t timeout) {
  StallWatch& watch = hang_watch(bench, plan);
  bench.report("longest_stall_cycles", static_cast<double>(watch.longest));
  bench.check(watch.first_reaching != 0, "irq rose before the " + hang_name(plan) + " stall reached " +
                                             std::to_string(timeout) + " cycles (longest " +
                                             std::to_string(watch.longest) + ")");
  uint64_t latency = measure_irq(bench, "bus_timeout_" + hang_name(plan), watch.first_reaching, kTimeoutIrqCycles);
  bench.check(latency + 1 >= timeout, "irq rose " + std::to_string(latency) + " cycles into a stall, below BUS_TIMEOUT");
}

void finish_after_release(Bench& bench, const HungFrame& hung) {
  const cases::Geometry& geometry = hung.geometry;
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  hung.traffic.gaps);
  if (hung.temporal) {
    da::FrameResult again = bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()),
                                            geometry.d1, geometry.d2, hung.traffic.gaps);
    bench.check(again.uses_reference, "test error: the second frame after the abort has no history");
  }
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

void bus_timeout(Bench& bench, const HangPlan& plan) {
  HungFrame hung = start_hung_frame(bench, plan);
  model_fault(bench);
  measure_timeout(bench, plan, kBusTimeoutReset);

  // The abort cannot finish while the channel hangs
  bench.env().step(500);
  bench.check(aborting(bench), "the abort ended while the " + hang_name(plan) + " channel hangs");
  release_hang(bench, plan);
  settle_abort(bench);
  expect_log(bench, DA_ISP_CAUSE_BUS_TIMEOUT, plan.master, static_cast<int>(plan.channel));
  bench.clear_errors();
  expect_registers_after_abort(bench);
  finish_after_release(bench, hung);
}

// A stall just below the reset limit passes. At a programmed limit of 1,000
// a W stall of 1,500 cycles, which then ends by itself, times out.
void timeout_limit(Bench& bench) {
  const uint32_t limit = 1000;
  cases::Geometry geometry{64, 32, 2, 5, 1};
  Traffic traffic = busy_traffic();
  bring_up(bench, cases::basic_config(geometry, 0x30000, 0x50000), traffic);
  Env& env = bench.env();
  env.out_write.hang(Channel::kAw, env.out_write.aw_accepted() + 4, 0, 0, kBusTimeoutReset - 96);
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);
  uint64_t longest = env.out_write.stall(Channel::kAw).longest;
  bench.report("stall_below_limit_cycles", static_cast<double>(longest));
  bench.check(longest >= 3000, "test error: the AW stall was only " + std::to_string(longest) + " cycles");
  bench.check(bench.read(reg::kErrStatus) == 0, "a stall below BUS_TIMEOUT raised a fault");

  bench.write(DA_ISP_BUS_TIMEOUT, limit);
  set_stall_marks(bench, limit);
  env.out_write.hang(Channel::kW, env.out_write.bursts_done() + 4, 2, 0, 1500);
  env.arm_irq_monitor();
  env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                        geometry.d2, traffic.gaps);
  bench.model().frame_start();
  env.wait_until([&] { return env.irq_rose(); }, 400000, "irq from the W stall");
  model_fault(bench);
  StallWatch& watch = env.out_write.stall(Channel::kW);
  bench.check(watch.first_reaching != 0, "irq rose before the W stall reached " + std::to_string(limit) + " cycles");
  uint64_t latency = measure_irq(bench, "bus_timeout_limit_1000", watch.first_reaching, limit + 4);
  bench.check(latency + 1 >= limit, "irq rose " + std::to_string(latency) + " cycles into a stall, below BUS_TIMEOUT");
  settle_abort(bench);
  expect_log(bench, DA_ISP_CAUSE_BUS_TIMEOUT, kMasterOut, static_cast<int>(Channel::kW));
  bench.clear_errors();
  expect_registers_after_abort(bench);

  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

// B responses are held back from the end of a frame's input on, and a stream
// fault early in the next frame starts the abort of both. The B timer then
// fires inside the abort: its cause bit is set, the log keeps the stream
// fault, and no second abort runs.
void timeout_during_abort(Bench& bench) {
  cases::Geometry geometry{64, 32, 2, 5, 0};
  Traffic traffic = busy_traffic();
  bring_up(bench, cases::basic_config(geometry, 0x30000, 0x50000), traffic);
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);

  Env& env = bench.env();
  set_stall_marks(bench, kBusTimeoutReset);
  int first = env.stream.last_frame_id() + 1;
  env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                        geometry.d2, traffic.gaps, {}, first);
  FaultPlan plan;
  plan.kind = StreamFault::kRepeatedLine;
  plan.exposure = 0;
  plan.line = 2;
  env.stream.clear_fault();
  ExpectedFault expected = env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()),
                                                 geometry.d1, geometry.d2, traffic.gaps, plan);
  bench.model().frame_start();
  bench.model().frame_start();
  bench.model().fault(expected.cause, expected.exposure, expected.line);
  env.wait_until([&] { return env.stream.traffic(first).finished; }, 100000, "the input of the first frame");
  env.out_write.hang(Channel::kB, env.out_write.bursts_done());
  env.arm_irq_monitor();
  env.wait_until([&] { return env.stream.fault_seen(); }, 400000, "the faulting beat");
  measure_irq(bench, "line_order_with_b_held", env.stream.fault_cycle(), kStreamIrqCycles);
  bench.check(env.out_write.stall(Channel::kB).first_reaching == 0,
              "test error: the B stall reached BUS_TIMEOUT before the stream fault");
  bench.check(bench.counter(reg::kCounterFrameDone) == 1, "test error: the first frame was done before its B responses were held");
  env.wait_until([&] { return env.out_write.completed_waiting() > 0; }, 20000, "a burst waiting for its B response");

  env.wait_until([&] { return (bench.read(reg::kErrStatus) & reg::cause_bit(DA_ISP_CAUSE_BUS_TIMEOUT)) != 0; },
                 3 * kBusTimeoutReset, "BUS_TIMEOUT inside the abort");
  bench.check(env.out_write.stall(Channel::kB).first_reaching != 0, "BUS_TIMEOUT set before the B stall reached the limit");
  bench.check(aborting(bench), "the abort ended with B responses held back");
  uint32_t modelled = bench.model().apb_read(reg::kErrStatus) | reg::cause_bit(DA_ISP_CAUSE_BUS_TIMEOUT);
  uint32_t status = bench.read(reg::kErrStatus);
  bench.check(status == modelled, "ERR_STATUS reads " + hex(status) + ", expected " + hex(modelled));
  bench.expect_register(reg::kErrCause, "ERR_CAUSE");
  bench.expect_register(reg::kErrFrame, "ERR_FRAME");
  bench.expect_register(reg::kErrLine, "ERR_LINE");

  env.out_write.release(Channel::kB);
  settle_abort(bench);
  bench.check(bench.counter(reg::kCounterFrameAbort) == 2, "the two frames in flight did not end in two aborts");
  bench.clear_errors();
  expect_registers_after_abort(bench);
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

// AW and W of m_out hang from the same burst, so both stalls start within a
// cycle or two and both timers expire close together. The stall that started
// first must be logged, on a tie the lower channel code, and the second
// expiry falls inside the abort and changes nothing.
void timeout_two_channels(Bench& bench) {
  cases::Geometry geometry{64, 32, 2, 5, 1};
  Traffic traffic = busy_traffic();
  traffic.aw_stall = 0.0;
  traffic.w_stall = 0.0;
  bring_up(bench, cases::basic_config(geometry, 0x30000, 0x50000), traffic);
  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);

  Env& env = bench.env();
  set_stall_marks(bench, kBusTimeoutReset);
  uint64_t burst = env.out_write.bursts_done() + 4;
  env.out_write.hang(Channel::kAw, burst);
  env.out_write.hang(Channel::kW, burst);
  env.arm_irq_monitor();
  env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                        geometry.d2, traffic.gaps);
  bench.model().frame_start();
  env.wait_until([&] { return env.irq_rose(); }, 400000, "irq from the hung AW and W channels");
  model_fault(bench);
  env.step(200);
  uint64_t aw_start = env.out_write.stall(Channel::kAw).first_reaching;
  uint64_t w_start = env.out_write.stall(Channel::kW).first_reaching;
  bench.report("aw_stall_start", static_cast<double>(aw_start));
  bench.report("w_stall_start", static_cast<double>(w_start));
  bench.check(aw_start != 0 || w_start != 0, "irq rose before either stall reached BUS_TIMEOUT");
  bench.check(aw_start != 0 && w_start != 0, "test error: only one of the stalls reached BUS_TIMEOUT");
  Channel first = w_start != 0 && (aw_start == 0 || w_start < aw_start) ? Channel::kW : Channel::kAw;
  measure_irq(bench, std::string("bus_timeout_two_channels_") + channel_name(first),
              first == Channel::kAw ? aw_start : w_start, kTimeoutIrqCycles);
  bench.check(aborting(bench), "the abort ended while AW and W hang");
  env.out_write.release_all();
  settle_abort(bench);
  expect_log(bench, DA_ISP_CAUSE_BUS_TIMEOUT, kMasterOut, static_cast<int>(first));
  bench.clear_errors();
  expect_registers_after_abort(bench);
  bench.check(bench.counter(reg::kCounterFrameAbort) == 1, "the frame did not end in one abort");

  bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1, geometry.d2,
                  traffic.gaps);
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

// BUS HANG
// The slave never answers, so the abort cannot finish. After ABORT_LIMIT
// cycles the block declares the bus hung and takes no frame until reset.
void bus_hang(Bench& bench, const HangPlan& plan) {
  const uint32_t abort_limit = 3000;
  HungFrame hung = start_hung_frame(bench, plan, abort_limit);
  Env& env = bench.env();
  model_fault(bench);
  uint64_t irq_cycle = env.irq_rise_cycle();
  env.wait_until([&] { return (bench.status() & DA_ISP_STATUS_BUS_HANG_MASK) != 0; }, 100000, "STATUS.bus_hang");
  uint64_t hang_seen = env.cycle();
  bench.report("bus_hang_after_irq_cycles", static_cast<double>(hang_seen - irq_cycle));
  std::printf("bus_hang_latency %s %llu\n", hang_name(plan).c_str(), static_cast<unsigned long long>(hang_seen - irq_cycle));
  bench.check(hang_seen - irq_cycle + 8 >= abort_limit, "STATUS.bus_hang set before the abort ran ABORT_LIMIT cycles");
  bench.check(hang_seen - irq_cycle <= abort_limit + 200, "STATUS.bus_hang set more than 200 cycles after ABORT_LIMIT");
  bench.check(aborting(bench), "STATUS.aborting clear while the bus hangs");
  expect_log(bench, DA_ISP_CAUSE_BUS_TIMEOUT, plan.master, static_cast<int>(plan.channel),
             reg::cause_bit(DA_ISP_CAUSE_BUS_HANG));

  // Beats discarded with TREADY high, starts not counted
  uint32_t starts = bench.counter(reg::kCounterFrameStart);
  uint32_t done = bench.counter(reg::kCounterFrameDone);
  uint32_t aborts = bench.counter(reg::kCounterFrameAbort);
  const cases::Geometry& geometry = hung.geometry;
  env.wait_until([&] { return env.stream.idle(); }, 400000, "the hung frame to drain");
  uint64_t low_before = env.tready_low_cycles();
  uint64_t out_issued = env.out_write.aw_issued();
  env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                        geometry.d2, hung.traffic.gaps);
  env.wait_until([&] { return env.stream.idle(); }, 400000, "a frame sent into the hang");
  bench.report("tready_low_during_hang", static_cast<double>(env.tready_low_cycles() - low_before));
  bench.check(env.tready_low_cycles() == low_before, "s_axis_tready was low while the bus hangs");
  bench.check(bench.counter(reg::kCounterFrameStart) == starts, "a frame start was counted while the bus hangs");

  // Released: the abort completes, but no new frame is taken
  release_hang(bench, plan);
  env.wait_until([&] { return !aborting(bench); }, 100000, "the abort to complete after the release");
  bench.model().abort_complete();
  bench.wait_bus_quiet(20000);
  bench.check(bench.counter(reg::kCounterFrameAbort) == aborts + 1, "the hung frame did not end in one abort");
  bench.check(bench.counter(reg::kCounterFrameDone) == done, "a frame ended done while the bus hangs");
  bench.check((bench.status() & DA_ISP_STATUS_BUS_HANG_MASK) != 0, "STATUS.bus_hang cleared without reset");
  // Straight to the block, because the model has no bus hang
  env.write(reg::kCtrl, 0);
  env.write(reg::kCtrl, reg::kCtrlEnable);
  env.step(100);
  env.stream.push_frame(cases::random_frame(geometry.width, geometry.height, bench.random()), geometry.d1,
                        geometry.d2, hung.traffic.gaps);
  env.wait_until([&] { return env.stream.idle(); }, 400000, "a frame sent after the release");
  env.step(20000);
  bench.check(bench.counter(reg::kCounterFrameStart) == starts, "a frame start was counted after the bus hang");
  bench.check(env.out_write.aw_issued() == out_issued, "a frame was written after the bus hang");
  bench.check(env.tready_low_cycles() == low_before, "s_axis_tready was low after the bus hang");
  bench.check(bench.counter(reg::kCounterFrameAbort) == aborts + 1 && bench.counter(reg::kCounterFrameDone) == done,
              "frame events after the bus hang");

  // Reset of the block and the bus models, then a clean frame
  bench.power_up();
  held_log() = HeldLog{};
  bench.check((bench.status() & DA_ISP_STATUS_BUS_HANG_MASK) == 0, "STATUS.bus_hang survived reset");
  bench.apply_traffic(hung.traffic);
  da::Config config = hung.temporal ? temporal_config(geometry) : cases::basic_config(geometry, 0x30000, 0x50000);
  bench.load_config(config);
  bench.commit();
  bench.enable(true);
  finish_after_release(bench, hung);
}

// QUIET TRAFFIC
// Full-width frames with the temporal denoiser on, 256-cycle reads and 25 %
// backpressure on every channel, at the reset BUS_TIMEOUT
void timeouts_quiet(Bench& bench) {
  cases::Geometry geometry{3840, 32, 0, 16, 0};
  Traffic traffic = busy_traffic();
  traffic.read_latency = 256;
  traffic.write_latency = 64;
  bring_up(bench, temporal_config(geometry), traffic);
  bench.check(bench.read(DA_ISP_BUS_TIMEOUT) == kBusTimeoutReset, "BUS_TIMEOUT is not at its reset value");
  const int frames = 3;
  for (int index = 0; index < frames; index++) {
    da::FrameResult expected = bench.run_frame(cases::random_frame(geometry.width, geometry.height, bench.random()),
                                               geometry.d1, geometry.d2, traffic.gaps);
    bench.check(index == 0 || expected.uses_reference, "test error: a frame after the first has no history");
  }
  uint64_t longest = 0;
  for (int channel = 0; channel < kChannels; channel++) {
    Channel code = static_cast<Channel>(channel);
    uint64_t out = channel < 3 ? bench.env().out_write.stall(code).longest : 0;
    uint64_t ref = channel < 3 ? bench.env().ref_write.stall(code).longest : bench.env().ref_read.stall(code).longest;
    bench.report(std::string("longest_stall_out_") + channel_name(code), static_cast<double>(out));
    bench.report(std::string("longest_stall_ref_") + channel_name(code), static_cast<double>(ref));
    longest = std::max({longest, out, ref});
  }
  bench.check(longest < kBusTimeoutReset, "test error: a stall of " + std::to_string(longest) + " cycles");
  uint32_t status = bench.read(reg::kErrStatus);
  bench.check((status & reg::cause_bit(DA_ISP_CAUSE_BUS_TIMEOUT)) == 0, "BUS_TIMEOUT set in normal traffic");
  bench.check((status & DA_ISP_CAUSE_FATAL_MASK) == 0, "a fatal cause set in normal traffic: " + hex(status));
  bench.wait_idle(20000);
  expect_registers(bench);
  expect_events_balanced(bench);
}

struct StreamKind {
  StreamFault kind;
  int amount;
};

Registrar recovery_timeouts([] {
  const StreamKind kinds[] = {
      {StreamFault::kShortLine, 3},     {StreamFault::kLongLine, 2},     {StreamFault::kMissingLine, 1},
      {StreamFault::kRepeatedLine, 1},  {StreamFault::kSwappedLines, 1}, {StreamFault::kExposureIndex, 1},
      {StreamFault::kMisplacedStart, 1}, {StreamFault::kBeatGap, 5},     {StreamFault::kStaggerBeyond, 2}};
  for (const StreamKind& kind : kinds) {
    add_test(std::string("recovery_latency_") + fault_name(kind.kind),
             [kind](Bench& bench) { stream_fault(bench, kind.kind, kind.amount); });
  }
  add_test("recovery_latency_out_write", out_write_error);
  add_test("recovery_latency_ref_write", [](Bench& bench) { ref_error(bench, true); });
  add_test("recovery_latency_ref_read", [](Bench& bench) { ref_error(bench, false); });
  add_test("recovery_latency_watchdog", watchdog_expiry);

  const HangPlan plans[] = {{kMasterOut, Channel::kAw}, {kMasterOut, Channel::kW},  {kMasterOut, Channel::kB},
                            {kMasterRef, Channel::kAw}, {kMasterRef, Channel::kW},  {kMasterRef, Channel::kB},
                            {kMasterRef, Channel::kAr}, {kMasterRef, Channel::kR}};
  for (const HangPlan& plan : plans) {
    add_test("bus_timeout_" + hang_name(plan), [plan](Bench& bench) { bus_timeout(bench, plan); });
  }
  add_test("bus_timeout_quiet_traffic", timeouts_quiet, 4'000'000);
  add_test("bus_timeout_limit", timeout_limit);
  add_test("bus_timeout_during_abort", timeout_during_abort);
  add_test("bus_timeout_two_channels", timeout_two_channels);
  add_test("bus_hang_out_b", [](Bench& bench) { bus_hang(bench, {kMasterOut, Channel::kB}); });
  add_test("bus_hang_ref_r", [](Bench& bench) { bus_hang(bench, {kMasterRef, Channel::kR}); });

  add_test("watchdog_disabled", watchdog_disabled);
  add_test("watchdog_lowered", watchdog_lowered);
  add_test("watchdog_two_frames", watchdog_two_frames);
});

}  // namespace

}  // namespace tb
