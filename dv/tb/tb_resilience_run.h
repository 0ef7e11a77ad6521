#pragma once

#include <cstdint>
#include <functional>
#include <string>

#include "tb_bench.h"

namespace tb {

// Pixel event counters, less DPC replacements, ghost pixels and reference
// write errors
uint32_t pixel_events(Bench& bench);

// ONE FRAME UNDER LIVE FLIPS
struct LiveFrame {
  uint32_t events_before = 0;  // pixel_events() before the push
  bool aborted = false;
};

// Streams a frame through push and steps until it is done or aborted, then
// waits for the bus to go quiet. Frame 0 sets period, which every later
// frame hands to the live RAM flips.
LiveFrame run_live_frame(Bench& bench, int index, const std::string& name, uint64_t cycle_limit, uint64_t& period,
                         const std::function<void()>& push);

// FLIPS OVER A FRAME SEQUENCE
struct ResilienceCounts {
  long aborted = 0;
  long dram_flips = 0;
  long changed_frames = 0;
};

struct ResiliencePlan {
  cases::Geometry geometry;
  GapSettings gaps;
  double single = 0.0;
  double adjacent_double = 0.0;
  int frames = 0;
  uint64_t frame_cycles = 0;  // push to done or abort
  std::function<da::RawFrame(int index)> next_frame;
  std::function<void()> flip_reports;                          // after the flip counts
  std::function<void(const ResilienceCounts&)> frame_reports;  // after the frame counts
  bool aborts_allowed = true;
};

// RAM flips from frame 1 and DRAM reference flips in every frame with
// history. The output of every completed frame from frame 1 is measured
// against clean, a fault-free model with the same settings and tables, with
// the IR plane as a fourth plane in frames that write one.
void run_resilience(Bench& bench, da::Model& clean, const ResiliencePlan& plan);

}  // namespace tb
