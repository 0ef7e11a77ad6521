# REPO and BUILD come from the top Makefile.
COMMON_BUILD := $(BUILD)/unit/common
COMMON_TB    := $(REPO)/dv/unit/common
COMMON_RTL   := -f $(REPO)/rtl/common/common.f
COMMON_RAMS  := $(REPO)/dv/ram/dv_ram_pkg.sv -f $(REPO)/dv/ram/dv_ram.f $(REPO)/dv/ram/dv_ram_dpi.cpp \
  -CFLAGS -I$(REPO)/dv/ram
# The generated code of the exhaustive testbenches compiles about five times faster at -O1 than
# at the default -Os, and runs no slower.
COMMON_VERILATOR := $(or $(VERILATOR),verilator) --binary --timing --assert --timescale 1ns/1ps -j 0 \
  $(UNIT_OPT)

COMMON_TESTS := common_codec common_flow common_ram common_line_store common_line_store_2 \
  common_elastic common_elastic_narrow common_elastic_wide common_sample_codec common_axi_timeout \
  common_lint
UNIT_TESTS += $(COMMON_TESTS)

.PHONY: $(COMMON_TESTS)

# Builds one testbench from the repository root and runs it.
# $(1) run name, $(2) top module, $(3) sources after the common RTL, $(4) extra Verilator options
define common_test
	@$(call unit_start,common_$(1))
	@mkdir -p $(COMMON_BUILD)/$(1)
	cd $(REPO) && $(COMMON_VERILATOR) $(4) --top-module $(2) -Mdir $(COMMON_BUILD)/$(1) \
	  $(COMMON_RTL) $(3) -o $(2) > $(COMMON_BUILD)/$(1)/build.log 2>&1 \
	  || { cat $(COMMON_BUILD)/$(1)/build.log; exit 1; }
	cd $(REPO) && $(COMMON_BUILD)/$(1)/$(2) +verilator+seed+$(or $(SEED),1) $(call coverage_file,common_$(1)) \
	  > $(COMMON_BUILD)/$(1)/run.log 2>&1 || { tail -n 30 $(COMMON_BUILD)/$(1)/run.log; exit 1; }
	@grep -q '^PASS' $(COMMON_BUILD)/$(1)/run.log || { tail -n 30 $(COMMON_BUILD)/$(1)/run.log; exit 1; }
	@grep -v '^ram [0-9]' $(COMMON_BUILD)/$(1)/run.log | grep -v '^- ' | tail -n 4
	@$(call unit_pass,common_$(1))
endef

COMMON_STORE_SOURCES := $(COMMON_RAMS) $(REPO)/dv/checkers/da_ram_sp_checker.sv \
  $(REPO)/dv/checkers/da_line_store_checker.sv $(COMMON_TB)/tb_sample_rule_pkg.sv \
  $(COMMON_TB)/tb_line_store.sv

common_codec:
	$(call common_test,codec,tb_codec,$(COMMON_TB)/secded_exerciser.sv $(COMMON_TB)/tb_codec.sv)

common_sample_codec:
	$(call common_test,sample_codec,tb_sample_codec,$(COMMON_TB)/tb_sample_codec.sv)

common_flow:
	$(call common_test,flow,tb_flow,$(REPO)/dv/checkers/da_skid_checker.sv \
	  $(REPO)/dv/checkers/da_fifo_checker.sv $(COMMON_TB)/tb_flow.sv)

common_ram:
	$(call common_test,ram,tb_ram,$(COMMON_RAMS) $(REPO)/dv/checkers/da_ram_sp_checker.sv \
	  $(COMMON_TB)/ram_exerciser.sv $(COMMON_TB)/tb_ram.sv)

common_axi_timeout:
	$(call common_test,axi_timeout,tb_axi_timeout,$(REPO)/dv/checkers/da_axi_timeout_checker.sv \
	  $(COMMON_TB)/tb_axi_timeout.sv)

common_line_store:
	$(call common_test,line_store,tb_line_store,$(COMMON_STORE_SOURCES))

# Two rows, as the temporal denoiser will use
common_line_store_2:
	$(call common_test,line_store_2,tb_line_store,$(COMMON_STORE_SOURCES),-GROWS=2)

COMMON_ELASTIC_SOURCES := $(REPO)/dv/checkers/da_skid_checker.sv \
  $(REPO)/dv/checkers/da_elastic_checker.sv $(COMMON_TB)/tb_elastic.sv

# Two codeword pairs, as the colour units use
common_elastic:
	$(call common_test,elastic,tb_elastic,$(COMMON_ELASTIC_SOURCES))

# One pair with a padding bit and the deepest FIFO, as merge and sdn use
common_elastic_narrow:
	$(call common_test,elastic_narrow,tb_elastic,$(COMMON_ELASTIC_SOURCES),-GWIDTH=47 -GDEPTH=32 -GLATENCY=21)

# Three pairs, as the front end uses
common_elastic_wide:
	$(call common_test,elastic_wide,tb_elastic,$(COMMON_ELASTIC_SOURCES),-GWIDTH=271 -GDEPTH=12 -GLATENCY=9)

# Lint of every common block on its own, so blocks not yet in the top are covered too.
COMMON_MODULES := da_reset_sync da_skid da_fifo da_ram_sp da_secded_enc da_secded_dec \
  da_ecc_pair_enc da_ecc_pair_dec da_elastic da_prot_enc da_prot_dec da_line_store \
  da_sample_dec da_sample_enc da_axi_timeout

common_lint:
	@$(call unit_start,$@)
	@mkdir -p $(COMMON_BUILD)/lint
	cd $(REPO) && for module in $(COMMON_MODULES); do \
	  verilator --lint-only --quiet -Wall --top-module $$module $(COMMON_RTL) \
	    -f $(REPO)/dv/ram/dv_ram.f $(COMMON_TB)/lint.vlt || exit 1; \
	  $(or $(SLANG),slang) --top $$module $(COMMON_RTL) -f $(REPO)/dv/ram/dv_ram.f -q || exit 1; \
	done
	@echo "common blocks lint clean"
	@$(call unit_pass,$@)
