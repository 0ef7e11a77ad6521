#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "tb_apb.h"
#include "tb_axi.h"
#include "tb_stream.h"

class Vda_top;
class VerilatedContext;

namespace tb {

// Thrown to end a test at its first failure, from inside any wait.
struct TestStop : std::runtime_error {
  explicit TestStop(const std::string& reason) : std::runtime_error(reason) {}
};

struct EnvOptions {
  std::string name = "tb";         // names the coverage file of a coverage build
  uint64_t seed = 1;
  int rand_reset = 2;              // Verilator start state: 0, 1 or 2 (random)
  uint64_t watchdog = 3'000'000;   // cycles before a run counts as hung
  std::vector<std::string> plusargs;
};

// One frame as it left the front end: level, gained value and saturation
// per exposure, raster order.
struct FeCapture {
  std::vector<uint32_t> level[da::kExposures];
  std::vector<uint32_t> gained[da::kExposures];
  std::vector<uint8_t> sat[da::kExposures];
};

// One merged frame as it left the merge unit.
struct MergeCapture {
  std::vector<uint32_t> samples;  // hdr_t bits, raster order
  int rows = 0;
  bool finished = false;
};

// Unit boundaries counted by the flow taps: align, fe, merge, sdn, demosaic, ccm, tone, and
// tnr, whose tap was added last.
constexpr int kFlowStages = 8;

class Env {
 public:
  explicit Env(const EnvOptions& options);
  ~Env();
  Env(const Env&) = delete;
  Env& operator=(const Env&) = delete;

  // CLOCK AND RESET
  void step(uint64_t cycles = 1);
  uint64_t cycle() const { return cycle_; }
  void reset(int cycles = 8);
  void set_reset(bool asserted);
  void wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  // Called at the end of every cycle, after the slaves have seen it
  std::function<void()> cycle_hook;

  // REGISTER PORT
  ApbResult apb(uint32_t address, bool write, uint32_t data);
  uint32_t read(uint32_t address);
  bool write(uint32_t address, uint32_t data);
  // Reset, then an APB access whose setup phase comes release_cycles after rst_n rises
  ApbResult apb_after_reset(uint32_t address, bool write, uint32_t data, int release_cycles);

  // FAILURES
  void fail(const std::string& message);
  void note(const std::string& message);
  bool failed() const { return !failures_.empty(); }
  const std::vector<std::string>& failures() const { return failures_; }

  // MONITORS
  bool irq() const;
  bool tready() const;
  void arm_irq_monitor();
  bool irq_rose() const { return irq_rise_cycle_ != 0; }
  uint64_t irq_rise_cycle() const { return irq_rise_cycle_; }
  uint64_t tready_low_cycles() const { return tready_low_cycles_; }
  std::vector<MergeCapture>& merge_frames() { return merge_frames_; }
  std::vector<FeCapture>& fe_frames() { return fe_frames_; }
  void fe_beat(int flags, int exposure, const uint32_t* values);
  void merge_beat(int flags, uint32_t pixel0, uint32_t pixel1);
  // Cycle numbers as stream handshakes are numbered, so a fault one cycle
  // after its beat reads as the handshake cycle plus one.
  void align_fault() { align_faults_.push_back(cycle_ + 1); }
  std::vector<uint64_t>& align_faults() { return align_faults_; }
  void flow_mark(int stage, int flags);
  std::string flow_report() const;
  uint64_t flow_rows(int stage) const { return flow_[stage].rows; }
  uint64_t flow_frames(int stage) const { return flow_[stage].frames; }
  uint64_t flow_ends(int stage) const { return flow_[stage].ends; }
  // Cycle of the index-th end of frame at a stage since the start, 0 before it
  uint64_t flow_end_cycle(int stage, uint64_t index) const {
    return index < flow_[stage].end_cycles.size() ? flow_[stage].end_cycles[index] : 0;
  }
  void set_watchdog(uint64_t cycles) { watchdog_ = cycle_ + cycles; }
  bool ref_port_quiet() const;
  // False for a top level built before the camera window bit of apb_paddr
  bool camera_windows() const;
  bool awvalid_waiting() const;

  // BUS MODELS
  StreamSource stream;
  ApbMaster apb_master;
  SparseMemory out_memory;
  SparseMemory ref_memory;
  AxiWriteSlave out_write;
  AxiWriteSlave ref_write;
  AxiReadSlave ref_read;

  Vda_top& top() { return *top_; }

 private:
  void drive();
  void sample_axi(AxiWritePins& out, AxiWritePins& ref, AxiReadPins& ref_read) const;

  std::string name_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vda_top> top_;
  bool reset_asserted_ = true;
  uint64_t reset_cycles_ = 0;
  uint64_t reset_errors_ = 0;
  uint64_t cycle_ = 0;
  uint64_t watchdog_ = 0;
  uint64_t watchdog_span_ = 0;
  uint64_t irq_rise_cycle_ = 0;
  bool irq_armed_ = false;
  uint64_t tready_low_cycles_ = 0;
  std::vector<std::string> failures_;
  std::vector<MergeCapture> merge_frames_;
  std::vector<FeCapture> fe_frames_;
  std::vector<uint64_t> align_faults_;
  struct FlowCount {
    uint64_t frames = 0;
    uint64_t rows = 0;
    uint64_t ends = 0;
    std::vector<uint64_t> end_cycles;
  };
  FlowCount flow_[kFlowStages];
};

}  // namespace tb
