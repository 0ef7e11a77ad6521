OUTPUT_DIR   := $(REPO)/dv/unit/output
OUTPUT_BUILD := $(BUILD)/unit/output
TONE_BIN     := $(OUTPUT_BUILD)/tone/Vtb_tone
OUT_BIN      := $(OUTPUT_BUILD)/out/Vtb_out

OUTPUT_CHECKERS := dv/checkers/da_skid_checker.sv dv/checkers/da_fifo_checker.sv \
  dv/checkers/da_elastic_checker.sv

TONE_FILES := -f rtl/common/common.f -f rtl/tone/tone.f $(OUTPUT_CHECKERS) \
  dv/checkers/da_tone_checker.sv dv/unit/output/tb_tone.sv

OUT_FILES := -f rtl/common/common.f -f rtl/out/out.f -f dv/ram/dv_ram.f dv/ram/dv_ram_pkg.sv $(OUTPUT_CHECKERS) \
  dv/checkers/da_ram_sp_checker.sv dv/checkers/da_axi_write_checker.sv dv/checkers/da_out_crc_checker.sv dv/checkers/da_out_writer_checker.sv \
  dv/unit/output/tb_out_ref.sv dv/unit/output/tb_out.sv

TONE_SOURCES := $(wildcard $(REPO)/rtl/common/*.sv $(REPO)/rtl/tone/*.sv $(REPO)/rtl/tone/*.f) \
  $(OUTPUT_DIR)/tb_tone.sv $(addprefix $(REPO)/,$(OUTPUT_CHECKERS)) $(REPO)/dv/checkers/da_tone_checker.sv
OUT_SOURCES := $(wildcard $(REPO)/rtl/common/*.sv $(REPO)/rtl/out/*.sv $(REPO)/rtl/out/*.f \
  $(REPO)/dv/ram/* $(REPO)/dv/checkers/*.sv) $(OUTPUT_DIR)/tb_out_ref.sv $(OUTPUT_DIR)/tb_out.sv

# Runs: full rate, then gaps, output stalls and statistics holds.
TONE_RUNS := +seed=1 \
  +seed=2+gap=30+stall=40 \
  +seed=3+gap=5+stall=70 \
  +seed=4+hold=20 \
  +seed=5+gap=10+stall=20+hold=10

# Runs: scenarios at three input gap rates, then the wide strip at full rate, with and
# without an IR plane. Three planes at their peak stall the input at times with responses
# delayed by up to 400 cycles, hence 350 there.
OUT_RUNS := +seed=1 \
  +seed=2+gap=30 \
  +seed=3+gap=60 \
  +seed=4+throughput+ir \
  +seed=5+throughput+bdelay=400 \
  +seed=6+throughput+ir+bdelay=350

OUTPUT_VERILATOR = $(VERILATOR) --binary --timing --assert -Wno-fatal -j 2

$(TONE_BIN): $(TONE_SOURCES)
	@mkdir -p $(OUTPUT_BUILD)/tone
	cd $(REPO) && $(OUTPUT_VERILATOR) --top-module tb_tone -Mdir $(OUTPUT_BUILD)/tone -o Vtb_tone \
	  $(UNIT_OPT) $(TONE_FILES) \
	  > $(OUTPUT_BUILD)/tone/build.log 2>&1 || { tail -n 40 $(OUTPUT_BUILD)/tone/build.log; exit 1; }

$(OUT_BIN): $(OUT_SOURCES)
	@mkdir -p $(OUTPUT_BUILD)/out
	cd $(REPO) && $(OUTPUT_VERILATOR) --top-module tb_out -Mdir $(OUTPUT_BUILD)/out -o Vtb_out \
	  $(UNIT_OPT) -CFLAGS -I$(REPO)/dv/ram $(OUT_FILES) dv/ram/dv_ram_dpi.cpp \
	  > $(OUTPUT_BUILD)/out/build.log 2>&1 || { tail -n 40 $(OUTPUT_BUILD)/out/build.log; exit 1; }

.PHONY: test_tone test_out
test_tone: $(TONE_BIN)
	@$(call unit_start,$@)
	@set -e; for run in $(TONE_RUNS); do \
	  log=$(OUTPUT_BUILD)/tone/run$$(echo $$run | tr '+=' '_-').log; \
	  $(TONE_BIN) $$(echo $$run | sed 's/+/ +/g') $(call coverage_file,tone_$$(basename $$log .log)) > $$log 2>&1 || { tail -n 30 $$log; exit 1; }; \
	  grep "tb_tone:" $$log; \
	done
	@$(call unit_pass,$@)

test_out: $(OUT_BIN)
	@$(call unit_start,$@)
	@set -e; for run in $(OUT_RUNS); do \
	  log=$(OUTPUT_BUILD)/out/run$$(echo $$run | tr '+=' '_-').log; \
	  $(OUT_BIN) $$(echo $$run | sed 's/+/ +/g') $(call coverage_file,out_$$(basename $$log .log)) > $$log 2>&1 || { tail -n 30 $$log; exit 1; }; \
	  grep "tb_out:" $$log; \
	done
	@$(call unit_pass,$@)

UNIT_TESTS += test_tone test_out
