FORMAL_DIR   := $(REPO)/dv/formal
FORMAL_BUILD := $(BUILD)/formal
FORMAL_SBY   := $(sort $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
SBY          ?= sby

UNIT_TESTS += formal_sim

.PHONY: formal formal_sim

# PROOFS
# A task passes only when sby exits 0 and its status file reads PASS, so a
# timeout, an unknown result or a task that never ran counts as failed.
# sby takes the [files] paths from the working directory, hence the cd.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@cd $(FORMAL_DIR) && passed=0 && failed=0 && \
	for sby in $(FORMAL_SBY); do \
	  name=$${sby%.sby}; \
	  if ! tasks=$$($(SBY) --dumptasks $$sby); then \
	    failed=$$((failed + 1)); \
	    echo "$$sby: task list unreadable"; \
	    continue; \
	  fi; \
	  for task in $${tasks:-.}; do \
	    if [ "$$task" = . ]; then proof=$$name; task=; else proof=$${name}_$$task; fi; \
	    rm -f $(FORMAL_BUILD)/$$proof/status; \
	    start=$$(date +%s); \
	    $(SBY) -f -d $(FORMAL_BUILD)/$$proof $$sby $$task > $(FORMAL_BUILD)/$$proof.log 2>&1; \
	    code=$$?; \
	    seconds=$$(( $$(date +%s) - start )); \
	    status=$$(cut -d ' ' -f 1 $(FORMAL_BUILD)/$$proof/status 2>/dev/null); \
	    if [ $$code -eq 0 ] && [ "$$status" = PASS ]; then \
	      passed=$$((passed + 1)); \
	      printf '%-20s PASS %5d s\n' $$proof $$seconds; \
	    else \
	      failed=$$((failed + 1)); \
	      printf '%-20s FAIL %5d s  %s, see %s\n' $$proof $$seconds "$${status:-no result}" \
	        $(FORMAL_BUILD)/$$proof.log; \
	      grep -h 'Assert failed' $(FORMAL_BUILD)/$$proof.log | sed 's/^.*Assert failed/  failed/' | sort -u; \
	    fi; \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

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
