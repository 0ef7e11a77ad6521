#include <algorithm>
#include <array>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

constexpr int kCameraA = 0;
constexpr int kCameraB = 1;
constexpr uint32_t kTnrOn = 0x401;  // enable, HMAX 4
constexpr uint64_t kLineTime = 5760;
constexpr int kBurstWords = 64;

const char* camera_name(int camera) { return camera == kCameraA ? "A" : "B"; }

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// SETTINGS
uint64_t plane_base(int camera) { return 0x0100000000ull * static_cast<uint64_t>(camera + 1); }
uint64_t reference_base(int camera, int buffer) {
  return 0x0800000000ull + 0x0100000000ull * static_cast<uint64_t>(camera) +
         0x0040000000ull * static_cast<uint64_t>(buffer);
}
uint32_t ref_stride(int width) { return (4u * static_cast<uint32_t>(width) + 255u) & ~255u; }

uint32_t scrub_address(int camera, int counter) {
  return reg::camera(camera, DA_ISP_CNT_SCRUB_CORRECTED + 4u * static_cast<uint32_t>(counter));
}

const char* const kScrubNames[4] = {"CNT_SCRUB_CORRECTED", "CNT_SCRUB_SWEEPS", "CNT_SCRUB_READ_ERROR",
                                    "CNT_SCRUB_WRITE_ERROR"};

da::Config camera_config(int camera, const cases::Geometry& geometry) {
  uint64_t y_base = plane_base(camera);
  da::Config config = cases::basic_config(geometry, y_base, y_base + 0x01000000ull);
  config.word[reg::kTnrCtrl] = kTnrOn;
  for (int buffer = 0; buffer < 2; buffer++) {
    uint64_t base = reference_base(camera, buffer);
    config.word[reg::kRefBase0Lo + 2 * buffer] = static_cast<uint32_t>(base);
    config.word[reg::kRefBase0Hi + 2 * buffer] = static_cast<uint32_t>(base >> 32);
  }
  config.word[reg::kRefStride] = ref_stride(geometry.width);
  return config;
}

// SCRUB RIG
// Frames one at a time. Before each frame the resting camera's read buffer
// is armed as the scrub range of both m_ref slaves, and after it the scrub
// traffic, that buffer in DRAM and the scrub counters of both windows are
// compared with the model's sweep.
struct Outcome {
  da::FrameResult expected;
  bool swept = false;
  da::Sweep sweep;
  uint64_t scrub_reads = 0;
  uint64_t scrub_writes = 0;
  uint64_t scrub_words = 0;
};

class ScrubRig {
 public:
  ScrubRig(Bench& bench, const cases::Geometry& a, const cases::Geometry& b, const Traffic& traffic)
      : bench_(bench), env_(bench.env()), traffic_(traffic) {
    geometry_[kCameraA] = a;
    geometry_[kCameraB] = b;
  }

  Bench& bench() { return bench_; }
  const cases::Geometry& geometry(int camera) const { return geometry_[camera]; }

  void bring_up() {
    bench_.power_up();
    bench_.apply_traffic(traffic_);
    for (int camera = 0; camera < reg::kCameras; camera++) {
      bench_.program_camera(camera, camera_config(camera, geometry_[camera]));
    }
    bench_.enable(true);
  }

  da::RawFrame next_frame(int camera) {
    const cases::Geometry& geometry = geometry_[camera];
    return cases::camera_scene(geometry.width, geometry.height, camera, index_[camera]++, bench_.random());
  }

  int rest_buffer(int camera) { return bench_.model().rest_buffer(camera); }

  uint64_t rest_span(int camera) const {
    return static_cast<uint64_t>(geometry_[camera].height) * ref_stride(geometry_[camera].width);
  }

  uint64_t word_address(int camera, int buffer, int row, int col) const {
    return reference_base(camera, buffer) + static_cast<uint64_t>(row) * ref_stride(geometry_[camera].width) +
           4ull * static_cast<uint64_t>(col);
  }

  // The resting camera's read buffer as the scrub range of both slaves
  void arm_range(int streaming) {
    int rest = streaming ^ 1;
    uint64_t base = reference_base(rest, rest_buffer(rest));
    std::vector<ScrubRange> ranges = {{base, base + rest_span(rest)}};
    env_.ref_read.settings().scrub_ranges = ranges;
    env_.ref_write.settings().scrub_ranges = ranges;
  }

  // Flips that land in DRAM while a buffer rests, in the slave's memory and
  // in the model's image at once, between frames. Single flips are
  // correctable, double flips in two odd mantissa bits are not.
  void land_flips(int camera, int singles, int doubles) {
    int buffer = rest_buffer(camera);
    const cases::Geometry& geometry = geometry_[camera];
    auto draw = [&]() {
      while (true) {
        int row = bench_.random().range(0, geometry.height - 1);
        int col = bench_.random().range(0, geometry.width - 1);
        if (!flipped_.count({camera, buffer, row, col})) return std::make_pair(row, col);
      }
    };
    for (int flip = 0; flip < singles + doubles; flip++) {
      auto [row, col] = draw();
      uint32_t mask = flip < singles ? 1u << bench_.random().range(0, 31) : (1u << 3) | (1u << 7);
      land(camera, buffer, row, col, mask);
    }
  }

  void land(int camera, int buffer, int row, int col, uint32_t mask) {
    flipped_.insert({camera, buffer, row, col});
    uint64_t address = word_address(camera, buffer, row, col);
    for (int bit = 0; bit < 32; bit++) {
      if ((mask >> bit) & 1) env_.ref_memory.flip(address, bit);
    }
    bench_.model().land_reference_flip(camera, buffer, row, col, mask);
  }

  // Scrub write bursts answered with an error in the next frame, given to
  // the model before the checks
  void expect_write_errors(int camera, uint32_t bursts) { write_errors_[camera] = bursts; }

  // One frame with every check of the bench, then the scrub checks
  Outcome run(int camera, const da::Injection& injection = {}) {
    arm_range(camera);
    Outcome outcome;
    uint64_t reads = env_.ref_read.scrub_reads();
    uint64_t writes = env_.ref_write.scrub_writes();
    uint64_t words = env_.ref_write.scrub_strobed_words();
    const cases::Geometry& geometry = geometry_[camera];
    outcome.expected = bench_.run_frame(camera, next_frame(camera), geometry.d1, geometry.d2, traffic_.gaps, true,
                                        injection);
    const da::Sweep* sweep = bench_.model().newest_sweep();
    outcome.swept = sweep != nullptr;
    if (sweep) outcome.sweep = *sweep;
    outcome.scrub_reads = env_.ref_read.scrub_reads() - reads;
    outcome.scrub_writes = env_.ref_write.scrub_writes() - writes;
    outcome.scrub_words = env_.ref_write.scrub_strobed_words() - words;
    for (int other = 0; other < reg::kCameras; other++) {
      if (write_errors_[other]) bench_.model().scrub_write_error(other, write_errors_[other]);
      write_errors_[other] = 0;
    }
    if (aborted_[camera].buffer == outcome.expected.stamp.ref_write) aborted_[camera] = da::Sweep{};
    check_sweep(camera, outcome);
    return outcome;
  }

  void check_sweep(int camera, const Outcome& outcome) {
    std::string frame = std::string("frame of camera ") + camera_name(camera);
    uint64_t want_reads = outcome.swept ? outcome.sweep.bursts.size() : 0;
    uint64_t want_writes = outcome.swept ? outcome.sweep.write_bursts : 0;
    uint64_t want_words = outcome.swept ? outcome.sweep.corrected : 0;
    bench_.check(outcome.scrub_reads == want_reads, "the " + frame + " issued " + std::to_string(outcome.scrub_reads) +
                                                        " scrub reads, model " + std::to_string(want_reads));
    bench_.check(outcome.scrub_writes == want_writes, "the " + frame + " issued " +
                                                          std::to_string(outcome.scrub_writes) +
                                                          " scrub writes, model " + std::to_string(want_writes));
    bench_.check(outcome.scrub_words == want_words, "the " + frame + " wrote back " +
                                                        std::to_string(outcome.scrub_words) + " words, model " +
                                                        std::to_string(want_words));
    compare_rest(camera ^ 1);
    expect_scrub_counters();
  }

  // The resting buffer in DRAM against the model's image. Where an aborted
  // sweep held the buffer, a word may also hold that sweep's corrected value.
  void compare_rest(int camera) {
    int buffer = rest_buffer(camera);
    const da::ReferenceFrame& image = bench_.model().reference(camera, buffer);
    if (!image.written) return;
    const da::Sweep* partial = nullptr;
    if (aborted_[camera].bursts.size() && aborted_[camera].buffer == buffer) partial = &aborted_[camera];
    int row_bursts = (image.width + kBurstWords - 1) / kBurstWords;
    long wrong = 0, missing = 0, swept = 0;
    std::string first;
    for (int row = 0; row < image.height; row++) {
      for (int col = 0; col < image.width; col++) {
        uint64_t address = word_address(camera, buffer, row, col);
        uint32_t got = 0;
        bool present = true;
        for (int byte = 0; byte < 4; byte++) {
          uint8_t value = 0;
          present &= env_.ref_memory.read_byte(address + byte, &value);
          got |= static_cast<uint32_t>(value) << (8 * byte);
        }
        uint32_t want = image.words[static_cast<size_t>(row) * image.width + col];
        bool corrected = false;
        if (partial && got != want) {
          size_t index = static_cast<size_t>(row) * row_bursts + col / kBurstWords;
          const da::ScrubBurst& burst = partial->bursts[index];
          int word = col - burst.first;
          corrected = ((burst.strobes >> word) & 1) && got == burst.data[word];
        }
        if (!present) {
          missing++;
        } else if (corrected) {
          swept++;
        } else if (got != want && !wrong++) {
          char text[120];
          std::snprintf(text, sizeof text, "(x %d, y %d) is 0x%08x, model 0x%08x", col, row, got, want);
          first = text;
        }
      }
    }
    if (partial) bench_.report("words_written_by_aborted_sweep", static_cast<double>(swept));
    if (wrong || missing) {
      env_.fail(std::string("resting buffer ") + std::to_string(buffer) + " of camera " + camera_name(camera) +
                " in DRAM: " + std::to_string(wrong) + " wrong and " + std::to_string(missing) +
                " missing words against the model; first " + first);
    }
  }

  // A sweep cut short by an abort, until its camera writes the buffer again
  void aborted(const da::Sweep& sweep) { aborted_[sweep.camera] = sweep; }

  // A frame streamed with the model's events given at once, for a test that
  // acts while it runs. finish() waits for its done event and compares it.
  struct Streaming {
    int camera = 0;
    da::FrameResult expected;
    da::Sweep sweep;
    bool swept = false;
    size_t capture = 0;
    size_t fe_capture = 0;
    uint32_t done_before = 0;
    int id = 0;
    bool overlapped = false;
  };

  Streaming start(int camera, bool compute = true, bool overlap = false) {
    if (!overlap) arm_range(camera);
    Streaming frame;
    frame.camera = camera;
    frame.capture = overlap ? next_capture_ : env_.merge_frames().size();
    frame.fe_capture = overlap ? next_capture_ : env_.fe_frames().size();
    next_capture_ = frame.capture + 1;
    frame.overlapped = overlap;
    frame.done_before = bench_.counter(reg::kCounterFrameDone) + (overlap ? 1u : 0u);
    da::Stamp stamp;
    if (!bench_.model().frame_start(camera, &stamp)) env_.fail("test error: the model does not accept the frame start");
    const da::Sweep* sweep = bench_.model().newest_sweep();
    frame.swept = sweep != nullptr;
    if (sweep) frame.sweep = *sweep;
    da::RawFrame raw = next_frame(camera);
    if (compute) {
      frame.expected = bench_.model().process(stamp, raw);
      bench_.model().frame_passed_last_unit();
      bench_.model().frame_done();
    }
    if (!overlap) env_.out_memory.clear();
    frame.id = env_.stream.last_frame_id() + 1;
    const cases::Geometry& geometry = geometry_[camera];
    env_.stream.push_frame(raw, geometry.d1, geometry.d2, traffic_.gaps, {}, frame.id, camera);
    return frame;
  }

  // Cycle of the done event, seen by reading the counter every cycle
  // A frame that overlapped another is compared by its own bytes only, and
  // with quiet clear the other camera's frame is still in flight.
  uint64_t finish(const Streaming& frame, bool quiet = true) {
    env_.wait_until([&] { return bench_.counter(reg::kCounterFrameDone) > frame.done_before; }, 400000,
                    "the done event of the frame of camera " + std::string(camera_name(frame.camera)));
    uint64_t done = env_.cycle();
    if (quiet) bench_.wait_bus_quiet(20000);
    bench_.compare_merge(frame.expected, frame.capture, frame.fe_capture);
    if (frame.expected.writes_reference) bench_.compare_reference(frame.expected);
    FrameCompare bytes = bench_.compare_memory(frame.expected, !frame.overlapped && quiet);
    bench_.check(bytes.wrong_bytes == 0 && bytes.missing_bytes == 0,
                 "planes of the frame of camera " + std::string(camera_name(frame.camera)) + " differ from the model");
    bench_.compare_results(frame.camera);
    if (quiet) bench_.expect_camera_state(frame.camera ^ 1);
    return done;
  }

  // After an abort of a sweeping frame has drained: the swept buffer holds
  // old or corrected words only, the sweep is not counted, and
  // CNT_SCRUB_CORRECTED holds the words written back before the abort and
  // at most those written back in all. Words counts the slave's written
  // words since the frame start, before the abort and in all.
  void check_aborted(const Streaming& frame, uint64_t words_before, uint64_t words_all) {
    int rest = frame.sweep.camera;
    aborted(frame.sweep);
    compare_rest(rest);
    std::string window = std::string(" of camera ") + camera_name(rest);
    bench_.check(scrub_counter(rest, 1) == bench_.model().scrub_counter(rest, da::kScrubSweeps),
                 "an aborted sweep was counted in CNT_SCRUB_SWEEPS" + window);
    for (int counter = 2; counter < 4; counter++) {
      bench_.expect_register(scrub_address(rest, counter), std::string(kScrubNames[counter]) + window);
    }
    uint32_t corrected = scrub_counter(rest, 0) - bench_.model().scrub_counter(rest, da::kScrubCorrected);
    bench_.report("words_counted_by_aborted_sweep", corrected);
    bench_.check(corrected >= words_before && corrected <= words_all && corrected <= frame.sweep.corrected,
                 "CNT_SCRUB_CORRECTED" + window + " counts " + std::to_string(corrected) +
                     " words of the aborted sweep, outside " + std::to_string(words_before) + " to " +
                     std::to_string(std::min<uint64_t>(words_all, frame.sweep.corrected)));
  }

  void expect_scrub_counters() {
    for (int camera = 0; camera < reg::kCameras; camera++) {
      for (int counter = 0; counter < 4; counter++) {
        bench_.expect_register(scrub_address(camera, counter),
                               std::string(kScrubNames[counter]) + " of camera " + camera_name(camera));
      }
    }
  }

  uint32_t scrub_counter(int camera, int counter) { return env_.read(scrub_address(camera, counter)); }

  bool scrubbing(int camera) {
    return (env_.read(reg::camera(camera, reg::kStatus)) & DA_ISP_STATUS_SCRUBBING_MASK) != 0;
  }

  void wait_scrub_reads(uint64_t count, const std::string& what) {
    env_.wait_until([&] { return env_.ref_read.scrub_reads() >= count; }, 400000, what);
  }

 private:
  Bench& bench_;
  Env& env_;
  Traffic traffic_;
  cases::Geometry geometry_[reg::kCameras];
  int index_[reg::kCameras] = {};
  std::set<std::array<int, 4>> flipped_;  // a word takes one flip pattern per test
  uint32_t write_errors_[reg::kCameras] = {};
  da::Sweep aborted_[reg::kCameras];
  size_t next_capture_ = 0;
};

cases::Geometry small(int width = 128, int height = 16) { return cases::Geometry{width, height, 0, 2, 0}; }

// CORRECTION
// A B A A B: flips land in B's resting buffer before each A frame. The
// first A does not sweep and leaves them, the second corrects every single
// flip and leaves the double flips as read, and B's next frame reads the
// swept buffer.
void corrected(Bench& bench) {
  ScrubRig rig(bench, small(), small(), quiet_traffic());
  rig.bring_up();
  rig.run(kCameraA);
  rig.run(kCameraB);
  rig.land_flips(kCameraB, 12, 2);
  Outcome first = rig.run(kCameraA);
  bench.check(!first.swept, "test error: the model sweeps in A B A");
  rig.land_flips(kCameraB, 12, 1);
  Outcome second = rig.run(kCameraA);
  bench.check(second.swept && second.sweep.camera == kCameraB, "test error: the model does not sweep in A B A A");
  bench.check(second.sweep.corrected == 24, "test error: the model corrects " + std::to_string(second.sweep.corrected) +
                                                " of the 24 single flips");
  bench.check(rig.scrub_counter(kCameraB, 0) == 24 && rig.scrub_counter(kCameraB, 1) == 1,
              "CNT_SCRUB_CORRECTED and CNT_SCRUB_SWEEPS of camera B after one sweep");
  bench.check(rig.scrub_counter(kCameraA, 0) == 0 && rig.scrub_counter(kCameraA, 1) == 0,
              "camera A's window counts a sweep of camera B");
  bench.check(!rig.scrubbing(kCameraA) && !rig.scrubbing(kCameraB), "STATUS.scrubbing set after the sweep");
  Outcome b = rig.run(kCameraB);
  bench.check(b.expected.uses_reference, "test error: B's frame after the sweep has no history");
  bench.report("words_corrected", second.sweep.corrected);
}

// SWEEP COUNT
// The order twice from reset. The sweeps counted in B's window are the
// frames that the rule names, counted here from the order alone.
void sweep_count(Bench& bench, const std::vector<int>& order) {
  ScrubRig rig(bench, small(), small(), quiet_traffic());
  rig.bring_up();
  int previous = -1;
  bool seen[2] = {false, false};
  uint32_t by_rule[2] = {0, 0};
  for (int pass = 0; pass < 2; pass++) {
    for (int camera : order) {
      if (previous == camera && seen[camera ^ 1]) by_rule[camera ^ 1]++;
      previous = camera;
      seen[camera] = true;
      if (bench.model().reference(camera ^ 1, rig.rest_buffer(camera ^ 1)).written) rig.land_flips(camera ^ 1, 4, 0);
      rig.run(camera);
    }
  }
  for (int camera = 0; camera < reg::kCameras; camera++) {
    uint32_t sweeps = rig.scrub_counter(camera, 1);
    bench.report(std::string("sweeps_") + camera_name(camera), sweeps);
    bench.check(sweeps == by_rule[camera], std::string("CNT_SCRUB_SWEEPS of camera ") + camera_name(camera) +
                                               " reads " + std::to_string(sweeps) + ", the order sweeps " +
                                               std::to_string(by_rule[camera]));
  }
}

// ALTERNATING
// A B A B A B with flips in every resting buffer: no scrub transaction, the
// counters stay zero and the flips reach the frames that read them.
void alternating(Bench& bench) {
  ScrubRig rig(bench, small(), small(), quiet_traffic());
  rig.bring_up();
  uint64_t reads = bench.env().ref_read.scrub_reads();
  uint64_t writes = bench.env().ref_write.scrub_writes();
  for (int frame = 0; frame < 6; frame++) {
    int camera = frame % 2;
    if (frame >= 2) rig.land_flips(camera ^ 1, 6, 1);
    rig.run(camera);
  }
  bench.check(bench.env().ref_read.scrub_reads() == reads && bench.env().ref_write.scrub_writes() == writes,
              "A B A B issued scrub transactions");
  for (int camera = 0; camera < reg::kCameras; camera++) {
    for (int counter = 0; counter < 4; counter++) {
      bench.check(rig.scrub_counter(camera, counter) == 0,
                  std::string(kScrubNames[counter]) + " of camera " + camera_name(camera) + " counts in A B A B");
    }
  }
  bench.check(bench.counter(reg::kCounterRefCorrected) > 0, "test error: no flip reached a frame");
}

// BACKPRESSURE
// B A A A B A A A under 25 % backpressure on every m_ref channel. Each A
// frame with history reads its own reference while it sweeps B's, and both
// cameras' buffers are compared with the model after every frame.
void backpressure(Bench& bench) {
  ScrubRig rig(bench, small(256, 16), small(128, 16), busy_traffic());
  rig.bring_up();
  const std::vector<int> order = {kCameraB, kCameraA, kCameraA, kCameraA, kCameraB, kCameraA, kCameraA, kCameraA};
  long interleaved = 0;
  for (size_t frame = 0; frame < order.size(); frame++) {
    int camera = order[frame];
    size_t first_read = bench.env().ref_read.reads().size();
    if (frame > 0 && bench.model().reference(camera ^ 1, rig.rest_buffer(camera ^ 1)).written) {
      rig.land_flips(camera ^ 1, 10, 1);
    }
    Outcome outcome = rig.run(camera);
    rig.compare_rest(camera);
    const std::vector<ReadRecord>& reads = bench.env().ref_read.reads();
    uint64_t scrub_first = UINT64_MAX, scrub_last = 0;
    for (size_t index = first_read; index < reads.size(); index++) {
      if (!reads[index].scrub) continue;
      scrub_first = std::min(scrub_first, reads[index].cycle);
      scrub_last = std::max(scrub_last, reads[index].cycle);
    }
    for (size_t index = first_read; index < reads.size(); index++) {
      if (!reads[index].scrub && reads[index].cycle > scrub_first && reads[index].cycle < scrub_last) interleaved++;
    }
    if (outcome.swept) bench.check(outcome.expected.uses_reference, "test error: a sweeping frame has no history");
  }
  bench.report("frame_reads_between_scrub_reads", static_cast<double>(interleaved));
  bench.report("most_scrub_reads_outstanding", bench.env().ref_read.most_scrub_outstanding());
  bench.report("most_frame_reads_outstanding", bench.env().ref_read.most_frame_outstanding());
  bench.check(interleaved > 0, "no frame read was issued between the scrub reads of a sweep");
  bench.check(rig.scrub_counter(kCameraB, 1) == 4, "CNT_SCRUB_SWEEPS of camera B after four sweeping frames");
}

// ERRORS
// A scrub read burst answered with SLVERR: its words stay as read, one is
// flipped on purpose, the sweep goes on, and only SCRUB_READ is set.
void read_error(Bench& bench) {
  ScrubRig rig(bench, small(), small(), quiet_traffic());
  rig.bring_up();
  rig.run(kCameraB);
  rig.run(kCameraA);
  rig.land_flips(kCameraB, 10, 0);
  int buffer = rig.rest_buffer(kCameraB);
  rig.land(kCameraB, buffer, 5, kBurstWords + 3, 1u << 9);
  uint64_t burst = rig.word_address(kCameraB, buffer, 5, kBurstWords);
  bench.env().ref_read.settings().scrub_read_error_addresses[burst] = RESP_SLVERR;
  bench.model().arm_scrub_read_error(kCameraB, 5, 1);
  uint32_t err_cause = bench.read(reg::kErrCause);
  Outcome outcome = rig.run(kCameraA);
  bench.check(outcome.swept && outcome.sweep.read_errors == 1, "test error: the model's sweep has no read error");
  bench.check(bench.env().ref_read.scrub_read_errors() == 1, "test error: the slave answered no scrub read with SLVERR");
  bench.check(rig.scrub_counter(kCameraB, 2) == 1, "CNT_SCRUB_READ_ERROR of camera B");
  uint32_t status = bench.read(reg::kErrStatus);
  bench.check(status & reg::cause_bit(DA_ISP_CAUSE_SCRUB_READ), "SCRUB_READ not set");
  bench.check(!(status & reg::kCauseFatalMask), "a scrub read error raised a fatal cause");
  bench.check(bench.read(reg::kErrCause) == err_cause, "ERR_CAUSE changed with a scrub read error");
  bench.expect_state();
  bench.clear_errors();
  Outcome b = rig.run(kCameraB);
  bench.check(b.expected.uses_reference, "test error: B's frame after a scrub read error has no history");
}

// A scrub write answered with SLVERR: counted, SCRUB_WRITE set, no further
// sweep of B, and B's next frame runs without the reference.
void write_error(Bench& bench) {
  ScrubRig rig(bench, small(), small(), quiet_traffic());
  rig.bring_up();
  rig.run(kCameraB);
  rig.run(kCameraA);
  rig.land_flips(kCameraB, 16, 0);
  bench.env().ref_write.settings().scrub_write_errors[bench.env().ref_write.scrub_writes()] = RESP_SLVERR;
  uint32_t err_cause = bench.read(reg::kErrCause);
  rig.expect_write_errors(kCameraB, 1);
  Outcome outcome = rig.run(kCameraA);
  bench.check(outcome.swept && outcome.sweep.write_bursts > 0, "test error: the model's sweep writes nothing");
  bench.check(bench.env().ref_write.scrub_write_errors() == 1, "test error: no scrub write was answered with SLVERR");
  bench.expect_register(scrub_address(kCameraB, 3), "CNT_SCRUB_WRITE_ERROR of camera B");
  uint32_t status = bench.read(reg::kErrStatus);
  bench.check(status & reg::cause_bit(DA_ISP_CAUSE_SCRUB_WRITE), "SCRUB_WRITE not set");
  bench.check(!(status & reg::kCauseFatalMask), "a scrub write error raised a fatal cause");
  bench.check(bench.read(reg::kErrCause) == err_cause, "ERR_CAUSE changed with a scrub write error");
  bench.expect_state();

  rig.land_flips(kCameraB, 4, 0);
  Outcome third = rig.run(kCameraA);
  bench.check(!third.swept, "test error: the model sweeps after a scrub write error");
  size_t reads = bench.env().ref_read.reads().size();
  Outcome b = rig.run(kCameraB);
  bench.check(!b.expected.uses_reference && !b.expected.stamp.no_history,
              "test error: the model gives B's frame the reference after a scrub write error");
  bench.check(bench.env().ref_read.reads().size() == reads, "B's frame after a scrub write error read its reference");
  rig.run(kCameraB);
  Outcome again = rig.run(kCameraB);
  bench.check(again.expected.uses_reference, "test error: B has no history two frames after the error");
}

// ABORT
// CTRL.enable cleared while A's frame sweeps B: the sweep is not completed,
// and the first frame of each camera after the enable has no history.
void abort_mid_sweep(Bench& bench) {
  ScrubRig rig(bench, small(), small(256, 32), quiet_traffic());
  rig.bring_up();
  rig.run(kCameraB);
  rig.run(kCameraA);
  rig.land_flips(kCameraB, 40, 0);
  Env& env = bench.env();
  uint64_t reads = env.ref_read.scrub_reads();
  uint64_t words = env.ref_write.scrub_strobed_words();
  ScrubRig::Streaming frame = rig.start(kCameraA, false);
  bench.check(frame.swept && frame.sweep.bursts.size() == 128, "test error: the model's sweep of B is not 128 bursts");
  rig.wait_scrub_reads(reads + 24, "24 scrub reads");
  bench.check(env.ref_read.scrub_reads() < reads + frame.sweep.bursts.size(), "test error: the sweep ended before the abort");
  bench.check(rig.scrubbing(kCameraB), "STATUS.scrubbing of camera B clear during a sweep");
  uint64_t words_before = env.ref_write.scrub_strobed_words() - words;
  bench.enable(false);
  uint64_t reads_at_abort = env.ref_read.scrub_reads();
  env.wait_until([&] { return env.stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(20000);
  uint64_t issued = env.ref_read.scrub_reads() - reads;
  bench.report("scrub_reads_before_idle", static_cast<double>(issued));
  bench.check(issued < frame.sweep.bursts.size(), "the sweep ran to its end through the abort");
  bench.check(env.ref_read.scrub_reads() == reads_at_abort, "a scrub read was issued after the abort");
  bench.check(!rig.scrubbing(kCameraB), "STATUS.scrubbing of camera B set after the abort");
  rig.check_aborted(frame, words_before, env.ref_write.scrub_strobed_words() - words);
  bench.write(scrub_address(kCameraB, 0), 0);
  bench.expect_state_after_abort();

  bench.enable(true);
  Outcome a = rig.run(kCameraA);
  Outcome b = rig.run(kCameraB);
  bench.check(!a.expected.uses_reference && !b.expected.uses_reference,
              "test error: the model gives history after the abort");
  bench.check(!a.swept && !b.swept, "test error: the model sweeps right after the abort");
}

// COMMIT
// A commit of B while A's frame sweeps B: the sweep completes, STATUS.scrubbing
// of B then reads 0 with nothing outstanding, and no later frame sweeps B
// while the commit is pending.
void commit_stops(Bench& bench) {
  ScrubRig rig(bench, small(), small(256, 32), quiet_traffic());
  rig.bring_up();
  rig.run(kCameraB);
  rig.run(kCameraA);
  rig.land_flips(kCameraB, 20, 0);
  Env& env = bench.env();
  uint64_t reads = env.ref_read.scrub_reads();
  ScrubRig::Streaming frame = rig.start(kCameraA);
  rig.wait_scrub_reads(reads + 8, "8 scrub reads");
  bench.check(env.ref_read.scrub_reads() + 16 < reads + frame.sweep.bursts.size(), "test error: the sweep is nearly done");
  bench.commit(kCameraB);
  bench.check(rig.scrubbing(kCameraB), "STATUS.scrubbing of camera B clear during its sweep");
  env.wait_until([&] { return !rig.scrubbing(kCameraB); }, 400000, "STATUS.scrubbing of camera B to clear");
  bench.check(env.ref_read.scrub_outstanding() == 0 && env.ref_write.scrub_outstanding() == 0,
              "STATUS.scrubbing of camera B read 0 with scrub transactions outstanding");
  bench.check(env.ref_read.scrub_reads() - reads == frame.sweep.bursts.size(), "the running sweep did not complete");
  uint64_t after_reads = env.ref_read.scrub_reads();
  uint64_t after_writes = env.ref_write.scrub_writes();
  rig.finish(frame);
  rig.compare_rest(kCameraB);
  rig.expect_scrub_counters();

  Outcome next = rig.run(kCameraA);
  bench.check(!next.swept, "test error: the model sweeps while B's commit is pending");
  bench.check(env.ref_read.scrub_reads() == after_reads && env.ref_write.scrub_writes() == after_writes,
              "a scrub transaction of B after the running sweep ended, with B's commit pending");
  bench.check(!rig.scrubbing(kCameraB), "STATUS.scrubbing of camera B set with its commit pending");
  rig.run(kCameraB);
  rig.run(kCameraA);
  Outcome again = rig.run(kCameraA);
  bench.check(again.swept, "test error: the model does not sweep after B's commit was taken");
}

// SIZE LIMIT
// B's frame has six times the pixels of A's, beyond the size limit. A's
// frame done and B's first read wait for the sweep.
void size_limit(Bench& bench) {
  ScrubRig rig(bench, small(128, 16), small(256, 48), quiet_traffic());
  rig.bring_up();
  rig.run(kCameraB);
  rig.run(kCameraA);
  rig.land_flips(kCameraB, 30, 2);
  Env& env = bench.env();
  size_t first_read = env.ref_read.reads().size();
  size_t first_burst = env.ref_write.bursts().size();
  ScrubRig::Streaming frame = rig.start(kCameraA);
  env.wait_until([&] { return env.stream.traffic(frame.id).finished; }, 400000, "the input of A's frame");
  size_t b_first = env.ref_read.reads().size();
  uint64_t b_base = reference_base(kCameraB, rig.rest_buffer(kCameraB));
  uint64_t b_span = rig.rest_span(kCameraB);
  ScrubRig::Streaming next = rig.start(kCameraB, true, true);
  bench.check(next.expected.uses_reference, "test error: B's frame has no history");
  uint64_t done = rig.finish(frame, false);
  rig.finish(next);
  rig.expect_scrub_counters();

  uint64_t scrub_end = 0;
  const std::vector<ReadRecord>& reads = env.ref_read.reads();
  for (size_t index = first_read; index < reads.size(); index++) {
    if (reads[index].scrub) scrub_end = std::max(scrub_end, reads[index].last_cycle);
  }
  const std::vector<BurstRecord>& bursts = env.ref_write.bursts();
  for (size_t index = first_burst; index < bursts.size(); index++) {
    if (bursts[index].scrub) scrub_end = std::max(scrub_end, bursts[index].response_cycle);
  }
  uint64_t input_end = env.stream.traffic(frame.id).last_cycle;
  bench.report("sweep_end_after_input_cycles", static_cast<double>(scrub_end) - static_cast<double>(input_end));
  bench.check(scrub_end > input_end, "test error: the sweep ended within A's input");
  bench.check(done > scrub_end, "A's done event came before the last scrub response");
  uint64_t b_read = UINT64_MAX;
  for (size_t index = b_first; index < reads.size(); index++) {
    bool own = reads[index].address >= b_base && reads[index].address < b_base + b_span;
    if (own && !reads[index].scrub) b_read = std::min(b_read, reads[index].cycle);
  }
  bench.check(b_read != UINT64_MAX && b_read > scrub_end, "B's first read came before the sweep ended");
}

// HUNG SLAVE
// A scrub read whose R beats stop, or a scrub write whose B response never
// comes, raises BUS_TIMEOUT within one line time. After the release and the
// abort, the first frames of both cameras run without history, bit exact.
void hung_scrub(Bench& bench, Channel channel) {
  ScrubRig rig(bench, small(), small(256, 32), quiet_traffic());
  rig.bring_up();
  rig.run(kCameraB);
  rig.run(kCameraA);
  rig.land_flips(kCameraB, 60, 0);
  Env& env = bench.env();
  if (channel == Channel::kR) {
    env.ref_read.hang_scrub(env.ref_read.scrub_reads() + 6, 1);
  } else {
    env.ref_write.hang_scrub(env.ref_write.scrub_writes() + 1);
  }
  env.arm_irq_monitor();
  uint64_t words = env.ref_write.scrub_strobed_words();
  ScrubRig::Streaming frame = rig.start(kCameraA, false);
  bench.check(frame.swept && frame.sweep.write_bursts > 2, "test error: the model's sweep writes fewer than three bursts");
  const Hang& hang = channel == Channel::kR ? env.ref_read.hang_state(Channel::kR) : env.ref_write.hang_state(Channel::kB);

  // Words written back well before the timer can fire count in full
  uint64_t words_before = 0;
  env.wait_until(
      [&] {
        if (!hang.since || env.cycle() + 400 < hang.since + DA_ISP_BUS_TIMEOUT_RESET) {
          words_before = env.ref_write.scrub_strobed_words() - words;
        }
        return env.irq_rose();
      },
      400000, std::string("irq from the hung scrub ") + channel_name(channel));
  bench.check(hang.since != 0, "test error: irq rose before the scrub hang began");
  uint64_t latency = env.irq_rise_cycle() - hang.since;
  bench.report("irq_after_hang_cycles", static_cast<double>(latency));
  bench.check(latency <= kLineTime, "irq rose " + std::to_string(latency) + " cycles into the hang of a scrub " +
                                        channel_name(channel) + ", more than one line time");
  // The timer may count from before the hold, through the slave's latency
  bench.check(latency + 320 >= DA_ISP_BUS_TIMEOUT_RESET, "irq rose well before the stall reached BUS_TIMEOUT");
  bench.model().fault(da::kCauseBusTimeout, 1, static_cast<int>(channel));
  bench.expect_register(reg::kErrCause, "ERR_CAUSE");
  bench.expect_register(reg::kErrLine, "ERR_LINE");

  if (channel == Channel::kR) {
    env.ref_read.release(Channel::kR);
  } else {
    env.ref_write.release(Channel::kB);
  }
  env.wait_until([&] { return env.stream.idle(); }, 400000, "the stream to drain");
  bench.wait_idle(100000);
  bench.model().abort_complete();
  bench.wait_bus_quiet(20000);
  rig.check_aborted(frame, words_before, env.ref_write.scrub_strobed_words() - words);
  bench.write(scrub_address(kCameraB, 0), 0);
  bench.expect_state_after_abort();
  bench.clear_errors();

  Outcome a = rig.run(kCameraA);
  Outcome b = rig.run(kCameraB);
  bench.check(!a.expected.uses_reference && !b.expected.uses_reference,
              "test error: the model gives history after the abort");
  bench.expect_state();
}

// COUNTER ACCESS
// Reads of B's scrub counters and status during the sweep, and a clear of
// CNT_SCRUB_CORRECTED in mid-sweep. The words counted after the clear lie
// between those of the bursts that started after it and those of the
// bursts that had not ended before it.
void counter_access(Bench& bench) {
  ScrubRig rig(bench, small(), small(256, 32), quiet_traffic());
  rig.bring_up();
  rig.run(kCameraB);
  rig.run(kCameraA);
  rig.land_flips(kCameraB, 80, 0);
  Env& env = bench.env();
  uint64_t reads = env.ref_read.scrub_reads();
  size_t first_burst = env.ref_write.bursts().size();
  ScrubRig::Streaming frame = rig.start(kCameraA);
  rig.wait_scrub_reads(reads + 40, "40 scrub reads");
  bench.check(env.ref_read.scrub_reads() + 16 < reads + frame.sweep.bursts.size(), "test error: the sweep is nearly done");

  bench.check(rig.scrubbing(kCameraB) && !rig.scrubbing(kCameraA), "STATUS.scrubbing during the sweep of B");
  bench.check(rig.scrub_counter(kCameraB, 1) == 0, "CNT_SCRUB_SWEEPS counts a sweep that runs");
  uint32_t early = rig.scrub_counter(kCameraB, 0);
  bench.check(early <= frame.sweep.corrected, "CNT_SCRUB_CORRECTED above the sweep's words during the sweep");
  uint32_t later = rig.scrub_counter(kCameraB, 0);
  bench.check(later >= early, "CNT_SCRUB_CORRECTED went down during the sweep");

  uint64_t clear_start = env.cycle();
  bench.env().write(scrub_address(kCameraB, 0), 0);
  uint64_t clear_end = env.cycle();
  bench.env().write(scrub_address(kCameraB, 1), 0);
  rig.finish(frame);

  long before = 0, after = 0;
  const std::vector<BurstRecord>& bursts = env.ref_write.bursts();
  for (size_t index = first_burst; index < bursts.size(); index++) {
    if (!bursts[index].scrub) continue;
    if (bursts[index].response_cycle + 8 < clear_start) before += bursts[index].strobed_words;
    if (bursts[index].address_cycle > clear_end) after += bursts[index].strobed_words;
  }
  uint32_t counted = rig.scrub_counter(kCameraB, 0);
  bench.report("words_counted_after_clear", counted);
  bench.check(counted >= after && counted <= frame.sweep.corrected - before,
              "CNT_SCRUB_CORRECTED reads " + std::to_string(counted) + " after the clear, outside " +
                  std::to_string(after) + " to " + std::to_string(frame.sweep.corrected - before));
  bench.check(rig.scrub_counter(kCameraB, 1) == 1, "CNT_SCRUB_SWEEPS cleared during the sweep does not read 1");
  bench.check(!rig.scrubbing(kCameraB), "STATUS.scrubbing set after the sweep");

  // Both sides cleared, then one more sweep counted in full
  bench.write(scrub_address(kCameraB, 0), 0);
  bench.write(scrub_address(kCameraB, 1), 0);
  rig.land_flips(kCameraB, 8, 0);
  rig.run(kCameraA);
  rig.expect_scrub_counters();
}

Registrar scrub_tests([] {
  add_test("cameras_scrub_corrected", corrected);
  add_test("cameras_scrub_sweeps_aaab", [](Bench& bench) {
    sweep_count(bench, {kCameraA, kCameraA, kCameraA, kCameraB});
  });
  add_test("cameras_scrub_sweeps_a7b", [](Bench& bench) {
    sweep_count(bench, {kCameraA, kCameraA, kCameraA, kCameraA, kCameraA, kCameraA, kCameraA, kCameraB});
  });
  add_test("cameras_scrub_sweeps_baaa", [](Bench& bench) {
    sweep_count(bench, {kCameraB, kCameraA, kCameraA, kCameraA});
  });
  add_test("cameras_scrub_abab_none", alternating);
  add_test("cameras_scrub_backpressure", backpressure);
  add_test("cameras_scrub_read_error", read_error);
  add_test("cameras_scrub_write_error", write_error);
  add_test("cameras_scrub_abort", abort_mid_sweep);
  add_test("cameras_scrub_commit_stops", commit_stops);
  add_test("cameras_scrub_size_limit", size_limit);
  add_test("cameras_scrub_hang_read", [](Bench& bench) { hung_scrub(bench, Channel::kR); });
  add_test("cameras_scrub_hang_write", [](Bench& bench) { hung_scrub(bench, Channel::kB); });
  add_test("cameras_scrub_counter_access", counter_access);
});

}  // namespace

}  // namespace tb
