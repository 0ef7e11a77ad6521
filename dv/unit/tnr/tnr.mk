TNR_DIR   := $(REPO)/dv/unit/tnr
TNR_BUILD := $(BUILD)/unit/tnr
TNR_BIN   := $(TNR_BUILD)/obj/Vtb_tnr

TNR_FILES := -f rtl/common/common.f -f rtl/window/window.f -f rtl/tnr/tnr.f \
  -f dv/ram/dv_ram.f dv/ram/dv_ram_pkg.sv \
  dv/checkers/da_skid_checker.sv dv/checkers/da_fifo_checker.sv dv/checkers/da_elastic_checker.sv \
  dv/checkers/da_line_store_checker.sv dv/checkers/da_ram_sp_checker.sv \
  dv/checkers/da_tnr_checker.sv dv/unit/spatial/da_window_checker.sv dv/unit/tnr/tb_tnr_ref.sv dv/unit/tnr/tb_tnr.sv

TNR_SOURCES := $(wildcard $(REPO)/rtl/common/*.sv $(REPO)/rtl/window/*.sv $(REPO)/rtl/tnr/*.sv $(TNR_DIR)/*.sv \
  $(REPO)/dv/unit/spatial/da_window_checker.sv \
  $(TNR_DIR)/tnr.mk $(REPO)/dv/checkers/*.sv $(REPO)/dv/ram/*)

# Free flow, gaps and stalls on every port, and one frame of the largest width
TNR_RUNS       := plain gaps wide
TNR_ARGS_plain := +seed=1
TNR_ARGS_gaps  := +seed=2 +gap=30 +col_gap=40 +stall=40 +ref_stall=50
TNR_ARGS_wide  := +seed=3 +gap=5 +col_gap=5 +stall=10 +ref_stall=10 +wide

$(TNR_BIN): $(TNR_SOURCES)
	@mkdir -p $(TNR_BUILD)
	cd $(REPO) && $(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 \
	  --top-module tb_tnr -Mdir $(TNR_BUILD)/obj -o Vtb_tnr \
	  $(UNIT_OPT) -CFLAGS -I$(REPO)/dv/ram $(TNR_FILES) dv/ram/dv_ram_dpi.cpp \
	  > $(TNR_BUILD)/build.log 2>&1 || { tail -n 40 $(TNR_BUILD)/build.log; exit 1; }

.PHONY: test_tnr $(addprefix test_tnr_,$(TNR_RUNS))
test_tnr: $(addprefix test_tnr_,$(TNR_RUNS))
	@$(call unit_total,test_tnr,$(addprefix test_tnr_,$(TNR_RUNS)))

$(addprefix test_tnr_,$(TNR_RUNS)): test_tnr_%: $(TNR_BIN)
	@$(call unit_start,$@,test_tnr)
	$(TNR_BIN) $(TNR_ARGS_$*) $(call coverage_file,tnr_$*) > $(TNR_BUILD)/$*.log 2>&1 \
	  || { tail -n 30 $(TNR_BUILD)/$*.log; exit 1; }
	@grep "tb_tnr:" $(TNR_BUILD)/$*.log
	@$(call unit_pass,$@)

UNIT_TESTS += test_tnr
