ALIGN_BUILD := $(BUILD)/align
ALIGN_BIN   := $(ALIGN_BUILD)/obj/Vtb_align
ALIGN_SEED  ?= 1
ALIGN_RUNS  := stagger stagger_random backpressure stall hold faults deep_stagger flips abort throughput cameras \
  four_stagger four_peak four_switch four_faults four_stall

ALIGN_FILES := -f rtl/common/common.f -f rtl/align/align.f -f dv/ram/dv_ram.f dv/ram/dv_ram_pkg.sv \
  dv/checkers/da_fifo_checker.sv dv/checkers/da_skid_checker.sv dv/checkers/da_ram_sp_checker.sv \
  dv/checkers/da_axis_checker.sv dv/checkers/da_align_checker.sv \
  dv/unit/align/tb_align.sv

ALIGN_SOURCES := $(wildcard $(REPO)/rtl/common/*.sv $(REPO)/rtl/align/*.sv $(REPO)/dv/ram/* \
  $(REPO)/dv/checkers/da_*.sv $(REPO)/dv/unit/align/*.sv)

# The initial block of the testbench becomes one coroutine of about 15 MB, which compiles five
# times faster at -O0 than at -O1. Its file is compiled without optimization, and without the
# precompiled header, which is built at UNIT_LEVEL and which the compiler refuses for an -O0 file.
ALIGN_BENCH_OBJ := Vtb_align_tb_align__0.o
ALIGN_OPT := $(UNIT_OPT) \
  -MAKEFLAGS "'OPT_FAST=\$$(if \$$(filter $(ALIGN_BENCH_OBJ),\$$@),-O0,$(UNIT_LEVEL))'" \
  -MAKEFLAGS "'VK_PCH_I_FAST=\$$(if \$$(filter $(ALIGN_BENCH_OBJ),\$$@),,\$$(CFG_CXXFLAGS_PCH_I) \$$(VM_PREFIX)__pch.h.fast)'"

$(ALIGN_BIN): $(ALIGN_SOURCES)
	@mkdir -p $(ALIGN_BUILD)
	cd $(REPO) && $(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 \
	  --x-assign unique --x-initial unique \
	  --top-module tb_align -Mdir $(ALIGN_BUILD)/obj -o Vtb_align \
	  $(ALIGN_OPT) -CFLAGS -I$(REPO)/dv/ram $(ALIGN_FILES) dv/ram/dv_ram_dpi.cpp \
	  > $(ALIGN_BUILD)/build.log 2>&1 || { tail -n 40 $(ALIGN_BUILD)/build.log; exit 1; }

ALIGN_TARGETS := $(addprefix test_align_,$(ALIGN_RUNS))

.PHONY: test_align $(ALIGN_TARGETS)
test_align: $(ALIGN_TARGETS)
	@$(call unit_total,test_align,$(ALIGN_TARGETS))

$(ALIGN_TARGETS): test_align_%: $(ALIGN_BIN)
	@$(call unit_start,$@,test_align)
	@$(ALIGN_BIN) +verilator+rand+reset+2 +verilator+seed+$(ALIGN_SEED) +test=$* +seed=$(ALIGN_SEED) \
	  $(call coverage_file,align_$*) \
	  > $(ALIGN_BUILD)/$*.log 2>&1 \
	  || { tail -n 30 $(ALIGN_BUILD)/$*.log; exit 1; }
	@grep "^tb_align $*" $(ALIGN_BUILD)/$*.log
	@$(call unit_pass,$@)

UNIT_TESTS += test_align
