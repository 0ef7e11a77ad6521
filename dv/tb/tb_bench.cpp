#include "tb_bench.h"

#include <algorithm>
#include <cstdio>
#include <set>

#include "tb_ref_word.h"
#include "tb_regs.h"

namespace tb {

namespace {

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

EnvOptions env_options(const TestArgs& args) {
  EnvOptions options;
  options.name = args.name;
  options.seed = args.seed;
  options.watchdog = args.watchdog;
  options.plusargs = args.plusargs;
  return options;
}

}  // namespace

Traffic quiet_traffic() { return Traffic{}; }

Traffic busy_traffic() {
  Traffic traffic;
  traffic.aw_stall = 0.25;
  traffic.w_stall = 0.25;
  traffic.b_stall = 0.25;
  traffic.write_latency = 24;
  traffic.gaps.mode = GapMode::kRandom;
  traffic.gaps.probability = 0.1;
  traffic.gaps.max_gap = 3;
  return traffic;
}

// m_ref carries up to 16 frame and 8 scrub bursts each way
Bench::Bench(const TestArgs& args) : args_(args), env_(env_options(args)), random_(args.seed) {
  AxiSlaveSettings& read = env_.ref_read.settings();
  read.max_reads = 24;
  read.frame_limit = 16;
  read.scrub_limit = 8;
  AxiSlaveSettings& write = env_.ref_write.settings();
  write.word_strobes = true;
  write.frame_limit = 16;
  write.scrub_limit = 8;

  // Scrub traffic told apart by the model's sweeps
  model_.set_sweep_listener([this](const da::Sweep* sweep) {
    if (!sweep) {
      env_.ref_read.drop_expected_scrub();
      env_.ref_write.drop_expected_scrub();
      return;
    }
    std::vector<ScrubBurstKey> reads, writes;
    for (const da::ScrubBurst& burst : sweep->bursts) {
      ScrubBurstKey key{burst.address, (burst.words + 3) / 4};
      reads.push_back(key);
      if (burst.written) writes.push_back(key);
    }
    env_.ref_read.expect_scrub(reads);
    env_.ref_write.expect_scrub(writes);
  });
}

void Bench::report(const std::string& key, const std::string& value) {
  std::printf("INFO %s %s=%s\n", args_.name.c_str(), key.c_str(), value.c_str());
  std::fflush(stdout);
}

void Bench::report(const std::string& key, double value) {
  char text[64];
  std::snprintf(text, sizeof text, "%.6g", value);
  report(key, std::string(text));
}

void Bench::check(bool condition, const std::string& message) {
  if (!condition) env_.fail(message);
}

// BRING-UP
void Bench::reset_both() {
  env_.reset(8);
  model_.reset();
  frames_done_ = 0;
  long_holds_ = 0;
  env_.merge_frames().clear();
  env_.fe_frames().clear();
}

void Bench::wait_init() {
  env_.wait_until([this] { return (env_.read(reg::kStatus) & reg::kStatusInitDone) != 0; }, 20000,
                  "STATUS.init_done");
  model_.finish_init();
}

void Bench::power_up() {
  reset_both();
  wait_init();
}

void Bench::apply_traffic(const Traffic& traffic) {
  AxiSlaveSettings& settings = env_.out_write.settings();
  settings.aw_stall = traffic.aw_stall;
  settings.w_stall = traffic.w_stall;
  settings.b_stall = traffic.b_stall;
  settings.write_latency = traffic.write_latency;
  settings.read_latency = traffic.read_latency;
  env_.out_write.configure(settings, args_.seed * 7 + 3);
  AxiSlaveSettings& ref_settings = env_.ref_write.settings();
  ref_settings.aw_stall = traffic.aw_stall;
  ref_settings.w_stall = traffic.w_stall;
  ref_settings.b_stall = traffic.b_stall;
  ref_settings.write_latency = traffic.write_latency;
  env_.ref_write.configure(ref_settings, args_.seed * 11 + 5);
  AxiSlaveSettings& read_settings = env_.ref_read.settings();
  read_settings.read_latency = traffic.read_latency;
  read_settings.ar_stall = traffic.aw_stall;
  read_settings.r_stall = traffic.w_stall;
  env_.ref_read.configure(read_settings, args_.seed * 13 + 7);
}

// REGISTERS
void Bench::write(uint32_t address, uint32_t data) {
  bool model_ok = model_.apb_write(address, data);
  bool dut_ok = env_.write(address, data);
  if (dut_ok != model_ok) {
    env_.fail("write " + hex32(data) + " to " + hex32(address) + ": PSLVERR " +
              (dut_ok ? "clear" : "set") + ", model expects it " + (model_ok ? "clear" : "set"));
  }
}

void Bench::write_refused(uint32_t address, uint32_t data) {
  bool model_ok = model_.apb_write(address, data);
  bool dut_ok = env_.write(address, data);
  if (model_ok) env_.fail("test error: the model accepts the write to " + hex32(address));
  if (dut_ok) env_.fail("write to " + hex32(address) + " while busy completed without PSLVERR");
}

// STATUS.scrubbing of a camera may fall at the sweep's last response, any
// time before the sweeping frame's done event, which the model does not see.
// While the model holds such a frame in flight the bit is not compared.
void Bench::expect_register(uint32_t address, const std::string& name) {
  uint32_t got = env_.read(address);
  uint32_t expected = model_.apb_read(address);
  uint32_t window = (address & reg::kWindowMask) / reg::kCameraWindow;
  if ((address & (reg::kCameraWindow - 1)) == reg::kStatus && model_.scrubbing(static_cast<int>(window))) {
    got &= ~reg::kStatusScrubbing;
    expected &= ~reg::kStatusScrubbing;
  }
  if (got != expected) {
    env_.fail(name + " (" + hex32(address) + ") reads " + hex32(got) + ", model " + hex32(expected) + "; " +
              env_.flow_report());
  }
}

// The pixel events of an aborted frame depend on how far it got, which the
// model does not know. After an abort they need only be at least the model's
// count, and are then cleared on both sides.
void Bench::expect_state_after_abort() {
  for (int index = reg::kCounterAlignCorrected; index < reg::kCounters; index++) {
    uint32_t got = env_.read(reg::counter(index));
    uint32_t expected = model_.counter(static_cast<da::Counter>(index));
    if (got < expected) {
      env_.fail(std::string(reg::counter_name(index)) + " reads " + std::to_string(got) + ", below the model's " +
                std::to_string(expected));
    }
    write(reg::counter(index), 0);
  }
  expect_state();
}

void Bench::expect_state() {
  expect_register(reg::kCtrl, "CTRL");
  expect_register(reg::kStatus, "STATUS");
  expect_register(reg::kErrStatus, "ERR_STATUS");
  expect_register(reg::kErrCause, "ERR_CAUSE");
  expect_register(reg::kErrFrame, "ERR_FRAME");
  expect_register(reg::kErrLine, "ERR_LINE");
  for (int index = 0; index < reg::kCounters; index++) {
    expect_register(reg::counter(index), reg::counter_name(index));
  }
  expect_register(reg::kResultFrame, "RESULT_FRAME");
  if (model_.results_known()) {
    expect_register(reg::kCrcY, "CRC_Y");
    expect_register(reg::kCrcUv, "CRC_UV");
    if (rgbir_seen_) expect_register(reg::kCrcIr, "CRC_IR");
  }
  if (env_.irq() != model_.irq()) {
    env_.fail(std::string("irq is ") + (env_.irq() ? "high" : "low") + ", model " +
              (model_.irq() ? "high" : "low"));
  }
}

void Bench::expect_camera_state(int camera) {
  std::string window = " of camera " + std::to_string(camera);
  expect_register(reg::camera(camera, reg::kCtrl), "CTRL" + window);
  expect_register(reg::camera(camera, reg::kStatus), "STATUS" + window);
  expect_register(reg::camera(camera, reg::kResultFrame), "RESULT_FRAME" + window);
  if (model_.results_known(camera)) {
    expect_register(reg::camera(camera, reg::kCrcY), "CRC_Y" + window);
    expect_register(reg::camera(camera, reg::kCrcUv), "CRC_UV" + window);
    if (rgbir_seen_) expect_register(reg::camera(camera, reg::kCrcIr), "CRC_IR" + window);
  }
}

// The words of four-exposure and RGB-IR frames are written only where they
// change, so that a three-exposure Bayer test keeps the bus traffic of
// release 1.2. CRC_IR is read only once a test has set an RGB-IR pattern, for
// the same reason.
void Bench::load_config(const da::Config& config, int camera) {
  if ((config.word[reg::kPattern] & DA_ISP_PATTERN_KIND_MASK) || (config.word[reg::kIrPlane] & reg::kIrPlaneEnable)) {
    rgbir_seen_ = true;
  }
  for (int word = 0; word < da::kCfgWords; word++) {
    if (word >= reg::kExposures && model_.shadow(camera).word[word] == config.word[word]) continue;
    write(reg::camera(camera, reg::shadow(word)), config.word[word]);
  }
}

void Bench::load_table(int table, const std::vector<uint16_t>& values, int camera) {
  for (size_t entry = 0; entry < values.size(); entry++) {
    write(reg::camera(camera, reg::table(table, static_cast<int>(entry))), values[entry]);
  }
}

// The enable bit exists in camera 0's window only, so it is written back
// there and nowhere else.
void Bench::commit(int camera) {
  uint32_t address = reg::camera(camera, reg::kCtrl);
  write(address, (model_.apb_read(address) & reg::kCtrlEnable) | reg::kCtrlCommit);
}

void Bench::program_camera(int camera, const da::Config& config, const da::Tables& tables) {
  load_config(config, camera);
  const std::vector<uint16_t>* values[da::kTables] = {&tables.lsc,  &tables.ghost, &tables.sdn,
                                                      &tables.tone, &tables.noise, &tables.ir};
  for (int table = 0; table < da::kTables; table++) {
    if (!values[table]->empty()) load_table(table, *values[table], camera);
  }
  commit(camera);
}

void Bench::enable(bool on) {
  uint32_t value = on ? reg::kCtrlEnable : 0;
  write(reg::kCtrl, value);
}

void Bench::clear_errors() { write(reg::kErrStatus, 0xffffffffu); }

uint32_t Bench::counter(int index) { return env_.read(reg::counter(index)); }

uint32_t Bench::status() { return env_.read(reg::kStatus); }

// A reset sets BUS_TIMEOUT back by itself, so it ends every hold.
void Bench::long_hold(bool on) {
  if (on) {
    if (long_holds_++ > 0) return;
    bus_timeout_before_hold_ = model_.apb_read(reg::kBusTimeout);
    write(reg::kBusTimeout, 0);
    return;
  }
  if (long_holds_ == 0 || --long_holds_ > 0) return;

  // A stall that began in the hold can outlast the release, for example an
  // address that waits for its first W beat. The limit is set back only when
  // every such run has ended, because its timer would be past the limit.
  uint64_t limit = bus_timeout_before_hold_ & reg::kBusTimeoutMask;
  if (limit != 0) {
    auto young = [&](StallWatch& watch) { return watch.run_start == 0 || env_.cycle() - watch.run_start + 64 < limit; };
    auto settled = [&] {
      for (Channel channel : {Channel::kAw, Channel::kW, Channel::kB}) {
        if (!young(env_.out_write.stall(channel)) || !young(env_.ref_write.stall(channel))) return false;
      }
      return young(env_.ref_read.stall(Channel::kAr)) && young(env_.ref_read.stall(Channel::kR));
    };
    env_.wait_until(settled, 400000, "every stall of a long hold to end");
  }
  write(reg::kBusTimeout, bus_timeout_before_hold_);
}

// Where the traffic stands, for a timeout message
std::string Bench::progress() {
  size_t merged_rows = 0;
  for (const MergeCapture& frame : env_.merge_frames()) merged_rows += static_cast<size_t>(frame.rows);
  char text[320];
  std::snprintf(text, sizeof text,
                "stream beats left %zu, merged frames %zu rows %zu, bursts issued %llu done %llu, "
                "STATUS 0x%x ERR_STATUS 0x%x starts %u done %u aborts %u",
                env_.stream.pending(), env_.merge_frames().size(), merged_rows,
                static_cast<unsigned long long>(env_.out_write.aw_issued()),
                static_cast<unsigned long long>(env_.out_write.bursts_done()), env_.read(reg::kStatus),
                env_.read(reg::kErrStatus), env_.read(reg::counter(reg::kCounterFrameStart)),
                env_.read(reg::counter(reg::kCounterFrameDone)), env_.read(reg::counter(reg::kCounterFrameAbort)));
  return std::string(text) + "; " + env_.flow_report();
}

// WAITS
void Bench::wait_counter(int index, uint32_t value, uint64_t limit) {
  uint64_t end = env_.cycle() + limit;
  while (counter(index) < value) {
    if (env_.cycle() >= end) {
      env_.fail(std::string("timeout waiting for ") + reg::counter_name(index) + " to reach " +
                std::to_string(value) + "; " + progress());
    }
    env_.step(64);
  }
}

void Bench::wait_idle(uint64_t limit) {
  uint64_t end = env_.cycle() + limit;
  while ((status() & reg::kStatusIdle) == 0) {
    if (env_.cycle() >= end) env_.fail("timeout waiting for STATUS.idle; " + progress());
    env_.step(32);
  }
}

void Bench::wait_bus_quiet(uint64_t limit) {
  env_.wait_until(
      [this] { return env_.out_write.quiet() && env_.ref_write.quiet() && env_.ref_read.outstanding() == 0; },
      limit, "every AXI transaction to retire");
}

// FRAMES
da::FrameResult Bench::run_frame(int camera, const da::RawFrame& frame, const Stagger& stagger,
                                 const GapSettings& gaps, bool compare, const da::Injection& injection) {
  uint32_t done_before = model_.counter(da::kCntFrameDone);
  size_t capture = env_.merge_frames().size();
  size_t fe_capture = env_.fe_frames().size();
  da::Stamp stamp;
  if (!model_.frame_start(camera, &stamp)) env_.fail("test error: the model does not accept the frame start");
  da::FrameResult expected = model_.process(stamp, frame, injection);
  model_.frame_passed_last_unit();
  model_.frame_done();
  if (expected.uses_reference) arm_reference_faults(stamp, injection);
  env_.out_memory.clear();
  int frame_id = env_.stream.last_frame_id() + 1;
  env_.stream.push_frame(frame, stagger, gaps, {}, frame_id, camera);
  int lag = frame.exposures == 4 ? stagger.d3 : stagger.d2;
  uint64_t budget = 200000 + 8ull * static_cast<uint64_t>(frame.width) * (frame.height + lag) * 2;
  wait_counter(reg::kCounterFrameDone, done_before + 1, budget);

  // A frame is done only when its Y, UV and reference writes have their B
  // responses. The check runs as the counter read returns, a few cycles late.
  if (env_.out_write.outstanding() != 0 || env_.ref_write.outstanding() != 0) {
    env_.fail("frame done with " + std::to_string(env_.out_write.outstanding()) + " m_out and " +
              std::to_string(env_.ref_write.outstanding()) + " m_ref write bursts without a B response");
  }
  wait_bus_quiet(10000);
  if (!compare) return expected;
  // The reference frame holds the temporal stage's output, so it is compared
  // before the planes to name the unit where a frame first differs
  compare_merge(expected, capture, fe_capture);
  if (expected.writes_reference) compare_reference(expected);
  FrameCompare result = compare_memory(expected);
  report("frame" + std::to_string(frame_id) + "_bytes_compared", static_cast<double>(result.expected_bytes));
  compare_results(camera);
  if (env_.camera_windows()) expect_camera_state(camera ^ 1);
  return expected;
}

// RESULTS
void Bench::compare_results(int camera) {
  std::string window = camera ? " of camera " + std::to_string(camera) : "";
  uint32_t status = env_.read(reg::camera(camera, reg::kStatus));
  bool valid = model_.results_valid(camera);
  if ((status & reg::kStatusResultsValid) != (valid ? reg::kStatusResultsValid : 0u)) {
    env_.fail(std::string("STATUS.results_valid") + window + " is " +
              ((status & reg::kStatusResultsValid) ? "set" : "clear") + " after frame done " +
              std::to_string(model_.counter(da::kCntFrameDone)));
  }
  expect_register(reg::camera(camera, reg::kResultFrame), "RESULT_FRAME" + window);
  if (model_.results_known(camera)) {
    uint32_t crc_y = env_.read(reg::camera(camera, reg::kCrcY));
    uint32_t crc_uv = env_.read(reg::camera(camera, reg::kCrcUv));
    uint32_t crc_ir = rgbir_seen_ ? env_.read(reg::camera(camera, reg::kCrcIr)) : model_.result_crc_ir(camera);
    if (crc_y != model_.result_crc_y(camera) || crc_uv != model_.result_crc_uv(camera) ||
        crc_ir != model_.result_crc_ir(camera)) {
      env_.fail("frame " + std::to_string(model_.result_frame(camera)) + window + ": CRC_Y " + hex32(crc_y) +
                " CRC_UV " + hex32(crc_uv) + " CRC_IR " + hex32(crc_ir) + ", model " +
                hex32(model_.result_crc_y(camera)) + ", " + hex32(model_.result_crc_uv(camera)) + " and " +
                hex32(model_.result_crc_ir(camera)));
    }
  }
  if (statistics_check_ && model_.results_known(camera)) {
    compare_statistics(model_.result_stats(camera), "frame " + std::to_string(model_.result_frame(camera)) + window,
                       true, camera);
  }
}

long Bench::compare_statistics(const da::FrameStats& expected, const std::string& what, bool must_match,
                               int camera) {
  static const char* const kZoneNames[8] = {"RSUM", "GSUM", "BSUM", "AWB_COUNT", "YSUM", "PIXELS", "GAIN", "word 7"};
  long wrong = 0;
  std::string first;
  for (int bin = 0; bin < da::kHistBins; bin++) {
    uint32_t got = env_.read(reg::camera(camera, reg::kHistBase + 4u * static_cast<uint32_t>(bin)));
    if (got == expected.hist[bin]) continue;
    if (!wrong++) {
      first = "HIST bin " + std::to_string(bin) + " reads " + std::to_string(got) + ", model " +
              std::to_string(expected.hist[bin]);
    }
  }
  for (int index = 0; index < da::kZones * da::kZoneWords; index++) {
    uint32_t got = env_.read(reg::camera(camera, reg::kZonesBase + 4u * static_cast<uint32_t>(index)));
    uint32_t want = expected.zones[index];
    if (got == want) continue;
    if (!wrong++) {
      int zone = index / da::kZoneWords;
      first = "zone (" + std::to_string(zone % 16) + ", " + std::to_string(zone / 16) + ") " +
              kZoneNames[index % da::kZoneWords] + " reads " + std::to_string(got) + ", model " +
              std::to_string(want);
      if (index % da::kZoneWords == da::kZoneGain) {
        first += " (YSUM " + std::to_string(expected.zone(zone, da::kZoneYsum)) + ", PIXELS " +
                 std::to_string(expected.zone(zone, da::kZonePixels)) + ")";
      }
    }
  }
  if (must_match && wrong) {
    env_.fail("statistics of " + what + ": " + std::to_string(wrong) + " of 2304 words differ; first: " + first);
  }
  return wrong;
}

uint64_t Bench::reference_address(const da::Stamp& stamp, bool write, int row, int col) {
  const da::Config& context = model_.context(stamp.ctx);
  int buffer = write ? stamp.ref_write : stamp.ref_read;
  uint64_t base = (static_cast<uint64_t>(context.word[reg::kRefBase0Hi + 2 * buffer] & 0xff) << 32) |
                  context.word[reg::kRefBase0Lo + 2 * buffer];
  uint32_t stride = context.word[reg::kRefStride] & 0xffff;
  return base + static_cast<uint64_t>(row) * stride + 4ull * static_cast<uint64_t>(col);
}

void Bench::arm_reference_faults(const da::Stamp& stamp, const da::Injection& injection) {
  for (const da::WordFlip& flip : injection.ref_dram) {
    uint64_t address = reference_address(stamp, false, flip.row, flip.col);
    for (int bit = 0; bit < 32; bit++) {
      if ((flip.mask >> bit) & 1) env_.ref_read.add_flip(address, bit);
    }
  }
  AxiSlaveSettings& settings = env_.ref_read.settings();
  for (const da::TileError& error : injection.ref_read) {
    uint64_t tile = reference_address(stamp, false, error.row, 16 * error.tile);
    int beat = static_cast<int>(random_.below(4));
    settings.read_error_beats[tile + 16ull * static_cast<uint64_t>(beat)] = error.resp;
  }
}

int Bench::written_history(const da::FrameResult& expected, int x, int y) {
  uint64_t address = expected.ref_write_base + static_cast<uint64_t>(y) * expected.ref_stride + 4ull * x;
  uint32_t word = 0;
  for (int byte = 0; byte < 4; byte++) {
    uint8_t value = 0;
    if (!env_.ref_memory.read_byte(address + byte, &value)) return -1;
    word |= static_cast<uint32_t>(value) << (8 * byte);
  }
  RefWord decoded = decode_reference_word(word);
  if (decoded.flagged) return -2;
  return decoded.history;
}

int Bench::restarted_history(const da::FrameResult& expected) {
  uint32_t tnr_ctrl = model_.context(expected.stamp.ctx).word[reg::kTnrCtrl];
  return std::min(1, static_cast<int>((tnr_ctrl & DA_ISP_TNR_CTRL_HMAX_MASK) >> DA_ISP_TNR_CTRL_HMAX_SHIFT));
}

FrameCompare Bench::compare_reference(const da::FrameResult& expected, bool must_match) {
  FrameCompare result;
  std::string first;
  long unusable_checked = 0;
  std::vector<da::ByteRow> rows = expected.ref_rows();
  for (size_t row = 0; row < rows.size(); row++) {
    for (size_t x = 0; 4 * x < rows[row].bytes.size(); x++) {
      uint32_t want = 0, got = 0;
      bool present = true;
      for (int byte = 0; byte < 4; byte++) {
        uint8_t value = 0;
        present &= env_.ref_memory.read_byte(rows[row].addr + 4 * x + byte, &value);
        got |= static_cast<uint32_t>(value) << (8 * byte);
        want |= static_cast<uint32_t>(rows[row].bytes[4 * x + byte]) << (8 * byte);
      }
      size_t index = row * static_cast<size_t>(expected.width) + x;
      result.expected_bytes += 4;
      if (!present) {
        result.missing_bytes += 4;
        if (first.empty()) first = "reference word (x " + std::to_string(x) + ", y " + std::to_string(row) + ") never written";
        continue;
      }
      bool unusable = expected.uses_reference && expected.ref_unusable[index];
      if (unusable) unusable_checked++;
      if (got == want) continue;
      result.wrong_bytes += 4;
      if (!first.empty()) continue;
      RefWord seen = decode_reference_word(got);
      char text[240];
      std::snprintf(text, sizeof text,
                    "reference word (x %zu, y %zu) is 0x%08x (sample 0x%05x, history %u), model 0x%08x "
                    "(sample 0x%05x, history %u, weight %u%s)",
                    x, row, got, reference_sample_bits(seen), seen.history, want, expected.tnr[index].bits(),
                    expected.tnr_history[index], expected.tnr_weight[index],
                    unusable ? ", its reference word unusable, so the current pixel with weight 0" : "");
      first = text;
    }
  }
  report("reference_words_unusable_checked", static_cast<double>(unusable_checked));
  if (must_match && (result.wrong_bytes || result.missing_bytes)) {
    env_.fail("reference frame in DRAM differs from the model: " + std::to_string(result.wrong_bytes / 4) +
              " wrong, " + std::to_string(result.missing_bytes / 4) + " missing words of " +
              std::to_string(result.expected_bytes / 4) + "; first: " + first);
  }
  return result;
}

// Front-end levels and saturation against the model, checked first to name
// the unit where a merged sample differs. The gained value is only printed,
// because the model keeps it in a unit of its own.
void Bench::compare_fe(const da::FrameResult& expected, size_t capture) {
  std::vector<FeCapture>& frames = env_.fe_frames();
  if (capture >= frames.size()) return;
  const FeCapture& got = frames[capture];
  size_t pixels = static_cast<size_t>(expected.width) * expected.height;
  for (int exposure = 0; exposure < da::kExposures; exposure++) {
    if (got.level[exposure].size() < pixels || expected.fe_level[exposure].size() < pixels) return;
    for (size_t index = 0; index < pixels; index++) {
      bool sat = expected.fe_saturated[exposure][index] != 0;
      if (got.level[exposure][index] != expected.fe_level[exposure][index] ||
          (got.sat[exposure][index] != 0) != sat) {
        char text[200];
        std::snprintf(text, sizeof text,
                      "front-end output of exposure %d at (x %zu, y %zu): sat %u level %u, model sat %d level %u",
                      exposure, index % expected.width, index / expected.width, got.sat[exposure][index],
                      got.level[exposure][index], sat ? 1 : 0, expected.fe_level[exposure][index]);
        env_.fail(text);
      }
    }
  }
}

std::string Bench::fe_gained_note(const da::FrameResult& expected, size_t capture, size_t index) {
  std::vector<FeCapture>& frames = env_.fe_frames();
  if (capture >= frames.size()) return "";
  std::string note = "; front-end gained (block/model)";
  for (int exposure = 0; exposure < expected.exposures; exposure++) {
    if (index >= frames[capture].gained[exposure].size() || index >= expected.fe_value[exposure].size()) return "";
    note += " " + std::to_string(frames[capture].gained[exposure][index]) + "/" +
            std::to_string(expected.fe_value[exposure][index]);
  }
  return note;
}

void Bench::compare_merge(const da::FrameResult& expected, size_t capture, size_t fe_capture) {
  if (fe_capture == SIZE_MAX) fe_capture = capture;
  compare_fe(expected, fe_capture);
  std::vector<MergeCapture>& frames = env_.merge_frames();
  if (capture >= frames.size()) env_.fail("no merged frame seen at the merge output");
  const MergeCapture& got = frames[capture];
  size_t pixels = static_cast<size_t>(expected.width) * expected.height;
  if (got.samples.size() != pixels) {
    env_.fail("merge output carried " + std::to_string(got.samples.size()) + " samples, expected " +
              std::to_string(pixels));
  }
  for (size_t index = 0; index < pixels; index++) {
    uint32_t want = expected.merged[index].bits();
    if (got.samples[index] != want) {
      char text[160];
      std::snprintf(text, sizeof text,
                    "merged sample (x %zu, y %zu) is 0x%05x, model 0x%05x (class/exponent/mantissa)",
                    index % expected.width, index / expected.width, got.samples[index], want);
      env_.fail(text + fe_gained_note(expected, fe_capture, index));
    }
  }
}

FrameCompare Bench::compare_memory(const da::FrameResult& expected, bool must_match) {
  FrameCompare result;
  std::set<uint64_t> inside;
  std::string first;
  auto check_rows = [&](const std::vector<da::ByteRow>& rows, const char* plane) {
    for (size_t row = 0; row < rows.size(); row++) {
      for (size_t byte = 0; byte < rows[row].bytes.size(); byte++) {
        uint64_t address = rows[row].addr + byte;
        inside.insert(address);
        result.expected_bytes++;
        uint8_t got = 0;
        if (!env_.out_memory.read_byte(address, &got)) {
          result.missing_bytes++;
          if (first.empty()) {
            first = std::string(plane) + " row " + std::to_string(row) + " byte " +
                    std::to_string(byte) + " was never written";
          }
        } else if (got != rows[row].bytes[byte]) {
          result.wrong_bytes++;
          if (first.empty()) {
            size_t pair = byte & ~size_t{1};
            uint8_t other = 0;
            env_.out_memory.read_byte(rows[row].addr + (byte ^ 1), &other);
            uint16_t got_sample = static_cast<uint16_t>((byte & 1 ? (got << 8) | other : (other << 8) | got) >> 6);
            uint16_t want_sample = static_cast<uint16_t>(
                (rows[row].bytes[pair] | (rows[row].bytes[pair + 1] << 8)) >> 6);
            char text[200];
            std::snprintf(text, sizeof text, "%s row %zu sample %zu is %u, model %u", plane, row,
                          byte / 2, got_sample, want_sample);
            first = text;
          }
        }
      }
    }
  };
  check_rows(expected.y_rows(), "Y");
  check_rows(expected.uv_rows(), "UV");
  check_rows(expected.ir_rows(), "IR");
  env_.out_memory.for_each_written([&](uint64_t address, uint8_t) {
    if (!inside.count(address)) {
      result.stray_bytes++;
      if (first.empty()) {
        char text[96];
        std::snprintf(text, sizeof text, "byte 0x%llx outside the planes was written",
                      static_cast<unsigned long long>(address));
        first = text;
      }
    }
  });
  if (must_match && (result.wrong_bytes || result.missing_bytes || result.stray_bytes)) {
    env_.fail("DRAM differs from the model: " + std::to_string(result.wrong_bytes) + " wrong, " +
              std::to_string(result.missing_bytes) + " missing, " + std::to_string(result.stray_bytes) +
              " stray bytes of " + std::to_string(result.expected_bytes) + "; first: " + first);
  }
  return result;
}

std::vector<uint16_t> Bench::dut_plane(const da::FrameResult& layout, bool luma, int component) {
  std::vector<uint16_t> plane;
  std::vector<da::ByteRow> rows = luma ? layout.y_rows() : layout.uv_rows();
  for (const da::ByteRow& row : rows) {
    for (size_t byte = luma ? 0 : 2 * static_cast<size_t>(component); byte + 1 < row.bytes.size();
         byte += luma ? 2 : 4) {
      uint8_t low = 0, high = 0;
      env_.out_memory.read_byte(row.addr + byte, &low);
      env_.out_memory.read_byte(row.addr + byte + 1, &high);
      plane.push_back(static_cast<uint16_t>(((high << 8) | low) >> 6));
    }
  }
  return plane;
}

std::vector<da::ByteRow> Bench::ir_plane_rows(const da::FrameResult& layout) const {
  std::vector<da::ByteRow> rows(static_cast<size_t>(layout.height / 2));
  for (size_t row = 0; row < rows.size(); row++) {
    rows[row].addr = layout.ir_base + row * layout.ir_stride;
    rows[row].bytes.resize(static_cast<size_t>(layout.width / 2) * 2);
  }
  return rows;
}

std::vector<uint16_t> Bench::dut_ir_plane(const da::FrameResult& layout) {
  std::vector<uint16_t> plane;
  for (const da::ByteRow& row : ir_plane_rows(layout)) {
    for (size_t byte = 0; byte + 1 < row.bytes.size(); byte += 2) {
      uint8_t low = 0, high = 0;
      env_.out_memory.read_byte(row.addr + byte, &low);
      env_.out_memory.read_byte(row.addr + byte + 1, &high);
      plane.push_back(static_cast<uint16_t>(((high << 8) | low) >> 6));
    }
  }
  return plane;
}

// REGISTRY
std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> registry;
  return registry;
}

void add_test(const std::string& name, TestBody body, uint64_t watchdog) {
  test_registry().push_back({name, std::move(body), watchdog});
}

int queue_frame(Bench& bench, const da::RawFrame& frame, const cases::Geometry& geometry,
                const GapSettings& gaps, std::vector<da::FrameResult>& expected, int camera) {
  da::Stamp stamp;
  if (!bench.model().frame_start(camera, &stamp)) bench.check(false, "test error: the model does not accept the frame start");
  expected.push_back(bench.model().process(stamp, frame));
  bench.model().frame_passed_last_unit();
  bench.model().frame_done();
  int id = bench.env().stream.last_frame_id() + 1;
  bench.env().stream.push_frame(frame, geometry.stagger(), gaps, {}, id, camera);
  return id;
}

void expect_full_rate(Bench& bench, int id, const std::string& name) {
  const FrameTraffic& stream = bench.env().stream.traffic(id);
  bench.report(name + "_tready_low_cycles", static_cast<double>(stream.ready_low));
  bench.report(name + "_cycles", static_cast<double>(stream.last_cycle - stream.first_cycle + 1));
  bench.check(stream.finished, "test error: " + name + " never finished on the stream");
  bench.check(stream.ready_low == 0,
              "s_axis_tready was low for " + std::to_string(stream.ready_low) + " cycles during " + name);
}

}  // namespace tb
