#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <vector>

#include "da_model.h"
#include "tb_random.h"

namespace tb {

enum class GapMode { kNone, kRandom, kLines };

struct GapSettings {
  GapMode mode = GapMode::kNone;
  double probability = 0.2;  // chance of a gap before a beat (random mode)
  int max_gap = 3;           // idle cycles per gap
};

enum class StreamFault {
  kNone,
  kShortLine,
  kLongLine,
  kMissingLine,
  kRepeatedLine,
  kSwappedLines,
  kExposureIndex,
  kMisplacedStart,
  kBeatGap,
  kStaggerBeyond,
  kCameraIndex
};

const char* fault_name(StreamFault kind);

struct FaultPlan {
  StreamFault kind = StreamFault::kNone;
  int exposure = 0;   // line of this exposure carries the fault, 3 in four-exposure frames
  int line = 0;
  int amount = 1;     // beats cut or added, extra lag in lines
  int gap_limit = 0;  // programmed GAP_LIMIT for a beat-gap fault
  int beat = -1;      // beat of an exposure-index, camera-index or beat-gap fault, -1 for the
                      // middle of the line
};

// What the aligner should log for the planned fault.
struct ExpectedFault {
  bool valid = false;
  da::Cause cause = da::kCauseLineLength;
  int exposure = 0;
  int line = 0;
  int camera = 0;  // camera of the frame being received
};

// s_axis_tuser fields
constexpr uint8_t kUserStart = 1;
constexpr int kUserExposureShift = 1;
constexpr uint8_t kUserCamera = 8;

struct StreamBeat {
  uint32_t data = 0;
  uint8_t user = 0;
  bool last = false;
  uint32_t gap_before = 0;
  int frame = 0;
  uint8_t flags = 0;
};

constexpr uint8_t kBeatFirst = 1;     // first beat of a frame
constexpr uint8_t kBeatFinal = 2;     // last beat of a frame
constexpr uint8_t kBeatFault = 4;     // the faulting beat
constexpr uint8_t kBeatGapFault = 8;  // the fault is the gap before this beat

struct StreamPins {
  uint32_t tdata = 0;
  uint8_t tuser = 0;
  bool tlast = false;
  bool tvalid = false;
};

struct FrameTraffic {
  uint64_t first_cycle = 0;  // transfer of the frame-start beat
  uint64_t last_cycle = 0;   // transfer of the last beat
  uint64_t ready_low = 0;    // cycles with TREADY low in between
  uint64_t beats = 0;
  bool started = false;
  bool finished = false;
  int camera = 0;
};

// Lags of exposures 1 to 3 in lines. d3 counts in four-exposure frames only.
struct Stagger {
  int d1 = 0;
  int d2 = 0;
  int d3 = 0;
};

// Line order of the specification: period t carries exposure 0 line t,
// exposure 1 line t - d1, exposure 2 line t - d2 and, with four exposures,
// exposure 3 line t - d3, each where it exists.
struct LineEntry {
  int exposure;
  int line;
};
std::vector<LineEntry> line_sequence(int height, int d1, int d2);
std::vector<LineEntry> line_sequence(int height, const Stagger& stagger, int exposures);

class StreamSource {
 public:
  void reset();
  void configure(uint64_t seed) { random_.reseed(seed); }

  // Queues a frame of a camera and returns the fault the aligner should log.
  // Every beat of the frame carries the camera index, except the beat of a
  // planned camera-index fault, which carries the other one.
  // The frame's exposures field decides the line order; d3 counts with four.
  ExpectedFault push_frame(const da::RawFrame& frame, const Stagger& stagger, const GapSettings& gaps,
                           const FaultPlan& fault = {}, int frame_id = -1, int camera = 0);
  ExpectedFault push_frame(const da::RawFrame& frame, int d1, int d2, const GapSettings& gaps,
                           const FaultPlan& fault = {}, int frame_id = -1, int camera = 0) {
    return push_frame(frame, Stagger{d1, d2, 0}, gaps, fault, frame_id, camera);
  }
  // Queues single beats, for stray traffic.
  void push_beat(const StreamBeat& beat) { queue_.push_back(beat); }
  // Number for a frame queued beat by beat, so that its traffic is recorded.
  int reserve_id() {
    traffic_[next_frame_id_] = FrameTraffic{};
    return next_frame_id_++;
  }

  void tick(uint64_t cycle, bool tready);
  const StreamPins& pins() const { return pins_; }

  bool idle() const { return queue_.empty() && !pins_.tvalid; }
  size_t pending() const { return queue_.size(); }
  uint64_t fault_cycle() const { return fault_cycle_; }
  bool fault_seen() const { return fault_seen_; }
  void clear_fault() { fault_seen_ = false; }
  const FrameTraffic& traffic(int frame_id) { return traffic_[frame_id]; }
  int last_frame_id() const { return next_frame_id_ - 1; }

 private:
  Random random_;
  std::deque<StreamBeat> queue_;
  StreamPins pins_;
  StreamBeat current_;
  int gap_left_ = -1;
  int next_frame_id_ = 0;
  int active_frame_ = -1;
  uint64_t idle_run_ = 0;
  int gap_fault_limit_ = 0;
  uint64_t fault_cycle_ = 0;
  bool fault_seen_ = false;
  std::map<int, FrameTraffic> traffic_;
};

}  // namespace tb
