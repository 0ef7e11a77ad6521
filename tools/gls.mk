# GATE-LEVEL TESTS of the synthesized netlist (make synth): a start from X in Poppy, one frame in the C++ testbench
GLS_DIR     := $(BUILD)/gls
GLS_NETLIST ?= $(BUILD)/syn/$(TOP).v
GLS_CELLS   := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
               $(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_MACROS  := $(foreach m,2048x39 256x256 256x32 256x34 64x21,$(ASAP7_DIR)/verilog/fakeram7_$(m).v)
GLS_JOBS    ?= 4
GLS_TEST    ?= gls_frame_64x16_rggb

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

gls-frame: gls-build
	cd $(GLS_DIR) && { timeout 3600 ./obj/tb $(GLS_TEST) || true; } > $(GLS_DIR)/$(GLS_TEST).log 2>&1
	@grep -E '^(PASS|FAIL) ' $(GLS_DIR)/$(GLS_TEST).log || { echo "FAIL $(GLS_TEST): no result line"; exit 1; }
	@grep -q -E '^PASS ' $(GLS_DIR)/$(GLS_TEST).log

.PHONY: gls gls-reset gls-build gls-frame
