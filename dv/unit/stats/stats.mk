STATS_DIR   := $(REPO)/dv/unit/stats
STATS_BUILD := $(BUILD)/unit/stats
STATS_BIN   := $(STATS_BUILD)/obj/Vtb_stats

STATS_FILES := -f rtl/common/common.f -f rtl/stats/stats.f \
  -f dv/ram/dv_ram.f dv/ram/dv_ram_pkg.sv \
  dv/checkers/da_ram_sp_checker.sv dv/checkers/da_stats_checker.sv \
  dv/unit/stats/tb_stats_ref.sv dv/unit/stats/tb_stats.sv

STATS_SOURCES := $(wildcard $(REPO)/rtl/common/*.sv $(REPO)/rtl/stats/*.sv $(STATS_DIR)/*.sv \
  $(STATS_DIR)/stats.mk $(REPO)/dv/checkers/da_stats_checker.sv \
  $(REPO)/dv/checkers/da_ram_sp_checker.sv $(REPO)/dv/ram/*)

# Back-to-back frames with random reads, gaps with late frame-done events, aborts and resets,
# RAM flips with directed reads, then two cameras in turn, two frames of one camera and one of
# the other with aborts and resets, and flips in both cameras' banks
STATS_RUNS        := plain late aborts flips cameras cameras_aab cameras_flips
STATS_ARGS_plain  := +seed=1 +frames=24
STATS_ARGS_late   := +seed=2 +frames=16 +gap=30 +late=40
STATS_ARGS_aborts := +seed=3 +frames=30 +gap=10 +late=30 +aborts
STATS_ARGS_flips  := +seed=4 +frames=8 +flips
STATS_ARGS_cameras       := +seed=5 +frames=24 +gap=10 +late=30 +cameras=abab
STATS_ARGS_cameras_aab   := +seed=6 +frames=30 +gap=10 +late=30 +aborts +cameras=aab
STATS_ARGS_cameras_flips := +seed=7 +frames=8 +flips +cameras=abab

$(STATS_BIN): $(STATS_SOURCES)
	@mkdir -p $(STATS_BUILD)
	cd $(REPO) && $(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 \
	  --top-module tb_stats -Mdir $(STATS_BUILD)/obj -o Vtb_stats \
	  $(UNIT_OPT) -CFLAGS -I$(REPO)/dv/ram $(STATS_FILES) dv/ram/dv_ram_dpi.cpp \
	  > $(STATS_BUILD)/build.log 2>&1 || { tail -n 40 $(STATS_BUILD)/build.log; exit 1; }

.PHONY: test_stats $(addprefix test_stats_,$(STATS_RUNS))
test_stats: $(addprefix test_stats_,$(STATS_RUNS))
	@$(call unit_total,test_stats,$(addprefix test_stats_,$(STATS_RUNS)))

$(addprefix test_stats_,$(STATS_RUNS)): test_stats_%: $(STATS_BIN)
	@$(call unit_start,$@,test_stats)
	$(STATS_BIN) $(STATS_ARGS_$*) $(call coverage_file,stats_$*) > $(STATS_BUILD)/$*.log 2>&1 \
	  || { tail -n 30 $(STATS_BUILD)/$*.log; exit 1; }
	@grep "tb_stats:" $(STATS_BUILD)/$*.log
	@grep -q "tb_stats: PASS" $(STATS_BUILD)/$*.log
	@$(call unit_pass,$@)

UNIT_TESTS += test_stats
