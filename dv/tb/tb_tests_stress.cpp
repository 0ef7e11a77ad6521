#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <unordered_map>

#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

constexpr uint64_t kStreamIrqCycles = 8;
constexpr uint64_t kLineTime = 5760;
// A frame whose last B response lies this close to the start of an abort may
// end either way, because the done pulse and the abort are a few cycles apart.
constexpr uint64_t kFateMargin = 8;
// A frame is done only once its statistics are stored too. The copy starts
// 33 cycles after the frame's last beat into the tone unit, or 2 cycles after
// the frame-done of the frame before if that is later, and ends 261 cycles
// after its start. The bench sees that beat at the colour matrix's output
// and estimates the earlier frame-done, so a band around the store is either.
constexpr uint64_t kStatsAfterLastBeat = 294;
constexpr uint64_t kStatsAfterDoneBefore = 263;
constexpr uint64_t kStatsMargin = 48;
constexpr int kToneInputStage = 5;
constexpr uint64_t kAddressTop = uint64_t{1} << 40;

uint32_t pack(int low, int high) {
  return (static_cast<uint32_t>(low) & 0xffff) | ((static_cast<uint32_t>(high) & 0xffff) << 16);
}

struct Shape {
  int width = 64;
  int height = 16;
  int d1 = 0;
  int d2 = 0;
};

Shape shape_of(const da::Config& config) {
  Shape shape;
  shape.width = static_cast<int>(config.word[cases::kFrameSize] & 0xfff);
  shape.height = static_cast<int>((config.word[cases::kFrameSize] >> 16) & 0xfff);
  shape.d1 = static_cast<int>(config.word[cases::kStagger] & 0x1f);
  shape.d2 = static_cast<int>((config.word[cases::kStagger] >> 8) & 0x1f);
  return shape;
}

struct Interval {
  uint64_t low = 0;
  uint64_t high = 0;  // exclusive
};

bool overlaps(const Interval& a, const Interval& b) { return a.low < b.high && b.low < a.high; }

// One accepted frame start of the current episode
struct Flight {
  int stream_id = -1;
  da::Stamp stamp;
  da::RawFrame raw;
  da::FrameResult expected;
  bool faulted = false;      // its own input carries the fault
  bool took_commit = false;  // a commit was pending at its start
  bool counted = false;      // its pixel events are in the model's counters
  da::Injection injection;   // reference read errors
  uint32_t ref_write_errors = 0;
  size_t ref_read_start = 0;
  size_t ref_burst_start = 0;
};

enum class Fate { kDone, kAborted, kEither };

const char* fate_name(Fate fate) {
  return fate == Fate::kDone ? "done" : fate == Fate::kAborted ? "aborted" : "either";
}

class Stress {
 public:
  explicit Stress(Bench& bench, double wide = 0.03)
      : bench_(bench), env_(bench.env()), model_(bench.model()), random_(bench.random()), wide_(wide) {}

  void run(int episodes);

 private:
  // SET-UP
  void begin_episode();
  void choose_traffic();
  GapSettings gaps_for(const da::Config& config);
  da::Config random_settings(const std::vector<Interval>& avoid, const da::Config* keep_shape = nullptr);
  void program(const std::vector<Interval>& avoid, bool all_tables);
  std::vector<Interval> regions() const;
  bool commit_in_episode() const;
  void bring_up();
  void request_commit();

  // FRAMES
  Flight& launch(bool with_fault, ExpectedFault* expected);
  int launch_frame(bool with_fault, ExpectedFault* expected);
  void count_events(Flight& flight);
  void describe(const Flight& flight, const char* kind);
  std::string locate(uint64_t address) const;
  FaultPlan pick_fault(const Shape& shape, const da::Config& config);
  void maybe_change_settings(const Flight& started);
  bool settings_for_second(const Flight& first);
  void wait_started(const Flight& flight) { wait_started(flight.stream_id); }
  void wait_started(int id);
  void launch_dropped();
  uint64_t frame_cycles(const Shape& shape) const;
  int push_late(const da::RawFrame& raw, const Shape& shape, int lead);
  int ctrl_wait_cycles();

  // EPISODES
  void clean_frames();
  void commit_at_start();
  void stream_fault();
  void write_error();
  void stray_line();
  void stop();
  bool stop_at_start();
  bool stop_with_start_waiting();
  void reset_in_traffic();
  void restart_after_reset();
  void temporal();

  // TEMPORAL PATH
  void reference_settings(da::Config& config);
  Flight& launch_temporal(bool read_error, bool write_error);
  void commit_temporal_change();
  void stop_with_ref_busy();
  void check_reference(size_t index);

  // CHECKS
  bool hold_abort_open(const std::function<void()>& during);
  void commit_behind(int id);
  void settle(uint64_t abort_cycle, const std::string& what);
  void finish_clean();
  Fate fate_of(const Flight& flight, uint64_t abort_cycle, uint64_t stored, uint64_t* ended);
  void compare_captures(size_t done);
  void check_dram(const std::vector<bool>& done);
  void check_irq(bool was_low, int cause, uint64_t fault_cycle, uint64_t limit);
  void check_frame_balance();
  void check_shadow_reads();
  void clear_some_errors();

  Bench& bench_;
  Env& env_;
  da::Model& model_;
  Random& random_;

  std::vector<Flight> flights_;
  size_t capture_start_ = 0;
  size_t fe_capture_start_ = 0;
  size_t burst_start_ = 0;
  uint32_t done_start_ = 0;
  uint64_t tone_ends_start_ = 0;
  bool took_commit_ = false;
  std::map<std::string, int> tally_;
  bool start_fault_next_ = false;
  double wide_;  // chance of a frame 1024 to 3840 pixels wide
};

// SET-UP
// A second request while one is pending changes nothing.
void Stress::request_commit() {
  bench_.commit();
  if (random_.chance(0.2)) {
    bench_.commit();
    tally_["double_commits"]++;
  }
}

void Stress::bring_up() {
  bench_.power_up();
  choose_traffic();
  program({}, true);
  bench_.commit();
  bench_.enable(true);
}

void Stress::choose_traffic() {
  Traffic traffic;
  double stalls[] = {0.0, 0.1, 0.3, 0.6};
  traffic.aw_stall = stalls[random_.below(4)];
  traffic.w_stall = stalls[random_.below(4)];
  traffic.b_stall = stalls[random_.below(4)];
  traffic.write_latency = random_.chance(0.3) ? random_.range(100, 400) : random_.range(1, 40);
  bench_.apply_traffic(traffic);
  AxiSlaveSettings& settings = env_.out_write.settings();
  settings.aw_waits_for_w = random_.chance(0.3);
  settings.aw_hold = false;
  settings.w_hold = false;
  settings.b_hold = false;
  settings.write_errors.clear();
}

// Stream gaps stay within the GAP_LIMIT of the frame's own context.
GapSettings Stress::gaps_for(const da::Config& config) {
  int limit = static_cast<int>(config.word[cases::kGapLimit] & 0xffff);
  GapSettings gaps;
  switch (random_.below(3)) {
    case 0:
      gaps.mode = GapMode::kNone;
      break;
    case 1:
      gaps.mode = GapMode::kRandom;
      gaps.probability = 0.02 + 0.3 * random_.uniform();
      gaps.max_gap = random_.range(1, 6);
      break;
    default:
      gaps.mode = GapMode::kLines;
      gaps.max_gap = random_.range(1, 60);
      break;
  }
  if (limit > 0) gaps.max_gap = std::min(gaps.max_gap, limit);
  return gaps;
}

std::vector<Interval> Stress::regions() const {
  std::vector<Interval> list;
  for (const Flight& flight : flights_) {
    const da::FrameResult& result = flight.expected;
    uint64_t y_end = result.y_base + uint64_t{result.y_stride} * static_cast<uint64_t>(result.height - 1) +
                     2 * static_cast<uint64_t>(result.width);
    uint64_t uv_end = result.uv_base +
                      uint64_t{result.uv_stride} * static_cast<uint64_t>(result.height / 2 - 1) +
                      2 * static_cast<uint64_t>(result.width);
    list.push_back({result.y_base, y_end});
    list.push_back({result.uv_base, uv_end});
  }
  return list;
}

// Legal settings from the register map's ranges, bases that avoid the given
// regions and often put a 4 KB boundary inside the first row.
da::Config Stress::random_settings(const std::vector<Interval>& avoid, const da::Config* keep_shape) {
  cases::Geometry geometry;
  geometry.width = 64 + 16 * random_.range(0, 12);
  if (random_.chance(0.1)) geometry.width = 64 + 16 * random_.range(12, 36);
  geometry.height = 16 + 2 * random_.range(0, 16);
  if (random_.chance(0.1)) geometry.height = 16 + 2 * random_.range(16, 40);
  if (random_.chance(wide_)) {
    geometry.width = 16 * random_.range(64, 240);
    geometry.height = 16 + 2 * random_.range(0, 2);
  }
  geometry.d2 = random_.chance(0.2) ? 16 : random_.range(0, 16);
  geometry.d1 = random_.chance(0.2) ? geometry.d2 : random_.range(0, geometry.d2);
  geometry.cfa = random_.range(0, 3);
  if (keep_shape) {
    Shape shape = shape_of(*keep_shape);
    geometry.width = shape.width;
    geometry.height = shape.height;
    geometry.d1 = shape.d1;
    geometry.d2 = shape.d2;
    geometry.cfa = static_cast<int>((keep_shape->word[cases::kStagger] >> 16) & 3);
  }
  da::Config config = cases::random_config(geometry, random_);

  for (int word = 0; word < 6; word++) {
    config.word[cases::kBlack + word] = pack(random_.range(0, 600), random_.range(0, 600));
  }
  config.word[cases::kWhite01] = pack(random_.range(1500, 4095), random_.range(1500, 4095));
  config.word[cases::kWhite2] = static_cast<uint32_t>(random_.range(1500, 4095));
  config.word[cases::kDpc] = static_cast<uint32_t>(random_.range(0, 4095)) | (random_.chance(0.7) ? 0x80000000u : 0);
  config.word[cases::kLsc] = static_cast<uint32_t>(random_.range(0, 7) | (random_.range(0, 7) << 8)) |
                             (random_.chance(0.6) ? 0x80000000u : 0);
  // Ratio times the largest gain of the random tables (just under 4.0) stays within 256.
  int ratio1 = random_.range(256, 0x4000);
  int ratio2 = random_.range(ratio1, 0x4000);
  config.word[cases::kMergeRatio] = pack(ratio1, ratio2);
  config.word[cases::kMergeKnee0] = pack(random_.range(0, 4095), random_.range(0, 0xffff));
  config.word[cases::kMergeKnee1] = pack(random_.range(0, 4095), random_.range(0, 0xffff));
  config.word[cases::kMergeCtrl] = random_.chance(0.5) ? 1 : 0;
  config.word[cases::kSdnCtrl] = random_.chance(0.5) ? 1 : 0;
  config.word[cases::kToneCtrl] = random_.chance(0.6) ? 1 : 0;
  config.word[cases::kGapLimit] = random_.chance(0.5) ? 0 : static_cast<uint32_t>(random_.range(4, 400));
  if (keep_shape) config.word[cases::kGapLimit] = keep_shape->word[cases::kGapLimit];

  // Bases and strides
  uint64_t row_bytes = 2 * static_cast<uint64_t>(geometry.width);
  auto stride = [&] {
    switch (random_.below(4)) {
      case 0: return row_bytes;
      case 1: return row_bytes + 16 * random_.range(1, 40);
      case 2: return std::max<uint64_t>(4096, row_bytes);
      default: return std::max<uint64_t>(4096, row_bytes) + 16 * random_.range(1, 8);
    }
  };
  auto base = [&] {
    uint64_t value = (random_.next() % (kAddressTop - (uint64_t{1} << 24))) & ~uint64_t{15};
    if (random_.chance(0.5)) {
      value = (value & ~uint64_t{0xfff}) + 0x1000 - 16 * random_.range(1, static_cast<int>(row_bytes / 16) - 1);
    }
    return value;
  };
  uint64_t y_stride = stride();
  uint64_t uv_stride = stride();
  uint64_t y_size = y_stride * static_cast<uint64_t>(geometry.height - 1) + row_bytes;
  uint64_t uv_size = uv_stride * static_cast<uint64_t>(geometry.height / 2 - 1) + row_bytes;
  for (int attempt = 0;; attempt++) {
    uint64_t y_base = base();
    uint64_t uv_base = random_.chance(0.5) ? y_base + y_size + 16 * random_.below(300) : base();
    Interval y{y_base, y_base + y_size};
    Interval uv{uv_base, uv_base + uv_size};
    bool clash = overlaps(y, uv) || uv.high > kAddressTop;
    for (const Interval& other : avoid) clash = clash || overlaps(y, other) || overlaps(uv, other);
    if (!clash) {
      cases::set_bases(config, y_base, uv_base, static_cast<uint32_t>(y_stride), static_cast<uint32_t>(uv_stride));
      break;
    }
    if (attempt > 50) bench_.check(false, "test error: no free place for the planes");
  }
  return config;
}

// New shadow settings and a random set of tables, each written whole
void Stress::program(const std::vector<Interval>& avoid, bool all_tables) {
  da::Config config = random_settings(avoid);
  bench_.load_config(config);
  double ratio2 = (config.word[cases::kMergeRatio] >> 16) / 256.0;
  int written = 0;
  for (int table = 0; table < 4; table++) {
    if (!all_tables && !random_.chance(0.4)) continue;
    written++;
    switch (table) {
      case da::kTableLsc: {
        std::vector<uint16_t> values(4 * 17 * 17);
        for (uint16_t& value : values) value = static_cast<uint16_t>(random_.range(0x100, 0xfff));
        bench_.load_table(table, values);
        break;
      }
      case da::kTableGhost: bench_.load_table(table, cases::random_ghost_table(random_, ratio2)); break;
      case da::kTableSdn: bench_.load_table(table, cases::random_sdn_table(random_)); break;
      default: bench_.load_table(table, cases::random_tone_table(random_)); break;
    }
  }
  tally_["tables_written"] += written;
}

bool Stress::commit_in_episode() const {
  return took_commit_ || (model_.apb_read(reg::kCtrl) & reg::kCtrlCommit) != 0;
}

void Stress::begin_episode() {
  env_.set_watchdog(4'000'000);
  choose_traffic();
  env_.out_memory.clear();
  flights_.clear();
  flights_.reserve(8);
  took_commit_ = false;
  capture_start_ = env_.merge_frames().size();
  fe_capture_start_ = env_.fe_frames().size();
  burst_start_ = env_.out_write.bursts().size();
  done_start_ = bench_.counter(reg::kCounterFrameDone);
  tone_ends_start_ = env_.flow_ends(kToneInputStage);
  if (random_.chance(0.15)) {
    uint32_t mask = random_.below(512) | (random_.below(16) << 13);
    if (random_.chance(0.5)) mask |= 0x1ff;
    bench_.write(reg::kIrqEnable, mask);
  }
}

// FRAMES
uint64_t Stress::frame_cycles(const Shape& shape) const {
  return 3ull * static_cast<uint64_t>(shape.width / 2) * static_cast<uint64_t>(shape.height + shape.d2);
}

FaultPlan Stress::pick_fault(const Shape& shape, const da::Config& config) {
  std::vector<LineEntry> sequence = line_sequence(shape.height, shape.d1, shape.d2);
  int gap_limit = static_cast<int>(config.word[cases::kGapLimit] & 0xffff);
  const StreamFault kinds[] = {StreamFault::kShortLine,    StreamFault::kLongLine,       StreamFault::kMissingLine,
                               StreamFault::kRepeatedLine, StreamFault::kSwappedLines,   StreamFault::kExposureIndex,
                               StreamFault::kMisplacedStart, StreamFault::kBeatGap,      StreamFault::kStaggerBeyond};
  FaultPlan plan;
  do {
    plan.kind = kinds[random_.below(9)];
  } while (plan.kind == StreamFault::kBeatGap && gap_limit == 0);
  if (start_fault_next_) plan.kind = StreamFault::kShortLine;

  // Sequence faults need a neighbour of another exposure, so that the line
  // order differs at the target itself.
  std::vector<int> candidates;
  bool sequence_fault = plan.kind == StreamFault::kMissingLine || plan.kind == StreamFault::kRepeatedLine ||
                        plan.kind == StreamFault::kSwappedLines;
  for (int index = 0; index < static_cast<int>(sequence.size()); index++) {
    if (sequence_fault) {
      if (index >= 1 && index + 1 < static_cast<int>(sequence.size()) &&
          sequence[index + 1].exposure != sequence[index].exposure) {
        candidates.push_back(index);
      }
    } else if (plan.kind != StreamFault::kMisplacedStart || index >= 1) {
      candidates.push_back(index);
    }
  }
  if (candidates.empty()) {
    plan.kind = StreamFault::kLongLine;
    candidates.push_back(static_cast<int>(sequence.size()) - 1);
  }
  int target = candidates[random_.below(static_cast<uint32_t>(candidates.size()))];
  int beats = shape.width / 2;
  // Now and then the frame-start beat itself carries TLAST, a start that faults
  if (plan.kind == StreamFault::kShortLine && (start_fault_next_ || random_.chance(0.3))) target = 0;
  plan.exposure = sequence[target].exposure;
  plan.line = sequence[target].line;
  switch (plan.kind) {
    case StreamFault::kShortLine:
      plan.amount = target == 0 && (start_fault_next_ || random_.chance(0.7)) ? beats - 1 : random_.range(1, beats - 1);
      break;
    case StreamFault::kLongLine: plan.amount = random_.range(1, 4); break;
    case StreamFault::kExposureIndex:
      // Index 3 on the first beat of a line is an exposure-index fault, not a line-order one.
      plan.amount = random_.range(1, 2);
      plan.beat = random_.range(1, beats - 1);
      if (target > 0 && plan.amount == 1 && random_.chance(0.3)) plan.beat = 0;
      break;
    case StreamFault::kBeatGap:
      plan.amount = random_.range(0, 20);
      plan.beat = random_.range(1, beats - 1);
      if (target > 0 && random_.chance(0.3)) plan.beat = 0;
      break;
    case StreamFault::kStaggerBeyond: plan.amount = random_.range(1, 3); break;
    default: plan.amount = 1; break;
  }
  plan.gap_limit = gap_limit;
  start_fault_next_ = false;
  return plan;
}

Flight& Stress::launch(bool with_fault, ExpectedFault* expected) {
  int id = launch_frame(with_fault, expected);
  bench_.check(!flights_.empty() && flights_.back().stream_id == id, "test error: the frame start was not accepted");
  return flights_.back();
}

// Starts the next frame in the model and queues it, and returns its stream
// number. The frame's shape is that of the context its start will fill, the
// shadow set where a commit is pending. A start beat that faults is not
// accepted, so it fills no context and leaves the commit pending.
int Stress::launch_frame(bool with_fault, ExpectedFault* expected) {
  bool pending = (model_.apb_read(reg::kCtrl) & reg::kCtrlCommit) != 0;
  da::Config config = pending ? model_.shadow() : model_.context(model_.newest_stamp().ctx);
  Shape shape = shape_of(config);
  FaultPlan plan;
  if (with_fault) plan = pick_fault(shape, config);
  bool start_fault = with_fault && plan.kind == StreamFault::kShortLine && plan.exposure == 0 && plan.line == 0 &&
                     plan.amount == shape.width / 2 - 1;

  Flight flight;
  flight.raw = cases::random_frame(shape.width, shape.height, random_);
  flight.stream_id = env_.stream.last_frame_id() + 1;
  flight.faulted = with_fault;
  if (!start_fault) {
    bench_.check(model_.frame_start(&flight.stamp), "test error: the model refused a frame start");
    took_commit_ = took_commit_ || pending;
    flight.took_commit = pending;
    const da::Config& used = model_.context(flight.stamp.ctx);
    bench_.check(used.word[cases::kFrameSize] == config.word[cases::kFrameSize] &&
                     used.word[cases::kStagger] == config.word[cases::kStagger],
                 "test error: the frame's context differs from the one foreseen");
    flight.expected = da::Model::compute(used, model_.tables_for(flight.stamp), flight.stamp, flight.raw);
  }
  env_.stream.clear_fault();
  ExpectedFault fault = env_.stream.push_frame(flight.raw, shape.d1, shape.d2, gaps_for(config), plan, flight.stream_id);
  if (with_fault) {
    bench_.check(fault.valid, std::string("test error: the planned ") + fault_name(plan.kind) + " fault has no cause");
    tally_[std::string("fault_") + fault_name(plan.kind) + (start_fault ? "_at_start" : "")]++;
    if (plan.kind == StreamFault::kMisplacedStart || start_fault) {
      model_.frame_start_fault(fault.cause, fault.exposure, fault.line);
    } else {
      model_.fault(fault.cause, fault.exposure, fault.line);
    }
  }
  if (expected) *expected = fault;
  if (start_fault) {
    char text[96];
    std::snprintf(text, sizeof text, "cycle %llu: frame %d, its start beat carries TLAST",
                  static_cast<unsigned long long>(env_.cycle()), flight.stream_id);
    env_.note(text);
    return flight.stream_id;
  }
  describe(flight, with_fault ? fault_name(plan.kind) : "clean");
  flights_.push_back(std::move(flight));
  return flights_.back().stream_id;
}

// One line per frame in the log, to rebuild a failing case
void Stress::describe(const Flight& flight, const char* kind) {
  const da::Config& config = model_.context(flight.stamp.ctx);
  Shape shape = shape_of(config);
  const da::FrameResult& result = flight.expected;
  char text[320];
  std::snprintf(text, sizeof text,
                "cycle %llu: frame %d (%s) %dx%d D1 %d D2 %d CFA %u ctx %u%s, Y 0x%llx stride %u, UV 0x%llx stride %u, "
                "banks %u%u%u%u",
                static_cast<unsigned long long>(env_.cycle()), flight.stream_id, kind, shape.width, shape.height,
                shape.d1, shape.d2, (config.word[cases::kStagger] >> 16) & 3, flight.stamp.ctx,
                flight.took_commit ? " commit" : "", static_cast<unsigned long long>(result.y_base), result.y_stride,
                static_cast<unsigned long long>(result.uv_base), result.uv_stride, flight.stamp.bank[0],
                flight.stamp.bank[1], flight.stamp.bank[2], flight.stamp.bank[3]);
  env_.note(text);
}

// Frame, plane, row and sample of a DRAM byte
std::string Stress::locate(uint64_t address) const {
  for (size_t index = 0; index < flights_.size(); index++) {
    const da::FrameResult& result = flights_[index].expected;
    for (int plane = 0; plane < 2; plane++) {
      std::vector<da::ByteRow> rows = plane == 0 ? result.y_rows() : result.uv_rows();
      for (size_t row = 0; row < rows.size(); row++) {
        if (address >= rows[row].addr && address < rows[row].addr + rows[row].bytes.size()) {
          char text[160];
          std::snprintf(text, sizeof text, "frame %d %s row %zu byte %llu", flights_[index].stream_id,
                        plane == 0 ? "Y" : "UV", row,
                        static_cast<unsigned long long>(address - rows[row].addr));
          return text;
        }
      }
    }
  }
  return "no plane";
}

// A third start of an episode refills the context of the first, so a frame
// that is sure to complete has its events counted while its context holds.
void Stress::count_events(Flight& flight) {
  model_.process(flight.stamp, flight.raw, flight.injection);
  flight.counted = true;
}

void Stress::wait_started(int id) {
  env_.wait_until([&] { return env_.stream.traffic(id).started; }, 2'000'000, "a frame-start beat to be taken");
}

// A frame start during an abort: dropped, and counted while CTRL.enable is set.
// The block discards its beats, so its shape need not match any context.
void Stress::launch_dropped() {
  da::RawFrame raw = cases::random_frame(64, 16, random_);
  int id = env_.stream.last_frame_id() + 1;
  env_.stream.push_frame(raw, 0, 0, {}, {}, id);
  env_.wait_until([&] { return env_.stream.traffic(id).started; }, 2'000'000, "the dropped frame-start beat");
  bench_.check(!model_.frame_start(), "test error: the model accepted a start during an abort");
  tally_["dropped_starts"]++;
}

// Between two frames of an episode: new settings with a commit while the
// first frame is in flight, or, where the started frame took a commit, a
// write that busy must refuse.
void Stress::maybe_change_settings(const Flight& started) {
  bool started_took = started.took_commit;
  if (commit_in_episode()) {
    // Shortly after its start the frame that took the commit cannot have
    // reached the output writer, so busy must still hold.
    if (started_took && random_.chance(0.5)) {
      wait_started(started);
      env_.step(random_.below(4));
      bench_.check(model_.busy(), "test error: the model is not busy after a taken commit");
      int word = random_.range(0, da::kCfgWords - 1);
      if (random_.chance(0.5)) {
        bench_.write_refused(reg::shadow(word), model_.shadow().word[word]);
      } else {
        bench_.write_refused(reg::table(random_.range(1, 3), random_.range(0, 15)), random_.below(256));
      }
      tally_["refused_writes"]++;
    }
    return;
  }
  if (!random_.chance(0.5)) return;
  settings_for_second(started);
}

// New settings with planes apart from those of the episode's frames, so the
// fate of each frame can be read from its own planes.
bool Stress::settings_for_second(const Flight& first) {
  if (commit_in_episode()) return false;
  wait_started(first);
  env_.step(random_.below(400));
  bench_.check(!model_.busy(), "test error: the model is busy with no commit in the episode");
  program(regions(), false);
  request_commit();
  tally_["commits_in_flight"]++;
  return true;
}

// A frame in the specified line order without gaps. With a negative lead
// its start beat is held back by that many cycles, with a positive one the
// caller's next access is delayed instead.
int Stress::push_late(const da::RawFrame& raw, const Shape& shape, int lead) {
  int id = env_.stream.reserve_id();
  std::vector<LineEntry> lines = line_sequence(shape.height, shape.d1, shape.d2);
  int beats = shape.width / 2;
  for (size_t index = 0; index < lines.size(); index++) {
    const std::vector<uint16_t>& image = raw.raw[lines[index].exposure];
    for (int beat_index = 0; beat_index < beats; beat_index++) {
      size_t pixel = static_cast<size_t>(lines[index].line) * shape.width + 2 * beat_index;
      StreamBeat beat;
      beat.data = (image[pixel] & 0xfffu) | ((image[pixel + 1] & 0xfffu) << 16);
      beat.user = static_cast<uint8_t>(lines[index].exposure << 1);
      beat.last = beat_index == beats - 1;
      beat.frame = id;
      if (index == 0 && beat_index == 0) {
        beat.user |= 1;
        beat.flags |= kBeatFirst;
        beat.gap_before = static_cast<uint32_t>(lead < 0 ? -lead : 0);
      }
      if (index == lines.size() - 1 && beat_index == beats - 1) beat.flags |= kBeatFinal;
      env_.stream.push_beat(beat);
    }
  }
  if (lead > 0) env_.step(static_cast<uint64_t>(lead));
  return id;
}

// Wait states of a CTRL write, measured by a write that changes nothing
int Stress::ctrl_wait_cycles() {
  uint32_t value = model_.apb_read(reg::kCtrl) & reg::kCtrlEnable;
  ApbResult probe = env_.apb(reg::kCtrl, true, value);
  bench_.check(!probe.error, "PSLVERR on a CTRL write");
  return static_cast<int>(probe.wait_cycles);
}

// EPISODES
void Stress::clean_frames() {
  tally_["episode_clean"]++;
  if (!commit_in_episode() && random_.chance(0.5)) {
    // Now and then a commit with nothing written, which switches no bank
    if (random_.chance(0.85)) program({}, false);
    request_commit();
  }
  int frames = random_.range(1, 3);
  uint64_t passed = env_.flow_frames(6);
  for (int index = 0; index < frames; index++) {
    Flight& flight = launch(false, nullptr);
    count_events(flight);
    if (index + 1 < frames) maybe_change_settings(flight);
  }
  if (frames == 1 && flights_.back().took_commit && random_.chance(0.5)) {
    // Busy ends once the frame's first row has left the tone unit, while the
    // frame is still in flight, and the shadow set takes writes again.
    env_.wait_until([&] { return env_.flow_frames(6) > passed; }, 2'000'000, "the first row at the output writer");
    env_.step(8);
    model_.frame_passed_last_unit();
    program(regions(), false);
    if (random_.chance(0.5)) request_commit();
    tally_["writes_after_busy"]++;
  }
  finish_clean();
}

// A frame start held back so that the commit write ends a few cycles before,
// in, or after the cycle of its transfer. The new settings keep the frame's
// shape, so the stream is the same whichever frame takes the commit.
void Stress::commit_at_start() {
  if (commit_in_episode()) {
    clean_frames();
    return;
  }
  tally_["episode_commit_at_start"]++;
  const da::Config& current = model_.context(model_.newest_stamp().ctx);
  Shape shape = shape_of(current);
  if (shape.width > 640 || shape.height > 96) {
    clean_frames();
    return;
  }
  if (random_.chance(0.5)) {
    // The start that meets the commit follows a frame still in flight.
    count_events(launch(false, nullptr));
    env_.wait_until([&] { return env_.stream.idle(); }, 2'000'000, "the first frame to be sent");
    tally_["commit_at_start_in_flight"]++;
  }
  da::Config next = random_settings({}, &current);
  bench_.load_config(next);
  if (random_.chance(0.5)) {
    bench_.load_table(da::kTableTone, cases::random_tone_table(random_));
    tally_["tables_written"]++;
  }

  int lead = random_.range(-3, 2) - ctrl_wait_cycles();

  da::RawFrame raw = cases::random_frame(shape.width, shape.height, random_);
  int id = push_late(raw, shape, lead);
  ApbResult commit = env_.apb(reg::kCtrl, true, reg::kCtrlEnable | reg::kCtrlCommit);
  bench_.check(!commit.error, "PSLVERR on the commit write");
  env_.wait_until([&] { return env_.stream.traffic(id).started; }, 1000, "the frame-start beat");
  long offset = static_cast<long>(commit.done_cycle) - static_cast<long>(env_.stream.traffic(id).first_cycle);
  bool taken = offset <= 0;
  tally_[std::string("commit_offset_") + std::to_string(offset)]++;

  Flight flight;
  if (taken) model_.apb_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlCommit);
  model_.frame_start(&flight.stamp);
  if (!taken) model_.apb_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlCommit);
  took_commit_ = true;
  flight.raw = raw;
  flight.expected = da::Model::compute(model_.context(flight.stamp.ctx), model_.tables_for(flight.stamp),
                                       flight.stamp, raw);
  flight.stream_id = id;
  flight.took_commit = taken;
  describe(flight, "commit at start");
  flights_.push_back(std::move(flight));
  count_events(flights_.back());

  // The CTRL read tells whether the block took the request, and must agree with the rule.
  env_.step(40);
  uint32_t ctrl = env_.read(reg::kCtrl);
  bool block_taken = (ctrl & reg::kCtrlCommit) == 0;
  bench_.check(block_taken == taken, "commit write ending " + std::to_string(offset) +
                                         " cycles from the frame-start transfer was " +
                                         (block_taken ? "taken by that start" : "left for the next start") +
                                         "; the rule says " + (taken ? "taken" : "next start"));
  int more = taken ? random_.range(0, 1) : 1;
  for (int index = 0; index < more; index++) count_events(launch(false, nullptr));
  finish_clean();
}

void Stress::stream_fault() {
  tally_["episode_stream_fault"]++;
  bool pair = random_.chance(0.4);
  if (pair) {
    Flight& first = launch(false, nullptr);
    // Without new planes the second frame would share the first one's, which hides its fate.
    pair = settings_for_second(first);
  }
  if (!pair && !flights_.empty()) {
    // Let the lone first frame finish, so only the faulted frame remains in question.
    finish_clean();
    begin_episode();
  }
  bool was_low = !model_.irq();
  ExpectedFault expected;
  int id = launch_frame(true, &expected);
  env_.arm_irq_monitor();
  commit_behind(id);
  env_.wait_until([&] { return env_.stream.fault_seen(); }, 2'000'000, "the faulting beat");
  uint64_t fault_cycle = env_.stream.fault_cycle();
  check_irq(was_low, expected.cause, fault_cycle, kStreamIrqCycles);
  if (random_.chance(0.1)) {
    // Reset while the abort runs
    env_.step(random_.below(60));
    tally_["reset_in_abort"]++;
    restart_after_reset();
    return;
  }
  hold_abort_open([this] {
    if (random_.chance(0.7)) launch_dropped();
  });
  settle(fault_cycle, std::string("stream fault ") + std::to_string(expected.cause));
}

void Stress::write_error() {
  tally_["episode_write_error"]++;
  bool was_low = !model_.irq();
  uint64_t errors_before = env_.out_write.error_responses();
  Flight& first_frame = launch(false, nullptr);
  int spread = 20;
  if (random_.chance(0.4) && settings_for_second(first_frame)) {
    // The error is set once the second start is taken, so ERR_FRAME counts both.
    wait_started(launch(false, nullptr));
    spread = 8;
    tally_["write_error_two_frames"]++;
  }
  AxiSlaveSettings& settings = env_.out_write.settings();
  uint64_t number = env_.out_write.aw_accepted() + random_.below(spread);
  settings.write_errors[number] = random_.chance(0.5) ? RESP_SLVERR : RESP_DECERR;
  if (random_.chance(0.3)) settings.write_errors[number + random_.range(1, 3)] = RESP_SLVERR;
  env_.arm_irq_monitor();
  commit_behind(flights_.back().stream_id);
  env_.wait_until([&] { return env_.out_write.error_responses() > errors_before; }, 2'000'000,
                  "the error response");

  const BurstRecord* failed = nullptr;
  for (size_t index = burst_start_; index < env_.out_write.bursts().size(); index++) {
    if (env_.out_write.bursts()[index].resp != RESP_OKAY) {
      failed = &env_.out_write.bursts()[index];
      break;
    }
  }
  bench_.check(failed != nullptr, "test error: the error response is not in the burst record");
  uint64_t address = failed->address;
  uint64_t error_cycle = failed->response_cycle;
  int line = -1;
  for (const Flight& flight : flights_) {
    std::vector<da::ByteRow> y_rows = flight.expected.y_rows();
    std::vector<da::ByteRow> uv_rows = flight.expected.uv_rows();
    for (size_t row = 0; row < y_rows.size(); row++) {
      if (address >= y_rows[row].addr && address < y_rows[row].addr + y_rows[row].bytes.size()) line = static_cast<int>(row);
    }
    for (size_t row = 0; row < uv_rows.size(); row++) {
      if (address >= uv_rows[row].addr && address < uv_rows[row].addr + uv_rows[row].bytes.size()) {
        line = static_cast<int>(2 * row + 1);
      }
    }
  }
  char text[96];
  std::snprintf(text, sizeof text, "the failed burst at 0x%llx lies in neither plane",
                static_cast<unsigned long long>(address));
  bench_.check(line >= 0, text);
  model_.fault(da::kCauseOutWrite, 0, line);
  check_irq(was_low, da::kCauseOutWrite, error_cycle, kLineTime);
  hold_abort_open([this] {
    if (random_.chance(0.7)) launch_dropped();
  });
  settle(error_cycle, "write error");
}

// A line without the frame-start flag right after a frame, where the next
// frame must start. The frame before it may have completed or not.
void Stress::stray_line() {
  tally_["episode_stray_line"]++;
  bool was_low = !model_.irq();
  launch(false, nullptr);
  int width = shape_of(model_.context(flights_.back().stamp.ctx)).width;
  int exposure = random_.range(0, 3);
  uint32_t gap = random_.chance(0.5) ? 0 : random_.below(3000);
  for (int beat_index = 0; beat_index < width / 2; beat_index++) {
    StreamBeat beat;
    beat.data = random_.below(4096) | (random_.below(4096) << 16);
    beat.user = static_cast<uint8_t>(exposure << 1);
    beat.last = beat_index == width / 2 - 1;
    beat.frame = -1;
    if (beat_index == 0) {
      beat.flags = kBeatFault;
      beat.gap_before = gap;
    }
    env_.stream.push_beat(beat);
  }
  model_.fault(da::kCauseFrameStart, 0, 0);
  env_.arm_irq_monitor();
  commit_behind(flights_.back().stream_id);
  env_.wait_until([&] { return env_.stream.fault_seen(); }, 2'000'000, "the stray beat");
  uint64_t fault_cycle = env_.stream.fault_cycle();
  check_irq(was_low, da::kCauseFrameStart, fault_cycle, kStreamIrqCycles);
  hold_abort_open([this] {
    if (random_.chance(0.7)) launch_dropped();
  });
  settle(fault_cycle, "stray line");
}

// CTRL.enable cleared at a random point of one or two frames, or with none.
void Stress::stop() {
  if (random_.chance(0.25) && stop_at_start()) return;
  if (random_.chance(0.2) && stop_with_start_waiting()) return;
  tally_["episode_stop"]++;
  int frames = random_.range(0, 2);
  if (frames == 0 && !commit_in_episode() && random_.chance(0.5)) {
    program({}, false);
    request_commit();
  }
  uint64_t delay = random_.below(300);
  if (frames > 0) {
    Flight& first = launch(false, nullptr);
    if (frames == 2 && settings_for_second(first)) launch(false, nullptr);
  }
  if (frames > 0) {
    const Flight& last = flights_.back();
    wait_started(last);
    delay = random_.below(static_cast<uint32_t>(frame_cycles(shape_of(model_.context(last.stamp.ctx))) * 13 / 10));
  }
  env_.step(delay);
  ApbResult result = env_.apb(reg::kCtrl, true, 0);
  bench_.check(!result.error, "PSLVERR on the stop");
  model_.apb_write(reg::kCtrl, 0);
  uint64_t stop_cycle = result.done_cycle;

  // Inside the held abort: a start while disabled is not counted, one after
  // CTRL.enable is set again is counted and dropped.
  bool reenabled = false;
  hold_abort_open([&] {
    if (random_.chance(0.4)) launch_dropped();
    if (random_.chance(0.5)) {
      bench_.enable(true);
      reenabled = true;
      tally_["enable_during_abort"]++;
      if (random_.chance(0.5)) launch_dropped();
    }
  });
  settle(stop_cycle, "stop");

  if (!reenabled) {
    if (random_.chance(0.3)) {
      // A frame while disabled is ignored and counted nowhere.
      size_t written = env_.out_memory.written_bytes();
      env_.stream.push_frame(cases::random_frame(64, 16, random_), 0, 0, {});
      bench_.check(!model_.frame_start(), "test error: the model accepted a start while disabled");
      uint64_t low = 0;
      env_.wait_until(
          [&] {
            if (!env_.tready()) low++;
            return env_.stream.idle();
          },
          2'000'000, "the ignored frame to be sent");
      bench_.check(low == 0, "s_axis_tready was low for " + std::to_string(low) + " cycles while disabled");
      env_.step(200);
      bench_.wait_idle(20000);
      bench_.check(env_.out_memory.written_bytes() == written, "a frame sent while disabled reached DRAM");
      bench_.expect_state();
      tally_["ignored_frames"]++;
    }
    bench_.enable(true);
  }
}

// The stop write ends a few cycles before, in, or after the cycle in which a
// frame-start beat is taken. A start taken while CTRL.enable is still set
// counts and ends aborted, a later one is discarded and counted nowhere.
bool Stress::stop_at_start() {
  const da::Config& current = model_.context(model_.newest_stamp().ctx);
  Shape shape = shape_of(current);
  if (commit_in_episode() || shape.width > 640 || shape.height > 96) return false;
  tally_["episode_stop_at_start"]++;
  int lead = random_.range(-3, 2) - ctrl_wait_cycles();
  da::RawFrame raw = cases::random_frame(shape.width, shape.height, random_);
  int id = push_late(raw, shape, lead);
  ApbResult result = env_.apb(reg::kCtrl, true, 0);
  bench_.check(!result.error, "PSLVERR on the stop");
  env_.wait_until([&] { return env_.stream.traffic(id).started; }, 1000, "the frame-start beat");
  long offset = static_cast<long>(result.done_cycle) - static_cast<long>(env_.stream.traffic(id).first_cycle);
  tally_[std::string("stop_offset_") + std::to_string(offset)]++;
  if (offset >= 0) {
    Flight flight;
    bench_.check(model_.frame_start(&flight.stamp), "test error: the model refused a frame start");
    flight.raw = raw;
    flight.expected = da::Model::compute(model_.context(flight.stamp.ctx), model_.tables_for(flight.stamp),
                                         flight.stamp, raw);
    flight.stream_id = id;
    describe(flight, "stop at start");
    flights_.push_back(std::move(flight));
  }
  model_.apb_write(reg::kCtrl, 0);
  if (offset < 0) bench_.check(!model_.frame_start(), "test error: the model accepted a start after the stop");
  settle(result.done_cycle, "stop " + std::to_string(offset) + " cycles from a frame start");
  bench_.enable(true);
  return true;
}

// Two frames in flight and a third start waiting with TREADY low when the
// stop comes. The waiting start is taken inside the abort with CTRL.enable
// clear, so it is discarded and counted nowhere, unless a frame ended first.
bool Stress::stop_with_start_waiting() {
  if (commit_in_episode()) return false;
  // WREADY held from the start keeps both frames in flight, so the third start waits.
  env_.out_write.settings().w_hold = true;
  bench_.long_hold(true);
  Flight& first = launch(false, nullptr);
  if (!settings_for_second(first)) {
    env_.out_write.settings().w_hold = false;
    bench_.long_hold(false);
    finish_clean();
    begin_episode();
    return false;
  }
  tally_["episode_stop_with_start_waiting"]++;
  Flight& second = launch(false, nullptr);
  da::Config config = model_.context(second.stamp.ctx);
  Shape shape = shape_of(config);
  da::RawFrame raw = cases::random_frame(shape.width, shape.height, random_);
  int id = env_.stream.last_frame_id() + 1;
  env_.stream.push_frame(raw, shape.d1, shape.d2, {}, {}, id);
  size_t beats = line_sequence(shape.height, shape.d1, shape.d2).size() * static_cast<size_t>(shape.width / 2);

  // The third start is taken only once the first frame has ended, which before
  // the stop can only be done. Its events are counted before the third start
  // refills its context.
  auto accept_third = [&] {
    if (!flights_.front().counted) count_events(flights_.front());
    Flight flight;
    bench_.check(model_.frame_start(&flight.stamp), "test error: the model refused a frame start");
    flight.raw = raw;
    flight.expected = da::Model::compute(model_.context(flight.stamp.ctx), model_.tables_for(flight.stamp),
                                         flight.stamp, raw);
    flight.stream_id = id;
    describe(flight, "third start");
    flights_.push_back(std::move(flight));
  };

  int held = 0;
  auto waiting = [&] {
    bool presented = env_.stream.pending() == beats - 1 && env_.stream.pins().tvalid && !env_.tready();
    held = presented ? held + 1 : 0;
    return env_.stream.traffic(id).started || held >= 3;
  };
  for (int cycle = 0; cycle < 60000 && !waiting(); cycle++) env_.step();
  if (!waiting()) {
    env_.out_write.settings().w_hold = false;
    bench_.long_hold(false);
    env_.wait_until(waiting, 2'000'000, "the third frame start to wait");
  }
  if (env_.stream.traffic(id).started) {
    env_.out_write.settings().w_hold = false;
    bench_.long_hold(false);
    accept_third();
    count_events(flights_.back());
    finish_clean();
    tally_["third_start_taken_first"]++;
    return true;
  }
  ApbResult result = env_.apb(reg::kCtrl, true, 0);
  bench_.check(!result.error, "PSLVERR on the stop");
  env_.out_write.settings().w_hold = false;
  bench_.long_hold(false);
  env_.wait_until([&] { return env_.stream.traffic(id).started; }, 2'000'000, "the waiting frame-start beat");
  long offset = static_cast<long>(result.done_cycle) - static_cast<long>(env_.stream.traffic(id).first_cycle);
  if (offset >= 0) accept_third();
  model_.apb_write(reg::kCtrl, 0);
  if (offset < 0) bench_.check(!model_.frame_start(), "test error: the model accepted a start after the stop");
  tally_[offset >= 0 ? "third_start_before_stop" : "third_start_in_abort"]++;
  settle(result.done_cycle, "stop with a third start waiting");
  bench_.enable(true);
  return true;
}

// Reset in mid-frame with the bus models reset too, then fresh settings.
void Stress::reset_in_traffic() {
  tally_["episode_reset"]++;
  Flight& flight = launch(false, nullptr);
  wait_started(flight);
  env_.step(random_.below(static_cast<uint32_t>(frame_cycles(shape_of(model_.context(flight.stamp.ctx))) * 3 / 2)));
  restart_after_reset();
}

// Reset with the bus models, then settings written before or after init
void Stress::restart_after_reset() {
  bench_.reset_both();
  bench_.expect_state();
  flights_.clear();
  if (random_.chance(0.3)) {
    // Enable and table writes before init: the enable waits for init, the writes are held.
    bench_.enable(true);
    program({}, random_.chance(0.5));
    bench_.wait_init();
    tally_["programmed_during_init"]++;
  } else {
    bench_.wait_init();
    program({}, random_.chance(0.5));
    bench_.enable(true);
  }
  begin_episode();
  request_commit();
  bench_.expect_state();
}

// A request written after the start of the frame that is about to abort
// stays pending through the abort, and no dropped start may take it.
void Stress::commit_behind(int id) {
  if (!random_.chance(0.3)) return;
  wait_started(id);
  if (!model_.busy() && random_.chance(0.5)) program(regions(), false);
  request_commit();
  tally_["commits_behind_abort"]++;
}

// TEMPORAL PATH
// Reference buffers of one frame each, 256-byte aligned, apart from each other
void Stress::reference_settings(da::Config& config) {
  Shape shape = shape_of(config);
  uint64_t stride = (4 * static_cast<uint64_t>(shape.width) + 255) & ~uint64_t{255};
  if (random_.chance(0.5)) stride += 256 * random_.range(1, 8);
  if (random_.chance(0.2)) stride = std::max<uint64_t>(stride, 4096);
  uint64_t size = stride * static_cast<uint64_t>(shape.height);
  uint64_t base[2];
  do {
    for (uint64_t& value : base) value = (random_.next() % (kAddressTop - (uint64_t{1} << 24))) & ~uint64_t{255};
    if (random_.chance(0.3)) base[1] = base[0] + ((size + 255) & ~uint64_t{255});
  } while (base[0] < base[1] + size && base[1] < base[0] + size);
  config.word[reg::kTnrCtrl] = 1u | (static_cast<uint32_t>(random_.range(0, 7)) << 8);
  config.word[reg::kTnrRamp] = static_cast<uint32_t>(random_.range(0, 200)) |
                               (static_cast<uint32_t>(random_.range(0x100, 0x2000)) << 16);
  config.word[reg::kRefBase0Lo] = static_cast<uint32_t>(base[0]);
  config.word[reg::kRefBase0Hi] = static_cast<uint32_t>(base[0] >> 32);
  config.word[reg::kRefBase1Lo] = static_cast<uint32_t>(base[1]);
  config.word[reg::kRefBase1Hi] = static_cast<uint32_t>(base[1] >> 32);
  config.word[reg::kRefStride] = static_cast<uint32_t>(stride);
}

// Like launch_frame, with the reference that the model holds for the frame.
// Read errors go on a tile of the buffer read, a write error on the first
// burst of a random row of the buffer written.
Flight& Stress::launch_temporal(bool read_error, bool write_error) {
  bool pending = (model_.apb_read(reg::kCtrl) & reg::kCtrlCommit) != 0;
  da::Config config = pending ? model_.shadow() : model_.context(model_.newest_stamp().ctx);
  Shape shape = shape_of(config);
  Flight flight;
  flight.raw = cases::random_frame(shape.width, shape.height, random_);
  flight.stream_id = env_.stream.last_frame_id() + 1;
  bench_.check(model_.frame_start(&flight.stamp), "test error: the model refused a frame start");
  took_commit_ = took_commit_ || pending;
  flight.took_commit = pending;

  const da::Config& used = model_.context(flight.stamp.ctx);
  bool uses = model_.uses_reference(flight.stamp);
  bool writes = (used.word[reg::kTnrCtrl] & 1) != 0;
  std::string kind = uses ? "temporal" : writes ? "temporal, no history" : "temporal off";
  if (uses && read_error) {
    int errors = random_.range(1, 3);
    for (int index = 0; index < errors; index++) {
      da::TileError error;
      error.row = random_.range(0, shape.height - 1);
      error.tile = random_.range(0, shape.width / 16 - 1);
      error.resp = random_.chance(0.5) ? RESP_SLVERR : RESP_DECERR;
      bool repeated = false;
      for (const da::TileError& other : flight.injection.ref_read) repeated |= other.row == error.row && other.tile == error.tile;
      if (!repeated) flight.injection.ref_read.push_back(error);
    }
    kind += ", read errors";
    tally_["temporal_read_errors"]++;
  }
  flight.expected = da::Model::compute(used, model_.tables_for(flight.stamp), flight.stamp, flight.raw,
                                       flight.injection, uses ? &model_.reference(flight.stamp.camera, flight.stamp.ref_read) : nullptr);
  if (uses) bench_.arm_reference_faults(flight.stamp, flight.injection);
  if (writes && write_error) {
    uint64_t address = bench_.reference_address(flight.stamp, true, random_.range(0, shape.height - 1), 0);
    env_.ref_write.settings().write_error_addresses[address] = random_.chance(0.5) ? RESP_SLVERR : RESP_DECERR;
    flight.ref_write_errors = 1;
    kind += ", write error";
    tally_["temporal_write_errors"]++;
  }
  tally_[uses ? "temporal_frames_with_history" : writes ? "temporal_frames_without_history" : "temporal_frames_off"]++;
  flight.ref_read_start = env_.ref_read.reads().size();
  flight.ref_burst_start = env_.ref_write.bursts().size();
  env_.stream.clear_fault();
  env_.stream.push_frame(flight.raw, shape.d1, shape.d2, gaps_for(config), {}, flight.stream_id);
  char text[160];
  std::snprintf(text, sizeof text, "%s, TNR_CTRL 0x%x, ref 0x%x%08x and 0x%x%08x stride %u", kind.c_str(),
                used.word[reg::kTnrCtrl], used.word[reg::kRefBase0Hi], used.word[reg::kRefBase0Lo],
                used.word[reg::kRefBase1Hi], used.word[reg::kRefBase1Lo], used.word[reg::kRefStride]);
  describe(flight, text);
  flights_.push_back(std::move(flight));
  return flights_.back();
}

// Between frames: a new HMAX, ramp, reference place or enable, through a commit
void Stress::commit_temporal_change() {
  da::Config config = model_.shadow();
  switch (random_.below(4)) {
    case 0:
      config.word[reg::kTnrCtrl] = (config.word[reg::kTnrCtrl] & ~0x700u) | (random_.below(8) << 8);
      tally_["temporal_commit_hmax"]++;
      break;
    case 1:
      config.word[reg::kTnrRamp] = random_.below(200) | (static_cast<uint32_t>(random_.range(0x100, 0x2000)) << 16);
      tally_["temporal_commit_ramp"]++;
      break;
    case 2:
      reference_settings(config);
      tally_["temporal_commit_reference"]++;
      break;
    default:
      config.word[reg::kTnrCtrl] ^= 1u;
      tally_["temporal_commit_enable"]++;
      break;
  }
  bench_.load_config(config);
  request_commit();
}

// Done frames leave their reference frame in DRAM. Only the last writer of
// each buffer in the episode can still be seen there.
void Stress::check_reference(size_t index) {
  const Flight& flight = flights_[index];
  if (!flight.expected.writes_reference) return;
  for (size_t later = index + 1; later < flights_.size(); later++) {
    const da::Stamp& stamp = flights_[later].stamp;
    if (flights_[later].expected.writes_reference && stamp.camera == flight.stamp.camera &&
        stamp.ref_write == flight.stamp.ref_write) {
      return;
    }
  }
  bench_.compare_reference(flight.expected);
  const std::vector<ReadRecord>& reads = env_.ref_read.reads();
  size_t tiles = flight.expected.uses_reference
                     ? static_cast<size_t>(flight.expected.width / 16) * static_cast<size_t>(flight.expected.height)
                     : 0;
  if (index + 1 == flights_.size()) {
    bench_.check(reads.size() - flight.ref_read_start == tiles,
                 "frame " + std::to_string(flight.stream_id) + " read " +
                     std::to_string(reads.size() - flight.ref_read_start) + " reference tiles, expected " +
                     std::to_string(tiles));
  }
  bench_.check(env_.ref_read.settings().read_error_beats.empty(), "an armed reference read error was never read");
  tally_["reference_frames_checked"]++;
}

// CTRL.enable cleared while m_ref has reads in flight, writes in flight or
// a B response held back
void Stress::stop_with_ref_busy() {
  Flight& flight = launch_temporal(false, false);
  int stage = static_cast<int>(random_.below(3));
  AxiSlaveSettings& write = env_.ref_write.settings();
  if (!flight.expected.uses_reference) stage = std::max(stage, 1);
  if (stage == 2) write.b_hold = true;
  uint64_t limit = 4 * frame_cycles(shape_of(model_.context(flight.stamp.ctx))) + 200000;
  if (stage == 0) {
    env_.wait_until([&] { return env_.ref_read.outstanding() > 0; }, limit, "a reference read in flight");
  } else {
    env_.wait_until([&] { return env_.ref_write.outstanding() > 0; }, limit, "a reference write in flight");
  }
  env_.step(random_.below(stage == 2 ? 200 : 20));
  const char* names[] = {"stop_with_ref_read", "stop_with_ref_write", "stop_with_ref_b_held"};
  tally_[names[stage]]++;
  ApbResult result = env_.apb(reg::kCtrl, true, 0);
  bench_.check(!result.error, "PSLVERR on the stop");
  model_.apb_write(reg::kCtrl, 0);
  uint64_t reads_at_stop = env_.ref_read.ar_issued();
  env_.step(random_.range(20, 300));
  write.b_hold = false;
  settle(result.done_cycle, std::string("stop with m_ref busy (") + names[stage] + ")");
  bench_.check(env_.ref_read.ar_issued() <= reads_at_stop + 1, "reference reads were issued after the stop");
  bench_.enable(true);
}

// Two to four frames with the temporal denoiser on, changes between them
// through commits, error responses on m_ref and at times a stop while it is
// busy. The episode ends with the denoiser off again, so that the other
// episodes, whose expected frames have no reference, stay as they were.
void Stress::temporal() {
  if (commit_in_episode()) {
    clean_frames();
    return;
  }
  tally_["episode_temporal"]++;
  da::Config config = random_settings({});
  Shape shape = shape_of(config);
  // A narrower frame keeps its planes and strides legal, and wide ones would slow the suite
  if (shape.width > 640) config.word[cases::kFrameSize] = (config.word[cases::kFrameSize] & ~0xfffu) | 256u;
  reference_settings(config);
  bench_.load_config(config);
  request_commit();

  int frames = random_.range(2, 4);
  bool stopped = false;
  for (int index = 0; index < frames; index++) {
    if (index > 0 && random_.chance(0.35)) commit_temporal_change();
    bool last = index + 1 == frames;
    bool pending = (model_.apb_read(reg::kCtrl) & reg::kCtrlCommit) != 0;
    const da::Config& next = pending ? model_.shadow() : model_.context(model_.newest_stamp().ctx);
    if (last && index > 0 && (next.word[reg::kTnrCtrl] & 1) && random_.chance(0.3)) {
      stop_with_ref_busy();
      stopped = true;
      break;
    }
    Flight& flight = launch_temporal(random_.chance(0.2), random_.chance(0.15));
    count_events(flight);
    finish_clean();
    begin_episode();
  }

  // The denoiser off again through a commit, and one frame that must neither read nor write m_ref
  if (stopped) begin_episode();
  da::Config off = model_.shadow();
  off.word[reg::kTnrCtrl] &= ~1u;
  bench_.load_config(off);
  request_commit();
  size_t reads = env_.ref_read.reads().size();
  uint64_t writes = env_.ref_write.aw_issued();
  Flight& flight = launch(false, nullptr);
  count_events(flight);
  finish_clean();
  bench_.check(env_.ref_read.reads().size() == reads && env_.ref_write.aw_issued() == writes,
               "a frame with the temporal denoiser off used m_ref");
}

// CHECKS
// With B responses held and a burst outstanding, the abort cannot end, so a
// frame start sent now meets it.
bool Stress::hold_abort_open(const std::function<void()>& during) {
  if (!random_.chance(0.4)) return false;
  env_.out_write.settings().b_hold = true;
  bench_.long_hold(true);
  env_.step(4);
  bool open = env_.out_write.outstanding() > 0 && (bench_.status() & reg::kStatusAborting) != 0;
  if (open) {
    for (int cycle = 0; cycle < 16; cycle++) {
      bench_.check(env_.tready(), "s_axis_tready is low while an abort runs");
      env_.step();
    }
    if (random_.chance(0.4)) {
      // AWREADY and WREADY held too: a waiting address and the rest of its burst must wait.
      env_.out_write.settings().aw_hold = true;
      env_.out_write.settings().w_hold = true;
      env_.step(random_.range(20, 400));
      bench_.check((bench_.status() & reg::kStatusAborting) != 0, "the abort ended while AW and W were held");
      env_.out_write.settings().aw_hold = false;
      env_.out_write.settings().w_hold = false;
      tally_["aw_w_held_in_abort"]++;
    }
    during();
    bench_.check((bench_.status() & reg::kStatusAborting) != 0,
                 "the abort ended while a B response was held back");
    tally_["aborts_held_open"]++;
  }
  env_.out_write.settings().b_hold = false;
  bench_.long_hold(false);
  return open;
}

// A frame whose every byte is in DRAM and whose last response came well
// before the abort must end done; one that is incomplete, or answered well
// after, must end aborted.
Fate Stress::fate_of(const Flight& flight, uint64_t abort_cycle, uint64_t stored, uint64_t* ended) {
  *ended = UINT64_MAX / 2;
  if (flight.faulted || stored == UINT64_MAX) return Fate::kAborted;
  std::set<uint64_t> words;
  bool complete = true;
  for (const std::vector<da::ByteRow>& rows : {flight.expected.y_rows(), flight.expected.uv_rows()}) {
    for (const da::ByteRow& row : rows) {
      for (size_t byte = 0; byte < row.bytes.size(); byte++) {
        uint8_t value = 0;
        if (!env_.out_memory.read_byte(row.addr + byte, &value)) complete = false;
        words.insert((row.addr + byte) & ~uint64_t{15});
      }
    }
  }
  if (!complete) return Fate::kAborted;
  uint64_t last = 0;
  const std::vector<BurstRecord>& bursts = env_.out_write.bursts();
  for (size_t index = burst_start_; index < bursts.size(); index++) {
    for (int beat = 0; beat < bursts[index].beats; beat++) {
      if (words.count(bursts[index].address + 16 * static_cast<uint64_t>(beat))) {
        last = std::max(last, bursts[index].response_cycle);
      }
    }
  }

  // A frame is done only when its reference writes are answered as well.
  // Earlier frames wrote the same buffer, so only the frame's own bursts count.
  if (flight.expected.writes_reference) {
    std::set<uint64_t> beats;
    for (const da::ByteRow& row : flight.expected.ref_rows()) {
      for (size_t byte = 0; byte < row.bytes.size(); byte += 16) beats.insert(row.addr + byte);
    }
    const std::vector<BurstRecord>& ref_bursts = env_.ref_write.bursts();
    for (size_t index = flight.ref_burst_start; index < ref_bursts.size(); index++) {
      for (int beat = 0; beat < ref_bursts[index].beats; beat++) {
        if (beats.erase(ref_bursts[index].address + 16 * static_cast<uint64_t>(beat))) {
          last = std::max(last, ref_bursts[index].response_cycle);
        }
      }
    }
    if (!beats.empty()) return Fate::kAborted;
  }
  *ended = std::max(last, stored);
  if (last > abort_cycle + kFateMargin || stored > abort_cycle + kStatsMargin) return Fate::kAborted;
  if (last + kFateMargin < abort_cycle && stored + kStatsMargin < abort_cycle) return Fate::kDone;
  return Fate::kEither;
}

void Stress::settle(uint64_t abort_cycle, const std::string& what) {
  env_.wait_until([&] { return env_.stream.idle(); }, 2'000'000, "the stream to drain");
  bench_.wait_idle(400000);
  bench_.wait_bus_quiet(20000);

  uint32_t done = bench_.counter(reg::kCounterFrameDone) - done_start_;
  std::vector<bool> ended_done;
  uint64_t ended_before = 0;
  for (size_t index = 0; index < flights_.size(); index++) {
    uint64_t last_beat = env_.flow_end_cycle(kToneInputStage, tone_ends_start_ + index);
    uint64_t stored = last_beat ? std::max(last_beat + kStatsAfterLastBeat, ended_before + kStatsAfterDoneBefore)
                                : UINT64_MAX;
    Fate fate = fate_of(flights_[index], abort_cycle, stored, &ended_before);
    bool is_done = index < done;
    if ((is_done && fate == Fate::kAborted) || (!is_done && fate == Fate::kDone)) {
      bench_.check(false, "after a " + what + ", frame " + std::to_string(index + 1) + " of " +
                              std::to_string(flights_.size()) + " in the episode ended " +
                              (is_done ? "done" : "aborted") + ", expected " + fate_name(fate) + "; " +
                              bench_.progress());
    }
    tally_[std::string("fate_") + fate_name(fate) + (is_done ? "_ended_done" : "_ended_aborted")]++;
    ended_done.push_back(is_done);
  }
  bench_.check(done <= flights_.size(), "more frames done than started in the episode");
  for (size_t index = 0; index < done; index++) {
    if (!flights_[index].counted) count_events(flights_[index]);
    model_.frame_passed_last_unit();
    model_.frame_done();
  }
  model_.abort_complete();
  tally_["frames_done"] += static_cast<int>(done);
  tally_["frames_aborted"] += static_cast<int>(flights_.size() - done);

  compare_captures(done);
  check_dram(ended_done);
  bench_.expect_state_after_abort();
  check_frame_balance();
  check_shadow_reads();
  clear_some_errors();
}

void Stress::finish_clean() {
  uint64_t budget = 400000;
  for (const Flight& flight : flights_) budget += 20 * frame_cycles(shape_of(model_.context(flight.stamp.ctx)));
  bench_.wait_counter(reg::kCounterFrameDone, done_start_ + static_cast<uint32_t>(flights_.size()), budget);
  bench_.wait_bus_quiet(20000);
  for (Flight& flight : flights_) {
    if (!flight.counted) count_events(flight);
    model_.frame_passed_last_unit();
    model_.frame_done();
    if (flight.ref_write_errors) model_.ref_write_error(flight.stamp, flight.ref_write_errors);
  }
  tally_["frames_done"] += static_cast<int>(flights_.size());
  compare_captures(flights_.size());
  check_dram(std::vector<bool>(flights_.size(), true));
  for (size_t index = 0; index < flights_.size(); index++) check_reference(index);
  bench_.wait_idle(20000);
  bench_.expect_state();
  check_frame_balance();
  check_shadow_reads();
}

// Frames end in order, so the first captures of the episode are the done frames.
void Stress::compare_captures(size_t done) {
  for (size_t index = 0; index < done; index++) {
    bench_.compare_merge(flights_[index].expected, capture_start_ + index, fe_capture_start_ + index);
  }
}

// Every byte of a done frame's planes holds its value, or that of a later
// frame of the episode that was aborted while writing there. A byte that only
// aborted frames cover may be missing but never wrong. No byte outside the
// planes is written.
void Stress::check_dram(const std::vector<bool>& done) {
  struct Cell {
    bool required = false;
    uint8_t allowed[4] = {};
    int count = 0;
  };
  std::unordered_map<uint64_t, Cell> cells;
  for (size_t index = 0; index < flights_.size(); index++) {
    for (const std::vector<da::ByteRow>& rows : {flights_[index].expected.y_rows(), flights_[index].expected.uv_rows()}) {
      for (const da::ByteRow& row : rows) {
        for (size_t byte = 0; byte < row.bytes.size(); byte++) {
          Cell& cell = cells[row.addr + byte];
          if (done[index]) {
            cell.required = true;
            cell.count = 0;
          }
          if (cell.count < 4) cell.allowed[cell.count++] = row.bytes[byte];
        }
      }
    }
  }
  long wrong = 0, missing = 0, stray = 0;
  std::string first;
  char text[160];
  for (const auto& [address, cell] : cells) {
    uint8_t value = 0;
    if (!env_.out_memory.read_byte(address, &value)) {
      if (cell.required) {
        missing++;
        if (first.empty()) {
          std::snprintf(text, sizeof text, "byte 0x%llx of a done frame was never written",
                        static_cast<unsigned long long>(address));
          first = text;
        }
      }
      continue;
    }
    if (std::find(cell.allowed, cell.allowed + cell.count, value) == cell.allowed + cell.count) {
      wrong++;
      if (first.empty()) {
        std::snprintf(text, sizeof text, "byte 0x%llx is 0x%02x, model 0x%02x (%s frame, ",
                      static_cast<unsigned long long>(address), value, cell.allowed[0],
                      cell.required ? "done" : "aborted");
        first = text + locate(address) + ")";
      }
    }
  }
  env_.out_memory.for_each_written([&](uint64_t address, uint8_t) {
    if (!cells.count(address)) {
      stray++;
      if (first.empty()) {
        std::snprintf(text, sizeof text, "byte 0x%llx outside every plane was written",
                      static_cast<unsigned long long>(address));
        first = text;
      }
    }
  });
  if (wrong || missing || stray) {
    bench_.check(false, "DRAM differs from the model: " + std::to_string(wrong) + " wrong, " +
                            std::to_string(missing) + " missing, " + std::to_string(stray) + " stray; first: " + first);
  }
}

void Stress::check_irq(bool was_low, int cause, uint64_t fault_cycle, uint64_t limit) {
  if (!was_low || !(model_.apb_read(reg::kIrqEnable) & reg::cause_bit(cause))) return;
  env_.wait_until([&] { return env_.irq_rose(); }, limit + 64, "irq after the fault");
  uint64_t rise = env_.irq_rise_cycle();
  bench_.check(rise >= fault_cycle, "irq rose before the fault");
  bench_.check(rise - fault_cycle <= limit, "irq rose " + std::to_string(rise - fault_cycle) +
                                                " cycles after the fault, limit " + std::to_string(limit));
  tally_["irq_checked"]++;
}

// Shadow words and shadow-bank table entries read back as the model has
// them, which shows that every commit switched exactly the written tables.
void Stress::check_shadow_reads() {
  for (int read = 0; read < 4; read++) {
    int word = random_.range(0, da::kCfgWords - 1);
    bench_.expect_register(reg::shadow(word), "shadow word " + std::to_string(word));
  }
  for (int table = 0; table < 4; table++) {
    int entry = static_cast<int>(random_.below(reg::kTableEntries[table]));
    bench_.expect_register(reg::table(table, entry), "table " + std::to_string(table) + " entry " + std::to_string(entry));
  }
}

void Stress::check_frame_balance() {
  uint32_t starts = bench_.counter(reg::kCounterFrameStart);
  uint32_t ends = bench_.counter(reg::kCounterFrameDone) + bench_.counter(reg::kCounterFrameAbort);
  bench_.check(starts == ends, "frame starts " + std::to_string(starts) + " but done plus abort " + std::to_string(ends));
}

void Stress::clear_some_errors() {
  double choice = random_.uniform();
  if (choice < 0.6) {
    bench_.clear_errors();
  } else if (choice < 0.8) {
    bench_.write(reg::kErrStatus, random_.next() & 0x1e1ffu);
  }
  bench_.expect_state();
}

void Stress::run(int episodes) {
  bring_up();
  for (int episode = 0; episode < episodes; episode++) {
    begin_episode();
    uint32_t choice = random_.below(100);
    env_.note("episode " + std::to_string(episode) + " at cycle " + std::to_string(env_.cycle()));
    if (choice < 22) {
      clean_frames();
    } else if (choice < 30) {
      temporal();
    } else if (choice < 40) {
      commit_at_start();
    } else if (choice < 54) {
      stream_fault();
    } else if (choice < 58) {
      start_fault_next_ = true;
      stream_fault();
    } else if (choice < 64) {
      stray_line();
    } else if (choice < 75) {
      write_error();
    } else if (choice < 94) {
      stop();
    } else {
      reset_in_traffic();
    }
  }
  // A last clean frame after whatever came before
  begin_episode();
  clean_frames();
  for (const auto& [key, count] : tally_) bench_.report(key, count);
  bench_.report("cycles", static_cast<double>(env_.cycle()));
}

constexpr int kEpisodes = 40;

Registrar stress_tests([] {
  add_test("stress_random", [](Bench& bench) { Stress(bench).run(kEpisodes); }, 400'000'000);
  add_test("stress_wide", [](Bench& bench) { Stress(bench, 0.5).run(12); }, 400'000'000);
  for (int index = 1; index <= 6; index++) {
    add_test("stress_" + std::to_string(index), [](Bench& bench) { Stress(bench).run(kEpisodes); }, 400'000'000);
  }
});

}  // namespace

}  // namespace tb
