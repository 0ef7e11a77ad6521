MERGE_DIR   := $(REPO)/dv/unit/merge
MERGE_BUILD := $(BUILD)/unit/merge
MERGE_BIN   := $(MERGE_BUILD)/obj/Vtb_merge

MERGE_FILES := -f rtl/common/common.f -f rtl/fe/fe.f -f rtl/merge/merge.f -f dv/ram/dv_ram.f \
  dv/checkers/da_skid_checker.sv dv/checkers/da_fifo_checker.sv \
  dv/checkers/da_elastic_checker.sv dv/unit/merge/tb_merge.sv

MERGE_SOURCES := $(wildcard $(REPO)/rtl/common/*.sv $(REPO)/rtl/fe/*.sv $(REPO)/rtl/merge/*.sv \
  $(REPO)/rtl/merge/*.f $(MERGE_DIR)/*.sv \
  $(REPO)/dv/checkers/da_elastic_checker.sv)

# Runs: full rate, gaps and stalls, heavy stalls.
MERGE_RUNS := +seed=1 +seed=2+gap=30+stall=30 +seed=3+gap=5+stall=80

$(MERGE_BIN): $(MERGE_SOURCES)
	@mkdir -p $(MERGE_BUILD)
	cd $(REPO) && $(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 \
	  --top-module tb_merge -Mdir $(MERGE_BUILD)/obj -o Vtb_merge \
	  $(UNIT_OPT) -CFLAGS -I$(REPO)/dv/ram $(MERGE_FILES) dv/ram/dv_ram_dpi.cpp \
	  > $(MERGE_BUILD)/build.log 2>&1 || { tail -n 40 $(MERGE_BUILD)/build.log; exit 1; }

.PHONY: test_merge
test_merge: $(MERGE_BIN)
	@$(call unit_start,$@)
	@set -e; for run in $(MERGE_RUNS); do \
	  log=$(MERGE_BUILD)/run$$(echo $$run | tr '+=' '_-').log; \
	  $(MERGE_BIN) $$(echo $$run | sed 's/+/ +/g') $(call coverage_file,merge_$$(basename $$log .log)) > $$log 2>&1 || { tail -n 40 $$log; exit 1; }; \
	  grep -q "^tb_merge: PASS" $$log || { tail -n 40 $$log; exit 1; }; \
	  grep "tb_merge:" $$log | tail -n 3; \
	done
	@$(call unit_pass,$@)

UNIT_TESTS += test_merge
