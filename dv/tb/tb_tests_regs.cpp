#include <cstdio>
#include <utility>

#include "tb_bench.h"
#include "tb_regs.h"

namespace tb {

namespace {

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%x", value);
  return text;
}

void load_all_tables(Bench& bench) {
  bench.load_table(da::kTableLsc, cases::random_lsc_table(bench.random()));
  bench.load_table(da::kTableGhost, cases::random_ghost_table(bench.random(), 4.0));
  bench.load_table(da::kTableSdn, cases::random_sdn_table(bench.random()));
  bench.load_table(da::kTableTone, cases::random_tone_table(bench.random()));
}

da::Config config_at(Bench& bench, const cases::Geometry& geometry, uint64_t y_base) {
  da::Config config = cases::random_config(geometry, bench.random());
  uint32_t stride = 2 * static_cast<uint32_t>(geometry.width);
  cases::set_bases(config, y_base, y_base + 0x10000, stride, stride);
  return config;
}

void run(Bench& bench, const cases::Geometry& geometry) {
  da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
  bench.run_frame(frame, geometry.d1, geometry.d2, busy_traffic().gaps);
  bench.wait_idle(20000);
}

Registrar registers([] {
  // The first access lands in the first cycle after reset.
  add_test("reg_first_cycle", [](Bench& bench) {
    Env& env = bench.env();
    bench.model().reset();
    ApbResult write = env.apb_after_reset(reg::kIrqEnable, true, 0xa5, 0);
    bench.model().apb_write(reg::kIrqEnable, 0xa5);
    bench.report("first_write_wait_cycles", static_cast<double>(write.wait_cycles));
    bench.check(!write.error, "PSLVERR on a write in the first cycle after reset");
    bench.expect_register(reg::kIrqEnable, "IRQ_ENABLE");

    ApbResult read = env.apb_after_reset(reg::kId, false, 0, 0);
    bench.model().reset();
    bench.report("first_read_wait_cycles", static_cast<double>(read.wait_cycles));
    bench.check(!read.error && read.data == reg::kIdValue, "ID read in the first cycle after reset gave " + hex(read.data));

    ApbResult shadow = env.apb_after_reset(reg::shadow(cases::kStride), true, 0x01000080, 0);
    bench.model().reset();
    bench.model().apb_write(reg::shadow(cases::kStride), 0x01000080);
    bench.check(!shadow.error, "PSLVERR on a shadow write in the first cycle after reset");
    bench.expect_register(reg::shadow(cases::kStride), "STRIDE");
    bench.wait_init();
    bench.expect_state();
  });

  // Table windows hold PREADY low until init is done, then complete.
  add_test("reg_table_during_init", [](Bench& bench) {
    Env& env = bench.env();
    const struct {
      int table;
      int entry;
      uint32_t value;
    } accesses[] = {{da::kTableTone, 5, 0x123}, {da::kTableLsc, 700, 0x3ab}, {da::kTableGhost, 9, 0xbeef}};
    for (const auto& access : accesses) {
      bench.reset_both();
      ApbResult write = env.apb(reg::table(access.table, access.entry), true, access.value);
      bench.report("table" + std::to_string(access.table) + "_wait_cycles", static_cast<double>(write.wait_cycles));
      bench.check(!write.error, "PSLVERR on a table write during init");
      bench.check(write.wait_cycles > 0, "a table write during init completed without a wait state");
      bench.check((bench.status() & reg::kStatusInitDone) != 0, "a table write completed before init_done");
      bench.model().finish_init();
      bench.model().apb_write(reg::table(access.table, access.entry), access.value);
      bench.expect_register(reg::table(access.table, access.entry), "table entry");
    }

    bench.reset_both();
    ApbResult read = env.apb(reg::table(da::kTableGhost, 0), false, 0);
    bench.model().finish_init();
    bench.check(read.wait_cycles > 0 && !read.error, "a table read during init did not wait");
    bench.check(read.data == bench.model().apb_read(reg::table(da::kTableGhost, 0)),
                "a table read during init gave " + hex(read.data));
    bench.expect_state();
  });

  // CTRL.enable written during init takes effect when init completes.
  add_test("reg_enable_before_init", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 0, 1, 0};
    bench.reset_both();
    bench.apply_traffic(busy_traffic());
    bench.write(reg::kCtrl, reg::kCtrlEnable);
    bench.wait_init();
    bench.load_config(cases::basic_config(geometry, 0x8000, 0xc000));
    bench.commit();
    run(bench, geometry);
    bench.expect_state();
  });

  // Register map: reset values, reserved bits, unlisted addresses.
  add_test("reg_map", [](Bench& bench) {
    bench.power_up();
    bench.expect_register(reg::kId, "ID");
    bench.expect_register(reg::kIrqEnable, "IRQ_ENABLE");
    for (int word = 0; word < da::kCfgWords; word++) {
      bench.expect_register(reg::shadow(word), "shadow word " + std::to_string(word));
    }
    for (int word = 0; word < da::kCfgWords; word++) {
      bench.write(reg::shadow(word), 0xffffffffu);
      bench.expect_register(reg::shadow(word), "shadow word " + std::to_string(word) + " after all ones");
    }
    for (int table : {da::kTableLsc, da::kTableGhost, da::kTableSdn, da::kTableTone, da::kTableIr}) {
      for (uint32_t entry : {0u, 1u, reg::kTableEntries[table] / 2, reg::kTableEntries[table] - 1}) {
        bench.expect_register(reg::table(table, static_cast<int>(entry)), "default table entry");
      }
    }
    const uint32_t unlisted[] = {0x003c, 0x00ac, 0x00fc, 0x01c4, 0x0400, 0x9300,
                                 0xa080, 0xa140, 0xa480, 0xb400, 0xe000, 0xfffc};
    for (uint32_t address : unlisted) {
      bench.write(address, 0xffffffffu);
      bench.expect_register(address, "unlisted address");
    }

    // Limits and results
    const std::pair<uint32_t, const char*> limits[] = {
        {reg::kWatchdog, "WATCHDOG"}, {reg::kAbortLimit, "ABORT_LIMIT"}, {reg::kBusTimeout, "BUS_TIMEOUT"}};
    for (const auto& limit : limits) bench.expect_register(limit.first, limit.second);
    bench.check(bench.read(reg::kWatchdog) == DA_ISP_WATCHDOG_RESET, "WATCHDOG reset value");
    bench.check(bench.read(reg::kAbortLimit) == DA_ISP_ABORT_LIMIT_RESET, "ABORT_LIMIT reset value");
    bench.check(bench.read(reg::kBusTimeout) == DA_ISP_BUS_TIMEOUT_RESET, "BUS_TIMEOUT reset value");
    const std::pair<uint32_t, const char*> read_only[] = {
        {reg::kId, "ID"},           {reg::kStatus, "STATUS"},         {reg::kErrCause, "ERR_CAUSE"},
        {reg::kErrFrame, "ERR_FRAME"}, {reg::kErrLine, "ERR_LINE"},     {reg::kResultFrame, "RESULT_FRAME"},
        {reg::kCrcY, "CRC_Y"},      {reg::kCrcUv, "CRC_UV"},          {reg::kCrcIr, "CRC_IR"}};
    for (const auto& entry : read_only) {
      bench.write(entry.first, 0xffffffffu);
      bench.expect_register(entry.first, std::string(entry.second) + " after a write of all ones");
    }

    // Statistics windows read zero before the first frame and take no write
    for (uint32_t offset : {0u, 4u, 0x3fcu}) {
      bench.write(reg::kHistBase + offset, 0xffffffffu);
      bench.expect_register(reg::kHistBase + offset, "HIST window");
    }
    for (uint32_t offset : {0u, 0x18u, 0x1cu, 0x1ffcu}) {
      bench.write(reg::kZonesBase + offset, 0xffffffffu);
      bench.expect_register(reg::kZonesBase + offset, "ZONES window");
    }

    bench.write(reg::kIrqEnable, 0xffffffffu);
    bench.expect_register(reg::kIrqEnable, "IRQ_ENABLE after all ones");
    for (const auto& limit : limits) {
      bench.write(limit.first, 0xffffffffu);
      bench.expect_register(limit.first, std::string(limit.second) + " after all ones");
      bench.write(limit.first, 0);
      bench.expect_register(limit.first, std::string(limit.second) + " after zero");
    }
    bench.expect_state();
  });

  // TNR_CTRL: HMAX in bits [10:8], reset 4, bit 11 reserved
  add_test("reg_tnr_hist_max", [](Bench& bench) {
    bench.power_up();
    const uint32_t address = reg::shadow(reg::kTnrCtrl);
    uint32_t reset = bench.read(address);
    bench.report("tnr_ctrl_reset", reset);
    bench.check(reset == 0x400u, "TNR_CTRL resets to " + hex(reset) + ", not 0x400");
    bench.expect_register(address, "TNR_CTRL after reset");
    const std::pair<uint32_t, uint32_t> writes[] = {
        {0xffffffffu, 0x701u}, {0x00000f00u, 0x700u}, {0x00000801u, 0x001u}, {0x00000501u, 0x501u}, {0, 0}};
    for (const auto& [value, kept] : writes) {
      bench.write(address, value);
      uint32_t got = bench.read(address);
      bench.report("tnr_ctrl_after_" + hex(value), got);
      bench.check(got == kept, "TNR_CTRL written " + hex(value) + " reads " + hex(got) + ", not " + hex(kept));
      bench.expect_register(address, "TNR_CTRL after " + hex(value));
    }
    bench.check(DA_ISP_TNR_CTRL_HMAX_MASK == 0x700u, "the register header gives HMAX the mask " +
                                                         hex(DA_ISP_TNR_CTRL_HMAX_MASK));
    bench.expect_state();
  });

  // Commits on alternate frames: committed frames fill from the shadow set, the others copy.
  add_test("reg_commit_alternate", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 2, 3, 1};
    da::Config first = config_at(bench, geometry, 0x100000);
    da::Config second = config_at(bench, geometry, 0x200000);
    bench.power_up();
    bench.apply_traffic(busy_traffic());
    bench.load_config(first);
    load_all_tables(bench);
    bench.commit();
    bench.enable(true);
    run(bench, geometry);
    bench.load_config(second);
    run(bench, geometry);
    bench.commit();
    run(bench, geometry);
    run(bench, geometry);
    bench.load_config(first);
    bench.commit();
    run(bench, geometry);
    bench.expect_state();
  });

  // Only the tables written since the previous commit switch banks.
  add_test("reg_partial_commit", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 1, 1, 2};
    da::Config config = config_at(bench, geometry, 0x300000);
    bench.power_up();
    bench.apply_traffic(busy_traffic());
    bench.load_config(config);
    bench.commit();
    bench.enable(true);
    run(bench, geometry);
    bench.load_table(da::kTableTone, cases::random_tone_table(bench.random()));
    bench.commit();
    run(bench, geometry);
    bench.load_table(da::kTableGhost, cases::random_ghost_table(bench.random(), 2.0));
    bench.commit();
    run(bench, geometry);
    bench.load_table(da::kTableSdn, cases::random_sdn_table(bench.random()));
    bench.load_table(da::kTableLsc, cases::random_lsc_table(bench.random()));
    bench.commit();
    run(bench, geometry);
    bench.load_table(da::kTableTone, cases::random_tone_table(bench.random()));
    bench.commit();
    run(bench, geometry);
    for (int table : {da::kTableLsc, da::kTableGhost, da::kTableSdn, da::kTableTone, da::kTableIr}) {
      for (int entry : {0, 3, 15}) bench.expect_register(reg::table(table, entry), "shadow bank entry");
    }
    bench.expect_state();
  });

  // A pending commit survives an abort: busy stays and the shadow set stays locked.
  add_test("reg_commit_abort", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 2, 4, 0};
    da::Config first = config_at(bench, geometry, 0x400000);
    da::Config second = config_at(bench, geometry, 0x500000);
    da::Config third = config_at(bench, geometry, 0x600000);
    Traffic traffic = busy_traffic();
    bench.power_up();
    bench.apply_traffic(traffic);
    bench.load_config(first);
    bench.commit();
    bench.enable(true);
    run(bench, geometry);

    bench.load_config(second);
    bench.commit();
    bench.expect_register(reg::kStatus, "STATUS with a commit pending");
    bench.enable(false);
    bench.wait_idle(20000);
    bench.model().abort_complete();
    bench.expect_state();
    bench.check((bench.status() & reg::kStatusBusy) != 0, "busy cleared by an abort while the commit was pending");
    bench.write_refused(reg::shadow(cases::kDpc), 0x80000010u);
    bench.write_refused(reg::table(da::kTableTone, 2), 0x55);
    bench.enable(true);
    run(bench, geometry);
    bench.expect_state();

    // A commit taken by a frame that is then aborted
    bench.load_config(third);
    bench.commit();
    FaultPlan plan;
    plan.kind = StreamFault::kShortLine;
    plan.exposure = 1;
    plan.line = 8;
    plan.amount = 2;
    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    ExpectedFault expected = bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps, plan);
    bench.model().frame_start();
    bench.model().fault(expected.cause, expected.exposure, expected.line);
    bench.env().wait_until([&] { return bench.env().stream.idle(); }, 400000, "the stream to drain");
    bench.wait_idle(100000);
    bench.model().abort_complete();
    bench.expect_state_after_abort();
    bench.clear_errors();
    run(bench, geometry);
    bench.expect_state();
  });

  // Shadow and table writes while busy end with PSLVERR and change nothing.
  add_test("reg_busy_refusal", [](Bench& bench) {
    cases::Geometry geometry{64, 16, 0, 2, 3};
    da::Config first = config_at(bench, geometry, 0x700000);
    da::Config second = config_at(bench, geometry, 0x800000);
    Traffic traffic = busy_traffic();
    bench.power_up();
    bench.apply_traffic(traffic);
    bench.load_config(first);
    bench.commit();
    bench.enable(true);
    run(bench, geometry);

    bench.load_config(second);
    bench.commit();
    bench.commit();  // a second request while one is pending changes nothing
    bench.write_refused(reg::shadow(cases::kBlack), 0x00100010u);
    bench.write_refused(reg::table(da::kTableGhost, 3), 0x1234);
    bench.write_refused(reg::table(da::kTableLsc, 17), 0x2ff);
    bench.expect_register(reg::shadow(cases::kBlack), "BLACK_0_01 after a refused write");
    bench.expect_register(reg::table(da::kTableGhost, 3), "GHOST entry after a refused write");

    da::RawFrame frame = cases::random_frame(geometry.width, geometry.height, bench.random());
    da::Stamp stamp;
    bench.model().frame_start(&stamp);
    da::FrameResult expected = bench.model().process(stamp, frame);
    bench.env().out_memory.clear();
    bench.env().stream.push_frame(frame, geometry.d1, geometry.d2, traffic.gaps);
    bench.env().step(200);
    bench.write_refused(reg::shadow(cases::kDpc), 0x80000020u);
    bench.env().wait_until([&] { return (bench.env().read(reg::kStatus) & reg::kStatusBusy) == 0; }, 200000,
                           "busy to clear");
    bench.model().frame_passed_last_unit();
    bench.write(reg::shadow(cases::kDpc), 0x80000020u);
    bench.wait_counter(reg::kCounterFrameDone, 2, 200000);
    bench.model().frame_done();
    bench.wait_bus_quiet(10000);
    bench.compare_memory(expected);
    bench.wait_idle(20000);
    bench.expect_state();
  });
});

}  // namespace

}  // namespace tb
