COVERAGE_DIR     := $(BUILD)/coverage
COVERAGE_BUILD   := $(COVERAGE_DIR)/build
COVERAGE_RAW     := $(COVERAGE_DIR)/data
COVERAGE_EXCLUDE := $(REPO)/dv/coverage_exclusions.txt
COVERAGE_JOBS    ?= 3

# Set only in the coverage run, where every unit run names its own data file.
COVERAGE_DATA ?=
coverage_file = $(if $(COVERAGE_DATA),+verilator+coverage+file+$(COVERAGE_DATA)/$(1).dat)

# UNIT RUNS
COVERAGE_UNIT_TARGETS := test_align $(filter-out common_lint,$(COMMON_TESTS)) test_ctrl \
  test_fe test_merge test_tone test_out test_spatial test_tnr test_ref test_stats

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
  $(addprefix $(COVERAGE_BUILD)/tb/coverage_,$(addsuffix .dat,$(TB_TESTS)))

COVERAGE_FLAGS := BUILD=$(COVERAGE_BUILD) VERILATOR="$(VERILATOR) --coverage-line" \
  TB_JOBS=$(COVERAGE_JOBS) COVERAGE_DATA=$(COVERAGE_RAW)

# COVERAGE RUN
# Line coverage only, which in Verilator also gives the branch points. Toggle coverage
# is left out. The testbench is built first and alone because its build is the longest.
.PHONY: coverage coverage-run coverage-report
coverage:
	@mkdir -p $(COVERAGE_DIR) && date +%s > $(COVERAGE_DIR)/start.txt
	rm -rf $(COVERAGE_RAW) $(COVERAGE_BUILD)/tb/coverage_*.dat $(COVERAGE_DIR)/merged.dat
	@mkdir -p $(COVERAGE_RAW)
	@status=0; \
	$(MAKE) -f $(REPO)/Makefile $(COVERAGE_FLAGS) tb-build || status=1; \
	[ $$status -ne 0 ] || $(MAKE) -f $(REPO)/Makefile -j$(COVERAGE_JOBS) -k $(COVERAGE_FLAGS) coverage-run \
	  || status=1; \
	$(MAKE) -f $(REPO)/Makefile coverage-report || status=1; \
	echo "coverage: $$(( $$(date +%s) - $$(cat $(COVERAGE_DIR)/start.txt) )) s in all"; \
	[ $$status -eq 0 ] || echo "coverage: a test or the report failed, see above"; \
	exit $$status

coverage-run: tb-test $(COVERAGE_UNIT_TARGETS)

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
	  --uncovered $(COVERAGE_DIR)/uncovered.txt --summary $(COVERAGE_DIR)/summary.txt $(COVERAGE_FILES)
