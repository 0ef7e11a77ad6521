#include "tb_resilience_run.h"

#include <cstdio>
#include <vector>

#include "da_resilience_case.h"
#include "dv_ram_dpi.h"
#include "tb_regs.h"

namespace tb {

namespace {

constexpr double kOutputMredLimit = 0.5;  // percent

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

uint32_t pixel_events(Bench& bench) {
  uint32_t total = 0;
  for (int index = reg::kCounterAlignCorrected; index < reg::kCounters; index++) {
    if (index == reg::kCounterDpcReplaced || index == reg::kCounterGhost || index == reg::kCounterRefWriteError) continue;
    total += bench.counter(index);
  }
  return total;
}

LiveFrame run_live_frame(Bench& bench, int index, const std::string& name, uint64_t cycle_limit, uint64_t& period,
                         const std::function<void()>& push) {
  Env& env = bench.env();
  LiveFrame frame;
  frame.events_before = pixel_events(bench);
  uint32_t done_before = bench.counter(reg::kCounterFrameDone);
  uint32_t aborts_before = bench.counter(reg::kCounterFrameAbort);
  env.out_memory.clear();
  uint64_t start = env.cycle();
  dv_ram_set_cycle(start);
  if (index >= 1) dv_ram_live_period(period);
  push();

  // Done or abort, polled every 64 cycles
  uint64_t end = start + cycle_limit;
  while (bench.counter(reg::kCounterFrameDone) == done_before && bench.counter(reg::kCounterFrameAbort) == aborts_before) {
    if (env.cycle() >= end) env.fail(name + " neither done nor aborted; " + bench.progress());
    for (int step = 0; step < 4; step++) {
      env.step(16);
      dv_ram_set_cycle(env.cycle());
    }
  }
  bench.wait_bus_quiet(20000);
  if (index == 0) period = env.cycle() - start;
  frame.aborted = bench.counter(reg::kCounterFrameAbort) != aborts_before;
  return frame;
}

void run_resilience(Bench& bench, da::Model& clean, const ResiliencePlan& plan) {
  Env& env = bench.env();
  const cases::Geometry& geometry = plan.geometry;
  std::vector<double> reference[4], measured[4];  // Y, U, V, IR
  ResilienceCounts counts;
  uint64_t period = 0;
  for (int index = 0; index < plan.frames; index++) {
    da::RawFrame frame = plan.next_frame(index);
    da::FrameResult fault_free = clean.run_frame(frame);

    // Model with the frame's reference flips
    da::Stamp stamp;
    bench.model().frame_start(&stamp);
    da::Injection injection;
    if (index >= 1 && bench.model().uses_reference(stamp)) {
      injection = cases::reference_flips(bench.random(), geometry.width, geometry.height, plan.single,
                                         plan.adjacent_double);
      counts.dram_flips += static_cast<long>(injection.ref_dram.size());
    }
    da::FrameResult expected = bench.model().process(stamp, frame, injection);
    if (expected.uses_reference) bench.arm_reference_faults(stamp, injection);
    if (index == 1) dv_ram_inject_live(bench.args().seed, plan.single, plan.adjacent_double);

    std::string name = "frame " + std::to_string(index);
    LiveFrame run = run_live_frame(bench, index, name, plan.frame_cycles, period,
                                   [&] { env.stream.push_frame(frame, geometry.stagger(), plan.gaps); });

    // Two flips can meet in a table word before the scrubber repairs it
    if (run.aborted) {
      counts.aborted++;
      bench.report("frame" + std::to_string(index) + "_aborted_err_status", hex(bench.read(reg::kErrStatus)));
      env.wait_until([&] { return env.stream.idle(); }, 400000, "the stream to drain");
      bench.wait_idle(100000);
      bench.model().fault(da::kCauseTableFatal);
      bench.model().abort_complete();
      clean.apb_write(reg::kCtrl, 0);
      clean.abort_complete();
      clean.apb_write(reg::kCtrl, reg::kCtrlEnable);
      dv_ram_live_drop();
      bench.clear_errors();
      continue;
    }
    bench.model().frame_passed_last_unit();
    bench.model().frame_done();
    bench.check(env.ref_read.pending_flips() == 0, "armed DRAM flips were never read");
    uint32_t events = pixel_events(bench) - run.events_before;

    // Output against the fault-free model
    long differing = 0;
    const std::vector<uint16_t>* planes[4] = {&fault_free.y, &fault_free.u, &fault_free.v, &fault_free.ir};
    int plane_count = fault_free.ir_rows().empty() ? 3 : 4;
    for (int plane = 0; plane < plane_count; plane++) {
      std::vector<uint16_t> got = plane == 3 ? bench.dut_ir_plane(expected)
                                             : bench.dut_plane(expected, plane == 0, plane == 0 ? 0 : plane - 1);
      for (size_t i = 0; i < got.size() && i < planes[plane]->size(); i++) {
        if (index >= 1) {
          reference[plane].push_back((*planes[plane])[i]);
          measured[plane].push_back(got[i]);
        }
        differing += got[i] != (*planes[plane])[i];
      }
    }
    counts.changed_frames += differing > 0;
    if (differing && !events) {
      bench.check(false, name + ": " + std::to_string(differing) + " output samples changed with no pixel event counted");
    }
  }
  dv_ram_inject_live(0, 0.0, 0.0);
  dv_ram_live_drop();

  // REPORTS
  bench.report("frame_period_cycles", static_cast<double>(period));
  bench.report("flips_single", static_cast<double>(dv_ram_single_flips()));
  bench.report("flips_adjacent_double", static_cast<double>(dv_ram_double_flips()));
  bench.report("dram_flips", static_cast<double>(counts.dram_flips));
  if (plan.flip_reports) plan.flip_reports();
  bench.report("frames_aborted", static_cast<double>(counts.aborted));
  bench.report("frames_changed", static_cast<double>(counts.changed_frames));
  if (plan.frame_reports) plan.frame_reports(counts);

  bench.check(!reference[0].empty(), "no measured frame completed");
  if (!plan.aborts_allowed) bench.check(counts.aborted == 0, std::to_string(counts.aborted) + " frames aborted");
  const char* const names[4] = {"y", "u", "v", "ir"};
  for (int plane = 0; plane < 4; plane++) {
    if (plane == 3 && reference[plane].empty()) continue;
    da::RedStats stats = da::red(reference[plane], measured[plane]);
    bench.report(std::string("mred_") + names[plane] + "_percent", stats.mred);
    bench.report(std::string("max_red_") + names[plane] + "_percent", stats.max_red);
    bench.check(stats.mred <= kOutputMredLimit, std::string("output MRED of ") + names[plane] + " " +
                                                    std::to_string(stats.mred) + " % above 0.5 %");
  }
}

}  // namespace tb
