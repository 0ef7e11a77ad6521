#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

constexpr uint64_t kPlaneSlot = 0x00100000ull;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

const char* camera_name(int camera) { return camera == 0 ? "A" : "B"; }

// LAYOUT
uint64_t plane_base(int camera) { return 0x0100000000ull + 0x0100000000ull * static_cast<uint64_t>(camera); }
uint64_t reference_base(int camera, int buffer, int slot) {
  return 0x0800000000ull + 0x0100000000ull * static_cast<uint64_t>(camera) + 0x0040000000ull * static_cast<uint64_t>(buffer) +
         0x0010000000ull * static_cast<uint64_t>(slot);
}
uint32_t ref_stride(int width) { return (4u * static_cast<uint32_t>(width) + 255u) & ~255u; }

int grid_code(int size) {
  int code = 0;
  while (code < 3 && (32 << code) * 16 < size) code++;
  return code;
}

std::vector<uint16_t> noise_table(double read_noise, double shot) {
  std::vector<uint16_t> table(32);
  for (int k = 0; k < 32; k++) {
    double sigma = std::sqrt(read_noise * read_noise + shot * std::ldexp(1.0, k - 6));
    table[k] = static_cast<uint16_t>(std::min(65535.0, std::floor(16384.0 / sigma + 0.5)));
  }
  return table;
}

cases::Geometry soak_geometry(Random& random) {
  cases::Geometry geometry;
  geometry.width = 16 * random.range(4, 10);
  geometry.height = 2 * random.range(8, 14);
  geometry.d2 = random.range(0, 16);
  geometry.d1 = random.range(0, geometry.d2);
  geometry.cfa = random.range(0, 3);
  return geometry;
}

// SETTINGS
struct Settings {
  da::Config config;
  std::vector<uint16_t> tables[da::kTables];  // empty where the table is left alone
};

// Where the reference buffers sit and how wide their rows are. A change of
// either restarts the camera's history.
struct ReferencePlace {
  int slot = 0;
  int extra_stride = 0;  // 256-byte steps beyond the smallest stride
};

Settings draw_settings(Random& random, int camera, const cases::Geometry& geometry, bool tnr, int slot,
                       const ReferencePlace& place, bool all_tables) {
  Settings settings;
  da::Config& config = settings.config;
  config = cases::random_config(geometry, random);
  uint32_t row_bytes = 2u * static_cast<uint32_t>(geometry.width);
  uint64_t y_base = plane_base(camera) + kPlaneSlot * static_cast<uint64_t>(slot);
  cases::set_bases(config, y_base, y_base + 0x01000000ull, row_bytes, row_bytes);

  config.word[reg::kTnrCtrl] = (tnr ? 1u : 0u) | (static_cast<uint32_t>(random.range(2, 7)) << 8);
  for (int buffer = 0; buffer < 2; buffer++) {
    uint64_t base = reference_base(camera, buffer, place.slot);
    config.word[reg::kRefBase0Lo + 2 * buffer] = static_cast<uint32_t>(base);
    config.word[reg::kRefBase0Hi + 2 * buffer] = static_cast<uint32_t>(base >> 32);
  }
  config.word[reg::kRefStride] = ref_stride(geometry.width) + 256u * static_cast<uint32_t>(place.extra_stride);
  config.word[reg::kTnrRamp] = static_cast<uint32_t>(random.range(16, 96)) |
                               (static_cast<uint32_t>(random.range(0x200, 0x1000)) << 16);
  config.word[reg::kToneCtrl] = random.chance(0.8) ? 3u : 1u;
  int zone_width = grid_code(geometry.width);
  int zone_height = grid_code(geometry.height);
  zone_width = random.range(zone_width, std::min(3, zone_width + 1));
  zone_height = random.range(zone_height, std::min(3, zone_height + 1));
  config.word[reg::kToneGrid] = static_cast<uint32_t>(zone_width | (zone_height << 8));
  config.word[reg::kLtmTarget] = static_cast<uint32_t>(random.range(400, 1200));
  config.word[reg::kStatsAwb] = static_cast<uint32_t>(random.range(2000, 65535));

  // The LSC table is long, so it is rewritten less often
  if (all_tables || random.chance(0.25)) settings.tables[da::kTableLsc] = cases::random_lsc_table(random);
  if (all_tables || random.chance(0.5)) {
    settings.tables[da::kTableGhost] = cases::random_ghost_table(random, 4.0 + 4.0 * random.uniform());
  }
  if (all_tables || random.chance(0.5)) settings.tables[da::kTableSdn] = cases::random_sdn_table(random);
  if (all_tables || random.chance(0.5)) settings.tables[da::kTableTone] = cases::random_tone_table(random);
  if (all_tables || random.chance(0.5)) {
    settings.tables[da::kTableNoise] = noise_table(2.0 + 6.0 * random.uniform(), 0.5 + random.uniform());
  }
  return settings;
}

// STREAM
struct CameraFault {
  bool valid = false;
  int exposure = 0;
  int line = 0;
  int beat = 0;
};

int queue_frame(Env& env, Random& random, const da::RawFrame& frame, const cases::Geometry& geometry,
                const GapSettings& gaps, int camera, int first_gap, const CameraFault& fault) {
  int id = env.stream.reserve_id();
  std::vector<LineEntry> sequence = line_sequence(frame.height, geometry.d1, geometry.d2);
  int per_line = frame.width / 2;
  for (size_t index = 0; index < sequence.size(); index++) {
    const LineEntry& entry = sequence[index];
    const std::vector<uint16_t>& image = frame.raw[entry.exposure];
    for (int beat_index = 0; beat_index < per_line; beat_index++) {
      size_t pixel = static_cast<size_t>(entry.line) * frame.width + 2 * beat_index;
      uint32_t noise = static_cast<uint32_t>(random.next()) & 0xf000f000u;
      StreamBeat beat;
      beat.data = (image[pixel] & 0xfffu) | (static_cast<uint32_t>(image[pixel + 1] & 0xfffu) << 16) | noise;
      beat.user = static_cast<uint8_t>((camera << 3) | (entry.exposure << 1));
      beat.last = beat_index == per_line - 1;
      beat.frame = id;
      if (index == 0 && beat_index == 0) {
        beat.user |= kUserStart;
        beat.flags |= kBeatFirst;
        beat.gap_before = static_cast<uint32_t>(first_gap);
      }
      if (index == sequence.size() - 1 && beat_index == per_line - 1) beat.flags |= kBeatFinal;
      if (fault.valid && entry.exposure == fault.exposure && entry.line == fault.line && beat_index == fault.beat) {
        beat.user ^= kUserCamera;
        beat.flags |= kBeatFault;
      }
      if (gaps.mode == GapMode::kRandom && random.chance(gaps.probability)) {
        beat.gap_before += static_cast<uint32_t>(random.range(1, gaps.max_gap));
      }
      env.stream.push_beat(beat);
    }
  }
  return id;
}

// SOAK
enum class Fault { kNone, kCameraIndex, kRefWrite, kOutWrite };

const char* fault_label(Fault fault) {
  switch (fault) {
    case Fault::kCameraIndex: return "camera_index";
    case Fault::kRefWrite: return "ref_write";
    case Fault::kOutWrite: return "out_write";
    default: return "none";
  }
}

struct Flight {
  int camera = 0;
  int id = -1;
  int number = 0;          // position in the camera order
  uint64_t tone_frames = 0;  // frames past the tone unit as it was queued
  da::RawFrame frame;
  bool compute = true;     // false for a frame that will abort
  bool started = false;    // start given to the model
  bool took_commit = false;
  bool passed = false;     // last-unit event given to the model
  bool retired = false;    // done event given to the model
  bool ref_error = false;  // a reference burst of the frame is answered with an error
  uint64_t ref_error_address = 0;
  da::Stamp stamp;
  da::FrameResult expected;
};

class Soak {
 public:
  // A start goes to the model two cycles after its beat at the latest, before
  // the block can issue a scrub read of it, so that the m_ref slaves know the
  // sweep. A write that completes up to the beat's cycle reaches the model first.
  explicit Soak(Bench& bench) : bench_(bench), env_(bench.env()), model_(bench.model()), random_(bench.random()) {
    env_.cycle_hook = [this] {
      if (env_.cycle() >= 2) sync_starts(env_.cycle() - 1);
    };
  }
  ~Soak() { env_.cycle_hook = nullptr; }
  Soak(const Soak&) = delete;
  Soak& operator=(const Soak&) = delete;

  void run(int min_frames, int max_frames, double fault_chance) {
    bring_up();
    int frames = random_.range(min_frames, max_frames);
    std::vector<int> order;
    for (int index = 0; index < frames; index++) order.push_back(static_cast<int>(random_.below(2)));
    if (std::count(order.begin(), order.end(), order[0]) == frames) order[static_cast<size_t>(random_.range(1, frames - 1))] ^= 1;

    Fault fault = Fault::kNone;
    int fault_at = -1;
    if (random_.chance(fault_chance)) {
      fault = static_cast<Fault>(random_.range(1, 3));
      fault_at = random_.range(2, frames - 3);
      // A reference write error is often answered while the camera's next frame is already in flight
      if (fault == Fault::kRefWrite && random_.chance(0.5)) order[static_cast<size_t>(fault_at) + 1] = order[static_cast<size_t>(fault_at)];
      // Clean frames of both cameras follow the fault
      order.push_back(0);
      order.push_back(1);
      if (random_.chance(0.5)) std::swap(order[order.size() - 1], order[order.size() - 2]);
    }
    std::string order_text;
    for (int camera : order) order_text += camera_name(camera);
    bench_.report("order", order_text);
    bench_.report("fault", std::string(fault_label(fault)) + (fault_at >= 0 ? " at frame " + std::to_string(fault_at) : ""));

    for (size_t index = 0; index < order.size(); index++) {
      int camera = order[index];
      bool here = static_cast<int>(index) == fault_at;
      if (here && fault != Fault::kRefWrite) {
        finish_all();
        fatal_frame(camera, fault);
        continue;
      }
      // Up to two frames wait in the stream, so a start can wait behind two frames in flight
      size_t keep = random_.chance(0.25) ? 2 : random_.chance(0.5) ? 1 : 0;
      if (fault == Fault::kRefWrite && static_cast<int>(index) == fault_at + 1) keep = std::max<size_t>(keep, 1);
      while (flights_.size() > keep) finish_oldest();
      before_start(camera);
      if (!random_.chance(start_commit_chance_) || !commit_at_start(camera, static_cast<int>(index))) {
        launch(camera, static_cast<int>(index));
      }
      Flight& flight = flights_.back();
      flight.ref_error = here && fault == Fault::kRefWrite;
      while_streaming(flight);
    }
    finish_all();
    for (int camera = 0; camera < reg::kCameras; camera++) compare_statistics(camera);
    final_state();
    bench_.report("cycles", static_cast<double>(env_.cycle()));
    for (const auto& [key, count] : tally_) bench_.report(key, count);
  }

 private:
  // With TB_SOAK_TRACE set, every step of the run is printed with its cycle
  void trace(const std::string& what) {
    if (!tracing_) return;
    std::printf("TRACE %llu %s\n", static_cast<unsigned long long>(env_.cycle()), what.c_str());
    std::fflush(stdout);
  }

  // BRING-UP
  void bring_up() {
    Traffic traffic = busy_traffic();
    traffic.aw_stall = 0.4 * random_.uniform();
    traffic.w_stall = 0.4 * random_.uniform();
    traffic.b_stall = 0.4 * random_.uniform();
    traffic.write_latency = random_.range(4, 64);
    traffic.read_latency = random_.range(32, 256);
    traffic.gaps.probability = 0.2 * random_.uniform();
    gaps_ = traffic.gaps;
    bench_.power_up();
    bench_.apply_traffic(traffic);
    bench_.report("stalls", std::to_string(traffic.aw_stall) + " " + std::to_string(traffic.w_stall) + " " +
                                std::to_string(traffic.b_stall));

    for (int camera = 0; camera < reg::kCameras; camera++) {
      geometry_[camera] = soak_geometry(random_);
      tnr_[camera] = random_.chance(0.7);
      bench_.report(std::string("geometry_") + camera_name(camera),
                    std::to_string(geometry_[camera].width) + "x" + std::to_string(geometry_[camera].height) +
                        " d1 " + std::to_string(geometry_[camera].d1) + " d2 " + std::to_string(geometry_[camera].d2) +
                        " cfa " + std::to_string(geometry_[camera].cfa));
      write_settings(camera, true);
      commit(camera);
    }
    ApbResult probe = env_.apb(reg::kCtrl, true, reg::kCtrlEnable | reg::kCtrlCommit);
    model_.apb_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlCommit);
    ctrl_waits_ = static_cast<int>(probe.wait_cycles);
    done_seen_ = bench_.counter(reg::kCounterFrameDone);
  }

  // MODEL ORDER
  // Starts are handed to the model lazily, in the order of the start beats,
  // so that each register write sits on the right side of every start.
  void sync_starts(uint64_t before_cycle) {
    for (Flight& flight : flights_) {
      if (flight.started) continue;
      const FrameTraffic& traffic = env_.stream.traffic(flight.id);
      if (!traffic.started || traffic.first_cycle >= before_cycle) break;
      // A third start is taken only after the oldest frame ended
      if (model_.frames_in_flight() >= 2) {
        for (Flight& older : flights_) {
          if (older.started && !older.retired) {
            retire(older);
            break;
          }
        }
      }
      bool pending = model_.commit_pending(flight.camera);
      if (!model_.frame_start(flight.camera, &flight.stamp)) env_.fail("test error: the model refuses a frame start");
      flight.took_commit = pending && !model_.commit_pending(flight.camera);
      if (flight.compute) flight.expected = model_.process(flight.stamp, flight.frame);
      flight.started = true;
      if (flight.took_commit) tally_["commits_taken"]++;
      trace("start of frame " + std::to_string(flight.number) + " of camera " + camera_name(flight.camera) + " at " +
            std::to_string(traffic.first_cycle) + (flight.took_commit ? ", takes the commit" : "") + ", context " +
            std::to_string(flight.stamp.ctx) +
            (model_.newest_sweep() ? std::string(", sweeps camera ") + camera_name(flight.camera ^ 1) : ""));
    }
  }

  void retire(Flight& flight) {
    if (!flight.passed) model_.frame_passed_last_unit();
    model_.frame_done();
    flight.passed = true;
    flight.retired = true;
    tally_["starts_behind_two_frames"]++;
    trace("done of frame " + std::to_string(flight.number) + " of camera " + camera_name(flight.camera) +
          " before a waiting start");
  }

  // A write that the model mirrors, after the starts that came before it
  ApbResult write(uint32_t address, uint32_t data) {
    ApbResult result = env_.apb(address, true, data);
    sync_starts(result.done_cycle);
    bool model_ok = model_.apb_write(address, data);
    if (result.error == model_ok) {
      env_.fail("write " + hex(data) + " to " + hex(address) + ": PSLVERR " + (result.error ? "set" : "clear") +
                ", model expects it " + (model_ok ? "clear" : "set"));
    }
    return result;
  }

  uint32_t commit_value(int camera) const { return camera == 0 ? reg::kCtrlEnable | reg::kCtrlCommit : reg::kCtrlCommit; }

  ApbResult commit(int camera) {
    dirty_[camera] = false;
    tally_[std::string("commits_") + camera_name(camera)]++;
    ApbResult result = write(reg::camera(camera, reg::kCtrl), commit_value(camera));
    trace(std::string("commit of camera ") + camera_name(camera) + " done at " + std::to_string(result.done_cycle));
    check_busy(camera, "after its commit");
    check_busy(camera ^ 1, std::string("after the commit of camera ") + camera_name(camera));
    return result;
  }

  // STATUS.busy where the model is sure of it: set while a commit is
  // pending, clear with no commit pending or held by a frame
  void check_busy(int camera, const std::string& when) {
    bool pending = model_.commit_pending(camera);
    bool busy = model_.busy(camera);
    if (busy && !pending) return;
    bool got = (env_.read(reg::camera(camera, reg::kStatus)) & reg::kStatusBusy) != 0;
    sync_starts(UINT64_MAX);
    if (got != busy && model_.commit_pending(camera) == pending) {
      env_.fail(std::string("STATUS.busy of camera ") + camera_name(camera) + " " + when + " is " + (got ? "set" : "clear") +
                ", model " + (busy ? "set" : "clear"));
    }
  }

  // Busy of a camera whose commit a started frame took ends as that frame
  // passes the last unit, which the model learns from the block's STATUS
  void sync_passed(int camera) {
    if (!model_.busy(camera) || model_.commit_pending(camera)) return;
    // The latest start of the camera that took a commit holds its busy
    auto taker = flights_.end();
    for (auto flight = flights_.begin(); flight != flights_.end(); ++flight) {
      if (flight->camera == camera && flight->started && flight->took_commit && !flight->passed) taker = flight;
    }
    if (taker == flights_.end()) {
      env_.fail(std::string("test error: camera ") + camera_name(camera) + " busy with no frame holding its commit");
      return;
    }
    env_.wait_until([&] { return (env_.read(reg::camera(camera, reg::kStatus)) & reg::kStatusBusy) == 0; }, 400000,
                    std::string("busy of camera ") + camera_name(camera) + " to clear");
    trace(std::string("busy of camera ") + camera_name(camera) + " cleared");
    bench_.check(env_.flow_frames(6) > taker->tone_frames,
                 std::string("busy of camera ") + camera_name(camera) + " cleared before frame " +
                     std::to_string(taker->number) + ", which took its commit, reached the output writer");
    for (auto flight = flights_.begin(); flight != std::next(taker); ++flight) {
      if (!flight->passed) {
        model_.frame_passed_last_unit();
        flight->passed = true;
      }
    }
  }

  // SHADOW SETS AND TABLES
  void write_settings(int camera, bool all_tables) {
    trace(std::string("settings of camera ") + camera_name(camera) + (tnr_[camera] ? ", temporal denoiser on" : ""));
    Settings settings =
        draw_settings(random_, camera, geometry_[camera], tnr_[camera], slot_[camera], place_[camera], all_tables);
    for (int word = 0; word < da::kCfgWords; word++) {
      write(reg::camera(camera, reg::shadow(word)), settings.config.word[word]);
    }
    for (int table = 0; table < da::kTables; table++) {
      const std::vector<uint16_t>& values = settings.tables[table];
      for (size_t entry = 0; entry < values.size(); entry++) {
        write(reg::camera(camera, reg::table(table, static_cast<int>(entry))), values[entry]);
      }
      if (!values.empty()) tally_["tables_written"]++;
    }
    dirty_[camera] = true;
  }

  // New settings for a camera, or a refused write where its commit is still pending
  void prepare(int camera) {
    sync_starts(UINT64_MAX);
    if (model_.commit_pending(camera)) {
      trace(std::string("refused write to camera ") + camera_name(camera));
      write(reg::camera(camera, reg::table(da::kTableGhost, 7)), 0x1234);
      tally_["writes_refused"]++;
      return;
    }
    sync_passed(camera);
    if (random_.chance(0.25)) tnr_[camera] = !tnr_[camera];
    if (random_.chance(0.5)) slot_[camera] = (slot_[camera] + 1) % 4;
    if (random_.chance(0.1)) place_[camera].slot ^= 1;
    if (random_.chance(0.1)) place_[camera].extra_stride ^= 1;
    write_settings(camera, false);
  }

  // FRAMES
  Flight& launch(int camera, int number, int first_gap = 0, const CameraFault& fault = {}, bool compute = true) {
    Flight flight;
    flight.camera = camera;
    flight.number = number;
    flight.compute = compute;
    flight.tone_frames = env_.flow_frames(6);
    const cases::Geometry& geometry = geometry_[camera];
    flight.frame = cases::camera_scene(geometry.width, geometry.height, camera, scene_[camera]++, random_);
    flight.id = queue_frame(env_, random_, flight.frame, geometry, gaps_, camera, first_gap, fault);
    trace("frame " + std::to_string(number) + " of camera " + camera_name(camera) + " queued as stream frame " +
          std::to_string(flight.id));
    flights_.push_back(std::move(flight));
    tally_[std::string("frames_") + camera_name(camera)]++;
    return flights_.back();
  }

  void before_start(int camera) {
    if (random_.chance(0.35)) prepare(static_cast<int>(random_.below(2)));
    if (random_.chance(0.3)) {
      int target = static_cast<int>(random_.below(2));
      if (dirty_[target] || random_.chance(0.2)) commit(target);
    } else if (random_.chance(0.1)) {
      commit(0);
      commit(1);
      tally_["commits_back_to_back"]++;
    }
  }

  // A commit of either camera timed to complete a few cycles around the
  // frame's start beat. The block's CTRL.commit is then read against the
  // model, which placed the commit by the cycles that were seen.
  bool commit_at_start(int camera, int number) {
    int target = random_.chance(0.5) ? camera : camera ^ 1;
    if (model_.commit_pending(target)) return false;
    if (!dirty_[target]) prepare(target);
    env_.wait_until([&] { return env_.stream.idle(); }, 400000, "the stream to drain");
    int lead = random_.range(-3, 2) - ctrl_waits_;
    int id = launch(camera, number, lead < 0 ? -lead : 0).id;
    if (lead > 0) env_.step(static_cast<uint64_t>(lead));
    ApbResult result = commit(target);
    // Busy is set from the commit on, whichever start takes it
    if (random_.chance(0.5)) write(reg::camera(target, reg::shadow(cases::kDpc)), 0x80000040u);
    env_.wait_until([&] { return env_.stream.traffic(id).started; }, 400000, "the frame-start beat");
    long offset = static_cast<long>(result.done_cycle) - static_cast<long>(env_.stream.traffic(id).first_cycle);
    tally_[std::string(target == camera ? "own" : "other") + "_start_offset_" + std::to_string(offset)]++;
    env_.step(20);
    sync_starts(UINT64_MAX);
    bench_.expect_register(reg::camera(target, reg::kCtrl),
                           std::string("CTRL of camera ") + camera_name(target) + " after a commit " +
                               std::to_string(offset) + " cycles from the start of a frame of camera " +
                               camera_name(camera));
    return true;
  }

  void while_streaming(Flight& flight) {
    const cases::Geometry& geometry = geometry_[flight.camera];
    uint64_t beats = static_cast<uint64_t>(geometry.width / 2) * (geometry.height * 3);
    int id = flight.id;
    int camera = flight.camera;
    bool ref_error = flight.ref_error;
    if (ref_error) arm_reference_error(flight);
    uint64_t mark = static_cast<uint64_t>(static_cast<double>(beats) * (0.1 + 0.7 * random_.uniform()));
    env_.wait_until([&] { return env_.stream.traffic(id).beats >= mark || env_.stream.traffic(id).finished; }, 800000,
                    "beats of the streaming frame");
    if (random_.chance(0.4)) {
      prepare(camera ^ 1);
      tally_["other_window_written_in_frame"]++;
    }
    if (random_.chance(0.3)) {
      commit(camera ^ 1);
      tally_["other_commit_in_frame"]++;
    }
    if (random_.chance(0.25)) {
      commit(camera);
      tally_["own_commit_in_frame"]++;
    }
    for (int index = 0; index < reg::kCameras; index++) check_busy(index, "in a frame of camera " + std::string(camera_name(camera)));
  }

  // The error goes to a row in the lower half of the frame's own write
  // buffer, which the frame has not reached as its start beat is seen
  void arm_reference_error(Flight& flight) {
    int id = flight.id;
    env_.wait_until([&] { return env_.stream.traffic(id).started; }, 800000, "the frame-start beat");
    sync_starts(UINT64_MAX);
    if (!flight.expected.writes_reference) {
      flight.ref_error = false;
      bench_.report("ref_write_error", "not armed, the frame writes no reference");
      return;
    }
    const cases::Geometry& geometry = geometry_[flight.camera];
    int row = random_.range(geometry.height / 2, geometry.height - 1);
    flight.ref_error_address = flight.expected.ref_write_base + static_cast<uint64_t>(row) * flight.expected.ref_stride;
    env_.ref_write.settings().write_error_addresses[flight.ref_error_address] =
        random_.chance(0.5) ? RESP_SLVERR : RESP_DECERR;
    model_.ref_write_error(flight.stamp, 1);
    bench_.report("ref_write_error", std::string("camera ") + camera_name(flight.camera) + " row " + std::to_string(row));
  }

  // CHECKS AT DONE
  // Every frame done by now is given to the model in order, since a later
  // frame of the same camera may have ended while the test waited elsewhere
  void finish_oldest() {
    const cases::Geometry& geometry = geometry_[flights_.front().camera];
    uint64_t budget = 200000 + 8ull * static_cast<uint64_t>(geometry.width) * (geometry.height + geometry.d2) * 2;
    bench_.wait_counter(reg::kCounterFrameDone, done_seen_ + 1, budget);
    std::vector<Flight> finished;
    Results got[reg::kCameras];
    // The results are read again if another frame ended while they were read
    for (;;) {
      uint32_t done = bench_.counter(reg::kCounterFrameDone);
      sync_starts(UINT64_MAX);
      retire_done(done, finished);
      for (int camera = 0; camera < reg::kCameras; camera++) got[camera] = read_results(camera);
      if (bench_.counter(reg::kCounterFrameDone) == done) break;
    }
    const Flight& last = finished.back();
    std::string name = "frame " + std::to_string(last.number) + " of camera " + camera_name(last.camera);
    for (int camera = 0; camera < reg::kCameras; camera++) compare_results(camera, got[camera], name);
    check_finished(finished, name);
  }

  // Frames up to the done count, to the model in order
  void retire_done(uint32_t done, std::vector<Flight>& finished) {
    while (done_seen_ != done && !flights_.empty()) {
      Flight& flight = flights_.front();
      if (!flight.started) env_.fail("test error: a frame is done before its start was seen");
      if (!flight.retired) {
        if (!flight.passed) model_.frame_passed_last_unit();
        model_.frame_done();
      }
      done_seen_++;
      trace("done of frame " + std::to_string(flight.number) + " of camera " + camera_name(flight.camera));
      finished.push_back(std::move(flight));
      flights_.pop_front();
    }
  }

  void check_finished(const std::vector<Flight>& finished, const std::string& name) {
    for (size_t index = 0; index < finished.size(); index++) {
      const Flight& flight = finished[index];
      const da::FrameResult& expected = flight.expected;
      std::string frame = "frame " + std::to_string(flight.number) + " of camera " + camera_name(flight.camera);
      if (flight.ref_error) {
        bench_.check(!env_.ref_write.settings().write_error_addresses.count(flight.ref_error_address),
                     "the reference burst at " + hex(flight.ref_error_address) + " of " + frame + " was never written");
      }
      if (expected.writes_reference) buffers_[{flight.camera, flight.stamp.ref_write}] = expected.ref_rows();
      Image own;
      own.add(expected.y_rows());
      own.add(expected.uv_rows());
      for (const auto& [address, byte] : own.bytes) image_.bytes[address] = byte;
      auto same = [&](const Flight& other) { return other.camera == flight.camera; };
      bool later = std::any_of(finished.begin() + static_cast<long>(index) + 1, finished.end(), same) ||
                   std::any_of(flights_.begin(), flights_.end(), same);
      if (later) continue;
      if (expected.writes_reference) bench_.compare_reference(expected);
      compare_image(own, false, frame);
      if (random_.chance(0.5) || flights_.empty()) compare_statistics(flight.camera);
    }
    if (flights_.empty()) quiet_checks(name);
  }

  void finish_all() {
    while (!flights_.empty()) finish_oldest();
  }

  void quiet_checks(const std::string& name) {
    bench_.wait_bus_quiet(20000);
    bench_.wait_idle(40000);
    compare_image(image_, true, "after " + name);
    compare_references();
    for (int camera = 0; camera < reg::kCameras; camera++) {
      bench_.expect_register(reg::camera(camera, reg::kCtrl), std::string("CTRL of camera ") + camera_name(camera) + " after " + name);
      bench_.expect_register(reg::camera(camera, reg::kStatus), std::string("STATUS of camera ") + camera_name(camera) + " after " + name);
      for (int counter = 0; counter < 4; counter++) {
        bench_.expect_register(reg::camera(camera, DA_ISP_CNT_SCRUB_CORRECTED + 4u * static_cast<uint32_t>(counter)),
                               std::string("scrub counter ") + std::to_string(counter) + " of camera " +
                                   camera_name(camera) + " after " + name);
      }
    }

    // Every burst of the model's sweeps was read, and written back where it corrects
    bench_.check(env_.ref_read.expected_scrub_left() == 0 && env_.ref_write.expected_scrub_left() == 0,
                 std::to_string(env_.ref_read.expected_scrub_left()) + " reads and " +
                     std::to_string(env_.ref_write.expected_scrub_left()) +
                     " write-backs of the model's sweeps not seen on m_ref after " + name);
  }

  void final_state() {
    bench_.wait_idle(40000);
    bench_.expect_state();
    for (int camera = 0; camera < reg::kCameras; camera++) bench_.expect_camera_state(camera);
  }

  struct Results {
    bool valid = false;
    uint32_t frame = 0;
    uint32_t crc_y = 0;
    uint32_t crc_uv = 0;
  };

  Results read_results(int camera) {
    Results got;
    got.valid = (env_.read(reg::camera(camera, reg::kStatus)) & reg::kStatusResultsValid) != 0;
    got.frame = env_.read(reg::camera(camera, reg::kResultFrame));
    got.crc_y = env_.read(reg::camera(camera, reg::kCrcY));
    got.crc_uv = env_.read(reg::camera(camera, reg::kCrcUv));
    return got;
  }

  void compare_results(int camera, const std::string& when) { compare_results(camera, read_results(camera), when); }

  void compare_results(int camera, const Results& got, const std::string& when) {
    std::string name = std::string("camera ") + camera_name(camera) + " after " + when + ": ";
    if (got.valid != model_.results_valid(camera)) {
      env_.fail(name + "STATUS.results_valid is " + (got.valid ? "set" : "clear") + ", model " +
                (model_.results_valid(camera) ? "set" : "clear"));
    }
    if (got.frame != model_.result_frame(camera)) {
      env_.fail(name + "RESULT_FRAME reads " + std::to_string(got.frame) + ", model " +
                std::to_string(model_.result_frame(camera)));
    }
    if (model_.results_known(camera) &&
        (got.crc_y != model_.result_crc_y(camera) || got.crc_uv != model_.result_crc_uv(camera))) {
      env_.fail(name + "CRC_Y " + hex(got.crc_y) + " CRC_UV " + hex(got.crc_uv) + ", model " +
                hex(model_.result_crc_y(camera)) + " and " + hex(model_.result_crc_uv(camera)));
    }
  }

  void compare_statistics(int camera) {
    bench_.compare_statistics(model_.result_stats(camera), std::string("statistics of camera ") + camera_name(camera), true,
                              camera);
  }

  struct Image {
    std::map<uint64_t, uint8_t> bytes;
    void add(const std::vector<da::ByteRow>& rows) {
      for (const da::ByteRow& row : rows) {
        for (size_t byte = 0; byte < row.bytes.size(); byte++) bytes[row.addr + byte] = row.bytes[byte];
      }
    }
  };

  void compare_image(const Image& image, bool stray_check, const std::string& what) {
    long wrong = 0, missing = 0, stray = 0;
    std::string first;
    for (const auto& [address, want] : image.bytes) {
      uint8_t got = 0;
      if (!env_.out_memory.read_byte(address, &got)) {
        if (!missing++ && first.empty()) first = "byte " + hex(address) + " never written";
      } else if (got != want) {
        if (!wrong++ && first.empty()) first = "byte " + hex(address) + " is " + hex(got) + ", model " + hex(want);
      }
    }
    if (stray_check) {
      env_.out_memory.for_each_written([&](uint64_t address, uint8_t) {
        if (!image.bytes.count(address) && !stray++ && first.empty()) first = "stray byte " + hex(address);
      });
    }
    if (wrong || missing || stray) {
      env_.fail("planes " + what + " differ from the model: " + std::to_string(wrong) + " wrong, " +
                std::to_string(missing) + " missing, " + std::to_string(stray) + " stray bytes; first: " + first);
    }
  }

  void compare_references() {
    for (const auto& [key, rows] : buffers_) {
      long wrong = 0, missing = 0;
      for (const da::ByteRow& row : rows) {
        for (size_t byte = 0; byte < row.bytes.size(); byte++) {
          uint8_t got = 0;
          if (!env_.ref_memory.read_byte(row.addr + byte, &got)) {
            missing++;
          } else if (got != row.bytes[byte]) {
            wrong++;
          }
        }
      }
      if (wrong || missing) {
        env_.fail("reference buffer " + std::to_string(key.second) + " of camera " + camera_name(key.first) + ": " +
                  std::to_string(wrong) + " wrong and " + std::to_string(missing) + " missing bytes");
      }
    }
  }

  // FATAL FAULTS
  // The faulting frame streams alone, or for half the camera-index faults
  // behind a frame of either camera whose B responses on m_out are held
  // until the fault, so that no frame completes or counts pixel events that
  // the model would not know about. The fault then sits in one of the first
  // lines, because the input stops a few lines into the held writes.
  void fatal_frame(int camera, Fault fault) {
    const cases::Geometry& geometry = geometry_[camera];
    uint32_t errors_before = static_cast<uint32_t>(env_.out_write.error_responses());
    bool held = fault == Fault::kCameraIndex && random_.chance(0.5);
    CameraFault beat_fault;
    if (fault == Fault::kCameraIndex) {
      std::vector<LineEntry> lines = line_sequence(geometry.height, geometry.d1, geometry.d2);
      int last = held ? 3 : static_cast<int>(lines.size()) - 1;
      const LineEntry& entry = lines[random_.range(1, last)];
      beat_fault.valid = true;
      beat_fault.exposure = entry.exposure;
      beat_fault.line = entry.line;
      beat_fault.beat = random_.range(0, geometry.width / 2 - 1);
      bench_.report("camera_index_at", "exposure " + std::to_string(entry.exposure) + " line " +
                                           std::to_string(entry.line) + " beat " + std::to_string(beat_fault.beat));
    } else {
      uint64_t burst = env_.out_write.aw_accepted() + static_cast<uint64_t>(random_.range(2, geometry.height / 2));
      env_.out_write.settings().write_errors[burst] = random_.chance(0.5) ? RESP_SLVERR : RESP_DECERR;
    }
    if (held) {
      bench_.long_hold(true);
      env_.out_write.settings().b_hold = true;
      int first = static_cast<int>(random_.below(2));
      launch(first, -2, 0, {}, false);
      tally_[std::string("fault_behind_frame_of_") + camera_name(first)]++;
    }
    env_.stream.clear_fault();
    Flight& flight = launch(camera, -1, 0, beat_fault, false);
    std::string name = std::string("faulting frame of camera ") + camera_name(camera);
    if (fault == Fault::kCameraIndex) {
      env_.wait_until([&] { return env_.stream.fault_seen(); }, 800000, "the faulting beat");
      sync_starts(UINT64_MAX);
      model_.fault(da::kCauseCameraIndex, beat_fault.exposure, beat_fault.line, camera);
      if (held) {
        env_.out_write.settings().b_hold = false;
        bench_.long_hold(false);
      }
    } else {
      env_.wait_until([&] { return env_.out_write.error_responses() > errors_before; }, 800000, "the error response");
      sync_starts(UINT64_MAX);
      uint64_t address = 0;
      for (const BurstRecord& record : env_.out_write.bursts()) {
        if (record.resp != RESP_OKAY) address = record.address;
      }
      const da::Config& context = model_.context(flight.stamp.ctx);
      uint64_t y_base = context.word[cases::kYBaseLo] | (static_cast<uint64_t>(context.word[cases::kYBaseHi]) << 32);
      uint64_t uv_base = context.word[cases::kUvBaseLo] | (static_cast<uint64_t>(context.word[cases::kUvBaseHi]) << 32);
      uint64_t row_bytes = 2ull * static_cast<uint64_t>(geometry.width);
      int line = address >= uv_base ? static_cast<int>(2 * ((address - uv_base) / row_bytes) + 1)
                                    : static_cast<int>((address - y_base) / row_bytes);
      bench_.report("out_write_error_line", line);
      model_.fault(da::kCauseOutWrite, 0, line);
    }
    if (!flight.started) env_.fail("test error: the " + name + " was never accepted");

    env_.wait_until([&] { return env_.stream.idle(); }, 800000, "the stream to drain");
    bench_.wait_idle(200000);
    model_.abort_complete();
    bench_.wait_bus_quiet(20000);
    bench_.expect_state_after_abort();
    bench_.clear_errors();
    for (const Flight& aborted : flights_) buffers_.erase({aborted.camera, aborted.stamp.ref_write});
    flights_.clear();
    env_.out_write.settings().write_errors.clear();
    env_.out_memory.clear();
    image_.bytes.clear();
    for (int index = 0; index < reg::kCameras; index++) {
      bench_.expect_register(reg::camera(index, reg::kCtrl), std::string("CTRL of camera ") + camera_name(index) + " after the abort");
      bench_.expect_register(reg::camera(index, reg::kStatus), std::string("STATUS of camera ") + camera_name(index) + " after the abort");
      compare_results(index, "the abort");
    }
    tally_[std::string("fault_") + fault_label(fault)]++;
  }

  Bench& bench_;
  Env& env_;
  da::Model& model_;
  Random& random_;
  GapSettings gaps_;
  cases::Geometry geometry_[reg::kCameras];
  bool tracing_ = std::getenv("TB_SOAK_TRACE") != nullptr;
  bool tnr_[reg::kCameras] = {};
  bool dirty_[reg::kCameras] = {};
  int slot_[reg::kCameras] = {};
  ReferencePlace place_[reg::kCameras];
  int scene_[reg::kCameras] = {};
  int ctrl_waits_ = 0;
  uint32_t done_seen_ = 0;
  const double start_commit_chance_ = 0.3;
  std::deque<Flight> flights_;
  Image image_;
  std::map<std::pair<int, int>, std::vector<da::ByteRow>> buffers_;
  std::map<std::string, int> tally_;
};

Registrar soak_tests([] {
  add_test("cameras_random_soak", [](Bench& bench) { Soak(bench).run(8, 12, 0.6); }, 1'500'000);
  add_test("cameras_random_soak_faults", [](Bench& bench) { Soak(bench).run(8, 10, 1.0); }, 1'500'000);
});

}  // namespace

}  // namespace tb
