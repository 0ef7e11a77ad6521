#include "tb_stream.h"

#include <algorithm>
#include <stdexcept>
#include <string>

namespace tb {

const char* fault_name(StreamFault kind) {
  switch (kind) {
    case StreamFault::kNone: return "none";
    case StreamFault::kShortLine: return "short_line";
    case StreamFault::kLongLine: return "long_line";
    case StreamFault::kMissingLine: return "missing_line";
    case StreamFault::kRepeatedLine: return "repeated_line";
    case StreamFault::kSwappedLines: return "swapped_lines";
    case StreamFault::kExposureIndex: return "exposure_index";
    case StreamFault::kMisplacedStart: return "misplaced_start";
    case StreamFault::kBeatGap: return "beat_gap";
    case StreamFault::kStaggerBeyond: return "stagger_beyond";
    case StreamFault::kCameraIndex: return "camera_index";
  }
  return "?";
}

std::vector<LineEntry> line_sequence(int height, int d1, int d2) {
  return line_sequence(height, Stagger{d1, d2, 0}, 3);
}

std::vector<LineEntry> line_sequence(int height, const Stagger& stagger, int exposures) {
  int lag[da::kExposures] = {0, stagger.d1, stagger.d2, stagger.d3};
  int count = exposures == 4 ? 4 : 3;
  std::vector<LineEntry> sequence;
  for (int period = 0; period < height + lag[count - 1]; period++) {
    for (int exposure = 0; exposure < count; exposure++) {
      int line = period - lag[exposure];
      if (line >= 0 && line < height) sequence.push_back({exposure, line});
    }
  }
  return sequence;
}

void StreamSource::reset() {
  queue_.clear();
  pins_ = StreamPins{};
  current_ = StreamBeat{};
  gap_left_ = -1;
  active_frame_ = -1;
  idle_run_ = 0;
  fault_seen_ = false;
}

ExpectedFault StreamSource::push_frame(const da::RawFrame& frame, const Stagger& stagger,
                                       const GapSettings& gaps, const FaultPlan& fault,
                                       int frame_id, int camera) {
  int id = frame_id >= 0 ? frame_id : next_frame_id_;
  next_frame_id_ = std::max(next_frame_id_, id + 1);
  traffic_[id] = FrameTraffic{};
  traffic_[id].camera = camera;
  uint8_t camera_bit = camera ? kUserCamera : 0;
  int width = frame.width;
  int beats_per_line = width / 2;
  for (int exposure = 0; exposure < (frame.exposures == 4 ? 4 : 3); exposure++) {
    if (frame.raw[exposure].size() != static_cast<size_t>(width) * frame.height) {
      throw std::invalid_argument("test error: exposure " + std::to_string(exposure) +
                                  " of the frame has no plane of width * height");
    }
  }

  // Line order, with the sequence faults applied. A stagger beyond the
  // depth delays the shortest exposure of the frame.
  bool four = frame.exposures == 4;
  std::vector<LineEntry> programmed = line_sequence(frame.height, stagger, frame.exposures);
  Stagger late = stagger;
  if (four) {
    late.d3 += fault.amount;
  } else {
    late.d2 += fault.amount;
  }
  std::vector<LineEntry> sent = fault.kind == StreamFault::kStaggerBeyond
                                    ? line_sequence(frame.height, late, frame.exposures)
                                    : programmed;
  int target = -1;
  for (size_t index = 0; index < sent.size(); index++) {
    if (sent[index].exposure == fault.exposure && sent[index].line == fault.line) {
      target = static_cast<int>(index);
      break;
    }
  }
  bool sequence_fault = false;
  switch (fault.kind) {
    case StreamFault::kMissingLine:
      sent.erase(sent.begin() + target);
      target = -1;
      sequence_fault = true;
      break;
    case StreamFault::kRepeatedLine:
      sent.insert(sent.begin() + target + 1, sent[target]);
      sequence_fault = true;
      break;
    case StreamFault::kSwappedLines:
      std::swap(sent[target], sent[target + 1]);
      target = -1;
      sequence_fault = true;
      break;
    case StreamFault::kStaggerBeyond:
      target = -1;
      sequence_fault = true;
      break;
    default:
      break;
  }

  ExpectedFault expected;
  expected.camera = camera;
  int fault_entry = -1;
  if (sequence_fault) {
    // The aligner sees exposure indices only, so the fault is the first line
    // whose index differs from the programmed order.
    for (size_t index = 0; index < programmed.size(); index++) {
      if (index >= sent.size() || sent[index].exposure != programmed[index].exposure) {
        fault_entry = static_cast<int>(index);
        expected = {true, da::kCauseLineOrder, programmed[index].exposure, programmed[index].line, camera};
        break;
      }
    }
  } else if (fault.kind != StreamFault::kNone) {
    expected.valid = true;
    expected.exposure = fault.exposure;
    expected.line = fault.line;
    switch (fault.kind) {
      case StreamFault::kShortLine:
      case StreamFault::kLongLine: expected.cause = da::kCauseLineLength; break;
      case StreamFault::kExposureIndex: expected.cause = da::kCauseExposureIndex; break;
      case StreamFault::kMisplacedStart: expected.cause = da::kCauseFrameStart; break;
      case StreamFault::kBeatGap: expected.cause = da::kCauseBeatGap; break;
      case StreamFault::kCameraIndex: expected.cause = da::kCauseCameraIndex; break;
      default: break;
    }
  }
  if (fault.kind == StreamFault::kBeatGap) gap_fault_limit_ = fault.gap_limit;

  // Beats
  int middle = fault.beat >= 0 ? std::min(fault.beat, beats_per_line - 1) : beats_per_line / 2;
  // The first beat of exposure 0 line 0 names the frame's camera, so its
  // camera-index fault moves to the next beat.
  if (fault.kind == StreamFault::kCameraIndex && target == 0 && middle == 0) middle = 1;
  for (size_t index = 0; index < sent.size(); index++) {
    const LineEntry& entry = sent[index];
    bool is_target = static_cast<int>(index) == target;
    int count = beats_per_line;
    if (is_target && fault.kind == StreamFault::kShortLine) count -= fault.amount;
    if (is_target && fault.kind == StreamFault::kLongLine) count += fault.amount;
    const std::vector<uint16_t>& image = frame.raw[entry.exposure];
    for (int beat_index = 0; beat_index < count; beat_index++) {
      StreamBeat beat;
      int column = 2 * std::min(beat_index, beats_per_line - 1);
      size_t pixel = static_cast<size_t>(entry.line) * width + column;
      uint32_t left = image[pixel] & 0xfff;
      uint32_t right = image[pixel + 1] & 0xfff;
      // Bits [15:12] and [31:28] are ignored by the block, so they carry noise.
      uint32_t noise = static_cast<uint32_t>(random_.next());
      beat.data = left | (right << 16) | (noise & 0xf000f000u);
      beat.user = static_cast<uint8_t>((entry.exposure << kUserExposureShift) | camera_bit);
      beat.last = beat_index == count - 1;
      beat.frame = id;
      if (index == 0 && beat_index == 0) {
        beat.user |= 1;
        beat.flags |= kBeatFirst;
      }
      if (index == sent.size() - 1 && beat_index == count - 1) beat.flags |= kBeatFinal;

      if (is_target) {
        switch (fault.kind) {
          case StreamFault::kShortLine:
            if (beat_index == count - 1) beat.flags |= kBeatFault;
            break;
          case StreamFault::kLongLine:
            if (beat_index == beats_per_line - 1) beat.flags |= kBeatFault;
            break;
          case StreamFault::kExposureIndex:
            if (beat_index == middle) {
              // Index 3 is legal with four exposures, so such a frame gets another
              // exposure's index instead.
              int wrong = four ? (entry.exposure + std::max(fault.amount, 1)) % 4
                               : fault.amount == 1 ? 3 : (entry.exposure + 1) % 3;
              if (four && wrong == entry.exposure) wrong = (wrong + 1) % 4;
              beat.user = static_cast<uint8_t>((beat.user & (kUserStart | kUserCamera)) |
                                               (wrong << kUserExposureShift));
              beat.flags |= kBeatFault;
            }
            break;
          case StreamFault::kMisplacedStart:
            if (beat_index == 0) {
              beat.user |= 1;
              beat.flags |= kBeatFault;
            }
            break;
          case StreamFault::kCameraIndex:
            if (beat_index == middle) {
              beat.user ^= kUserCamera;
              beat.flags |= kBeatFault;
            }
            break;
          case StreamFault::kBeatGap:
            if (beat_index == middle) {
              beat.gap_before += static_cast<uint32_t>(fault.gap_limit + 1 + fault.amount);
              beat.flags |= kBeatGapFault;
            }
            break;
          default:
            break;
        }
      }
      if (static_cast<int>(index) == fault_entry && beat_index == 0) beat.flags |= kBeatFault;

      if (gaps.mode == GapMode::kRandom && random_.chance(gaps.probability)) {
        beat.gap_before += static_cast<uint32_t>(random_.range(1, gaps.max_gap));
      } else if (gaps.mode == GapMode::kLines && beat_index == 0) {
        beat.gap_before += static_cast<uint32_t>(random_.range(0, gaps.max_gap));
      }
      queue_.push_back(beat);
    }
  }
  return expected;
}

void StreamSource::tick(uint64_t cycle, bool tready) {
  bool fire = pins_.tvalid && tready;

  // Monitors
  if (active_frame_ >= 0 && !tready) traffic_[active_frame_].ready_low++;
  if (active_frame_ >= 0 && !pins_.tvalid && tready) {
    idle_run_++;
  } else {
    idle_run_ = 0;
  }
  if (!fault_seen_ && !queue_.empty() && (queue_.front().flags & kBeatGapFault) &&
      idle_run_ == static_cast<uint64_t>(gap_fault_limit_) + 1) {
    fault_cycle_ = cycle;
    fault_seen_ = true;
  }

  if (fire) {
    if (current_.flags & kBeatFirst) {
      active_frame_ = current_.frame;
      traffic_[active_frame_].started = true;
      traffic_[active_frame_].first_cycle = cycle;
    }
    if (active_frame_ >= 0) traffic_[active_frame_].beats++;
    if ((current_.flags & kBeatFault) && !fault_seen_) {
      fault_cycle_ = cycle;
      fault_seen_ = true;
    }
    if ((current_.flags & kBeatFinal) && active_frame_ >= 0) {
      traffic_[active_frame_].last_cycle = cycle;
      traffic_[active_frame_].finished = true;
      active_frame_ = -1;
    }
    pins_.tvalid = false;
  }

  // Next beat, after its gap
  if (!pins_.tvalid && !queue_.empty()) {
    if (gap_left_ < 0) gap_left_ = static_cast<int>(queue_.front().gap_before);
    if (gap_left_ > 0) {
      gap_left_--;
    } else {
      current_ = queue_.front();
      queue_.pop_front();
      gap_left_ = -1;
      pins_.tdata = current_.data;
      pins_.tuser = current_.user;
      pins_.tlast = current_.last;
      pins_.tvalid = true;
    }
  }
}

}  // namespace tb
