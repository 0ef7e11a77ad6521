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

// SCENES
// A textured background that stands still, noise that changes every frame
// and a bright block that moves, different for each camera
da::RawFrame moving_frame(int width, int height, int camera, int index, Random& random) {
  da::RawFrame frame;
  frame.width = width;
  frame.height = height;
  const int block_width = 24, block_height = std::min(12, height / 2);
  int block_x = (8 + (5 + 2 * camera) * index) % std::max(1, width - block_width);
  int block_y = (2 + index) % std::max(1, height - block_height);
  for (int exposure = 0; exposure < da::kExposures; exposure++) {
    frame.raw[exposure].resize(static_cast<size_t>(width) * height);
  }
  int scale[3] = {1, 4, 16};
  for (int y = 0; y < height; y++) {
    for (int x = 0; x < width; x++) {
      int level = 300 + (x * (7 + camera) + y * 13) % 400 + 150 * ((x / 9 + y / (5 + camera)) % 2);
      if (x >= block_x && x < block_x + block_width && y >= block_y && y < block_y + block_height) {
        level = 2600 + 90 * ((x - block_x) % 4);
      }
      for (int exposure = 0; exposure < da::kExposures; exposure++) {
        int code = level * 4 / scale[exposure] + static_cast<int>(random.below(9)) - 4;
        frame.raw[exposure][static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(std::clamp(code, 0, 4095));
      }
    }
  }
  return frame;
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
  bool overlapped = false;  // another frame was in flight with it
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
    planned.expected = bench_.model().process(stamp, frame, injection);
    bench_.model().frame_passed_last_unit();
    bench_.model().frame_done();
    planned.results = model_results(bench_, camera);
    if (planned.expected.uses_reference) bench_.arm_reference_faults(stamp, injection);
    return planned;
  }

  // Captures at the merge and front-end taps in the order of the frames
  // queued. After an abort the taps hold whatever reached them, so the
  // count starts again from there.
  void resync() {
    next_capture_ = env_.merge_frames().size();
    next_fe_capture_ = env_.fe_frames().size();
    flying_.clear();
  }

  void queue(Planned& planned, const GapSettings& gaps, int first_gap = 0) {
    const cases::Geometry& geometry = setups_[planned.camera].geometry;
    planned.capture = next_capture_++;
    planned.fe_capture = next_fe_capture_++;
    planned.id = queue_frame(env_, bench_.random(), planned.frame, geometry.d1, geometry.d2, gaps, planned.camera,
                             first_gap);
  }

  // One frame at a time with every check: merged samples, reference frame,
  // every Y and UV byte, the results and statistics of both cameras, and
  // every reference buffer of both cameras still in DRAM
  // A frame started in the model and queued. Its done event and checks
  // follow in finish(), with the model's last-unit and done events, so the
  // model's busy status follows the block's while the frame is in flight
  Planned start(int camera, const da::RawFrame& frame, const GapSettings& gaps, const da::Injection& injection = {},
                int first_gap = 0) {
    Planned planned;
    planned.camera = camera;
    planned.frame = frame;
    planned.first_read = env_.ref_read.reads().size();
    planned.first_burst = env_.ref_write.bursts().size();
    planned.done_before = bench_.counter(reg::kCounterFrameDone) + static_cast<uint32_t>(flying_.size());
    da::Stamp stamp;
    if (!model_start(bench_, camera, &stamp)) env_.fail("test error: the model does not accept the frame start");
    if (stamp.camera != camera) env_.fail("test error: the model stamps the frame with the other camera");
    planned.expected = bench_.model().process(stamp, frame, injection);
    if (planned.expected.uses_reference) bench_.arm_reference_faults(stamp, injection);
    if (flying_.empty()) env_.out_memory.clear();
    for (int other : flying_) overlapped_.insert(other);
    queue(planned, gaps, first_gap);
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
    bench_.model().frame_passed_last_unit();
    bench_.model().frame_done();
    planned.results = model_results(bench_, planned.camera);
    const da::FrameResult& expected = planned.expected;
    std::string name = std::string("frame ") + std::to_string(planned.id) + " of camera " + camera_name(planned.camera);
    if (!planned.overlapped && (env_.out_write.outstanding() != 0 || env_.ref_write.outstanding() != 0)) {
      env_.fail(name + " done with write bursts outstanding");
    }
    compare_results(planned.camera, planned.results);
    if (flying_.empty()) bench_.wait_bus_quiet(10000);

    bench_.compare_merge(expected, planned.capture, planned.fe_capture);
    if (!planned.overlapped) check_reference_traffic(expected, planned.first_read, planned.first_burst);
    if (expected.writes_reference) bench_.compare_reference(expected);
    track_reference(expected);
    if (!planned.overlapped) {
      FrameCompare bytes = bench_.compare_memory(expected);
      bench_.report(name + "_bytes", static_cast<double>(bytes.expected_bytes));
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

  void set_statistics(bool on) { statistics_ = on; }

  // Reads of the buffer that the camera's previous frame wrote, each tile
  // once, and writes of the frame's own buffer, each beat once
  void check_reference_traffic(const da::FrameResult& expected, size_t first_read, size_t first_burst) {
    const std::vector<ReadRecord>& reads = env_.ref_read.reads();
    std::string frame = "frame of camera " + std::string(camera_name(expected.stamp.camera));
    uint64_t read_base = reference_base(expected.stamp.camera, expected.stamp.ref_read);
    uint64_t write_base = reference_base(expected.stamp.camera, expected.stamp.ref_write);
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
    const std::vector<BurstRecord>& bursts = env_.ref_write.bursts();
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
    frames.push_back(rig.plan(camera, moving_frame(geometry.width, geometry.height, camera, index[camera]++, bench.random())));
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
        rig.run(camera, moving_frame(geometry.width, geometry.height, camera, index[camera]++, bench.random()), traffic.gaps);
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
  for (int index = 0; index < frames_a; index++) scene[kCameraA].push_back(moving_frame(a.width, a.height, kCameraA, index, random));
  for (int index = 0; index < 5; index++) scene[kCameraB].push_back(moving_frame(b.width, b.height, kCameraB, index, random));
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
        rig.run(camera, moving_frame(geometry.width, geometry.height, camera, count[camera], random), traffic.gaps);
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

}  // namespace

}  // namespace tb
