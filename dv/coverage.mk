COVERAGE_DIR     := $(BUILD)/coverage
COVERAGE_RAW     := $(COVERAGE_DIR)/data
COVERAGE_EXCLUDE := $(REPO)/dv/coverage_exclusions.txt

# With COVERAGE=1 every unit run names its own data file.
COVERAGE_DATA := $(if $(filter 1,$(COVERAGE)),$(COVERAGE_RAW))
coverage_file = $(if $(COVERAGE_DATA),+verilator+coverage+file+$(COVERAGE_DATA)/$(1).dat)

# A unit testbench whose sources did not change is rebuilt when COVERAGE changes, because
# the stamp below is rewritten then.
COVERAGE_STAMP := $(BUILD)/coverage_mode.txt
$(shell mkdir -p $(BUILD) && { [ "$$(cat $(COVERAGE_STAMP) 2>/dev/null)" = "$(COVERAGE)" ] \
  || echo "$(COVERAGE)" > $(COVERAGE_STAMP); })
$(ALIGN_BIN) $(FE_BIN) $(MERGE_BIN) $(TONE_BIN) $(OUT_BIN) $(REF_BIN) $(SPATIAL_BIN) $(STATS_BIN) \
  $(TNR_BIN): $(COVERAGE_STAMP)

# The simulation of the proof harnesses adds nothing to the report, so it runs without counters.
formal_sim: FORMAL_VERILATOR := $(filter-out --coverage-line,$(FORMAL_VERILATOR))

# UNIT RUNS
run_name = run$(subst =,-,$(subst +,_,$(1)))

COVERAGE_UNIT_NAMES := $(addprefix align_,$(ALIGN_RUNS)) \
  $(filter-out common_lint,$(COMMON_TESTS)) ctrl \
  $(foreach run,$(FE_RUNS),fe_$(call run_name,$(run))) \
  $(foreach run,$(MERGE_RUNS),merge_$(call run_name,$(run))) \
  $(foreach run,$(TONE_RUNS),tone_$(call run_name,$(run))) \
  $(foreach run,$(OUT_RUNS),out_$(call run_name,$(run))) \
  $(addprefix spatial_,$(SPATIAL_RUNS)) \
  $(addprefix tnr_,$(TNR_RUNS)) \
  $(foreach run,$(REF_RUNS),ref_$(call run_name,$(run))) \
  $(addprefix stats_,$(STATS_RUNS))

COVERAGE_FILES := $(addprefix $(COVERAGE_RAW)/,$(addsuffix .dat,$(COVERAGE_UNIT_NAMES))) \
  $(addprefix $(TB_DIR)/coverage_,$(addsuffix .dat,$(TB_TESTS)))

# COVERAGE RUN
# The tests of make test are the coverage runs: with COVERAGE=1 every testbench is built
# once, with counters, and the report follows the tests. Without it the target starts
# itself again with COVERAGE=1.
.PHONY: coverage coverage-report
ifeq ($(COVERAGE),1)
coverage: test
	@$(MAKE) -f $(REPO)/Makefile COVERAGE=1 coverage-report

$(UNIT_TESTS): | $(COVERAGE_RAW)
$(COVERAGE_RAW):
	@mkdir -p $@
else
coverage:
	@$(MAKE) -f $(REPO)/Makefile COVERAGE=1 coverage
endif

coverage-report:
	@missing=0; for file in $(COVERAGE_FILES); do \
	  [ -s $$file ] || { echo "coverage: missing $$file"; missing=1; }; \
	done; [ $$missing -eq 0 ]
	@echo "coverage: merging $(words $(COVERAGE_FILES)) data files into $(COVERAGE_DIR)/merged.dat"
	@verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_FILES)
	@rm -rf $(COVERAGE_DIR)/annotated
	@cd $(REPO) && verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(COVERAGE_DIR)/merged.dat > $(COVERAGE_DIR)/annotate.log
	@echo "coverage: summary in $(COVERAGE_DIR)/summary.txt, holes in $(COVERAGE_DIR)/uncovered.txt"
	@cd $(REPO) && python3 $(REPO)/dv/coverage_summary.py --rtl $(RTL_F) --exclude $(COVERAGE_EXCLUDE) \
	  --uncovered $(COVERAGE_DIR)/uncovered.txt --summary $(COVERAGE_DIR)/summary.txt \
	  --points $(COVERAGE_DIR)/cover_points.txt $(COVERAGE_FILES)
