SYNTH_TOOL ?= gatesyn
SIM_TOOL   ?= poppy
EQ_TOOL    ?= eqcheck
PNR_TOOL   ?= laypnr

ASAP7_DIR  ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB  := $(ASAP7_DIR)/lib/NLDM
SLOW_LIBS  := $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
              $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
              $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS := $(sort $(wildcard $(ASAP7_LIB)/fakeram7_*.lib))
MACRO_NAMES  := $(sort $(basename $(notdir $(wildcard $(ASAP7_DIR)/verilog/fakeram7_*))))
MACRO_MODELS := $(foreach m,$(MACRO_NAMES),$(firstword $(wildcard $(ASAP7_DIR)/verilog/$(m).sv) $(ASAP7_DIR)/verilog/$(m).v))

# ELABORATION: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	cd $(REPO) && $(SYNTH_TOOL) lint --top $(TOP) --rules chip --no-latches --empty-blackboxes \
	  $(addprefix --ours ,$(MACRO_MODELS)) -f $(RTL_F) \
	  --lists $(BUILD)/elab/ > $(BUILD)/elab/elab.log 2>&1 \
	  || { cat $(BUILD)/elab/elab.log; exit 1; }
	@tail -n 3 $(BUILD)/elab/elab.log

# SYNTHESIS at the slow corner
DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

synth:
	@mkdir -p $(BUILD)/syn
	cd $(REPO) && $(SYNTH_TOOL) $(REPO)/tools/synth.tcl $(TOP) $(REPO)/syn/$(TOP).sdc \
	  $(BUILD)/syn/$(TOP).v $(BUILD)/syn/slack_by_instance.txt $(JOBS) $(RTL_F) \
	  $(foreach l,$(SLOW_LIBS) $(MACRO_LIBS),-lib $(l)) $(foreach p,$(DONT_USE),-dont_use '$(p)') \
	  > $(BUILD)/syn/report.txt 2> $(BUILD)/syn/synth.log \
	  || { tail -n 40 $(BUILD)/syn/synth.log; exit 1; }
	bash $(REPO)/tools/synth_summary.sh $(BUILD)/syn/synth.log $(BUILD)/syn/slack_by_instance.txt

.PHONY: elab synth

# SECOND SIMULATOR: the same testbenches through its Verilator-compatible front end
test-sim:
	$(MAKE) -f $(REPO)/Makefile test VERILATOR="$(SIM_TOOL) verilate" BUILD=$(BUILD)/sim

.PHONY: test-sim
