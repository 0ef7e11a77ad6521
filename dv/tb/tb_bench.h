#pragma once

#include <cstdint>
#include <cstddef>
#include <functional>
#include <string>
#include <vector>

#include "da_cases.h"
#include "da_model.h"
#include "tb_env.h"

namespace tb {

struct TestArgs {
  std::string name;
  uint64_t seed = 1;
  uint64_t watchdog = 3'000'000;
  std::vector<std::string> plusargs;
};

// Backpressure and gaps on every channel
struct Traffic {
  double aw_stall = 0.0;
  double w_stall = 0.0;
  double b_stall = 0.0;
  int write_latency = 8;
  int read_latency = 256;
  GapSettings gaps;
};

Traffic quiet_traffic();
Traffic busy_traffic();

// Frame written to DRAM compared byte for byte with the model.
struct FrameCompare {
  long expected_bytes = 0;
  long wrong_bytes = 0;
  long missing_bytes = 0;
  long stray_bytes = 0;
};

class Bench {
 public:
  explicit Bench(const TestArgs& args);

  const TestArgs& args() const { return args_; }
  Env& env() { return env_; }
  da::Model& model() { return model_; }
  Random& random() { return random_; }

  // Figures printed with the result
  void report(const std::string& key, const std::string& value);
  void report(const std::string& key, double value);
  void check(bool condition, const std::string& message);

  // BRING-UP
  void power_up();
  void reset_both();
  void wait_init();
  void apply_traffic(const Traffic& traffic);

  // REGISTERS, MIRRORED INTO THE MODEL
  void write(uint32_t address, uint32_t data);
  void write_refused(uint32_t address, uint32_t data);
  uint32_t read(uint32_t address) { return env_.read(address); }
  void expect_register(uint32_t address, const std::string& name);
  void expect_state();
  void expect_state_after_abort();
  // CTRL, STATUS, RESULT_FRAME and the CRCs in the camera's window
  void expect_camera_state(int camera);
  // A camera argument names the window, camera 0 where it is left out.
  void load_config(const da::Config& config, int camera = 0);
  void load_table(int table, const std::vector<uint16_t>& values, int camera = 0);
  void commit(int camera = 0);
  // Shadow set, every non-empty table of tables, then the commit, all in the
  // camera's window
  void program_camera(int camera, const da::Config& config, const da::Tables& tables = {});
  void enable(bool on);
  void clear_errors();
  uint32_t counter(int index);
  uint32_t status();

  // HOLDS PAST THE BUS TIMEOUT
  // A test that holds a slave channel on purpose for longer than
  // BUS_TIMEOUT turns the watch off with long_hold(true) as the hold starts
  // and sets it back with long_hold(false) after the release. Holds may nest.
  void long_hold(bool on);

  // WAITS
  std::string progress();
  void wait_counter(int index, uint32_t value, uint64_t limit);
  void wait_idle(uint64_t limit);
  void wait_bus_quiet(uint64_t limit);

  // FRAMES
  // Streams a frame that the model says completes, waits for its done
  // event and compares DRAM and the merged samples with the model. The
  // reference faults of the injection are armed in the m_ref slave first.
  da::FrameResult run_frame(const da::RawFrame& frame, int d1, int d2, const GapSettings& gaps,
                            bool compare = true, const da::Injection& injection = {}) {
    return run_frame(0, frame, d1, d2, gaps, compare, injection);
  }
  // The same for a frame of the camera. The results of that camera are
  // compared afterwards, and the other camera's window against the model.
  da::FrameResult run_frame(int camera, const da::RawFrame& frame, int d1, int d2, const GapSettings& gaps,
                            bool compare = true, const da::Injection& injection = {}) {
    return run_frame(camera, frame, Stagger{d1, d2, 0}, gaps, compare, injection);
  }
  // The same with D3, for frames of either mode
  da::FrameResult run_frame(const da::RawFrame& frame, const Stagger& stagger, const GapSettings& gaps,
                            bool compare = true, const da::Injection& injection = {}) {
    return run_frame(0, frame, stagger, gaps, compare, injection);
  }
  da::FrameResult run_frame(int camera, const da::RawFrame& frame, const Stagger& stagger,
                            const GapSettings& gaps, bool compare = true, const da::Injection& injection = {});
  FrameCompare compare_memory(const da::FrameResult& expected, bool must_match = true);
  // Reference frame in DRAM against the model, and the words of the pixels
  // whose reference word was unusable, which must carry the current pixel
  // with history min(1, HMAX)
  FrameCompare compare_reference(const da::FrameResult& expected, bool must_match = true);
  // DRAM flips and error beats of an injection on the buffer that the frame
  // of the stamp reads (stamp.ref_read of its camera)
  void arm_reference_faults(const da::Stamp& stamp, const da::Injection& injection);
  // History of the reference word that the design wrote for pixel (x, y)
  // of the frame, -1 where the word was never written and -2 where its
  // mantissa-and-history code is uncorrectable
  int written_history(const da::FrameResult& expected, int x, int y);
  // History that a reset writes in the frame, min(1, HMAX) of its context
  int restarted_history(const da::FrameResult& expected);
  uint64_t reference_address(const da::Stamp& stamp, bool write, int row, int col);
  // Captures are numbered separately at each tap, because an aborted frame
  // can reach the front-end tap and not the merge tap.
  void compare_merge(const da::FrameResult& expected, size_t capture, size_t fe_capture = SIZE_MAX);
  void compare_fe(const da::FrameResult& expected, size_t capture);
  std::string fe_gained_note(const da::FrameResult& expected, size_t capture, size_t index);
  std::vector<uint16_t> dut_plane(const da::FrameResult& layout, bool luma, int component);
  // IR plane as written, at the places of the model's IR rows
  std::vector<uint16_t> dut_ir_plane(const da::FrameResult& layout);
  // IR plane rows of the layout as an RGB-IR frame would place them, whether
  // or not its stamp asks for the plane
  std::vector<da::ByteRow> ir_plane_rows(const da::FrameResult& layout) const;

  // RESULTS OF THE LAST COMPLETED FRAME
  // RESULT_FRAME, CRC_Y, CRC_UV, CRC_IR and STATUS.results_valid against the model,
  // after every compared frame. The statistics windows (2,304 reads) only
  // where a test turns them on.
  void compare_results(int camera = 0);
  void set_statistics_check(bool on) { statistics_check_ = on; }
  // Both windows of the camera against expected; returns the number of words
  // that differ
  long compare_statistics(const da::FrameStats& expected, const std::string& what,
                          bool must_match = true, int camera = 0);

 private:
  TestArgs args_;
  Env env_;
  da::Model model_;
  Random random_;
  uint32_t frames_done_ = 0;
  int long_holds_ = 0;
  uint32_t bus_timeout_before_hold_ = 0;
  bool statistics_check_ = false;
  bool rgbir_seen_ = false;
};

// TEST REGISTRY
using TestBody = std::function<void(Bench&)>;

struct TestEntry {
  std::string name;
  TestBody body;
  uint64_t watchdog = 3'000'000;
};

std::vector<TestEntry>& test_registry();
void add_test(const std::string& name, TestBody body, uint64_t watchdog = 3'000'000);

struct Registrar {
  explicit Registrar(const std::function<void()>& enroll) { enroll(); }
};

// FRAMES BACK TO BACK
// A frame through the model, then onto the stream; returns its stream number
int queue_frame(Bench& bench, const da::RawFrame& frame, const cases::Geometry& geometry,
                const GapSettings& gaps, std::vector<da::FrameResult>& expected, int camera = 0);

// Reports a queued frame's cycles and fails the test if tready was ever low during it
void expect_full_rate(Bench& bench, int id, const std::string& name);

}  // namespace tb
