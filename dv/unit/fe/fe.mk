FE_DIR   := $(REPO)/dv/unit/fe
FE_BUILD := $(BUILD)/unit/fe
FE_BIN   := $(FE_BUILD)/obj/Vtb_fe

FE_FILES := -f rtl/common/common.f -f rtl/fe/fe.f -f dv/ram/dv_ram.f dv/ram/dv_ram_pkg.sv \
  dv/checkers/da_skid_checker.sv dv/checkers/da_fifo_checker.sv dv/checkers/da_ram_sp_checker.sv \
  dv/checkers/da_elastic_checker.sv dv/checkers/da_fe_checker.sv dv/unit/fe/tb_fe.sv

FE_SOURCES := $(wildcard $(REPO)/rtl/common/*.sv $(REPO)/rtl/fe/*.sv $(REPO)/rtl/fe/*.f \
  $(FE_DIR)/*.sv $(REPO)/dv/ram/* $(REPO)/dv/checkers/da_fe_checker.sv \
  $(REPO)/dv/checkers/da_elastic_checker.sv)

# Runs: full rate, gaps and stalls, heavy stalls.
FE_RUNS := +seed=1 +seed=2+gap=20+stall=30 +seed=3+gap=5+stall=70

$(FE_BIN): $(FE_SOURCES)
	@mkdir -p $(FE_BUILD)
	cd $(REPO) && $(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -j 2 \
	  --top-module tb_fe -Mdir $(FE_BUILD)/obj -o Vtb_fe \
	  $(UNIT_OPT) -CFLAGS -I$(REPO)/dv/ram $(FE_FILES) dv/ram/dv_ram_dpi.cpp \
	  > $(FE_BUILD)/build.log 2>&1 || { tail -n 40 $(FE_BUILD)/build.log; exit 1; }

.PHONY: test_fe
test_fe: $(FE_BIN)
	@$(call unit_start,$@)
	@set -e; for run in $(FE_RUNS); do \
	  log=$(FE_BUILD)/run$$(echo $$run | tr '+=' '_-').log; \
	  $(FE_BIN) $$(echo $$run | sed 's/+/ +/g') $(call coverage_file,fe_$$(basename $$log .log)) > $$log 2>&1 || { tail -n 40 $$log; exit 1; }; \
	  grep -q "^tb_fe: PASS" $$log || { tail -n 40 $$log; exit 1; }; \
	  grep "tb_fe:" $$log | tail -n 3; \
	done
	@$(call unit_pass,$@)

UNIT_TESTS += test_fe
