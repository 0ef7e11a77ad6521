# GATE-LEVEL TESTS of the synthesized netlist (make synth): a start from X in Poppy, frames in the C++ testbench
GLS_DIR     := $(BUILD)/gls
GLS_NETLIST ?= $(BUILD)/syn/$(TOP).v
GLS_CELLS   := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
               $(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_MACROS  := $(foreach m,2048x39 256x256 256x32 256x34 64x21,$(ASAP7_DIR)/verilog/fakeram7_$(m).v)
GLS_JOBS    ?= 4
GLS_TEST    ?= gls_frame_64x16_rggb gls_frame_64x16_rgbir_2x2 gls_frame_64x16_rgbir_4x4

# The bench's taps and checkers bind to RTL modules and nets that a flat netlist lacks
GLS_CPP := $(wildcard $(REPO)/dv/tb/*.cpp) $(wildcard $(REPO)/dv/tests/cases/*.cpp) \
           $(wildcard $(REPO)/dv/model/*.cpp) $(REPO)/dv/ram/dv_ram_dpi.cpp $(REPO)/dv/gls/gls_tests.cpp
GLS_VERILATE ?= $(SIM_TOOL) verilate
GLS_VFLAGS := --cc --exe --build -j $(GLS_JOBS) --top-module $(TOP) --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style \
              -CFLAGS "-std=c++17 -O2 $(TB_INCLUDES)" -MAKEFLAGS "OPT_FAST=-O1" \
              --Mdir $(GLS_DIR)/obj -o tb

gls: gls-reset gls-frame

gls-reset:
	@mkdir -p $(GLS_DIR)
	@test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST): run make synth"; exit 1; }
	cd $(GLS_DIR) && $(SIM_TOOL) sim -nospecify --top gls_reset_tb $(GLS_CELLS) $(GLS_MACROS) \
	  $(GLS_NETLIST) $(REPO)/dv/gls/gls_reset_tb.sv > $(GLS_DIR)/reset.log 2>&1 \
	  || { tail -n 20 $(GLS_DIR)/reset.log; exit 1; }
	@grep -E '^(PASS|FAIL)' $(GLS_DIR)/reset.log

gls-build:
	@mkdir -p $(GLS_DIR)/obj
	@test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST): run make synth"; exit 1; }
	cd $(REPO) && $(GLS_VERILATE) $(GLS_VFLAGS) $(GLS_CELLS) $(GLS_NETLIST) -f dv/ram/dv_ram.f $(GLS_CPP) \
	  > $(GLS_DIR)/build.log 2>&1 || { tail -n 40 $(GLS_DIR)/build.log; exit 1; }

# Every test of GLS_TEST runs from the one build, and a test without its PASS line fails the target
gls-frame: gls-build
	@test -n "$(strip $(GLS_TEST))" || { echo "gls-frame: GLS_TEST names no test"; exit 1; }
	@failed=0; for test in $(GLS_TEST); do \
	  log=$(GLS_DIR)/$$test.log; \
	  echo "cd $(GLS_DIR) && ./obj/tb $$test > $$log"; \
	  ( cd $(GLS_DIR) && timeout 3600 ./obj/tb $$test ) > $$log 2>&1; \
	  grep -E '^(PASS|FAIL) ' $$log || echo "FAIL $$test: no result line"; \
	  grep -q "^PASS $$test " $$log || failed=$$((failed + 1)); \
	done; \
	echo "gls-frame: $$failed of $(words $(GLS_TEST)) tests failed"; test $$failed -eq 0

.PHONY: gls gls-reset gls-build gls-frame
