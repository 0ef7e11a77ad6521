#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "da_resilience_case.h"
#include "dv_ram_dpi.h"
#include "tb_bench.h"
#include "tb_ref_word.h"
#include "tb_regs.h"
#include "tb_resilience_run.h"
#include "tb_store_groups.h"

namespace tb {

namespace {

constexpr int kCameraA = 0;
constexpr int kCameraB = 1;
constexpr uint64_t kStreamIrqCycles = 8;
constexpr uint64_t kLineTime = 5760;
constexpr double kMredLimit = 0.5;  // percent
constexpr uint32_t kTnrOn = 0x401;  // enable, HMAX 4

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

const char* camera_name(int camera) { return camera == kCameraA ? "A" : "B"; }

// MODEL FOR TWO CAMERAS
bool model_start(Bench& bench, int camera, da::Stamp* stamp) { return bench.model().frame_start(camera, stamp); }

struct CameraResults {
  bool valid = false;
  bool known = true;
  uint32_t frame = 0;
  uint32_t crc_y = 0;
  uint32_t crc_uv = 0;
  da::FrameStats stats;
};

CameraResults model_results(Bench& bench, int camera) {
  const da::Model& model = bench.model();
  CameraResults results;
  results.valid = model.results_valid(camera);
  results.known = model.results_known(camera);
  results.frame = model.result_frame(camera);
  results.crc_y = model.result_crc_y(camera);
  results.crc_uv = model.result_crc_uv(camera);
  results.stats = model.result_stats(camera);
  return results;
}

// SETTINGS
// Every camera writes its own planes and reference buffers, far apart
uint64_t plane_base(int camera) { return 0x0100000000ull + 0x0100000000ull * static_cast<uint64_t>(camera); }
uint64_t reference_base(int camera, int buffer) {
  return 0x0800000000ull + 0x0100000000ull * static_cast<uint64_t>(camera) + 0x0040000000ull * static_cast<uint64_t>(buffer);
}

uint32_t ref_stride(int width) { return (4u * static_cast<uint32_t>(width) + 255u) & ~255u; }

void set_reference(da::Config& config, int camera, int width, uint32_t tnr_ctrl) {
  config.word[reg::kTnrCtrl] = tnr_ctrl;
  for (int buffer = 0; buffer < 2; buffer++) {
    uint64_t base = reference_base(camera, buffer);
    config.word[reg::kRefBase0Lo + 2 * buffer] = static_cast<uint32_t>(base);
    config.word[reg::kRefBase0Hi + 2 * buffer] = static_cast<uint32_t>(base >> 32);
  }
  config.word[reg::kRefStride] = ref_stride(width);
}

void set_planes(da::Config& config, int camera, const cases::Geometry& geometry, uint64_t offset = 0) {
  uint32_t row_bytes = 2u * static_cast<uint32_t>(geometry.width);
  uint64_t y_base = plane_base(camera) + offset;
  uint64_t uv_base = y_base + 0x01000000ull;
  cases::set_bases(config, y_base, uv_base, row_bytes, row_bytes);
}

// Reciprocal noise sigma for a read noise and a shot noise gain, as the
// temporal denoiser chapter builds its default
std::vector<uint16_t> noise_table(double read_noise, double shot) {
  std::vector<uint16_t> table(32);
  for (int k = 0; k < 32; k++) {
    double sigma = std::sqrt(read_noise * read_noise + shot * std::ldexp(1.0, k - 6));
    table[k] = static_cast<uint16_t>(std::min(65535.0, std::floor(16384.0 / sigma + 0.5)));
  }
  return table;
}

// Smallest zone code that keeps the grid within 16 zones
int grid_code(int size) {
  int code = 0;
  while (code < 3 && (32 << code) * 16 < size) code++;
  return code;
}

struct CameraSetup {
  cases::Geometry geometry;
  da::Config config;
  std::vector<uint16_t> tables[da::kTables];  // empty where the table is not written
};

// Every unit on with settings of the camera's own: random merge, LSC grid,
// DPC, colour matrix and YUV settings, the temporal denoiser with history,
// local tone mapping from the camera's previous frame, and random tables
CameraSetup camera_setup(Random& random, int camera, const cases::Geometry& geometry) {
  CameraSetup setup;
  setup.geometry = geometry;
  setup.config = cases::random_config(geometry, random);
  set_planes(setup.config, camera, geometry);
  set_reference(setup.config, camera, geometry.width, 1u | (static_cast<uint32_t>(random.range(2, 7)) << 8));
  setup.config.word[reg::kTnrRamp] = static_cast<uint32_t>(random.range(16, 96)) |
                                     (static_cast<uint32_t>(random.range(0x200, 0x1000)) << 16);
  setup.config.word[cases::kToneCtrl] = 3;
  int zone_width = grid_code(geometry.width);
  int zone_height = grid_code(geometry.height);
  zone_width = random.range(zone_width, std::min(3, zone_width + 1));
  zone_height = random.range(zone_height, std::min(3, zone_height + 1));
  setup.config.word[reg::kToneGrid] = static_cast<uint32_t>(zone_width | (zone_height << 8));
  setup.config.word[reg::kLtmTarget] = static_cast<uint32_t>(random.range(400, 1200));
  setup.config.word[reg::kStatsAwb] = static_cast<uint32_t>(random.range(2000, 65535));
  setup.tables[da::kTableLsc] = cases::random_lsc_table(random);
  setup.tables[da::kTableGhost] = cases::random_ghost_table(random, 4.0 + 4.0 * random.uniform());
  setup.tables[da::kTableSdn] = cases::random_sdn_table(random);
  setup.tables[da::kTableTone] = cases::random_tone_table(random);
  setup.tables[da::kTableNoise] = noise_table(2.0 + 6.0 * random.uniform(), 0.5 + random.uniform());
  return setup;
}

cases::Geometry random_geometry(Random& random) {
  cases::Geometry geometry;
  geometry.width = 16 * random.range(4, 16);
  geometry.height = 2 * random.range(8, 16);
  geometry.d2 = random.range(0, 16);
  geometry.d1 = random.range(0, geometry.d2);
  geometry.cfa = random.range(0, 3);
  return geometry;
}

// STREAM
// Beats of a frame in the line order of the specification with the camera
// index on tuser[3]. A camera fault gives one beat the other index, and an
// exposure fault gives that beat exposure index 3 as well.
struct CameraFault {
  bool valid = false;
  int exposure = 0;
  int line = 0;
  int beat = -1;  // -1 for the middle of the line
  bool exposure_index_too = false;
};

int queue_frame(Env& env, Random& random, const da::RawFrame& frame, int d1, int d2, const GapSettings& gaps,
                int camera, int first_gap = 0, const CameraFault& fault = {}) {
  int id = env.stream.reserve_id();
  std::vector<LineEntry> sequence = line_sequence(frame.height, d1, d2);
  int per_line = frame.width / 2;
  int fault_beat = fault.beat >= 0 ? std::min(fault.beat, per_line - 1) : per_line / 2;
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
        beat.user |= 1;
        beat.flags |= kBeatFirst;
        beat.gap_before = static_cast<uint32_t>(first_gap);
      }
      if (index == sequence.size() - 1 && beat_index == per_line - 1) beat.flags |= kBeatFinal;
      if (fault.valid && entry.exposure == fault.exposure && entry.line == fault.line && beat_index == fault_beat) {
        beat.user ^= 1u << 3;
        if (fault.exposure_index_too) beat.user |= 3u << 1;
        beat.flags |= kBeatFault;
      }
      if (gaps.mode == GapMode::kRandom && random.chance(gaps.probability)) {
        beat.gap_before += static_cast<uint32_t>(random.range(1, gaps.max_gap));
      } else if (gaps.mode == GapMode::kLines && beat_index == 0) {
        beat.gap_before += static_cast<uint32_t>(random.range(0, gaps.max_gap));
      }
      env.stream.push_beat(beat);
    }
  }
  return id;
}

// FRAMES OF TWO CAMERAS
struct Planned {
  int camera = 0;
  int id = -1;
  da::RawFrame frame;
  da::FrameResult expected;
  CameraResults results;  // the camera's results after the frame's done event
  size_t capture = 0;     // merge tap capture
  size_t fe_capture = 0;  // front-end tap capture
  size_t first_read = 0;
  size_t first_burst = 0;
  uint32_t done_before = 0;
  uint64_t tone_frames = 0;  // frames past the tone unit before this one
  da::Stamp stamp;
  bool overlapped = false;  // another frame was in flight with it
  bool passed = false;      // last-unit event given to the model
  bool swept = false;       // the frame sweeps the other camera's reference
  da::Sweep sweep;
};

// Expected DRAM contents, later writes over earlier ones
struct Image {
  std::map<uint64_t, uint8_t> bytes;
  void add(const std::vector<da::ByteRow>& rows) {
    for (const da::ByteRow& row : rows) {
      for (size_t byte = 0; byte < row.bytes.size(); byte++) bytes[row.addr + byte] = row.bytes[byte];
    }
  }
};

class Rig {
 public:
  explicit Rig(Bench& bench) : bench_(bench), env_(bench.env()) {}

  Bench& bench() { return bench_; }
  const CameraSetup& setup(int camera) const { return setups_[camera]; }

  void bring_up(const Traffic& traffic) {
    traffic_ = traffic;
    bench_.power_up();
    bench_.apply_traffic(traffic);
    resync();
  }

  // Shadow set and the written tables into the camera's window, then its commit
  void program(int camera, const CameraSetup& setup, bool commit = true) {
    setups_[camera] = setup;
    for (int word = 0; word < da::kCfgWords; word++) {
      bench_.write(reg::camera(camera, reg::shadow(word)), setup.config.word[word]);
    }
    for (int table = 0; table < da::kTables; table++) load_table(camera, table, setup.tables[table]);
    if (commit) this->commit(camera);
  }

  void load_table(int camera, int table, const std::vector<uint16_t>& values) {
    for (size_t entry = 0; entry < values.size(); entry++) {
      bench_.write(reg::camera(camera, reg::table(table, static_cast<int>(entry))), values[entry]);
    }
  }

  void commit(int camera) { bench_.commit(camera); }

  // Start, every stage and done in the model, for a frame that completes
  Planned plan(int camera, const da::RawFrame& frame, const da::Injection& injection = {}) {
    Planned planned;
    planned.camera = camera;
    planned.frame = frame;
    da::Stamp stamp;
    if (!model_start(bench_, camera, &stamp)) env_.fail("test error: the model does not accept the frame start");
    if (stamp.camera != camera) env_.fail("test error: the model stamps the frame with the other camera");
    take_sweep(planned);
    planned.expected = bench_.model().process(stamp, frame, injection);
    bench_.model().frame_passed_last_unit();
    bench_.model().frame_done();
    planned.results = model_results(bench_, camera);
    if (planned.expected.uses_reference) bench_.arm_reference_faults(stamp, injection);
    return planned;
  }

  void take_sweep(Planned& planned) {
    const da::Sweep* sweep = bench_.model().newest_sweep();
    planned.swept = sweep != nullptr;
    if (sweep) planned.sweep = *sweep;
  }

  // Captures at the merge and front-end taps in the order of the frames
  // queued. After an abort the taps hold whatever reached them, so the
  // count starts again from there.
  void resync() {
    next_capture_ = env_.merge_frames().size();
    next_fe_capture_ = env_.fe_frames().size();
    flying_.clear();
  }

  void queue(Planned& planned, const GapSettings& gaps, int first_gap = 0, const CameraFault& fault = {}) {
    const cases::Geometry& geometry = setups_[planned.camera].geometry;
    planned.capture = next_capture_++;
    planned.fe_capture = next_fe_capture_++;
    planned.id = queue_frame(env_, bench_.random(), planned.frame, geometry.d1, geometry.d2, gaps, planned.camera,
                             first_gap, fault);
  }

  // A frame started in the model and queued. Its done event and checks
  // follow in finish(), with the model's last-unit and done events, so the
  // model's busy status follows the block's while the frame is in flight
  // A frame that will abort is not computed, because the model would count
  // pixel events that the block never reaches.
  Planned start(int camera, const da::RawFrame& frame, const GapSettings& gaps, const da::Injection& injection = {},
                int first_gap = 0, const CameraFault& fault = {}, bool compute = true) {
    Planned planned;
    planned.camera = camera;
    planned.frame = frame;
    planned.first_read = env_.ref_read.reads().size();
    planned.first_burst = env_.ref_write.bursts().size();
    planned.done_before = bench_.counter(reg::kCounterFrameDone) + static_cast<uint32_t>(flying_.size());
    planned.tone_frames = env_.flow_frames(6);
    da::Stamp& stamp = planned.stamp;
    if (!model_start(bench_, camera, &stamp)) env_.fail("test error: the model does not accept the frame start");
    if (stamp.camera != camera) env_.fail("test error: the model stamps the frame with the other camera");
    take_sweep(planned);
    if (compute) planned.expected = bench_.model().process(stamp, frame, injection);
    if (planned.expected.uses_reference) bench_.arm_reference_faults(stamp, injection);
    if (flying_.empty()) env_.out_memory.clear();
    for (int other : flying_) overlapped_.insert(other);
    queue(planned, gaps, first_gap, fault);
    if (!flying_.empty()) overlapped_.insert(planned.id);
    flying_.push_back(planned.id);
    return planned;
  }

  // Waits for the frame's done event and compares it. A frame that met no
  // other frame in flight is compared in full, one that did by its own bytes,
  // its merged samples and its camera's results.
  void finish(Planned& planned) {
    flying_.erase(std::remove(flying_.begin(), flying_.end(), planned.id), flying_.end());
    planned.overlapped = overlapped_.count(planned.id) != 0;
    const cases::Geometry& geometry = setups_[planned.camera].geometry;
    uint64_t budget = 200000 + 8ull * static_cast<uint64_t>(geometry.width) * (geometry.height + geometry.d2) * 2;
    bench_.wait_counter(reg::kCounterFrameDone, planned.done_before + 1, budget);
    if (!planned.passed) bench_.model().frame_passed_last_unit();
    bench_.model().frame_done();
    planned.results = model_results(bench_, planned.camera);
    const da::FrameResult& expected = planned.expected;
    std::string name = std::string("frame ") + std::to_string(planned.id) + " of camera " + camera_name(planned.camera);
    if (!planned.overlapped && (env_.out_write.outstanding() != 0 || env_.ref_write.outstanding() != 0)) {
      env_.fail(name + " done with write bursts outstanding");
    }
    std::string key = "frame" + std::to_string(planned.id) + "_camera_" + camera_name(planned.camera);
    compare_results(planned.camera, planned.results);
    if (flying_.empty()) bench_.wait_bus_quiet(10000);

    bench_.compare_merge(expected, planned.capture, planned.fe_capture);
    if (!planned.overlapped) {
      check_reference_traffic(expected, planned.first_read, planned.first_burst, planned.swept ? &planned.sweep : nullptr);
    }
    if (expected.writes_reference) bench_.compare_reference(expected);
    track_reference(expected);
    if (!planned.overlapped) {
      FrameCompare bytes = bench_.compare_memory(expected);
      bench_.report(key + "_bytes", static_cast<double>(bytes.expected_bytes));
    } else {
      Image own;
      own.add(expected.y_rows());
      own.add(expected.uv_rows());
      compare_image(own, false);
    }
    if (!flying_.empty()) return;
    for (int camera = 0; camera < reg::kCameras; camera++) compare_results(camera);
    if (statistics_) {
      for (int camera = 0; camera < reg::kCameras; camera++) compare_statistics(camera, model_results(bench_, camera).stats);
    }
    compare_references();
  }

  // One frame at a time with every check: merged samples, reference frame,
  // every Y and UV byte, the results and statistics of both cameras, and
  // every reference buffer of both cameras still in DRAM
  da::FrameResult run(int camera, const da::RawFrame& frame, const GapSettings& gaps,
                      const da::Injection& injection = {}) {
    Planned planned = start(camera, frame, gaps, injection);
    finish(planned);
    return planned.expected;
  }

  // The block's busy status of the camera cleared as the frame's first beat
  // passed the tone unit, which the model then takes as its last-unit event
  void passed(Planned& planned) {
    env_.wait_until([&] { return (env_.read(reg::camera(planned.camera, reg::kStatus)) & reg::kStatusBusy) == 0; },
                    400000, std::string("busy of camera ") + camera_name(planned.camera) + " to clear");
    bench_.check(env_.flow_frames(6) > planned.tone_frames,
                 std::string("busy of camera ") + camera_name(planned.camera) +
                     " cleared before the frame's first beat reached the output writer");
    bench_.model().frame_passed_last_unit();
    planned.passed = true;
  }

  // A frame that ended with frame-abort. The reference buffer that it may
  // have been writing is no longer known.
  void abandon(const Planned& planned) {
    flying_.erase(std::remove(flying_.begin(), flying_.end(), planned.id), flying_.end());
    buffers_.erase({planned.camera, planned.stamp.ref_write});
  }

  void set_statistics(bool on) { statistics_ = on; }

  // Reference buffer addresses that a test moved away from reference_base
  void move_reference(int camera, int buffer, uint64_t base) { moved_bases_[{camera, buffer}] = base; }

  uint64_t buffer_base(int camera, int buffer) const {
    auto moved = moved_bases_.find({camera, buffer});
    return moved == moved_bases_.end() ? reference_base(camera, buffer) : moved->second;
  }

  // Reads of the buffer that the camera's previous frame wrote, each tile
  // once, and writes of the frame's own buffer, each beat once. The bursts
  // of the frame's sweep are taken out first, each read once and each
  // written burst with the strobes of the model's corrected words.
  void check_reference_traffic(const da::FrameResult& expected, size_t first_read, size_t first_burst,
                               const da::Sweep* sweep = nullptr) {
    std::string frame = "frame of camera " + std::string(camera_name(expected.stamp.camera));
    std::multiset<std::pair<uint64_t, int>> scrub_reads;
    std::map<std::pair<uint64_t, int>, uint64_t> scrub_writes;
    if (sweep) {
      for (const da::ScrubBurst& burst : sweep->bursts) {
        scrub_reads.insert({burst.address, burst.words / 4});
        if (burst.written) scrub_writes[{burst.address, burst.words / 4}] = burst.strobes;
      }
    }
    std::vector<ReadRecord> reads;
    for (size_t index = first_read; index < env_.ref_read.reads().size(); index++) {
      const ReadRecord& read = env_.ref_read.reads()[index];
      auto scrub = scrub_reads.find({read.address, read.beats});
      if (scrub != scrub_reads.end()) {
        scrub_reads.erase(scrub);
      } else {
        reads.push_back(read);
      }
    }
    bench_.check(scrub_reads.empty(), "the " + frame + " left " + std::to_string(scrub_reads.size()) +
                                          " bursts of its sweep unread");
    first_read = 0;
    uint64_t read_base = buffer_base(expected.stamp.camera, expected.stamp.ref_read);
    uint64_t write_base = buffer_base(expected.stamp.camera, expected.stamp.ref_write);
    bench_.check(!expected.writes_reference || expected.ref_write_base == write_base,
                 "test error: the model writes the " + frame + " to " + hex(expected.ref_write_base));
    if (!expected.uses_reference) {
      bench_.check(reads.size() == first_read,
                   "a " + frame + " that does not use the reference issued " + std::to_string(reads.size() - first_read) + " reads");
    } else {
      bench_.check(expected.ref_read_base == read_base, "test error: the model reads the " + frame + " from " +
                                                            hex(expected.ref_read_base));
      std::set<uint64_t> seen;
      uint64_t span = static_cast<uint64_t>(expected.height) * expected.ref_stride;
      for (size_t index = first_read; index < reads.size(); index++) {
        const ReadRecord& read = reads[index];
        bench_.check(read.address >= read_base && read.address < read_base + span,
                     "the " + frame + " read " + hex(read.address) + ", outside buffer " +
                         std::to_string(expected.stamp.ref_read) + " of its camera at " + hex(read_base));
        bench_.check(read.beats == 4 && (read.address & 63) == 0, "read at " + hex(read.address) + " is not one tile");
        bench_.check(seen.insert(read.address).second, "tile at " + hex(read.address) + " read twice");
      }
      size_t tiles = static_cast<size_t>(expected.width / 16) * expected.height;
      bench_.check(seen.size() == tiles, "the " + frame + " read " + std::to_string(seen.size()) + " tiles of " +
                                             std::to_string(tiles));
    }
    std::vector<BurstRecord> bursts;
    for (size_t index = first_burst; index < env_.ref_write.bursts().size(); index++) {
      const BurstRecord& burst = env_.ref_write.bursts()[index];
      auto scrub = scrub_writes.find({burst.address, burst.beats});
      if (scrub != scrub_writes.end() && scrub->second == burst.word_mask) {
        scrub_writes.erase(scrub);
      } else {
        bursts.push_back(burst);
      }
    }
    bench_.check(scrub_writes.empty(), "the " + frame + " did not write back " + std::to_string(scrub_writes.size()) +
                                           " bursts of its sweep with the model's corrected words");
    first_burst = 0;
    if (!expected.writes_reference) {
      bench_.check(bursts.size() == first_burst, "a " + frame + " with the temporal denoiser off wrote a reference");
      return;
    }
    std::set<uint64_t> beats;
    uint64_t span = static_cast<uint64_t>(expected.height) * expected.ref_stride;
    for (size_t index = first_burst; index < bursts.size(); index++) {
      const BurstRecord& burst = bursts[index];
      bench_.check(burst.address >= write_base && burst.address < write_base + span,
                   "the " + frame + " wrote " + hex(burst.address) + ", outside buffer " +
                       std::to_string(expected.stamp.ref_write) + " of its camera");
      bench_.check(burst.beats <= 16 && (burst.address & 0xff) + 16ull * static_cast<uint64_t>(burst.beats) <= 256,
                   "reference write at " + hex(burst.address) + " crosses a 256-byte boundary");
      for (int beat = 0; beat < burst.beats; beat++) {
        bench_.check(beats.insert(burst.address + 16ull * static_cast<uint64_t>(beat)).second,
                     "reference beat at " + hex(burst.address + 16ull * beat) + " written twice");
      }
    }
    bench_.check(beats.size() == static_cast<size_t>(expected.width / 4) * expected.height,
                 "the " + frame + " wrote " + std::to_string(beats.size()) + " reference beats");
  }

  // Expected contents of every reference buffer of both cameras
  void track_reference(const da::FrameResult& expected) {
    if (!expected.writes_reference) return;
    Buffer& buffer = buffers_[{expected.stamp.camera, expected.stamp.ref_write}];
    buffer.rows = expected.ref_rows();
    buffer.name = std::string("buffer ") + std::to_string(expected.stamp.ref_write) + " of camera " +
                  camera_name(expected.stamp.camera);
  }

  void compare_references() {
    for (const auto& [key, buffer] : buffers_) {
      long wrong = 0, missing = 0;
      std::string first;
      for (size_t row = 0; row < buffer.rows.size(); row++) {
        for (size_t byte = 0; byte < buffer.rows[row].bytes.size(); byte++) {
          uint8_t got = 0;
          if (!env_.ref_memory.read_byte(buffer.rows[row].addr + byte, &got)) {
            missing++;
          } else if (got != buffer.rows[row].bytes[byte]) {
            if (!wrong++) first = "row " + std::to_string(row) + " word " + std::to_string(byte / 4);
          }
        }
      }
      if (wrong || missing) {
        env_.fail(buffer.name + " in DRAM: " + std::to_string(wrong) + " wrong and " + std::to_string(missing) +
                  " missing bytes against the model; first wrong at " + first);
      }
    }
  }

  void clear_tracking() { buffers_.clear(); }

  // RESULT_FRAME, CRC_Y, CRC_UV and STATUS.results_valid of the camera's window
  CameraResults compare_results(int camera) { return compare_results(camera, model_results(bench_, camera)); }

  // Results read at each done event of run_back_to_back
  std::vector<CameraResults>& done_results() { return done_results_; }

  CameraResults compare_results(int camera, const CameraResults& want) {
    CameraResults got;
    std::string name = std::string("camera ") + camera_name(camera) + " ";
    uint32_t status = env_.read(reg::camera(camera, reg::kStatus));
    got.valid = (status & reg::kStatusResultsValid) != 0;
    if (got.valid != want.valid) {
      env_.fail(name + "STATUS.results_valid is " + (got.valid ? "set" : "clear") + ", model " +
                (want.valid ? "set" : "clear"));
    }
    got.frame = env_.read(reg::camera(camera, reg::kResultFrame));
    if (got.frame != want.frame) {
      env_.fail(name + "RESULT_FRAME reads " + std::to_string(got.frame) + ", model " + std::to_string(want.frame));
    }
    got.crc_y = env_.read(reg::camera(camera, reg::kCrcY));
    got.crc_uv = env_.read(reg::camera(camera, reg::kCrcUv));
    if (want.known && (got.crc_y != want.crc_y || got.crc_uv != want.crc_uv)) {
      env_.fail(name + "CRC_Y " + hex(got.crc_y) + " CRC_UV " + hex(got.crc_uv) + " of frame " +
                std::to_string(got.frame) + ", model " + hex(want.crc_y) + " and " + hex(want.crc_uv));
    }
    return got;
  }

  // Both statistics windows of the camera
  da::FrameStats read_statistics(int camera) {
    da::FrameStats stats;
    for (int bin = 0; bin < da::kHistBins; bin++) {
      stats.hist[bin] = env_.read(reg::camera(camera, reg::kHistBase + 4u * static_cast<uint32_t>(bin)));
    }
    for (int index = 0; index < da::kZones * da::kZoneWords; index++) {
      stats.zones[index] = env_.read(reg::camera(camera, reg::kZonesBase + 4u * static_cast<uint32_t>(index)));
    }
    return stats;
  }

  long compare_statistics(int camera, const da::FrameStats& want, bool must_match = true) {
    static const char* const kZoneNames[8] = {"RSUM", "GSUM", "BSUM", "AWB_COUNT", "YSUM", "PIXELS", "GAIN", "word 7"};
    da::FrameStats got = read_statistics(camera);
    long wrong = 0;
    std::string first;
    for (int bin = 0; bin < da::kHistBins; bin++) {
      if (got.hist[bin] != want.hist[bin] && !wrong++) {
        first = "HIST bin " + std::to_string(bin) + " reads " + std::to_string(got.hist[bin]) + ", model " +
                std::to_string(want.hist[bin]);
      }
    }
    for (int index = 0; index < da::kZones * da::kZoneWords; index++) {
      if (got.zones[index] != want.zones[index] && !wrong++) {
        int zone = index / da::kZoneWords;
        first = "zone (" + std::to_string(zone % 16) + ", " + std::to_string(zone / 16) + ") " +
                kZoneNames[index % da::kZoneWords] + " reads " + std::to_string(got.zones[index]) + ", model " +
                std::to_string(want.zones[index]);
      }
    }
    if (must_match && wrong) {
      env_.fail(std::string("statistics of camera ") + camera_name(camera) + ": " + std::to_string(wrong) +
                " of 2304 words differ; first: " + first);
    }
    return wrong;
  }

  // Frames streamed back to back. The bench reads the results of each
  // frame's camera as its done event is seen, compares every frame at the
  // merge tap, and at the end every byte that the last writes left in both
  // memories and the statistics of both cameras
  void run_back_to_back(std::vector<Planned>& frames, const GapSettings& gaps) {
    uint32_t done_before = bench_.counter(reg::kCounterFrameDone);
    uint32_t aborts_before = bench_.counter(reg::kCounterFrameAbort);
    env_.out_memory.clear();
    for (Planned& planned : frames) queue(planned, gaps);

    uint64_t budget = 400000;
    for (const Planned& planned : frames) {
      const cases::Geometry& geometry = setups_[planned.camera].geometry;
      budget += 8ull * static_cast<uint64_t>(geometry.width) * (geometry.height + geometry.d2) * 2;
    }
    uint64_t end = env_.cycle() + budget;
    uint32_t seen = 0;
    while (seen < frames.size()) {
      if (env_.cycle() >= end) env_.fail("timeout after " + std::to_string(seen) + " frames done; " + bench_.progress());
      env_.step(16);
      uint32_t done = bench_.counter(reg::kCounterFrameDone) - done_before;
      bench_.check(bench_.counter(reg::kCounterFrameAbort) == aborts_before, "a frame aborted");
      if (done == seen) continue;
      if (done > seen + 1) {
        for (uint32_t skipped = seen; skipped + 1 < done; skipped++) {
          bench_.check(frames[skipped].camera != frames[done - 1].camera,
                       "two done events of camera " + std::string(camera_name(frames[done - 1].camera)) +
                           " between two reads");
        }
      }
      seen = done;
      const Planned& planned = frames[seen - 1];
      done_results_.push_back(compare_results(planned.camera, planned.results));
    }
    bench_.wait_bus_quiet(20000);

    Image out, references;
    for (size_t index = 0; index < frames.size(); index++) {
      const Planned& planned = frames[index];
      bench_.compare_merge(planned.expected, planned.capture, planned.fe_capture);
      out.add(planned.expected.y_rows());
      out.add(planned.expected.uv_rows());
      track_reference(planned.expected);
    }
    compare_image(out);
    compare_references();
    for (int camera = 0; camera < reg::kCameras; camera++) {
      compare_results(camera);
      compare_statistics(camera, model_results(bench_, camera).stats);
    }
  }

  void compare_image(const Image& image, bool stray_check = true) {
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
      env_.fail("planes in DRAM differ from the model: " + std::to_string(wrong) + " wrong, " + std::to_string(missing) +
                " missing, " + std::to_string(stray) + " stray bytes; first: " + first);
    }
  }

  void expect_state() {
    bench_.wait_idle(40000);
    bench_.expect_state();
    for (int camera = 0; camera < reg::kCameras; camera++) {
      bench_.expect_register(reg::camera(camera, reg::kCtrl), std::string("CTRL of camera ") + camera_name(camera));
      bench_.expect_register(reg::camera(camera, reg::kStatus), std::string("STATUS of camera ") + camera_name(camera));
      compare_results(camera);
    }
  }

 private:
  struct Buffer {
    std::string name;
    std::vector<da::ByteRow> rows;
  };

  Bench& bench_;
  Env& env_;
  Traffic traffic_;
  CameraSetup setups_[reg::kCameras];
  std::map<std::pair<int, int>, Buffer> buffers_;
  std::map<std::pair<int, int>, uint64_t> moved_bases_;
  size_t next_capture_ = 0;
  size_t next_fe_capture_ = 0;
  std::vector<int> flying_;
  std::set<int> overlapped_;
  bool statistics_ = true;
  std::vector<CameraResults> done_results_;
};

// ORDERS
// New settings for the second pass: the LSC grid, the colour matrix and
// every table but the ghost table, so that a commit switches some banks back
void second_settings(Random& random, int camera, CameraSetup& setup) {
  CameraSetup fresh = camera_setup(random, camera, setup.geometry);
  setup.config.word[cases::kLsc] = fresh.config.word[cases::kLsc];
  for (int word = cases::kCcm; word <= cases::kCcmOff1; word++) setup.config.word[word] = fresh.config.word[word];
  setup.tables[da::kTableGhost].clear();
  for (int table : {da::kTableLsc, da::kTableSdn, da::kTableTone, da::kTableNoise}) {
    setup.tables[table] = fresh.tables[table];
  }
}

void bring_up_cameras(Rig& rig, const cases::Geometry& a, const cases::Geometry& b, const Traffic& traffic) {
  Bench& bench = rig.bench();
  rig.bring_up(traffic);
  rig.program(kCameraA, camera_setup(bench.random(), kCameraA, a));
  rig.program(kCameraB, camera_setup(bench.random(), kCameraB, b));
  bench.enable(true);
}

// The order runs twice: back to back, then one frame at a time after new
// settings and tables for both cameras
void camera_order(Bench& bench, const std::vector<int>& order, const cases::Geometry& a, const cases::Geometry& b) {
  Rig rig(bench);
  Traffic traffic = busy_traffic();
  bring_up_cameras(rig, a, b, traffic);
  int index[reg::kCameras] = {};

  std::vector<Planned> frames;
  for (int camera : order) {
    const cases::Geometry& geometry = rig.setup(camera).geometry;
    frames.push_back(rig.plan(camera, cases::camera_scene(geometry.width, geometry.height, camera, index[camera]++, bench.random())));
  }
  bool first[reg::kCameras] = {true, true};
  for (const Planned& planned : frames) {
    bench.check(planned.expected.uses_reference != first[planned.camera],
                std::string("test error: the model gives a frame of camera ") + camera_name(planned.camera) +
                    (first[planned.camera] ? " history after reset" : " no history"));
    first[planned.camera] = false;
  }
  rig.run_back_to_back(frames, traffic.gaps);
  rig.expect_state();

  for (int camera = 0; camera < reg::kCameras; camera++) {
    CameraSetup setup = rig.setup(camera);
    second_settings(bench.random(), camera, setup);
    rig.program(camera, setup);
  }
  int with_history = 0;
  for (int camera : order) {
    const cases::Geometry& geometry = rig.setup(camera).geometry;
    da::FrameResult expected =
        rig.run(camera, cases::camera_scene(geometry.width, geometry.height, camera, index[camera]++, bench.random()), traffic.gaps);
    with_history += expected.uses_reference;
    bench.check(expected.uses_reference, "test error: a frame of the second pass runs without history");
  }
  bench.report("frames_with_history", with_history);
  rig.expect_state();
}

Registrar order_tests([] {
  add_test("cameras_order_abab", [](Bench& bench) {
    camera_order(bench, {kCameraA, kCameraB, kCameraA, kCameraB}, random_geometry(bench.random()),
                 random_geometry(bench.random()));
  });
  add_test("cameras_order_aab", [](Bench& bench) {
    camera_order(bench, {kCameraA, kCameraA, kCameraB}, random_geometry(bench.random()),
                 random_geometry(bench.random()));
  });
  add_test("cameras_order_aaab", [](Bench& bench) {
    camera_order(bench, {kCameraA, kCameraA, kCameraA, kCameraB}, random_geometry(bench.random()),
                 random_geometry(bench.random()));
  });
  add_test("cameras_order_b_first", [](Bench& bench) {
    camera_order(bench, {kCameraB, kCameraA, kCameraB, kCameraB, kCameraA}, random_geometry(bench.random()),
                 random_geometry(bench.random()));
  });
  add_test("cameras_order_wide", [](Bench& bench) {
    cases::Geometry a{3840, 16, 1, 3, bench.random().range(0, 3)};
    cases::Geometry b{1920, 16, 0, 2, bench.random().range(0, 3)};
    camera_order(bench, {kCameraA, kCameraB, kCameraA, kCameraB}, a, b);
  }, 8'000'000);
});

// ISOLATION
// What software and DRAM show of one frame
struct Seen {
  std::vector<uint16_t> plane[3];
  std::vector<uint8_t> reference;
  da::FrameStats stats;
  uint32_t crc_y = 0;
  uint32_t crc_uv = 0;
};

Seen seen_frame(Rig& rig, int camera, const da::FrameResult& expected) {
  Bench& bench = rig.bench();
  Seen seen;
  for (int plane = 0; plane < 3; plane++) seen.plane[plane] = bench.dut_plane(expected, plane == 0, plane == 0 ? 0 : plane - 1);
  for (const da::ByteRow& row : expected.ref_rows()) {
    for (size_t byte = 0; byte < row.bytes.size(); byte++) {
      uint8_t value = 0;
      bench.env().ref_memory.read_byte(row.addr + byte, &value);
      seen.reference.push_back(value);
    }
  }
  seen.stats = rig.read_statistics(camera);
  seen.crc_y = bench.read(reg::camera(camera, reg::kCrcY));
  seen.crc_uv = bench.read(reg::camera(camera, reg::kCrcUv));
  return seen;
}

void compare_seen(Bench& bench, const Seen& alone, const Seen& mixed, const std::string& what) {
  static const char* const kPlanes[3] = {"Y", "U", "V"};
  for (int plane = 0; plane < 3; plane++) {
    for (size_t index = 0; index < alone.plane[plane].size(); index++) {
      if (index >= mixed.plane[plane].size() || alone.plane[plane][index] != mixed.plane[plane][index]) {
        bench.check(false, what + ": " + kPlanes[plane] + " sample " + std::to_string(index) + " differs from the run alone");
        return;
      }
    }
  }
  for (size_t index = 0; index < alone.reference.size(); index++) {
    if (index >= mixed.reference.size() || alone.reference[index] != mixed.reference[index]) {
      bench.check(false, what + ": reference word " + std::to_string(index / 4) + " differs from the run alone");
      return;
    }
  }
  bench.check(alone.stats.hist == mixed.stats.hist, what + ": histogram differs from the run alone");
  for (int index = 0; index < da::kZones * da::kZoneWords; index++) {
    if (alone.stats.zones[index] != mixed.stats.zones[index]) {
      int zone = index / da::kZoneWords;
      bench.check(false, what + ": word " + std::to_string(index % da::kZoneWords) + " of zone " + std::to_string(zone) +
                             " differs from the run alone");
      return;
    }
  }
  bench.check(alone.crc_y == mixed.crc_y && alone.crc_uv == mixed.crc_uv, what + ": CRCs differ from the run alone");
}

// Camera A's frames alone, then the same frames with frames of camera B
// between them, one at a time and back to back. A's output, reference
// frames, statistics with their zone gains and CRCs must not change.
void isolation(Bench& bench) {
  Random& random = bench.random();
  Env& env = bench.env();
  cases::Geometry a = random_geometry(random);
  cases::Geometry b = random_geometry(random);
  CameraSetup setup_a = camera_setup(random, kCameraA, a);
  CameraSetup setup_b = camera_setup(random, kCameraB, b);
  const int frames_a = 4;
  std::vector<da::RawFrame> scene[reg::kCameras];
  for (int index = 0; index < frames_a; index++) scene[kCameraA].push_back(cases::camera_scene(a.width, a.height, kCameraA, index, random));
  for (int index = 0; index < 5; index++) scene[kCameraB].push_back(cases::camera_scene(b.width, b.height, kCameraB, index, random));
  Traffic traffic = busy_traffic();
  Rig rig(bench);
  auto restart = [&] {
    rig.bring_up(traffic);
    env.out_memory.clear();
    env.ref_memory.clear();
    rig.clear_tracking();
    rig.program(kCameraA, setup_a);
    rig.program(kCameraB, setup_b);
    bench.enable(true);
  };

  // Alone
  restart();
  std::vector<Seen> alone;
  for (int index = 0; index < frames_a; index++) {
    da::FrameResult expected = rig.run(kCameraA, scene[kCameraA][static_cast<size_t>(index)], traffic.gaps);
    alone.push_back(seen_frame(rig, kCameraA, expected));
  }
  rig.expect_state();

  // One at a time, B between
  const std::vector<int> order = {kCameraA, kCameraB, kCameraA, kCameraB, kCameraB, kCameraA, kCameraB, kCameraA};
  restart();
  size_t next[reg::kCameras] = {};
  for (int camera : order) {
    size_t index = next[camera]++;
    da::FrameResult expected = rig.run(camera, scene[camera][index], traffic.gaps);
    if (camera == kCameraA) {
      compare_seen(bench, alone[index], seen_frame(rig, kCameraA, expected),
                   "frame " + std::to_string(index) + " of camera A with frames of camera B between");
    }
  }
  rig.expect_state();

  // Back to back, B between
  restart();
  std::vector<Planned> frames;
  std::fill(std::begin(next), std::end(next), 0);
  for (int camera : order) frames.push_back(rig.plan(camera, scene[camera][next[camera]++]));
  rig.done_results().clear();
  rig.run_back_to_back(frames, traffic.gaps);
  size_t index_a = 0;
  for (size_t index = 0; index < frames.size(); index++) {
    if (frames[index].camera != kCameraA) continue;
    const CameraResults& got = rig.done_results()[index];
    bench.check(got.crc_y == alone[index_a].crc_y && got.crc_uv == alone[index_a].crc_uv,
                "frame " + std::to_string(index_a) + " of camera A back to back with camera B: CRCs differ from the run alone");
    index_a++;
  }
  const Planned& last_a = frames[order.size() - 1];
  compare_seen(bench, alone.back(), seen_frame(rig, kCameraA, last_a.expected),
               "last frame of camera A back to back with camera B");
  rig.expect_state();
}

Registrar isolation_tests([] { add_test("cameras_isolation", isolation, 6'000'000); });

// REFERENCE FRAMES
// One frame at a time with the temporal denoiser on for both cameras. After
// every frame all four reference buffers are compared with the model, and
// each frame must read the buffer that its camera's previous frame wrote.
void reference_order(Bench& bench, const std::vector<int>& order) {
  Random& random = bench.random();
  Rig rig(bench);
  Traffic traffic = busy_traffic();
  traffic.read_latency = 256;
  bring_up_cameras(rig, random_geometry(random), random_geometry(random), traffic);
  int count[reg::kCameras] = {};
  int written[reg::kCameras] = {-1, -1};
  for (int camera : order) {
    const cases::Geometry& geometry = rig.setup(camera).geometry;
    da::FrameResult expected =
        rig.run(camera, cases::camera_scene(geometry.width, geometry.height, camera, count[camera], random), traffic.gaps);
    std::string name = "frame " + std::to_string(count[camera]) + " of camera " + camera_name(camera);
    bench.check(expected.uses_reference == (count[camera] > 0), "test error: history of " + name);
    bench.check(expected.stamp.ref_write == (count[camera] & 1), "test error: buffer select of " + name);
    if (count[camera] > 0) {
      bench.check(expected.stamp.ref_read == written[camera], "test error: " + name + " reads the wrong buffer");
    }
    written[camera] = expected.stamp.ref_write;
    count[camera]++;
  }
  rig.expect_state();
}

Registrar reference_tests([] {
  add_test("cameras_reference_a1a2b1a3", [](Bench& bench) {
    reference_order(bench, {kCameraA, kCameraA, kCameraB, kCameraA});
  });
  add_test("cameras_reference_abab", [](Bench& bench) {
    reference_order(bench, {kCameraA, kCameraB, kCameraA, kCameraB, kCameraA});
  });
});

// COMMITS
cases::Geometry commit_geometry(Random& random) {
  cases::Geometry geometry = random_geometry(random);
  geometry.width = std::max(geometry.width, 128);
  geometry.height = std::max(geometry.height, 24);
  return geometry;
}

da::RawFrame next_frame(Rig& rig, int camera, int& index) {
  const cases::Geometry& geometry = rig.setup(camera).geometry;
  return cases::camera_scene(geometry.width, geometry.height, camera, index++, rig.bench().random());
}

void expect_windows(Bench& bench, const std::string& when) {
  for (int camera = 0; camera < reg::kCameras; camera++) {
    std::string name = std::string(" of camera ") + camera_name(camera) + " " + when;
    bench.expect_register(reg::camera(camera, reg::kCtrl), "CTRL" + name);
    bench.expect_register(reg::camera(camera, reg::kStatus), "STATUS" + name);
  }
}

void wait_beats(Env& env, int id, uint64_t beats) {
  env.wait_until([&] { return env.stream.traffic(id).beats >= beats; }, 400000, "beats of the streaming frame");
}

// While a frame of one camera streams and holds that camera busy, the other
// camera's shadow set and tables are written and committed. Writes to the
// streaming camera are refused.
void commit_while_streaming(Bench& bench) {
  Random& random = bench.random();
  Rig rig(bench);
  Traffic traffic = busy_traffic();
  bring_up_cameras(rig, commit_geometry(random), commit_geometry(random), traffic);
  int index[reg::kCameras] = {};
  rig.run(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps);
  rig.run(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), traffic.gaps);

  for (int streaming : {kCameraB, kCameraA}) {
    int other = streaming ^ 1;
    std::string name = std::string("camera ") + camera_name(streaming) + " streaming";
    CameraSetup own = rig.setup(streaming);
    second_settings(random, streaming, own);
    rig.program(streaming, own);
    Planned flight = rig.start(streaming, next_frame(rig, streaming, index[streaming]), traffic.gaps);
    uint64_t beats = static_cast<uint64_t>(own.geometry.width / 2) * own.geometry.height;
    wait_beats(bench.env(), flight.id, beats / 4);
    expect_windows(bench, "with " + name);

    // The shadow set and one table, so the commit completes inside the frame
    CameraSetup next = rig.setup(other);
    second_settings(random, other, next);
    for (int table : {da::kTableLsc, da::kTableSdn, da::kTableNoise}) next.tables[table].clear();
    rig.program(other, next);
    bench.write_refused(reg::camera(streaming, reg::shadow(cases::kDpc)), 0x80000123u);
    bench.write_refused(reg::camera(streaming, reg::table(da::kTableTone, 5)), 0x123);
    bench.check(!bench.env().stream.traffic(flight.id).finished, "test error: the frame ended before the commit of the other camera");
    expect_windows(bench, "after the commit of the other camera with " + name);
    rig.finish(flight);

    da::FrameResult taken = rig.run(other, next_frame(rig, other, index[other]), traffic.gaps);
    bench.check(taken.y_base == plane_base(other), "test error: the frame does not run on its camera's planes");
    rig.run(streaming, next_frame(rig, streaming, index[streaming]), traffic.gaps);
  }
  rig.expect_state();
}

// Commits written to both windows. First with a read of both windows after
// each, so busy is seen to follow each camera's own write, then back to back
// with frames back to back.
void commit_both(Bench& bench) {
  Random& random = bench.random();
  Rig rig(bench);
  Traffic traffic = busy_traffic();
  bring_up_cameras(rig, random_geometry(random), random_geometry(random), traffic);
  int index[reg::kCameras] = {};
  rig.run(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps);
  rig.run(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), traffic.gaps);

  CameraSetup next[reg::kCameras] = {rig.setup(kCameraA), rig.setup(kCameraB)};
  for (int camera = 0; camera < reg::kCameras; camera++) {
    second_settings(random, camera, next[camera]);
    rig.program(camera, next[camera], false);
  }
  expect_windows(bench, "before the commits");
  rig.commit(kCameraA);
  expect_windows(bench, "after the commit of camera A");
  rig.commit(kCameraB);
  expect_windows(bench, "after both commits");
  rig.run(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), traffic.gaps);
  expect_windows(bench, "after the frame of camera B");
  bench.check(bench.model().commit_pending(kCameraA), "test error: the frame of camera B took the commit of camera A");
  rig.run(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps);
  expect_windows(bench, "after the frame of camera A");

  for (int camera = 0; camera < reg::kCameras; camera++) {
    second_settings(random, camera, next[camera]);
    rig.program(camera, next[camera], false);
  }
  rig.commit(kCameraA);
  rig.commit(kCameraB);
  expect_windows(bench, "after back-to-back commits");
  std::vector<Planned> frames;
  for (int camera : {kCameraA, kCameraB, kCameraB, kCameraA}) {
    frames.push_back(rig.plan(camera, next_frame(rig, camera, index[camera])));
  }
  rig.run_back_to_back(frames, traffic.gaps);
  rig.expect_state();
}

// Busy refuses writes to its own camera's window only
void busy_per_camera(Bench& bench) {
  Random& random = bench.random();
  Rig rig(bench);
  Traffic traffic = busy_traffic();
  bring_up_cameras(rig, commit_geometry(random), commit_geometry(random), traffic);
  int index[reg::kCameras] = {};
  rig.run(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps);
  rig.run(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), traffic.gaps);

  auto refused = [&](int camera, uint32_t value) {
    bench.write_refused(reg::camera(camera, reg::shadow(cases::kBlack)), value);
    bench.write_refused(reg::camera(camera, reg::table(da::kTableGhost, 3)), value & 0xffff);
    bench.write_refused(reg::camera(camera, reg::table(da::kTableLsc, 17)), value & 0x3ff);
    bench.expect_register(reg::camera(camera, reg::shadow(cases::kBlack)), "BLACK_0_01 after a refused write");
    bench.expect_register(reg::camera(camera, reg::table(da::kTableGhost, 3)), "GHOST entry after a refused write");
  };
  auto accepted = [&](int camera) {
    uint32_t black = static_cast<uint32_t>(random.range(0, 200) | (random.range(0, 200) << 16));
    bench.write(reg::camera(camera, reg::shadow(cases::kBlack)), black);
    uint32_t threshold = rig.setup(camera).tables[da::kTableGhost].empty()
                             ? 0x1000u
                             : rig.setup(camera).tables[da::kTableGhost][3];
    bench.write(reg::camera(camera, reg::table(da::kTableGhost, 3)), threshold + 16);
    bench.expect_register(reg::camera(camera, reg::shadow(cases::kBlack)), "BLACK_0_01 after a write");
    bench.expect_register(reg::camera(camera, reg::table(da::kTableGhost, 3)), "GHOST entry after a write");
  };

  rig.commit(kCameraA);
  refused(kCameraA, 0x00200020u);
  accepted(kCameraB);
  expect_windows(bench, "with camera A busy");
  rig.commit(kCameraB);
  refused(kCameraA, 0x00300030u);
  refused(kCameraB, 0x00300030u);
  expect_windows(bench, "with both cameras busy");

  // B's frame takes B's request and holds it until it passes the last unit
  Planned flight = rig.start(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), traffic.gaps);
  wait_beats(bench.env(), flight.id, 16);
  refused(kCameraB, 0x00400040u);
  refused(kCameraA, 0x00400040u);
  rig.passed(flight);
  accepted(kCameraB);
  refused(kCameraA, 0x00500050u);
  expect_windows(bench, "after the frame of camera B passed the last unit");
  rig.finish(flight);

  // A's frame takes A's request, and B is free meanwhile
  flight = rig.start(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps);
  wait_beats(bench.env(), flight.id, 16);
  refused(kCameraA, 0x00600060u);
  accepted(kCameraB);
  rig.passed(flight);
  accepted(kCameraA);
  rig.finish(flight);
  rig.run(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), traffic.gaps);
  rig.run(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps);
  rig.expect_state();
}

// A commit of one camera completing a few cycles before, in and after the
// cycle of the other camera's accepted frame-start beat is never taken by
// that start, and the committing camera's next start takes it
void commit_at_other_start(Bench& bench) {
  Random& random = bench.random();
  Env& env = bench.env();
  Rig rig(bench);
  bring_up_cameras(rig, random_geometry(random), random_geometry(random), quiet_traffic());
  int index[reg::kCameras] = {};
  rig.run(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), {});
  rig.run(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), {});
  ApbResult probe = env.apb(reg::kCtrl, true, reg::kCtrlEnable);
  bench.model().apb_write(reg::kCtrl, reg::kCtrlEnable);
  int waits = static_cast<int>(probe.wait_cycles);

  for (int committing : {kCameraA, kCameraB}) {
    int starting = committing ^ 1;
    std::set<long> offsets;
    for (int target = -5; target <= 3; target++) {
      CameraSetup next = rig.setup(committing);
      uint64_t offset_base = 0x00100000ull * static_cast<uint64_t>(target + 8);
      set_planes(next.config, committing, next.geometry, offset_base);
      rig.program(committing, next, false);

      uint32_t commit_value = committing == kCameraA ? reg::kCtrlEnable | reg::kCtrlCommit : reg::kCtrlCommit;
      // The sweep rule takes a commit that completes up to the cycle of the
      // frame-start beat as pending, so the model sees it before the start
      int lead = target - waits;
      bool commit_first = target <= 0;
      if (commit_first) bench.model().apb_write(reg::camera(committing, reg::kCtrl), commit_value);
      Planned flight = rig.start(starting, next_frame(rig, starting, index[starting]), {}, {}, lead < 0 ? -lead : 0);
      if (lead > 0) env.step(static_cast<uint64_t>(lead));
      ApbResult commit = env.apb(reg::camera(committing, reg::kCtrl), true, commit_value);
      if (!commit_first) bench.model().apb_write(reg::camera(committing, reg::kCtrl), commit_value);
      bench.check(!commit.error, "PSLVERR on the commit write");
      env.wait_until([&] { return env.stream.traffic(flight.id).started; }, 1000, "the frame-start beat");
      long offset = static_cast<long>(commit.done_cycle) - static_cast<long>(env.stream.traffic(flight.id).first_cycle);
      offsets.insert(offset);
      if ((offset <= 0) != commit_first) {
        env.fail("test error: the commit aimed at offset " + std::to_string(target) + " completed at offset " +
                 std::to_string(offset));
      }
      env.step(50);
      std::string name = std::string("commit of camera ") + camera_name(committing) + " at offset " +
                         std::to_string(offset) + " from the start of camera " + camera_name(starting);
      bench.report("offset_" + std::to_string(offset) + "_" + camera_name(committing),
                   (bench.read(reg::camera(committing, reg::kCtrl)) & reg::kCtrlCommit) ? "pending" : "taken");
      expect_windows(bench, "after the " + name);
      rig.finish(flight);
      expect_windows(bench, "after the frame that met the " + name);

      da::FrameResult taken = rig.run(committing, next_frame(rig, committing, index[committing]), {});
      bench.check(taken.y_base == plane_base(committing) + offset_base, "the " + name + " was not taken by its own camera's next start");
    }
    for (long wanted : {-1L, 0L, 1L}) {
      bench.check(offsets.count(wanted) != 0, "the commit never completed at offset " + std::to_string(wanted) +
                                                  " from the other camera's frame start");
    }
  }
  rig.expect_state();
}

Registrar commit_tests([] {
  add_test("cameras_commit_while_streaming", commit_while_streaming);
  add_test("cameras_commit_both", commit_both);
  add_test("cameras_busy_per_camera", busy_per_camera);
  add_test("cameras_commit_at_other_start", commit_at_other_start, 6'000'000);
});

// FAULTS
// Weight zero and history restarted in every pixel
void check_history_restart(Bench& bench, const da::FrameResult& expected, const std::string& name) {
  bench.check(!expected.uses_reference, "test error: the model gives the " + name + " history");
  int restart = bench.restarted_history(expected);
  long kept = 0;
  for (int y = 0; y < expected.height; y++) {
    for (int x = 0; x < expected.width; x++) kept += bench.written_history(expected, x, y) != restart;
  }
  bench.check(kept == 0, "the " + name + " wrote " + std::to_string(kept) + " reference words with history other than " +
                             std::to_string(restart));
}

// The same, and no zone gains
void check_clean_start(Bench& bench, const da::FrameResult& expected, const std::string& name) {
  bench.check(!expected.ltm_active, "test error: the model gives the " + name + " zone gains");
  check_history_restart(bench, expected, name);
}

// The first frame of each camera after an abort or a reset, in a random
// order, each without history and without zone gains
void run_clean_starts(Bench& bench, Rig& rig, int (&index)[reg::kCameras], const Traffic& traffic,
                      const std::string& after) {
  int head = static_cast<int>(bench.random().below(2));
  for (int camera : {head, head ^ 1}) {
    da::FrameResult expected = rig.run(camera, next_frame(rig, camera, index[camera]), traffic.gaps);
    check_clean_start(bench, expected, std::string("first frame of camera ") + camera_name(camera) + " " + after);
  }
}

// B responses on m_out held, so that a frame cannot end before the fault
void hold_out_responses(Bench& bench, bool on) {
  if (on) bench.long_hold(true);
  bench.env().out_write.settings().b_hold = on;
  if (!on) bench.long_hold(false);
}

void settle_abort(Bench& bench, Rig& rig) {
  Env& env = bench.env();
  env.wait_until([&] { return env.stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(200000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(20000);
  bench.expect_state_after_abort();
  rig.resync();
}

// A frame of camera B whose beat carries camera A's index, while A's frame
// is still in flight. With exposure_too the beat also has exposure index 3,
// so EXPOSURE_INDEX is raised alone.
void camera_index_fault(Bench& bench, bool exposure_too) {
  Random& random = bench.random();
  Env& env = bench.env();
  Rig rig(bench);
  Traffic traffic = busy_traffic();
  bring_up_cameras(rig, random_geometry(random), random_geometry(random), traffic);
  int index[reg::kCameras] = {};
  for (int camera : {kCameraA, kCameraB, kCameraA, kCameraB}) {
    rig.run(camera, next_frame(rig, camera, index[camera]), traffic.gaps);
  }

  const cases::Geometry& geometry = rig.setup(kCameraB).geometry;
  // One of the first three lines of the frame, because B's writes wait
  // behind A's held responses and the input stops a few lines later
  std::vector<LineEntry> lines = line_sequence(geometry.height, geometry.d1, geometry.d2);
  const LineEntry& entry = lines[random.below(3)];
  CameraFault fault;
  fault.valid = true;
  fault.exposure = entry.exposure;
  fault.line = entry.line;
  fault.beat = random.range(fault.exposure == 0 && fault.line == 0 ? 1 : 0, geometry.width / 2 - 1);
  fault.exposure_index_too = exposure_too;
  da::Cause cause = exposure_too ? da::kCauseExposureIndex : da::kCauseCameraIndex;
  bench.report("fault_at", "exposure " + std::to_string(fault.exposure) + " line " + std::to_string(fault.line) +
                               " beat " + std::to_string(fault.beat));

  hold_out_responses(bench, true);
  env.arm_irq_monitor();
  env.stream.clear_fault();
  Planned first = rig.start(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps, {}, 0, {}, false);
  Planned second = rig.start(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), traffic.gaps, {}, 0, fault, false);
  env.wait_until([&] { return env.stream.fault_seen(); }, 2'000'000, "the faulting beat");
  uint32_t frames_accepted = bench.model().counter(da::kCntFrameStart);
  env.wait_until([&] { return env.irq_rose(); }, kLineTime, "irq after the faulting beat");
  uint64_t latency = env.irq_rise_cycle() - env.stream.fault_cycle();
  bench.report("irq_latency_cycles", static_cast<double>(latency));
  bench.check(latency <= kStreamIrqCycles, "irq rose " + std::to_string(latency) + " cycles after the faulting beat");
  bench.model().fault(cause, fault.exposure, fault.line, kCameraB);
  hold_out_responses(bench, false);
  settle_abort(bench, rig);

  uint32_t err_cause = bench.read(reg::kErrCause);
  bench.check((err_cause & DA_ISP_ERR_CAUSE_CAUSE_MASK) == cause, "ERR_CAUSE.cause reads " + std::to_string(err_cause & 15));
  bench.check((err_cause & reg::kErrCauseCamera) != 0, "ERR_CAUSE.camera does not name camera B, the frame's camera");
  bench.check(((err_cause & DA_ISP_ERR_CAUSE_EXPOSURE_MASK) >> DA_ISP_ERR_CAUSE_EXPOSURE_SHIFT) ==
                  static_cast<uint32_t>(fault.exposure),
              "ERR_CAUSE.exposure reads " + std::to_string((err_cause >> 8) & 3));
  bench.check(bench.read(reg::kErrLine) == static_cast<uint32_t>(fault.line), "ERR_LINE is not the faulting line");
  bench.check(bench.read(reg::kErrFrame) == frames_accepted, "ERR_FRAME is not the count of accepted starts");
  bench.check(bench.counter(reg::kCounterFrameAbort) == 2, "the abort did not end both frames in flight");
  rig.abandon(first);
  rig.abandon(second);
  bench.clear_errors();

  run_clean_starts(bench, rig, index, traffic, "after the abort");
  for (int camera : {kCameraA, kCameraB}) rig.run(camera, next_frame(rig, camera, index[camera]), traffic.gaps);
  rig.expect_state();
}

// Clearing CTRL.enable with a frame of each camera in flight. B's frame
// takes B's commit, and A's commit is written while A's frame streams, so
// it is still pending. The enable is cleared as B's start beat is taken,
// while A's frame is still on its way to the output writer.
void abort_both_in_flight(Bench& bench) {
  Random& random = bench.random();
  Env& env = bench.env();
  Rig rig(bench);
  Traffic traffic = busy_traffic();
  bring_up_cameras(rig, commit_geometry(random), commit_geometry(random), traffic);
  int index[reg::kCameras] = {};
  rig.run(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps);
  rig.run(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), traffic.gaps);

  CameraSetup next[reg::kCameras] = {rig.setup(kCameraA), rig.setup(kCameraB)};
  for (int camera = 0; camera < reg::kCameras; camera++) second_settings(random, camera, next[camera]);
  for (int table = 0; table < da::kTables; table++) next[kCameraA].tables[table].clear();
  rig.program(kCameraB, next[kCameraB]);
  Planned first = rig.start(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps, {}, 0, {}, false);
  Planned second = rig.start(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), traffic.gaps, {}, 0, {}, false);
  wait_beats(env, first.id, 32);
  rig.program(kCameraA, next[kCameraA]);
  bench.check(!env.stream.traffic(second.id).started, "test error: camera B's frame started before camera A's commit");
  env.wait_until([&] { return env.stream.traffic(second.id).started; }, 400000, "the frame start of camera B");
  bench.enable(false);

  settle_abort(bench, rig);
  bench.check(bench.counter(reg::kCounterFrameAbort) == 2, "the abort did not end both frames in flight");
  expect_windows(bench, "after the abort");
  bench.check(bench.model().commit_pending(kCameraA), "test error: the abort ended camera A's pending commit");
  rig.abandon(first);
  rig.abandon(second);
  bench.enable(true);

  run_clean_starts(bench, rig, index, traffic, "after the abort");
  for (int camera : {kCameraB, kCameraA}) rig.run(camera, next_frame(rig, camera, index[camera]), traffic.gaps);
  rig.expect_state();
}

// A reference write error of one camera's frame takes the reference from
// that camera's next frame only
void reference_write_error(Bench& bench) {
  Random& random = bench.random();
  Env& env = bench.env();
  Rig rig(bench);
  Traffic traffic = busy_traffic();
  bring_up_cameras(rig, random_geometry(random), random_geometry(random), traffic);
  int index[reg::kCameras] = {};
  rig.run(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps);
  rig.run(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), traffic.gaps);

  for (int victim : {kCameraA, kCameraB}) {
    int other = victim ^ 1;
    const cases::Geometry& geometry = rig.setup(victim).geometry;
    int row = random.range(0, geometry.height - 1);
    uint64_t address = reference_base(victim, bench.model().ref_select(victim)) +
                       static_cast<uint64_t>(row) * ref_stride(geometry.width);
    env.ref_write.settings().write_error_addresses[address] = random.chance(0.5) ? RESP_SLVERR : RESP_DECERR;
    da::FrameResult errored = rig.run(victim, next_frame(rig, victim, index[victim]), traffic.gaps);
    bench.check(env.ref_write.settings().write_error_addresses.empty(), "the reference burst at " + hex(address) + " was never written");
    bench.model().ref_write_error(errored.stamp, 1);

    da::FrameResult unaffected = rig.run(other, next_frame(rig, other, index[other]), traffic.gaps);
    bench.check(unaffected.uses_reference, "test error: the other camera's frame runs without history");
    da::FrameResult fresh = rig.run(victim, next_frame(rig, victim, index[victim]), traffic.gaps);
    bench.check(!fresh.uses_reference, "test error: the frame after the write error uses the reference");
    int restart = bench.restarted_history(fresh);
    long kept = 0;
    for (int y = 0; y < fresh.height; y++) {
      for (int x = 0; x < fresh.width; x++) kept += bench.written_history(fresh, x, y) != restart;
    }
    bench.check(kept == 0, std::to_string(kept) + " reference words after the write error kept their history");
    da::FrameResult again = rig.run(victim, next_frame(rig, victim, index[victim]), traffic.gaps);
    bench.check(again.uses_reference, "test error: no history two frames after the write error");
  }
  bench.check(bench.counter(reg::kCounterRefWriteError) == 2, "CNT_REF_WRITE_ERROR is not 2");
  bench.check((bench.read(reg::kErrStatus) & reg::cause_bit(reg::kCauseRefWrite)) != 0, "REF_WRITE is not set");
  rig.expect_state();
}

// HISTORY CAUSES
// A commit of one camera that changes its FRAME_SIZE, TNR_CTRL.enable or
// REF_BASE_0 takes the history from that camera's next frame only. Then a
// beat of camera A's frame with camera B's index aborts it.
void history_causes(Bench& bench) {
  Random& random = bench.random();
  Env& env = bench.env();
  Rig rig(bench);
  Traffic traffic = busy_traffic();
  // Small frames, because the test runs over thirty of them
  auto small_geometry = [&] {
    cases::Geometry geometry = random_geometry(random);
    geometry.width = std::min(geometry.width, 128);
    geometry.height = std::min(geometry.height, 24);
    return geometry;
  };
  cases::Geometry geometry_a = small_geometry();
  cases::Geometry geometry_b = small_geometry();
  bring_up_cameras(rig, geometry_a, geometry_b, traffic);
  int index[reg::kCameras] = {};
  for (int camera : {kCameraA, kCameraB, kCameraA, kCameraB}) {
    rig.run(camera, next_frame(rig, camera, index[camera]), traffic.gaps);
  }

  auto recommit = [&](int camera, const std::function<void(CameraSetup&)>& change) {
    CameraSetup setup = rig.setup(camera);
    for (std::vector<uint16_t>& table : setup.tables) table.clear();
    change(setup);
    rig.program(camera, setup);
  };
  auto run = [&](int camera) { return rig.run(camera, next_frame(rig, camera, index[camera]), traffic.gaps); };
  auto with_history = [&](int camera, const std::string& name) {
    da::FrameResult expected = run(camera);
    bench.check(expected.uses_reference, "test error: the model gives the " + name + " no history");
  };

  for (int changed : {kCameraA, kCameraB}) {
    int other = changed ^ 1;
    std::string own = std::string("frame of camera ") + camera_name(changed);
    std::string kept = std::string("frame of camera ") + camera_name(other);

    // Frame size
    // Only the height moves, so that REF_STRIDE and the plane strides stay
    recommit(changed, [](CameraSetup& setup) {
      setup.geometry.height += 2;
      setup.config.word[cases::kFrameSize] =
          static_cast<uint32_t>(setup.geometry.width) | (static_cast<uint32_t>(setup.geometry.height) << 16);
    });
    check_clean_start(bench, run(changed), own + " after its FRAME_SIZE commit");
    with_history(other, kept + " after the FRAME_SIZE commit of the other camera");
    with_history(changed, own + " after its first frame on the new size");

    // Temporal denoiser off and on
    recommit(changed, [](CameraSetup& setup) { setup.config.word[reg::kTnrCtrl] &= ~1u; });
    da::FrameResult off = run(changed);
    bench.check(!off.uses_reference && !off.writes_reference,
                "test error: the model gives the " + own + " with TNR_CTRL.enable clear a reference");
    with_history(other, kept + " after the other camera cleared TNR_CTRL.enable");
    recommit(changed, [](CameraSetup& setup) { setup.config.word[reg::kTnrCtrl] |= 1u; });
    check_history_restart(bench, run(changed), own + " after TNR_CTRL.enable set again");
    with_history(other, kept + " after the other camera set TNR_CTRL.enable again");
    with_history(changed, own + " after its first frame with the temporal denoiser on again");

    // Reference buffer 0 moved
    // Two frames follow, so that buffer 0 is written and read at its new place
    uint64_t moved = reference_base(changed, 0) + 0x0020000000ull;
    rig.move_reference(changed, 0, moved);
    recommit(changed, [moved](CameraSetup& setup) {
      setup.config.word[reg::kRefBase0Lo] = static_cast<uint32_t>(moved);
      setup.config.word[reg::kRefBase0Hi] = static_cast<uint32_t>(moved >> 32);
    });
    check_history_restart(bench, run(changed), own + " after its REF_BASE_0 commit");
    with_history(other, kept + " after the REF_BASE_0 commit of the other camera");
    with_history(changed, own + " after its first frame on the moved buffer");
    with_history(changed, own + " two frames after the moved buffer");
  }

  // Camera index fault in a frame of camera A
  const cases::Geometry& geometry = rig.setup(kCameraA).geometry;
  std::vector<LineEntry> lines = line_sequence(geometry.height, geometry.d1, geometry.d2);
  const LineEntry& entry = lines[lines.size() / 2 + random.below(2)];
  CameraFault fault;
  fault.valid = true;
  fault.exposure = entry.exposure;
  fault.line = entry.line;
  fault.beat = random.range(0, geometry.width / 2 - 1);
  bench.report("fault_at", "exposure " + std::to_string(fault.exposure) + " line " + std::to_string(fault.line) +
                               " beat " + std::to_string(fault.beat));

  uint32_t aborts_before = bench.counter(reg::kCounterFrameAbort);
  env.arm_irq_monitor();
  env.stream.clear_fault();
  Planned faulted = rig.start(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps, {}, 0, fault, false);
  env.wait_until([&] { return env.stream.fault_seen(); }, 400000, "the faulting beat");
  uint32_t frames_accepted = bench.model().counter(da::kCntFrameStart);
  env.wait_until([&] { return env.irq_rose(); }, kLineTime, "irq after the faulting beat");
  uint64_t latency = env.irq_rise_cycle() - env.stream.fault_cycle();
  bench.report("irq_latency_cycles", static_cast<double>(latency));
  bench.check(latency <= kStreamIrqCycles, "irq rose " + std::to_string(latency) + " cycles after the faulting beat");
  bench.model().fault(da::kCauseCameraIndex, fault.exposure, fault.line, kCameraA);
  settle_abort(bench, rig);

  uint32_t err_cause = bench.read(reg::kErrCause);
  bench.check((err_cause & DA_ISP_ERR_CAUSE_CAUSE_MASK) == da::kCauseCameraIndex,
              "ERR_CAUSE.cause reads " + std::to_string(err_cause & 15));
  bench.check((err_cause & reg::kErrCauseCamera) == 0, "ERR_CAUSE.camera does not name camera A, the frame's camera");
  bench.check(((err_cause & DA_ISP_ERR_CAUSE_EXPOSURE_MASK) >> DA_ISP_ERR_CAUSE_EXPOSURE_SHIFT) ==
                  static_cast<uint32_t>(fault.exposure),
              "ERR_CAUSE.exposure reads " + std::to_string((err_cause >> 8) & 3));
  bench.check(bench.read(reg::kErrLine) == static_cast<uint32_t>(fault.line), "ERR_LINE is not the faulting line");
  bench.check(bench.read(reg::kErrFrame) == frames_accepted, "ERR_FRAME is not the count of accepted starts");
  bench.check(bench.counter(reg::kCounterFrameAbort) == aborts_before + 1, "the fault did not abort the frame of camera A");
  rig.abandon(faulted);
  bench.clear_errors();

  run_clean_starts(bench, rig, index, traffic, "after the CAMERA_INDEX abort");
  for (int camera : {kCameraA, kCameraB}) {
    with_history(camera, std::string("second frame of camera ") + camera_name(camera) + " after the abort");
  }
  rig.expect_state();
}

Registrar fault_tests([] {
  add_test("cameras_fault_camera_index", [](Bench& bench) { camera_index_fault(bench, false); });
  add_test("cameras_fault_camera_and_exposure_index", [](Bench& bench) { camera_index_fault(bench, true); });
  add_test("cameras_abort_both_in_flight", abort_both_in_flight);
  add_test("cameras_ref_write_error", reference_write_error);
  add_test("cameras_history_causes", history_causes, 1'500'000);
});

// RESET
// Reset with frames of both cameras in flight and reference traffic
// outstanding, then both cameras start again without history or results
void reset_mid_traffic(Bench& bench) {
  Random& random = bench.random();
  Env& env = bench.env();
  Rig rig(bench);
  Traffic traffic = busy_traffic();
  bring_up_cameras(rig, commit_geometry(random), commit_geometry(random), traffic);
  int index[reg::kCameras] = {};
  for (int camera : {kCameraA, kCameraB}) rig.run(camera, next_frame(rig, camera, index[camera]), traffic.gaps);

  Planned first = rig.start(kCameraA, next_frame(rig, kCameraA, index[kCameraA]), traffic.gaps);
  Planned second = rig.start(kCameraB, next_frame(rig, kCameraB, index[kCameraB]), traffic.gaps);
  env.wait_until([&] { return env.stream.traffic(second.id).started && env.ref_read.outstanding() > 0; }, 400000,
                 "the frame of camera B started with reads outstanding");
  bench.report("reads_outstanding_at_reset", static_cast<double>(env.ref_read.outstanding()));
  bench.report("writes_outstanding_at_reset", static_cast<double>(env.ref_write.outstanding()));
  bench.reset_both();
  rig.resync();
  rig.abandon(first);
  rig.abandon(second);

  // Results and statistics of both cameras read zero
  for (int camera = 0; camera < reg::kCameras; camera++) {
    rig.compare_results(camera);
    bench.check(bench.read(reg::camera(camera, reg::kCrcY)) == 0, std::string("CRC_Y of camera ") + camera_name(camera) + " not zero after reset");
  }
  bench.wait_init();
  for (int camera = 0; camera < reg::kCameras; camera++) rig.compare_statistics(camera, da::FrameStats{});
  rig.clear_tracking();
  for (int camera = 0; camera < reg::kCameras; camera++) rig.program(camera, rig.setup(camera));
  bench.enable(true);

  run_clean_starts(bench, rig, index, traffic, "after reset");
  for (int camera : {kCameraA, kCameraB, kCameraB, kCameraA}) {
    rig.run(camera, next_frame(rig, camera, index[camera]), traffic.gaps);
  }
  rig.expect_state();
}

// An access to each window lands in the first cycle after reset
void first_access(Bench& bench) {
  Env& env = bench.env();
  struct Access {
    uint32_t address;
    bool write;
    uint32_t data;
    const char* name;
    const char* key;
  };
  const Access accesses[] = {
      {reg::kIrqEnable, true, 0x155, "IRQ_ENABLE write in camera A's window", "irq_enable_write_a"},
      {reg::camera(kCameraB, reg::shadow(cases::kStride)), true, 0x01000080u, "STRIDE write in camera B's window",
       "stride_write_b"},
      {reg::camera(kCameraB, reg::kCtrl), true, reg::kCtrlCommit, "commit in camera B's window", "commit_b"},
      {reg::camera(kCameraA, reg::shadow(cases::kDpc)), true, 0x80000040u, "DPC write in camera A's window",
       "dpc_write_a"},
      {reg::kId, false, 0, "ID read in camera A's window", "id_read_a"},
      {reg::camera(kCameraB, reg::kStatus), false, 0, "STATUS read in camera B's window", "status_read_b"},
      {reg::camera(kCameraB, reg::kResultFrame), false, 0, "RESULT_FRAME read in camera B's window",
       "result_frame_read_b"},
      {reg::camera(kCameraB, reg::shadow(cases::kFrameSize)), false, 0, "FRAME_SIZE read in camera B's window",
       "frame_size_read_b"},
  };
  for (const Access& access : accesses) {
    bench.model().reset();
    ApbResult result = env.apb_after_reset(access.address, access.write, access.data, 0);
    if (access.write) bench.model().apb_write(access.address, access.data);
    bench.report(std::string(access.key) + "_wait_cycles", static_cast<double>(result.wait_cycles));
    bench.check(!result.error, std::string("PSLVERR on the ") + access.name + " in the first cycle after reset");
    if (!access.write) {
      uint32_t want = bench.model().apb_read(access.address);
      bench.check(result.data == want, std::string("the ") + access.name + " in the first cycle after reset gave " +
                                           hex(result.data) + ", model " + hex(want));
    } else {
      bench.expect_register(access.address, access.name);
    }
  }

  // Every window access of the last reset, then a frame of each camera
  bench.wait_init();
  bench.expect_state();
  for (int camera = 0; camera < reg::kCameras; camera++) {
    bench.expect_register(reg::camera(camera, reg::kCtrl), std::string("CTRL of camera ") + camera_name(camera));
    bench.expect_register(reg::camera(camera, reg::kStatus), std::string("STATUS of camera ") + camera_name(camera));
  }
  Rig rig(bench);
  rig.resync();
  Random& random = bench.random();
  for (int camera = 0; camera < reg::kCameras; camera++) rig.program(camera, camera_setup(random, camera, random_geometry(random)));
  bench.enable(true);
  int index[reg::kCameras] = {};
  for (int camera : {kCameraB, kCameraA}) rig.run(camera, next_frame(rig, camera, index[camera]), {});
  rig.expect_state();
}

Registrar reset_tests([] {
  add_test("cameras_reset_mid_traffic", reset_mid_traffic);
  add_test("cameras_reset_first_access", first_access);
});

// THROUGHPUT
// Reads and write responses of each frame. Frames that share a buffer use it
// one after another, and each reads every tile and writes every beat once,
// so the traffic of a buffer falls to its frames in order of arrival.
struct FrameBursts {
  uint64_t first_read = UINT64_MAX;
  uint64_t last_response = 0;
};

std::vector<FrameBursts> frame_bursts(Env& env, const std::vector<Planned>& frames) {
  std::vector<FrameBursts> result(frames.size());
  std::map<uint64_t, std::vector<size_t>> readers, writers;
  for (size_t index = 0; index < frames.size(); index++) {
    const da::FrameResult& expected = frames[index].expected;
    if (expected.uses_reference) readers[expected.ref_read_base].push_back(index);
    if (expected.writes_reference) writers[expected.ref_write_base].push_back(index);
  }
  std::map<uint64_t, uint64_t> seen;
  auto owner = [&](const std::map<uint64_t, std::vector<size_t>>& users, uint64_t address, uint64_t beats) -> long {
    for (const auto& [base, list] : users) {
      const da::FrameResult& first = frames[list.front()].expected;
      if (address < base || address >= base + static_cast<uint64_t>(first.height) * first.ref_stride) continue;
      uint64_t per_frame = static_cast<uint64_t>(first.width / 4) * first.height;
      uint64_t number = seen[base] / per_frame;
      seen[base] += beats;
      return number < list.size() ? static_cast<long>(list[number]) : -1;
    }
    return -1;
  };
  // Reads that are not one tile, and writes without every strobe, belong to
  // sweeps of a resting buffer
  for (const ReadRecord& read : env.ref_read.reads()) {
    if (read.beats != 4) continue;
    long frame = owner(readers, read.address, static_cast<uint64_t>(read.beats));
    if (frame >= 0) result[frame].first_read = std::min(result[frame].first_read, read.cycle);
  }
  seen.clear();
  for (const BurstRecord& burst : env.ref_write.bursts()) {
    if (burst.strobed_words != 4 * burst.beats) continue;
    long frame = owner(writers, burst.address, static_cast<uint64_t>(burst.beats));
    if (frame >= 0) result[frame].last_response = std::max(result[frame].last_response, burst.response_cycle);
  }
  return result;
}

// 3840 x 64 strips of both cameras back to back with history, 256-cycle
// reads and 25 % W backpressure on both masters
// sweeping holds the sweeps of each camera's reference that the order must
// start, with the temporal denoiser on in both cameras.
void camera_throughput(Bench& bench, const std::vector<int>& order, const std::vector<int>& sweeping = {0, 0}) {
  Random& random = bench.random();
  Rig rig(bench);
  Traffic traffic = quiet_traffic();
  traffic.w_stall = 0.25;
  traffic.read_latency = 256;
  traffic.write_latency = 64;
  bring_up_cameras(rig, {3840, 64, 8, 16, random.range(0, 3)}, {3840, 64, 0, 4, random.range(0, 3)}, traffic);
  rig.clear_tracking();

  int index[reg::kCameras] = {};
  std::vector<Planned> frames;
  for (int camera : order) frames.push_back(rig.plan(camera, next_frame(rig, camera, index[camera])));
  rig.run_back_to_back(frames, traffic.gaps);

  std::vector<FrameBursts> bursts = frame_bursts(bench.env(), frames);
  uint64_t written = 0;
  for (size_t frame = 0; frame < frames.size(); frame++) {
    const Planned& planned = frames[frame];
    std::string name = "frame" + std::to_string(frame) + "_" + camera_name(planned.camera);
    const FrameTraffic& stream = bench.env().stream.traffic(planned.id);
    bench.report(name + "_tready_low_cycles", static_cast<double>(stream.ready_low));
    bench.report(name + "_cycles", static_cast<double>(stream.last_cycle - stream.first_cycle + 1));
    bench.check(stream.ready_low == 0, "s_axis_tready was low for " + std::to_string(stream.ready_low) +
                                           " cycles during frame " + std::to_string(frame) + " of camera " +
                                           camera_name(planned.camera));
    if (planned.expected.uses_reference) {
      bench.report(name + "_read_after_write_cycles",
                   static_cast<double>(bursts[frame].first_read) - static_cast<double>(written));
      bench.check(bursts[frame].first_read != UINT64_MAX, "frame " + std::to_string(frame) + " read no tile");
      bench.check(bursts[frame].first_read > written, "frame " + std::to_string(frame) +
                                                          " read before the last B response of an earlier frame");
    }
    written = std::max(written, bursts[frame].last_response);
  }
  // Every frame after its camera's first runs with history
  bool first[reg::kCameras] = {true, true};
  int with_history = 0;
  for (const Planned& planned : frames) {
    with_history += planned.expected.uses_reference;
    bench.check(planned.expected.uses_reference != first[planned.camera],
                std::string("test error: a frame of camera ") + camera_name(planned.camera) +
                    (first[planned.camera] ? " has history after reset" : " runs without history"));
    first[planned.camera] = false;
  }
  bench.report("frames_with_history", with_history);
  rig.expect_state();

  // Sweeps of each camera's reference against the order's count
  for (int camera = 0; camera < reg::kCameras; camera++) {
    uint32_t sweeps = bench.read(reg::camera(camera, DA_ISP_CNT_SCRUB_SWEEPS));
    bench.report(std::string("sweeps_of_") + camera_name(camera), sweeps);
    bench.check(sweeps == bench.model().scrub_counter(camera, da::kScrubSweeps),
                std::string("CNT_SCRUB_SWEEPS of camera ") + camera_name(camera) + " reads " + std::to_string(sweeps) +
                    ", model " + std::to_string(bench.model().scrub_counter(camera, da::kScrubSweeps)));
    bench.check(sweeps >= static_cast<uint32_t>(sweeping[camera]),
                std::string("test error: the order sweeps camera ") + camera_name(camera) + " fewer times than planned");
  }
}

Registrar throughput_tests([] {
  add_test("cameras_throughput_alternating", [](Bench& bench) {
    camera_throughput(bench, {kCameraA, kCameraB, kCameraA, kCameraB, kCameraA, kCameraB});
  }, 12'000'000);
  add_test("cameras_throughput_irregular", [](Bench& bench) {
    // A A A B inside the order: the second and third A sweep B's reference
    camera_throughput(bench, {kCameraA, kCameraB, kCameraA, kCameraA, kCameraA, kCameraB, kCameraB, kCameraA},
                      {1, 2});
  }, 12'000'000);
});

// RESILIENCE
// DRAM flips of one rest period in a resting reference, landed in the
// slave's memory and in the model's image between frames, where a sweep
// can meet them
void land_rest_flips(Bench& bench, Random& random, int camera, int buffer, const cases::Geometry& geometry,
                     double single, double adjacent_double, long& drawn) {
  da::Injection draw = cases::reference_flips(random, geometry.width, geometry.height, single, adjacent_double);
  drawn += static_cast<long>(draw.ref_dram.size());
  for (const da::WordFlip& flip : draw.ref_dram) {
    uint64_t address = reference_base(camera, buffer) + static_cast<uint64_t>(flip.row) * ref_stride(geometry.width) +
                       4ull * static_cast<uint64_t>(flip.col);
    for (int bit = 0; bit < 32; bit++) {
      if ((flip.mask >> bit) & 1) bench.env().ref_memory.flip(address, bit);
    }
    bench.model().land_reference_flip(camera, buffer, flip.row, flip.col, flip.mask);
  }
}

// SCRUB BUFFER FLIPS
// Landed flips of the scrub buffer, in its reference words and in its
// corrected flags (bits 128 to 131 of each beat)
struct ScrubBufferFlips {
  long data = 0;
  long flags = 0;
};

ScrubBufferFlips scrub_buffer_flips() {
  ScrubBufferFlips flips;
  for (int index = 0; index < dv_ram_landed_count(); index++) {
    const dv_ram_landed_flip& flip = *dv_ram_landed(index);
    std::string path = dv_ram_path(flip.handle);
    if (path.find("u_ref_dma.u_scrub.u_buffer") == std::string::npos) continue;
    int low = path_index(path, ".gen_column[") * dv_ram_width(flip.handle) + flip.low;
    for (int bit = 0; bit < 64; bit++) {
      if (!((flip.mask >> bit) & 1u)) continue;
      int beat_bit = (low + bit) % 132;
      if (beat_bit >= 128) {
        flips.flags++;
      } else {
        flips.data++;
      }
    }
  }
  return flips;
}

// LSC TABLE FLIPS
// The LSC RAMs, even rows and odd rows, each one macro word per RAM word
struct LscMacro {
  int handle = -1;
  int ram = 0;
  int word_offset = 0;  // RAM word of the macro's first word
  int bit_offset = 0;   // RAM word bit of the macro's bit 0
};

std::map<int, LscMacro> lsc_macros() {
  std::map<int, LscMacro> macros;
  for (int handle = 0; handle < dv_ram_count(); handle++) {
    std::string path = dv_ram_path(handle);
    if (path.find("u_lsc.u_table") == std::string::npos) continue;
    LscMacro macro;
    macro.handle = handle;
    macro.ram = path.find("u_ram_odd") != std::string::npos ? 1 : 0;
    macro.word_offset = path_index(path, "gen_row[") * dv_ram_depth(handle);
    macro.bit_offset = path_index(path, ".gen_column[") * dv_ram_width(handle);
    macros[handle] = macro;
  }
  return macros;
}

// Physical bank of an LSC RAM word
int lsc_bank(int ram, int word) { return word / (ram == 0 ? 2 * 9 * 17 : 2 * 8 * 17); }

// RAM words of LSC entry n in both banks of a camera, as (even or odd RAM, word)
std::vector<std::pair<int, int>> camera_lsc_words(int camera, int entry) {
  std::vector<std::pair<int, int>> words;
  int channel = entry / 289;
  int j = (entry % 289) / 17;
  int i = entry % 17;
  int pair = channel / 2;
  for (int bank = 2 * camera; bank < 2 * camera + 2; bank++) {
    if (j % 2 == 0) {
      words.push_back({0, ((2 * bank + pair) * 9 + j / 2) * 17 + i});
    } else {
      words.push_back({1, ((2 * bank + pair) * 8 + j / 2) * 17 + i});
    }
  }
  return words;
}

// Flips that landed in the codeword of an LSC entry of a camera since a cycle
int lsc_codeword_flips(int camera, int entry, uint64_t since) {
  std::map<int, LscMacro> macros = lsc_macros();
  int codeword = (entry / 289) % 2;
  int flips = 0;
  for (const std::pair<int, int>& place : camera_lsc_words(camera, entry)) {
    for (int index = 0; index < dv_ram_landed_count(); index++) {
      const dv_ram_landed_flip& flip = *dv_ram_landed(index);
      auto found = macros.find(flip.handle);
      if (found == macros.end() || flip.landed_cycle < since) continue;
      const LscMacro& macro = found->second;
      if (macro.ram != place.first || macro.word_offset + flip.addr != place.second) continue;
      for (int bit = 0; bit < 64; bit++) {
        if (((flip.mask >> bit) & 1u) && (macro.bit_offset + flip.low + bit) % 2 == codeword) flips++;
      }
    }
  }
  return flips;
}

// Longest wait of a landed LSC flip from its arming to the read that met
// it, per physical bank. The scrubber reads every word of all four banks in
// each sweep, so no flip should wait much longer than one sweep.
void report_lsc_waits(Bench& bench) {
  std::map<int, LscMacro> macros = lsc_macros();
  unsigned long long longest[4] = {};
  long landed[4] = {};
  for (int index = 0; index < dv_ram_landed_count(); index++) {
    const dv_ram_landed_flip& flip = *dv_ram_landed(index);
    auto found = macros.find(flip.handle);
    if (found == macros.end() || flip.part != 0) continue;
    int bank = std::min(3, lsc_bank(found->second.ram, found->second.word_offset + flip.addr));
    landed[bank]++;
    longest[bank] = std::max(longest[bank], flip.landed_cycle - flip.armed_cycle);
  }
  for (int bank = 0; bank < 4; bank++) {
    bench.report("lsc_bank" + std::to_string(bank) + "_flips", static_cast<double>(landed[bank]));
    bench.report("lsc_bank" + std::to_string(bank) + "_longest_wait_cycles", static_cast<double>(longest[bank]));
  }
}

struct ResilienceCamera {
  cases::Geometry geometry;
  da::Config config;
  da::RawFrame wide;
  int frames = 0;
  bool tainted = false;   // the last frame handed on a reference or statistics that differ
  std::vector<double> reference[3];
  std::vector<double> measured[3];
  std::vector<double> modelled[3];  // the model with the same DRAM flips
  std::vector<uint16_t> lsc;
  unsigned long long table_written = 0;  // cycle of the last LSC table write
  int written_buffer = 0;                // reference buffer of the camera's last frame
};

// Flips in every RAM macro at F1 and F2 per stored word and frame period,
// and in every DRAM reference word once per period that it rests, with
// every unit on in both cameras. The output is measured against a
// fault-free model of the same sequence.
void camera_resilience(Bench& bench, double single, double adjacent_double, const std::vector<int>& pattern) {
  Random& random = bench.random();
  Env& env = bench.env();
  Rig rig(bench);
  Traffic traffic = busy_traffic();
  rig.bring_up(traffic);

  cases::SceneSettings scene = cases::resilience_scene(true);
  ResilienceCamera cameras[reg::kCameras];
  cameras[kCameraA].geometry = cases::resilience_geometry(random);
  cameras[kCameraB].geometry = {192, 48, 1, 4, random.range(0, 3)};
  da::Model clean;
  clean.finish_init();
  for (int camera = 0; camera < reg::kCameras; camera++) {
    ResilienceCamera& state = cameras[camera];
    CameraSetup setup;
    setup.geometry = state.geometry;
    setup.config = cases::resilience_config(state.geometry, scene, true);
    set_planes(setup.config, camera, state.geometry);
    set_reference(setup.config, camera, state.geometry.width, kTnrOn);
    setup.tables[da::kTableLsc] = cases::smooth_lsc_table();
    if (camera == kCameraB) {
      for (uint16_t& entry : setup.tables[da::kTableLsc]) entry = static_cast<uint16_t>(entry + (entry - 1024) / 2);
    }
    state.config = setup.config;
    state.lsc = setup.tables[da::kTableLsc];
    state.wide = cases::still_scene(state.geometry, scene, random);
    rig.program(camera, setup);
    for (int word = 0; word < da::kCfgWords; word++) {
      clean.apb_write(reg::camera(camera, reg::shadow(word)), setup.config.word[word]);
    }
    for (size_t entry = 0; entry < setup.tables[da::kTableLsc].size(); entry++) {
      clean.apb_write(reg::camera(camera, reg::table(da::kTableLsc, static_cast<int>(entry))), setup.tables[da::kTableLsc][entry]);
    }
    clean.apb_write(reg::camera(camera, reg::kCtrl), reg::kCtrlCommit);
  }
  clean.apb_write(reg::kCtrl, reg::kCtrlEnable);
  bench.enable(true);
  declare_stores(bench);

  std::vector<int> order;
  for (int repeat = 0; repeat < 2; repeat++) order.insert(order.end(), pattern.begin(), pattern.end());
  long dram_flips = 0, changed_frames = 0, traced_by_history = 0;
  uint64_t period = 0;
  for (size_t index = 0; index < order.size(); index++) {
    int camera = order[index];
    ResilienceCamera& state = cameras[camera];
    const cases::Geometry& geometry = state.geometry;
    std::string name = "frame " + std::to_string(index) + " of camera " + camera_name(camera);
    da::RawFrame frame = cases::panned_frame(state.wide, geometry.width, state.frames, random);
    da::FrameResult fault_free = clean.run_frame(camera, frame);

    // The other camera's resting reference as the scrub range, so that a
    // write-back that a flipped corrected flag adds is still a scrub write
    std::vector<ScrubRange> ranges;
    const ResilienceCamera& other = cameras[camera ^ 1];
    if (other.frames) {
      uint64_t base = reference_base(camera ^ 1, other.written_buffer);
      ranges.push_back({base, base + static_cast<uint64_t>(ref_stride(other.geometry.width)) * other.geometry.height});
    }
    env.ref_read.settings().scrub_ranges = ranges;
    env.ref_write.settings().scrub_ranges = ranges;

    da::Stamp stamp;
    bench.model().frame_start(camera, &stamp);
    da::FrameResult expected = bench.model().process(stamp, frame);
    if (index == 1) dv_ram_inject_live(bench.args().seed, single, adjacent_double);

    LiveFrame run = run_live_frame(bench, static_cast<int>(index), name, 1'000'000, period, [&] {
      queue_frame(env, random, frame, geometry.d1, geometry.d2, traffic.gaps, camera);
    });

    // Every abort fails the run. An LSC word with two flips in one codeword
    // before the scrubber reaches it is reported with its flip count.
    if (run.aborted) {
      uint32_t status = bench.read(reg::kErrStatus);
      uint32_t cause = bench.read(reg::kErrCause);
      int entry = static_cast<int>(bench.read(reg::kErrLine) & 0xfff);
      int owner = (cause & reg::kErrCauseCamera) ? kCameraB : kCameraA;
      int flips = lsc_codeword_flips(owner, entry, cameras[owner].table_written);
      report_lsc_waits(bench);
      env.fail(name + " aborted, ERR_STATUS " + hex(status) + ", ERR_CAUSE " + hex(cause) + ", " +
               std::to_string(flips) + " flips in the LSC codeword of the logged entry");
    }
    bench.model().frame_passed_last_unit();
    bench.model().frame_done();
    uint32_t events = pixel_events(bench) - run.events_before;

    // Output against the fault-free model
    long differing = 0;
    const std::vector<uint16_t>* planes[3] = {&fault_free.y, &fault_free.u, &fault_free.v};
    const std::vector<uint16_t>* modelled[3] = {&expected.y, &expected.u, &expected.v};
    for (int plane = 0; plane < 3; plane++) {
      std::vector<uint16_t> got = bench.dut_plane(expected, plane == 0, plane == 0 ? 0 : plane - 1);
      for (size_t i = 0; i < got.size() && i < planes[plane]->size(); i++) {
        if (index >= 1) {
          state.reference[plane].push_back((*planes[plane])[i]);
          state.measured[plane].push_back(got[i]);
          if (i < modelled[plane]->size()) state.modelled[plane].push_back((*modelled[plane])[i]);
        }
        differing += got[i] != (*planes[plane])[i];
      }
    }

    // What the frame hands on to its camera's next frame
    long reference_changed = 0;
    std::vector<da::ByteRow> rows = fault_free.ref_rows();
    for (const da::ByteRow& row : rows) {
      for (size_t byte = 0; byte < row.bytes.size(); byte++) {
        uint8_t got = 0;
        env.ref_memory.read_byte(row.addr + byte, &got);
        reference_changed += got != row.bytes[byte];
      }
    }
    long statistics_changed = rig.compare_statistics(camera, clean.result_stats(camera), false);

    if (differing || reference_changed) {
      changed_frames++;
      if (!events && !state.tainted) {
        bench.check(false, name + ": " + std::to_string(differing) + " output samples and " +
                               std::to_string(reference_changed) + " reference bytes changed with no pixel event " +
                               "and nothing handed on by the camera's frame before");
      }
      traced_by_history += !events;
    }
    state.tainted = reference_changed != 0 || statistics_changed != 0;
    state.frames++;
    state.written_buffer = stamp.ref_write;

    // The period's DRAM flips in every reference that a later frame reads
    if (index + 1 < order.size()) {
      for (int resting = 0; resting < reg::kCameras; resting++) {
        if (!cameras[resting].frames) continue;
        land_rest_flips(bench, random, resting, cameras[resting].written_buffer, cameras[resting].geometry, single,
                        adjacent_double, dram_flips);
      }
    }
  }
  report_lsc_waits(bench);
  dv_ram_inject_live(0, 0.0, 0.0);
  dv_ram_live_drop();
  bench.report("frame_period_cycles", static_cast<double>(period));
  bench.report("flips_single", static_cast<double>(dv_ram_single_flips()));
  bench.report("flips_adjacent_double", static_cast<double>(dv_ram_double_flips()));
  bench.report("dram_flips", static_cast<double>(dram_flips));
  bench.report("frames_changed", static_cast<double>(changed_frames));
  bench.report("frames_traced_by_history", static_cast<double>(traced_by_history));
  ScrubBufferFlips buffer_flips = scrub_buffer_flips();
  bench.report("scrub_buffer_data_flips", static_cast<double>(buffer_flips.data));
  bench.report("scrub_buffer_flag_flips", static_cast<double>(buffer_flips.flags));
  uint32_t sweeps[reg::kCameras] = {}, corrected[reg::kCameras] = {};
  for (int camera = 0; camera < reg::kCameras; camera++) {
    std::string prefix = std::string("camera_") + camera_name(camera) + "_";
    sweeps[camera] = bench.read(reg::camera(camera, DA_ISP_CNT_SCRUB_SWEEPS));
    corrected[camera] = bench.read(reg::camera(camera, DA_ISP_CNT_SCRUB_CORRECTED));
    bench.report(prefix + "scrub_sweeps", static_cast<double>(sweeps[camera]));
    bench.report(prefix + "scrub_corrected", static_cast<double>(corrected[camera]));
    bench.report(prefix + "model_scrub_corrected",
                 static_cast<double>(bench.model().scrub_counter(camera, da::kScrubCorrected)));
  }

  // Every figure is reported before the first check stops the test
  const char* const names[3] = {"y", "u", "v"};
  double mred[reg::kCameras][3] = {};
  for (int camera = 0; camera < reg::kCameras; camera++) {
    for (int plane = 0; plane < 3; plane++) {
      std::string key = std::string("camera_") + camera_name(camera) + "_mred_" + names[plane] + "_percent";
      mred[camera][plane] = da::red(cameras[camera].reference[plane], cameras[camera].measured[plane]).mred;
      bench.report(key, mred[camera][plane]);
      if (cameras[camera].modelled[plane].size() == cameras[camera].reference[plane].size()) {
        bench.report(std::string("camera_") + camera_name(camera) + "_model_dram_mred_" + names[plane] + "_percent",
                     da::red(cameras[camera].reference[plane], cameras[camera].modelled[plane]).mred);
      }
    }
  }
  // A flipped corrected flag adds or drops one write-back, and a flip in a
  // written word leaves DRAM one flip that a later sweep may correct, so
  // each landed buffer flip may move CNT_SCRUB_CORRECTED by one against the
  // model, which never sees them
  for (int camera = 0; camera < reg::kCameras; camera++) {
    std::string which = std::string(" of camera ") + camera_name(camera);
    uint32_t model_sweeps = bench.model().scrub_counter(camera, da::kScrubSweeps);
    uint32_t model_corrected = bench.model().scrub_counter(camera, da::kScrubCorrected);
    bench.check(sweeps[camera] == model_sweeps, "CNT_SCRUB_SWEEPS" + which + " " + std::to_string(sweeps[camera]) +
                                                    ", model " + std::to_string(model_sweeps));
    long apart = std::labs(static_cast<long>(corrected[camera]) - static_cast<long>(model_corrected));
    bench.check(apart <= buffer_flips.data + buffer_flips.flags,
                "CNT_SCRUB_CORRECTED" + which + " " + std::to_string(corrected[camera]) + ", model " +
                    std::to_string(model_corrected) + ", with " +
                    std::to_string(buffer_flips.data + buffer_flips.flags) + " scrub buffer flips");
  }
  for (int camera = 0; camera < reg::kCameras; camera++) {
    for (int plane = 0; plane < 3; plane++) {
      bench.check(!cameras[camera].reference[plane].empty(), "no measured frame of camera " + std::string(camera_name(camera)));
      bench.check(mred[camera][plane] <= kMredLimit, "output MRED of camera " + std::string(camera_name(camera)) +
                                                         " plane " + names[plane] + " " +
                                                         std::to_string(mred[camera][plane]) + " % above 0.5 %");
    }
  }
}

Registrar resilience_tests([] {
  const std::vector<int> alternating = {kCameraA, kCameraB, kCameraA, kCameraB};
  const std::vector<int> irregular = {kCameraA, kCameraA, kCameraA, kCameraB};
  add_test("cameras_resilience_abab_4pct", [=](Bench& bench) { camera_resilience(bench, 0.04, 0.0008, alternating); });
  add_test("cameras_resilience_abab_1pct", [=](Bench& bench) { camera_resilience(bench, 0.01, 0.0002, alternating); });
  add_test("cameras_resilience_aaab_4pct", [=](Bench& bench) { camera_resilience(bench, 0.04, 0.0008, irregular); });
  add_test("cameras_resilience_aaab_1pct", [=](Bench& bench) { camera_resilience(bench, 0.01, 0.0002, irregular); });

  // B rests seven frame periods, six of them with a sweep of its reference
  std::vector<int> long_rest(7, kCameraA);
  long_rest.push_back(kCameraB);
  add_test("cameras_resilience_long_rest_4pct", [=](Bench& bench) { camera_resilience(bench, 0.04, 0.0008, long_rest); },
           6'000'000);
});

}  // namespace

}  // namespace tb
