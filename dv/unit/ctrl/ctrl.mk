# Unit test of the register file and frame sequencer (Verilator).
VERILATOR ?= verilator

CTRL_BUILD := $(BUILD)/ctrl
CTRL_FILES := rtl/common/da_pkg.sv \
  $(shell cat $(REPO)/rtl/ctrl/ctrl.f) \
  dv/checkers/da_apb_checker.sv \
  dv/checkers/da_frame_checker.sv \
  dv/unit/ctrl/tb_ctrl.sv \
  dv/unit/ctrl/tb_ctrl_header.c

UNIT_TESTS += test_ctrl

.PHONY: test_ctrl
test_ctrl:
	@$(call unit_start,$@)
	@mkdir -p $(CTRL_BUILD)
	cd $(REPO) && $(VERILATOR) --binary --timing --assert -j 2 \
	  --x-assign unique --x-initial unique -Wno-fatal \
	  --top-module tb_ctrl --Mdir $(CTRL_BUILD)/obj \
	  $(UNIT_OPT) -CFLAGS -I$(REPO)/sw $(CTRL_FILES) > $(CTRL_BUILD)/build.log 2>&1 \
	  || { cat $(CTRL_BUILD)/build.log; exit 1; }
	$(CTRL_BUILD)/obj/Vtb_ctrl +verilator+rand+reset+2 +verilator+seed+1 $(call coverage_file,ctrl) > $(CTRL_BUILD)/run.log 2>&1; \
	  status=$$?; cat $(CTRL_BUILD)/run.log; exit $$status
	@$(call unit_pass,$@)
