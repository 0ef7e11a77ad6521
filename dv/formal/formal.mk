FORMAL_DIR   := $(REPO)/dv/formal
FORMAL_BUILD := $(BUILD)/formal
SBY          ?= sby

UNIT_TESTS += formal_sim

.PHONY: formal formal_sim

# PROOFS
# Two tasks at a time by default, to suit a two-core CI runner.
FORMAL_JOBS ?= 2

formal:
	@$(FORMAL_DIR)/run_proofs.sh $(FORMAL_BUILD) $(FORMAL_JOBS) $(SBY)

# SAME PROPERTIES IN SIMULATION
# Random words and flips through the proof wrappers with the concurrent checkers bound.
FORMAL_VERILATOR := $(or $(VERILATOR),verilator)

formal_sim:
	@mkdir -p $(FORMAL_BUILD)/sim
	cd $(REPO) && $(FORMAL_VERILATOR) --lint-only -Wall --timing --top-module tb_codec_proofs \
	  -f $(FORMAL_DIR)/tb_codec_proofs.f $(REPO)/rtl/lint_waivers.vlt
	cd $(REPO) && $(or $(SLANG),slang) --top tb_codec_proofs -f $(FORMAL_DIR)/tb_codec_proofs.f -q
	cd $(REPO) && $(FORMAL_VERILATOR) --binary --timing --assert --timescale 1ns/1ps -j 0 \
	  --top-module tb_codec_proofs -Mdir $(FORMAL_BUILD)/sim -f $(FORMAL_DIR)/tb_codec_proofs.f \
	  -o tb_codec_proofs > $(FORMAL_BUILD)/sim/build.log 2>&1 \
	  || { cat $(FORMAL_BUILD)/sim/build.log; exit 1; }
	cd $(REPO) && $(FORMAL_BUILD)/sim/tb_codec_proofs +verilator+seed+$(or $(SEED),1) \
	  > $(FORMAL_BUILD)/sim/run.log 2>&1 || { tail -n 30 $(FORMAL_BUILD)/sim/run.log; exit 1; }
	@grep -q '^PASS' $(FORMAL_BUILD)/sim/run.log || { tail -n 30 $(FORMAL_BUILD)/sim/run.log; exit 1; }
	@grep -v '^- ' $(FORMAL_BUILD)/sim/run.log | tail -n 2
