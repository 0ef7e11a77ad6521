REPO  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD ?= $(REPO)/build
JOBS  ?= $(shell nproc)

TOP     := da_top
RTL_F   := $(REPO)/rtl/da_top.f
VERILATOR ?= verilator
SLANG     ?= slang

export REPO BUILD

# COVERAGE=1 builds every testbench with coverage counters, so that make test also gives
# the data of make coverage (dv/coverage.rst).
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
VERILATOR += --coverage-line
endif

.PHONY: all lint test elab synth pnr mutants coverage clean
all: lint test elab

# LINT
lint:
	@mkdir -p $(BUILD)/lint
	cd $(REPO) && $(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(REPO)/dv/ram/dv_ram.f -f $(RTL_F) $(REPO)/rtl/lint_waivers.vlt
	cd $(REPO) && $(SLANG) --top $(TOP) -f $(REPO)/dv/ram/dv_ram.f -f $(RTL_F) -q

# TESTS
UNIT_TESTS :=
TOP_TESTS :=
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
