TB_DIR    := $(BUILD)/tb
TB_OBJ    := $(TB_DIR)/obj
TB_BIN    := $(TB_OBJ)/tb
TB_KNOWN  := $(REPO)/dv/tests/known_failures.txt
TB_JOBS   ?= $(shell nproc)
TB_RTL_F  ?= rtl/da_top.f
TB_TESTS  := $(shell sed -e 's/\#.*//' $(REPO)/dv/tb/tb_tests.txt)

TB_SV := $(wildcard $(REPO)/dv/tb/*.sv) $(wildcard $(REPO)/dv/checkers/*.sv)
TB_CPP := $(wildcard $(REPO)/dv/tb/*.cpp) $(wildcard $(REPO)/dv/tests/cases/*.cpp) \
          $(wildcard $(REPO)/dv/model/*.cpp) $(REPO)/dv/ram/dv_ram_dpi.cpp
TB_INCLUDES := -I$(REPO)/dv/tb -I$(REPO)/dv/model -I$(REPO)/dv/tests/cases -I$(REPO)/dv/ram -I$(REPO)/sw

# Random start state and assertions on. Warnings belong to lint, not here.
# With COVERAGE=1 the same testbench is built with line and user coverage, and every test
# then writes coverage_TEST.dat.
TB_EXTRA_VFLAGS ?=
# Many small files and functions, so the compile spreads over every job. Start-up code
# (the coverage point table among it) is compiled without optimization, because it runs once.
# The tests spend nine tenths of their time in the generated model, which runs 10 to 18 %
# faster at -O2 than at -O1, with counters too.
TB_SPLIT := --output-split 5000 --output-split-cfuncs 2000 --output-groups 64
TB_OPT := -O2
TB_VFLAGS := $(TB_EXTRA_VFLAGS) $(if $(filter 1,$(COVERAGE)),--coverage-user) \
             --cc --exe --build -j $(TB_JOBS) --top-module da_top --assert \
             --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
             $(TB_SPLIT) -CFLAGS "-std=c++17 $(TB_INCLUDES)" \
             -MAKEFLAGS OPT_FAST=$(TB_OPT) -MAKEFLAGS OPT_GLOBAL=$(TB_OPT) -MAKEFLAGS OPT_SLOW=-O0 \
             --Mdir $(TB_OBJ) -o tb

.PHONY: tb-build tb-test tb-force
TOP_TESTS += tb-test

# Verilator skips the run when no input changed, so the build is always invoked.
tb-build:
	@mkdir -p $(TB_OBJ)
	@echo "building $(TB_BIN), log in $(TB_DIR)/build.log"
	@cd $(REPO) && $(VERILATOR) $(TB_VFLAGS) -f $(TB_RTL_F) -f dv/ram/dv_ram.f $(TB_SV) $(TB_CPP) \
	  > $(TB_DIR)/build.log 2>&1 || { tail -n 60 $(TB_DIR)/build.log; exit 1; }

$(TB_BIN): tb-build

tb-force: ;

$(TB_DIR)/results/%.log: $(TB_BIN) tb-force
	@mkdir -p $(TB_DIR)/results
	@rm -f $(TB_DIR)/coverage_$*.dat
	@cd $(TB_DIR) && { timeout 900 $(TB_BIN) $* || true; } > $@.part 2>&1; mv $@.part $@
	@grep -h -E '^(PASS|FAIL) ' $@ || echo "FAIL $*: no result line, see $@"

# Longest first, by the cycle counts of an earlier full run, so that no long test starts last
# on a machine with few cores. A test without a count is taken for a long one.
TB_CYCLES := $(REPO)/dv/tb/tb_cycles.txt
TB_ORDER  := $(shell printf '%s\n' $(TB_TESTS) | awk 'NR == FNR { if ($$1 !~ /^\#/) cycles[$$1] = $$2; next } \
  { print ($$1 in cycles ? cycles[$$1] : 999999999), $$1 }' $(TB_CYCLES) - | sort -s -k1,1nr | cut -d ' ' -f 2)

tb-test: $(addprefix $(TB_DIR)/results/,$(addsuffix .log,$(TB_ORDER)))
	@sh $(REPO)/dv/tb/tb_summary.sh $(TB_DIR) $(TB_KNOWN) $(TB_TESTS)

# SEED SWEEPS
# make seeds SEED_TESTS="exposures_resilience_4pct exposures_resilience_1pct" SEEDS="1 2 3"
# runs each test once per seed and prints its result and report lines, test by test. A run
# without a PASS line fails the target. The figures that the README gives for seeds name this
# target with its tests and seed range.
SEED_TESTS ?=
SEEDS ?= 1 2 3 4 5 6 7 8 9 10
SEED_DIR := $(TB_DIR)/seeds
SEED_RUNS := $(foreach test,$(SEED_TESTS),$(foreach seed,$(SEEDS),$(SEED_DIR)/$(test).$(seed).log))

$(SEED_DIR)/%.log: $(TB_BIN) tb-force
	@mkdir -p $(SEED_DIR)
	@cd $(TB_DIR) && { timeout 900 $(TB_BIN) $(basename $*) --seed $(subst .,,$(suffix $*)) \
	  || true; } > $@.part 2>&1; mv $@.part $@

.PHONY: seeds
seeds: $(SEED_RUNS)
	@test -n "$(SEED_TESTS)" || { echo "seeds: SEED_TESTS names no test"; exit 1; }
	@failed=0; for test in $(SEED_TESTS); do for seed in $(SEEDS); do \
	  log=$(SEED_DIR)/$$test.$$seed.log; \
	  grep -h -E '^(PASS|FAIL|INFO) ' $$log || echo "FAIL $$test (seed $$seed): no result line"; \
	  grep -q "^PASS $$test " $$log || failed=$$((failed + 1)); \
	done; done; \
	echo "seeds: $$failed of $(words $(SEED_RUNS)) runs failed"; test $$failed -eq 0
