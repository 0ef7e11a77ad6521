SPATIAL_DIR   := $(REPO)/dv/unit/spatial
SPATIAL_BUILD := $(BUILD)/unit/spatial
SPATIAL_BIN   := $(SPATIAL_BUILD)/obj/Vtb_spatial

SPATIAL_FILES := -f rtl/common/common.f \
  -f rtl/window/window.f -f rtl/sdn/sdn.f -f rtl/demosaic/demosaic.f -f rtl/ccm/ccm.f \
  -f dv/ram/dv_ram.f dv/ram/dv_ram_pkg.sv \
  dv/checkers/da_skid_checker.sv dv/checkers/da_fifo_checker.sv dv/checkers/da_elastic_checker.sv \
  dv/checkers/da_line_store_checker.sv dv/checkers/da_ram_sp_checker.sv \
  dv/unit/spatial/da_window_checker.sv \
  dv/unit/common/tb_sample_rule_pkg.sv dv/unit/spatial/tb_spatial_ref.sv dv/unit/spatial/tb_spatial.sv

SPATIAL_SOURCES := $(wildcard $(REPO)/rtl/common/*.sv $(REPO)/rtl/window/*.sv $(REPO)/rtl/sdn/*.sv \
  $(REPO)/rtl/demosaic/*.sv $(REPO)/rtl/ccm/*.sv $(SPATIAL_DIR)/*.sv $(SPATIAL_DIR)/spatial.mk \
  $(REPO)/dv/unit/common/tb_sample_rule_pkg.sv \
  $(REPO)/dv/checkers/*.sv $(REPO)/dv/ram/*)

# Free output for throughput, gaps and stalls, stalls with line store flips
SPATIAL_RUNS       := plain gaps flips
SPATIAL_ARGS_plain := +seed=1
SPATIAL_ARGS_gaps  := +seed=2 +gap=30 +stall=40
SPATIAL_ARGS_flips := +seed=3 +gap=10 +stall=70 +flips

$(SPATIAL_BIN): $(SPATIAL_SOURCES)
	@mkdir -p $(SPATIAL_BUILD)
	cd $(REPO) && $(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 \
	  --top-module tb_spatial -Mdir $(SPATIAL_BUILD)/obj -o Vtb_spatial \
	  $(UNIT_OPT) -CFLAGS -I$(REPO)/dv/ram $(SPATIAL_FILES) dv/ram/dv_ram_dpi.cpp \
	  > $(SPATIAL_BUILD)/build.log 2>&1 || { tail -n 40 $(SPATIAL_BUILD)/build.log; exit 1; }

.PHONY: test_spatial $(addprefix test_spatial_,$(SPATIAL_RUNS))
test_spatial: $(addprefix test_spatial_,$(SPATIAL_RUNS))
	@$(call unit_total,test_spatial,$(addprefix test_spatial_,$(SPATIAL_RUNS)))

$(addprefix test_spatial_,$(SPATIAL_RUNS)): test_spatial_%: $(SPATIAL_BIN)
	@$(call unit_start,$@,test_spatial)
	$(SPATIAL_BIN) $(SPATIAL_ARGS_$*) $(call coverage_file,spatial_$*) > $(SPATIAL_BUILD)/$*.log 2>&1 \
	  || { tail -n 30 $(SPATIAL_BUILD)/$*.log; exit 1; }
	@grep "tb_spatial:" $(SPATIAL_BUILD)/$*.log
	@$(call unit_pass,$@)

UNIT_TESTS += test_spatial
