REPO  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(REPO)/build
JOBS  ?= $(shell nproc)

TOP     := da_top
RTL_F   := $(REPO)/rtl/da_top.f
VERILATOR ?= verilator
SLANG     ?= slang
FORMAT    ?= verible-verilog-format

export REPO BUILD

# COMPILER CACHE
# Every testbench build compiles the same simulator runtime, so all builds of one build folder
# share a cache there. The precompiled headers are cached too, which needs the sloppiness below.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(BUILD)/ccache
export CCACHE_BASEDIR ?= $(REPO)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE ?= 20G
endif

# COVERAGE=1 builds every testbench with coverage counters, so that make test also gives
# the data of make coverage (dv/coverage.rst).
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
VERILATOR += --coverage-line
endif

.PHONY: all lint test elab synth pnr mutants coverage clean
all: lint test elab

# LINT
# Every RTL file must be as the formatter writes it, with its default style. With --verify,
# --inplace only lets it take several files and changes none.
RTL_SV := $(sort $(wildcard $(REPO)/rtl/*/*.sv))

lint:
	@mkdir -p $(BUILD)/lint
	cd $(REPO) && $(FORMAT) --verify --inplace $(RTL_SV) > $(BUILD)/lint/format.txt 2>&1 \
	  || { cat $(BUILD)/lint/format.txt; echo "lint: RTL files differ from the formatter's output"; exit 1; }
	cd $(REPO) && $(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(REPO)/dv/ram/dv_ram.f -f $(RTL_F) $(REPO)/rtl/lint_waivers.vlt
	cd $(REPO) && $(SLANG) --top $(TOP) -f $(REPO)/dv/ram/dv_ram.f -f $(RTL_F) -q

# TESTS
UNIT_TESTS :=
TOP_TESTS :=

# UNIT TESTBENCH BUILDS
# Unit testbenches compile at UNIT_LEVEL, which mutant copies lower where a build takes far
# longer than its runs. Their start-up code, with the coverage point table, runs once and
# compiles without optimization, as in the top-level testbench.
UNIT_LEVEL ?= -O1
UNIT_OPT := -MAKEFLAGS OPT_FAST=$(UNIT_LEVEL) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=$(UNIT_LEVEL)

# UNIT TEST RECORDS
# A unit test target that passes leaves its seconds in $(UNIT_RECORDS)/TARGET, and one that
# fails leaves no record. The mutant baseline reads them in place of a second run. A part of a
# larger target also removes the record of that target, so a failed part leaves none behind.
UNIT_RECORDS := $(BUILD)/unit_records
unit_start = mkdir -p $(UNIT_RECORDS) && rm -f $(addprefix $(UNIT_RECORDS)/,$(1) $(2)) \
  && date +%s > $(UNIT_RECORDS)/$(1).start
unit_pass  = echo $$(($$(date +%s) - $$(cat $(UNIT_RECORDS)/$(1).start))) > $(UNIT_RECORDS)/$(1)
unit_total = awk '{ sum += $$1 } END { print sum }' $(addprefix $(UNIT_RECORDS)/,$(2)) \
  > $(UNIT_RECORDS)/$(1).part && mv $(UNIT_RECORDS)/$(1).part $(UNIT_RECORDS)/$(1)

-include $(wildcard $(REPO)/dv/unit/*/*.mk)
-include $(REPO)/dv/formal/formal.mk
-include $(REPO)/dv/mutants/mutants.mk
-include $(REPO)/dv/tb/tb.mk
include $(REPO)/dv/coverage.mk

test: $(UNIT_TESTS) $(TOP_TESTS)

# SYNTHESIS, ELABORATION AND LAYOUT (tool commands live in tools/)
include $(REPO)/tools/tools.mk

# LAYOUT AND GATE-LEVEL TEST, outside CI
include $(REPO)/tools/pnr.mk
include $(REPO)/tools/gls.mk

clean:
	rm -rf $(BUILD)
